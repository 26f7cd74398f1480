// =============================================================================
// M174_equiv.sv : erc_trig_bcid M174 copy beside the original walk target
// =============================================================================
module M174_equiv
  import erc_pkg::*;
(
  input logic            i_clk,
  input logic            i_rst_n,
  input logic            i_bx_stb,
  input logic [BX_W-1:0] i_bx_count,
  input bx_cmd_t         i_bcr,
  input logic            i_rd,
  input logic [BX_W-1:0] i_x
);

  // ===========================================================================
  // Mutant
  // ===========================================================================
  logic [BCID_W-1:0] bcid;
  logic              corr;

  erc_trig_bcid_m174 u_mut (
    .i_clk     (i_clk),
    .i_rst_n   (i_rst_n),
    .i_bx_stb  (i_bx_stb),
    .i_bx_count(i_bx_count),
    .i_bcr     (i_bcr),
    .i_rd      (i_rd),
    .i_x       (i_x),
    .o_bcid    (bcid),
    .o_corr    (corr)
  );

  // ===========================================================================
  // Original target
  // ===========================================================================
  // The target is held in the register wrapper with the reset value of the
  // design. It loads the next target as erc_trig_bcid writes it, which
  // depends only on the inputs and the voted target. The module reads the
  // target only in ahead, through step and restart, and as the restart value,
  // so a copy whose step and restart always equal the ones this target gives,
  // and whose target equals it once the walk has started, behaves as the
  // design does.
  logic [BX_W-1:0] orig_target;
  logic [BX_W-1:0] orig_target_nxt;
  logic            orig_corr;
  logic [BX_W-1:0] orig_ahead;
  logic            orig_step;
  logic            orig_restart;

  assign orig_target_nxt = i_bx_stb ? i_bx_count - BX_W'(8) : orig_target;

  erc_tmr_reg #(
    .WIDTH(BX_W)
  ) u_orig_target (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_d    (orig_target_nxt),
    .o_q    (orig_target),
    .o_corr (orig_corr)
  );

  assign orig_ahead   = orig_target - u_mut.w_nxt;
  assign orig_step    = u_mut.walk_r.started && !orig_ahead[BX_W-1];
  assign orig_restart = u_mut.walk_r.started && orig_ahead[BX_W-1] && (orig_ahead != '1);

  // ===========================================================================
  // Environment
  // ===========================================================================
  // Reset comes first
  logic init_r = 1'b1;

  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
  end

  always_comb begin
    if (init_r) begin
      assume (!i_rst_n);
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================
  // The targets differ only before the first crossing strobe, which also
  // starts the walk.
  always_comb begin
    if (!init_r) begin
      assert (!u_mut.walk_r.started || (orig_target == u_mut.walk_r.target));
      assert (orig_step == u_mut.step);
      assert (orig_restart == u_mut.restart);
    end
  end

endmodule
