// =============================================================================
// trig_accept.sv : trigger accounting and tag allocation proof harness
// =============================================================================

module trig_accept
  import erc_pkg::*;
(
  input logic                  i_clk,
  input logic                  i_rst_n,
  input logic                  i_bx_stb,
  input logic      [ BX_W-1:0] i_bx_count,
  input trig_cmd_t             i_trig,
  input bx_cmd_t               i_bcr,
  input bx_cmd_t               i_ecr,
  input cfg_t                  i_cfg,
  input logic                  i_mat_rst,
  input xflags_t               i_xflags,
  input logic      [SEQ_W-1:0] i_dc_done_seq,
  input logic                  i_evq_pop,
  input logic      [TAG_W-1:0] i_flag_tag,
  input logic                  i_tag_free,
  input logic                  i_abort,
  input logic      [SEQ_W-1:0] i_abort_seq,
  input logic                  i_cnt_clear,
  input logic                  i_cmd_anchor,
  input logic                  i_cmd_slip,
  input logic                  i_cmd_held
);

  localparam int unsigned SYMBOL_GAP = 16;

  bc_trig_t    bc;
  sweep_desc_t sweep;
  evq_entry_t  evq;
  logic        evq_valid;
  tag_flags_t  tag_flags;
  logic        evq_ovf_err;
  trig_stat_t  stat;

  erc_trig #(
    .N_DC    (1),
    .TAG_BITS(2)
  ) u_trig (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_bx_stb     (i_bx_stb),
    .i_bx_count   (i_bx_count),
    .i_trig       (i_trig),
    .i_bcr        (i_bcr),
    .i_ecr        (i_ecr),
    .i_cfg        (i_cfg),
    .i_mat_rst    (i_mat_rst),
    .i_xflags     (i_xflags),
    .i_dc_done_seq(i_dc_done_seq),
    .i_evq_pop    (i_evq_pop && evq_valid),
    .i_flag_tag   (i_flag_tag),
    .i_tag_free   (i_tag_free),
    .i_abort      (i_abort),
    .i_abort_seq  (i_abort_seq),
    .i_cnt_clear  (i_cnt_clear),
    .i_cmd_anchor (i_cmd_anchor),
    .i_cmd_slip   (i_cmd_slip),
    .i_cmd_held   (i_cmd_held),
    .o_bc         (bc),
    .o_sweep      (sweep),
    .o_evq        (evq),
    .o_evq_valid  (evq_valid),
    .o_tag_flags  (tag_flags),
    .o_evq_ovf_err(evq_ovf_err),
    .o_stat       (stat)
  );

  // ---------------------------------------------------------------------------
  // Environment: reset first, trigger symbols at least SYMBOL_GAP cycles apart
  // ---------------------------------------------------------------------------
  logic       init_r = 1'b1;
  logic [4:0] gap_r;

  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
    if (!i_rst_n) begin
      gap_r <= 5'(SYMBOL_GAP);
    end else if (i_trig.valid) begin
      gap_r <= 5'd1;
    end else if (gap_r != 5'(SYMBOL_GAP)) begin
      gap_r <= gap_r + 5'd1;
    end
  end

  always_comb begin
    if (init_r) begin
      assume (!i_rst_n);
    end
    if (gap_r != 5'(SYMBOL_GAP)) begin
      assume (!i_trig.valid);
    end
  end

endmodule
