// =============================================================================
// M169_equiv.sv : STREAM foot credit and overflow count against M169
// =============================================================================
module M169_equiv
  import erc_pkg::*;
#(
    localparam int unsigned DEPTH  = 4,
    localparam int unsigned PERIOD = 4,
    localparam int unsigned OCC_W  = $clog2(DEPTH) + 2,
    localparam int unsigned ADDR_W = $clog2(DEPTH)
) (
    input logic            i_clk,
    input logic            i_rst_mat_n,
    input logic            i_rst_eoc_n,
    input logic            i_rst_per_n,
    input logic            i_req,
    input logic            i_ready,
    input logic [BX_W-1:0] i_bx_count,
    input logic            i_cnt_clear
);

  // ===========================================================================
  // Crossing
  // ===========================================================================
  // The clk_bx edge ends phase 3 and the strobe is the third clk_per cycle
  // after it, as in the real clock ratio of ten.
  logic [1:0] phase_r = '0;
  logic       bx_edge;
  logic       bx_stb;

  always_ff @(posedge i_clk) begin
    phase_r <= phase_r + 1'b1;
  end

  assign bx_edge = (phase_r == 2'(PERIOD - 1));
  assign bx_stb  = (phase_r == 2'd2);

  // ===========================================================================
  // Foot and credit
  // ===========================================================================
  // The foot registers and the bus enable of erc_matrix, in clk_bx
  logic      [EOC_FREE_W-1:0] free;
  logic      [EOC_FREE_W-1:0] foot_free_r;
  logic                       foot_valid_r;
  logic                       sent_r;
  bus_word_t                  foot_word;

  foot_credit u_foot (
      .i_clk      (i_clk),
      .i_clear    (1'b0),
      .i_edge     (bx_edge),
      .i_rst_n    (i_rst_mat_n),
      .i_req      (i_req),
      .i_free     (free),
      .o_free_edge(foot_free_r),
      .o_sent     (sent_r),
      .o_valid    (foot_valid_r)
  );

  always_comb begin
    foot_word       = '0;
    foot_word.valid = foot_valid_r;
    foot_word.ts    = i_bx_count[TS_W-1:0] - TS_W'(1);
  end

  // ===========================================================================
  // End-of-column FIFO
  // ===========================================================================
  logic      ovf;
  str_item_t item;
  logic      valid;

  erc_eoc_fifo #(
      .DEPTH(DEPTH)
  ) u_fifo (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_eoc_n),
      .i_bx_stb  (bx_stb),
      .i_bx_count(i_bx_count),
      .i_word    (foot_word),
      .o_free    (free),
      .o_item    (item),
      .o_valid   (valid),
      .i_ready   (i_ready),
      .o_ovf     (ovf)
  );

  // ===========================================================================
  // Overflow count, design and mutant
  // ===========================================================================
  logic        design_any;
  logic        mutant_any;
  logic [15:0] design_cnt;
  logic [15:0] mutant_cnt;

  M169_count #(
      .MUTANT(1'b0)
  ) u_design (
      .i_clk_per  (i_clk),
      .i_rst_per_n(i_rst_per_n),
      .i_ovf      (ovf),
      .i_cnt_clear(i_cnt_clear),
      .o_any      (design_any),
      .o_cnt      (design_cnt)
  );

  M169_count #(
      .MUTANT(1'b1)
  ) u_mutant (
      .i_clk_per  (i_clk),
      .i_rst_per_n(i_rst_per_n),
      .i_ovf      (ovf),
      .i_cnt_clear(i_cnt_clear),
      .o_any      (mutant_any),
      .o_cnt      (mutant_cnt)
  );

  // ===========================================================================
  // Auxiliary state
  // ===========================================================================
  // The mutant count keeps its power-up value through the first periphery
  // reset and clears in the cycle after it, so it is compared from then on.
  // The credit sum holds once the foot has been reset at a clk_bx edge. The
  // credit goes negative after a FIFO reset under a granted word, so the sums
  // are signed. last_sample_r is the word sampled at the latest strobe, which
  // the free count of that strobe does not hold.
  logic             init_r = 1'b1;
  logic             run_seen_r = 1'b0;
  logic             foot_reset_r = 1'b0;
  logic             last_sample_r = 1'b0;
  logic [OCC_W-1:0] occ;
  logic [OCC_W-1:0] unsampled;
  int               credit;
  int               held;

  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
    if (i_rst_per_n) begin
      run_seen_r <= 1'b1;
    end
    if (bx_edge && !i_rst_mat_n) begin
      foot_reset_r <= 1'b1;
    end
    if (!i_rst_eoc_n) begin
      last_sample_r <= 1'b0;
    end else if (bx_stb) begin
      last_sample_r <= foot_valid_r;
    end
  end

  assign occ       = u_fifo.occ;
  assign unsampled = OCC_W'(foot_valid_r && (phase_r != 2'd3));
  assign credit    = int'(foot_free_r) - int'(foot_valid_r) - int'(sent_r);
  assign held      = int'(occ) + int'(u_fifo.sample_valid_r);

  // ===========================================================================
  // Environment
  // ===========================================================================
  // Every block starts in reset, at a clk_bx edge.
  always_comb begin
    if (init_r) begin
      assume (!i_rst_mat_n && !i_rst_eoc_n && !i_rst_per_n);
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================
  // Buffer counts and the sample in step with the crossing
  always_comb begin
    if (!init_r) begin
      assert (u_fifo.u_buf.occ_r == u_fifo.u_buf.ram_cnt_r + OCC_W'(u_fifo.u_buf.rd_pend_r) +
              OCC_W'(u_fifo.u_buf.out_cnt_r));
      assert (u_fifo.u_buf.out_cnt_r + 2'(u_fifo.u_buf.rd_pend_r) <= 2'd2);
      assert (u_fifo.u_buf.ram_cnt_r <= OCC_W'(DEPTH));
      assert (ADDR_W'(u_fifo.u_buf.wr_ptr_r - u_fifo.u_buf.rd_ptr_r) ==
              ADDR_W'(u_fifo.u_buf.ram_cnt_r));
      assert (!u_fifo.sample_valid_r || (phase_r == 2'd3));
    end
  end

  // Credit and count
  always_comb begin
    if (!init_r) begin
      assert (!ovf);
      assert (!foot_reset_r || (held + int'(unsampled) + credit <= int'(DEPTH)));
      assert (int'(free) + held <= int'(DEPTH) + int'(last_sample_r));
      assert ((phase_r != 2'd3) || !last_sample_r || foot_valid_r);
      assert (!run_seen_r || (design_any == mutant_any && design_cnt == mutant_cnt));
    end
  end

endmodule
