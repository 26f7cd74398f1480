// =============================================================================
// M123_M124_equiv.sv : erc_cmd_align against its M123 and M124 copies
// =============================================================================
`define SAME(m, r) (u_orig.r == m.r)
module M123_M124_equiv
  import erc_cmd_pkg::*;
(
  input logic       i_clk,
  input logic       i_rst_n,
  input logic       i_step,
  input logic [1:0] i_phase,
  input logic       i_sync_like
);

  // ===========================================================================
  // Original and mutants
  // ===========================================================================
  localparam int unsigned OUT_W = 8;

  logic [OUT_W-1:0] orig_out;
  logic [OUT_W-1:0] m123_out;
  logic [OUT_W-1:0] m124_out;

  erc_cmd_align u_orig (
    .i_clk      (i_clk),
    .i_rst_n    (i_rst_n),
    .i_step     (i_step),
    .i_phase    (i_phase),
    .i_sync_like(i_sync_like),
    .o_locked   (orig_out[0]),
    .o_phase    (orig_out[2:1]),
    .o_event    (orig_out[3]),
    .o_loss     (orig_out[4]),
    .o_back     (orig_out[5]),
    .o_hold     (orig_out[7]),
    .o_anchor   (orig_out[6])
  );

  erc_cmd_align_m123 u_m123 (
    .i_clk      (i_clk),
    .i_rst_n    (i_rst_n),
    .i_step     (i_step),
    .i_phase    (i_phase),
    .i_sync_like(i_sync_like),
    .o_locked   (m123_out[0]),
    .o_phase    (m123_out[2:1]),
    .o_event    (m123_out[3]),
    .o_loss     (m123_out[4]),
    .o_back     (m123_out[5]),
    .o_hold     (m123_out[7]),
    .o_anchor   (m123_out[6])
  );

  erc_cmd_align_m124 u_m124 (
    .i_clk      (i_clk),
    .i_rst_n    (i_rst_n),
    .i_step     (i_step),
    .i_phase    (i_phase),
    .i_sync_like(i_sync_like),
    .o_locked   (m124_out[0]),
    .o_phase    (m124_out[2:1]),
    .o_event    (m124_out[3]),
    .o_loss     (m124_out[4]),
    .o_back     (m124_out[5]),
    .o_hold     (m124_out[7]),
    .o_anchor   (m124_out[6])
  );

  // ===========================================================================
  // Auxiliary state
  // ===========================================================================
  // M123 changes the reset value of the miss flag, which is read only while
  // locked or judging, and the lock clears it. M124 changes the reset value
  // of the slot counter. Before the lock the counter only steers the early
  // and seen flags, the lock restarts it and clears the early flag, and the
  // seen flag is written again at the slot that starts the first judgement.
  logic init_r = 1'b1;
  logic same_m123;
  logic same_m124;

  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
  end

  // verilog_format: off
  assign same_m123 = `SAME(u_m123, hunt_pos_r) && `SAME(u_m123, hunt_age_r) &&
                     `SAME(u_m123, locked_r) && `SAME(u_m123, lock_phase_r) &&
                     `SAME(u_m123, slot_r) && `SAME(u_m123, early_r) &&
                     `SAME(u_m123, slot_seen_r) && `SAME(u_m123, judge_r) &&
                     (`SAME(u_m123, miss_r) || (!u_orig.locked_r && !u_orig.judge_r));
  assign same_m124 = `SAME(u_m124, hunt_pos_r) && `SAME(u_m124, hunt_age_r) &&
                     `SAME(u_m124, locked_r) && `SAME(u_m124, lock_phase_r) &&
                     `SAME(u_m124, miss_r) && `SAME(u_m124, judge_r) &&
                     (!u_orig.locked_r || (`SAME(u_m124, slot_r) && `SAME(u_m124, early_r))) &&
                     (!u_orig.judge_r || (u_orig.locked_r && `SAME(u_m124, slot_seen_r)));
  // verilog_format: on

  // ===========================================================================
  // Environment
  // ===========================================================================
  // Reset comes first, and all copies power up alike, because only a reset
  // value differs.
  always_comb begin
    if (init_r) begin
      assume (!i_rst_n);
      assume (`SAME(u_m123, miss_r) && `SAME(u_m124, slot_r) && `SAME(u_m124, early_r));
      assume (`SAME(u_m124, slot_seen_r) && same_m123 && same_m124);
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================
  always_comb begin
    if (!init_r) begin
      assert (m123_out == orig_out);
      assert (m124_out == orig_out);
      assert (same_m123);
      assert (same_m124);
    end
  end

endmodule
