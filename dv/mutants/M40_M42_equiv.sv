// =============================================================================
// M40_M42_equiv.sv : erc_sort_flags against its M40 and M42 copies
// =============================================================================

module M40_M42_equiv
  import erc_pkg::*;
(
  input logic            i_clk,
  input logic            i_rst_n,
  input logic            i_bx_stb,
  input logic [BX_W-1:0] i_bx_count,
  input xflags_t         i_xflags,
  input logic            i_mat_rst,
  input logic [BX_W-1:0] i_bx
);

  // ===========================================================================
  // Original and mutants
  // ===========================================================================
  logic [2:0] hits_lost;
  logic [2:0] hist_lost;

  erc_sort_flags u_orig (
    .i_clk      (i_clk),
    .i_rst_n    (i_rst_n),
    .i_bx_stb   (i_bx_stb),
    .i_bx_count (i_bx_count),
    .i_xflags   (i_xflags),
    .i_bx       (i_bx),
    .i_mat_rst  (i_mat_rst),
    .o_hits_lost(hits_lost[0]),
    .o_hist_lost(hist_lost[0])
  );

  erc_sort_flags_m40 u_m40 (
    .i_clk      (i_clk),
    .i_rst_n    (i_rst_n),
    .i_bx_stb   (i_bx_stb),
    .i_bx_count (i_bx_count),
    .i_xflags   (i_xflags),
    .i_bx       (i_bx),
    .i_mat_rst  (i_mat_rst),
    .o_hits_lost(hits_lost[1]),
    .o_hist_lost(hist_lost[1])
  );

  erc_sort_flags_m42 u_m42 (
    .i_clk      (i_clk),
    .i_rst_n    (i_rst_n),
    .i_bx_stb   (i_bx_stb),
    .i_bx_count (i_bx_count),
    .i_xflags   (i_xflags),
    .i_bx       (i_bx),
    .i_mat_rst  (i_mat_rst),
    .o_hits_lost(hits_lost[2]),
    .o_hist_lost(hist_lost[2])
  );

  // ===========================================================================
  // Auxiliary state
  // ===========================================================================
  // The mutations are the reset values of the mark crossing and the mark
  // reset bit. Both are read only while mark_r is set, and the strobe that
  // sets mark_r loads them.
  logic init_r = 1'b1;
  logic same_m40;
  logic same_m42;

  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
  end

  assign same_m40 = (u_orig.drop_r == u_m40.drop_r) && (u_orig.hist_r == u_m40.hist_r)
                 && (u_orig.rst_since_r == u_m40.rst_since_r) && (u_orig.mark_r == u_m40.mark_r)
                 && (u_orig.mark_rst_r == u_m40.mark_rst_r)
                 && (!u_orig.mark_r || (u_orig.mark_bx_r == u_m40.mark_bx_r));

  assign same_m42 = (u_orig.drop_r == u_m42.drop_r) && (u_orig.hist_r == u_m42.hist_r)
                 && (u_orig.rst_since_r == u_m42.rst_since_r) && (u_orig.mark_r == u_m42.mark_r)
                 && (u_orig.mark_bx_r == u_m42.mark_bx_r)
                 && (!u_orig.mark_r || (u_orig.mark_rst_r == u_m42.mark_rst_r));

  // ===========================================================================
  // Environment
  // ===========================================================================
  always_comb begin
    if (init_r) begin
      assume (!i_rst_n);
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================
  always_comb begin
    if (!init_r) begin
      assert (hits_lost[1] == hits_lost[0] && hist_lost[1] == hist_lost[0]);
      assert (hits_lost[2] == hits_lost[0] && hist_lost[2] == hist_lost[0]);
      assert (same_m40);
      assert (same_m42);
    end
  end

endmodule
