// =============================================================================
// M109_equiv.sv : erc_trig_bcid M109 copy beside the original target
// =============================================================================
module M109_equiv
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

  erc_trig_bcid_m109 u_mut (
    .i_clk     (i_clk),
    .i_rst_n   (i_rst_n),
    .i_bx_stb  (i_bx_stb),
    .i_bx_count(i_bx_count),
    .i_bcr     (i_bcr),
    .i_rd      (i_rd),
    .i_x       (i_x),
    .o_bcid    (bcid)
  );

  // ===========================================================================
  // Original target
  // ===========================================================================
  // The target is written as erc_trig_bcid writes it, with the reset value of
  // the design. The module reads it only in ahead, through step and restart,
  // so a copy whose step, restart and restart value always equal the ones
  // this target gives behaves as the design does.
  logic [BX_W-1:0] orig_target_r;
  logic [BX_W-1:0] orig_ahead;
  logic            orig_step;
  logic            orig_restart;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      orig_target_r <= '0;
    end else if (i_bx_stb) begin
      orig_target_r <= i_bx_count - BX_W'(8);
    end
  end

  assign orig_ahead   = orig_target_r - u_mut.w_nxt_r;
  assign orig_step    = u_mut.started_r && !orig_ahead[BX_W-1];
  assign orig_restart = u_mut.started_r && orig_ahead[BX_W-1] && (orig_ahead != '1);

  // ===========================================================================
  // Environment
  // ===========================================================================
  // Reset comes first, and the targets power up alike.
  logic init_r = 1'b1;

  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
  end

  always_comb begin
    if (init_r) begin
      assume (!i_rst_n);
      assume (orig_target_r == u_mut.target_r);
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================
  // The targets differ only before the first crossing strobe, which also
  // starts the writes.
  always_comb begin
    if (!init_r) begin
      assert (!u_mut.started_r || (orig_target_r == u_mut.target_r));
      assert (orig_step == u_mut.step);
      assert (orig_restart == u_mut.restart);
    end
  end

endmodule
