// =============================================================================
// M124_equiv.sv : erc_cmd_align against its M124 copy
// =============================================================================
`define SAME(r) (u_orig.r == u_mut.r)
module M124_equiv
  import erc_cmd_pkg::*;
(
  input logic       i_clk,
  input logic       i_rst_n,
  input logic       i_step,
  input logic [1:0] i_phase,
  input logic       i_sync_like
);

  // ===========================================================================
  // Original and mutant
  // ===========================================================================
  logic       orig_locked;
  logic       mut_locked;
  logic [1:0] orig_phase;
  logic [1:0] mut_phase;
  logic       orig_event;
  logic       mut_event;
  logic       orig_loss;
  logic       mut_loss;
  logic       orig_back;
  logic       mut_back;
  logic       orig_anchor;
  logic       mut_anchor;

  erc_cmd_align u_orig (
    .i_clk      (i_clk),
    .i_rst_n    (i_rst_n),
    .i_step     (i_step),
    .i_phase    (i_phase),
    .i_sync_like(i_sync_like),
    .o_locked   (orig_locked),
    .o_phase    (orig_phase),
    .o_event    (orig_event),
    .o_loss     (orig_loss),
    .o_back     (orig_back),
    .o_anchor   (orig_anchor)
  );

  erc_cmd_align_m124 u_mut (
    .i_clk      (i_clk),
    .i_rst_n    (i_rst_n),
    .i_step     (i_step),
    .i_phase    (i_phase),
    .i_sync_like(i_sync_like),
    .o_locked   (mut_locked),
    .o_phase    (mut_phase),
    .o_event    (mut_event),
    .o_loss     (mut_loss),
    .o_back     (mut_back),
    .o_anchor   (mut_anchor)
  );

  // ===========================================================================
  // Auxiliary state
  // ===========================================================================
  // The mutation is the reset value of the slot counter. Before the lock the
  // counter only steers the early and seen flags, the lock restarts it and
  // clears the early flag, and the seen flag is written again at the slot
  // that starts the first judgement.
  logic init_r = 1'b1;
  logic same_state;

  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
  end

  assign same_state = `SAME(hunt_pos_r) && `SAME(hunt_age_r) && `SAME(locked_r) &&
                      `SAME(lock_phase_r) && `SAME(miss_r) && `SAME(judge_r);

  // ===========================================================================
  // Environment
  // ===========================================================================
  // Reset comes first, and both copies power up alike, because only a reset
  // value differs.
  always_comb begin
    if (init_r) begin
      assume (!i_rst_n);
      assume (same_state && `SAME(slot_r) && `SAME(early_r) && `SAME(slot_seen_r));
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================
  always_comb begin
    if (!init_r) begin
      assert (mut_locked == orig_locked);
      assert (mut_phase == orig_phase);
      assert (mut_event == orig_event);
      assert (mut_loss == orig_loss);
      assert (mut_back == orig_back);
      assert (mut_anchor == orig_anchor);
      assert (same_state);
      assert (!u_orig.locked_r || (`SAME(slot_r) && `SAME(early_r)));
      assert (!u_orig.judge_r || (u_orig.locked_r && `SAME(slot_seen_r)));
    end
  end

endmodule
