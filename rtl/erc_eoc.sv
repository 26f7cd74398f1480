// =============================================================================
// erc_eoc.sv : end-of-column buffer of one DC
// =============================================================================

module erc_eoc
  import erc_pkg::*;
#(
  parameter bit          STREAM  = 1'b0,
  parameter int unsigned DEPTH   = EOC_DEPTH,
  parameter int unsigned FT_BITS = FT_MAX
) (
  input  logic                        i_clk,
  input  logic                        i_rst_n,
  input  logic                        i_bx_stb,
  input  logic        [     BX_W-1:0] i_bx_count,
  input  dc_foot_t                    i_foot,
  input  sweep_desc_t                 i_sweep,
  input  logic        [ DC_CNT_W-1:0] i_col_limit,
  input  logic                        i_cnt_clear,
  output logic        [EOC_FREE_W-1:0] o_free,
  output logic        [    SEQ_W-1:0] o_done_seq,
  output eoc_item_t                   o_item,
  output str_item_t                   o_str_item,
  output logic                        o_valid,
  input  logic                        i_ready,
  output logic                        o_ovf
);

  localparam logic [FT_MAX-1:0] FT_KEEP = FT_MAX'((1 << FT_BITS) - 1);

  // ---------------------------------------------------------------------------
  // Fine-time decoder
  // ---------------------------------------------------------------------------
  dc_foot_t foot;

  always_comb begin
    foot = i_foot;
    for (int p = 0; p < PIX_PER_REGION; p++) begin
      foot.word.ft[p*FT_MAX+:FT_MAX] = gray_to_bin(i_foot.word.ft[p*FT_MAX+:FT_MAX] & FT_KEEP);
    end
  end

  if (STREAM) begin : g_stream
    // A STREAM column has no sweeps, and its status and readback fields go
    // to the guard and the configuration unit.
    /* verilator lint_off UNUSEDSIGNAL */
    logic unused;
    /* verilator lint_on UNUSEDSIGNAL */

    assign unused     = ^{foot, i_sweep, i_col_limit, i_cnt_clear};
    assign o_done_seq = '0;
    assign o_item     = '0;

    erc_eoc_fifo #(
      .DEPTH  (DEPTH),
      .FT_BITS(FT_BITS)
    ) u_fifo (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_bx_stb  (i_bx_stb),
      .i_bx_count(i_bx_count),
      .i_word    (foot.word),
      .o_free    (o_free),
      .o_item    (o_str_item),
      .o_valid   (o_valid),
      .i_ready   (i_ready),
      .o_ovf     (o_ovf)
    );
  end else begin : g_trig
    // TRIG words carry no timestamp, and the buffer cannot overflow under
    // the foot's credit, so no overflow is reported.
    /* verilator lint_off UNUSEDSIGNAL */
    logic unused;
    /* verilator lint_on UNUSEDSIGNAL */

    assign unused     = ^i_bx_count;
    assign o_str_item = '0;
    assign o_ovf      = 1'b0;

    erc_eoc_trig #(
      .DEPTH  (DEPTH),
      .FT_BITS(FT_BITS)
    ) u_trig (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_bx_stb   (i_bx_stb),
      .i_foot     (foot),
      .i_sweep    (i_sweep),
      .i_col_limit(i_col_limit),
      .i_cnt_clear(i_cnt_clear),
      .o_free     (o_free),
      .o_done_seq (o_done_seq),
      .o_item     (o_item),
      .o_valid    (o_valid),
      .i_ready    (i_ready)
    );
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  for (genvar p = 0; p < PIX_PER_REGION; p++) begin : g_ft_check
    a_ft_in_hitmap :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_bx_stb && i_foot.word.valid && !i_foot.word.hitmap[p])
        |-> (i_foot.word.ft[p*FT_MAX+:FT_MAX] == '0));

    a_ft_width :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_bx_stb && i_foot.word.valid) |-> ((i_foot.word.ft[p*FT_MAX+:FT_MAX] & ~FT_KEEP) == '0));
  end
`endif

endmodule
