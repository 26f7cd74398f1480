// =============================================================================
// erc_cmd_align.sv : phase hunters, lock and slip tracking
// =============================================================================

module erc_cmd_align
  import erc_cmd_pkg::*;
(
    input  logic       i_clk,
    input  logic       i_rst_n,
    input  logic       i_step,
    input  logic [1:0] i_phase,
    input  logic       i_sync_like,
    output logic       o_locked,
    output logic [1:0] o_phase,
    output logic       o_event,
    output logic       o_loss,
    output logic       o_back,
    output logic       o_hold,
    output logic       o_anchor
);

  localparam logic [SLOT_W-1:0] SLOT_LAST = SLOT_W'(SYNC_PERIOD - 1);

  // ---------------------------------------------------------------------------
  // Hunter state, one per alignment
  // ---------------------------------------------------------------------------
  logic [       3:0][SLOT_W-1:0] hunt_pos_r;
  logic [       3:0][SLOT_W-1:0] hunt_pos_nxt;
  logic [       3:0][ AGE_W-1:0] hunt_age_r;
  logic [       3:0][ AGE_W-1:0] hunt_age_nxt;

  // ---------------------------------------------------------------------------
  // Lock state
  // ---------------------------------------------------------------------------
  logic                          locked_r;
  logic                          locked_nxt;
  logic [       1:0]             lock_phase_r;
  logic [       1:0]             lock_phase_nxt;
  logic [SLOT_W-1:0]             slot_r;
  logic [SLOT_W-1:0]             slot_nxt;
  logic                          miss_r;
  logic                          miss_nxt;
  logic                          early_r;
  logic                          early_nxt;
  logic                          slot_seen_r;
  logic                          slot_seen_nxt;
  logic                          judge_r;
  logic                          judge_nxt;
  logic                          event_nxt;
  logic                          back_nxt;

  logic                          confirm;
  logic                          at_lock;
  logic                          at_slot;
  logic                          before_slot;

  // ---------------------------------------------------------------------------
  // Hunters
  // ---------------------------------------------------------------------------
  always_comb begin
    hunt_pos_nxt = hunt_pos_r;
    hunt_age_nxt = hunt_age_r;
    confirm      = 1'b0;

    if (i_step) begin
      if (i_sync_like) begin
        confirm = (hunt_pos_r[i_phase] == SLOT_LAST) && (hunt_age_r[i_phase] < AGE_NONE);
        hunt_pos_nxt[i_phase] = '0;
        hunt_age_nxt[i_phase] = '0;
      end else begin
        hunt_pos_nxt[i_phase] = hunt_pos_r[i_phase] + 1'b1;
        if (hunt_pos_r[i_phase] == SLOT_LAST && hunt_age_r[i_phase] < AGE_NONE) begin
          hunt_age_nxt[i_phase] = hunt_age_r[i_phase] + 1'b1;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Lock, slot check and moves
  // ---------------------------------------------------------------------------
  assign at_lock     = (i_phase == lock_phase_r);
  assign at_slot     = at_lock && (slot_r == SLOT_LAST);
  assign before_slot = (i_phase == lock_phase_r - 2'd1) && (slot_r == SLOT_LAST);

  always_comb begin
    locked_nxt     = locked_r;
    lock_phase_nxt = lock_phase_r;
    slot_nxt       = slot_r;
    miss_nxt       = miss_r;
    early_nxt      = early_r;
    slot_seen_nxt  = slot_seen_r;
    judge_nxt      = judge_r;
    event_nxt      = 1'b0;
    back_nxt       = 1'b0;

    if (i_step) begin
      // slot bookkeeping at the lock alignment
      if (at_lock) slot_nxt = slot_r + 1'b1;
      if (before_slot) early_nxt = i_sync_like;
      if (at_slot) begin
        slot_seen_nxt = i_sync_like;
        judge_nxt     = locked_r;
      end

      // decisions in priority order
      if (judge_r && slot_seen_r) begin
        miss_nxt  = 1'b0;
        judge_nxt = 1'b0;
      end else if (judge_r && early_r) begin
        lock_phase_nxt = lock_phase_r - 2'd1;
        slot_nxt       = '0;
        miss_nxt       = 1'b0;
        judge_nxt      = 1'b0;
        event_nxt      = 1'b1;
        back_nxt       = 1'b1;
      end else if (judge_r && i_sync_like) begin
        lock_phase_nxt = i_phase;
        slot_nxt       = '0;
        miss_nxt       = 1'b0;
        judge_nxt      = 1'b0;
        event_nxt      = 1'b1;
      end else if (locked_r && miss_r && confirm && !at_slot) begin
        lock_phase_nxt = i_phase;
        slot_nxt       = '0;
        miss_nxt       = 1'b0;
        judge_nxt      = 1'b0;
        event_nxt      = 1'b1;
      end else if (judge_r && miss_r) begin
        locked_nxt = 1'b0;
        miss_nxt   = 1'b0;
        judge_nxt  = 1'b0;
        event_nxt  = 1'b1;
      end else if (judge_r) begin
        miss_nxt  = 1'b1;
        judge_nxt = 1'b0;
      end else if (!locked_r && confirm) begin
        locked_nxt     = 1'b1;
        lock_phase_nxt = i_phase;
        slot_nxt       = '0;
        miss_nxt       = 1'b0;
      end

      if (event_nxt || (!locked_r && confirm)) begin
        early_nxt = 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hunt_pos_r   <= '0;
      hunt_age_r   <= {4{AGE_NONE}};
      locked_r     <= 1'b0;
      lock_phase_r <= '0;
      slot_r       <= '0;
      miss_r       <= 1'b0;
      early_r      <= 1'b0;
      slot_seen_r  <= 1'b0;
      judge_r      <= 1'b0;
    end else begin
      hunt_pos_r   <= hunt_pos_nxt;
      hunt_age_r   <= hunt_age_nxt;
      locked_r     <= locked_nxt;
      lock_phase_r <= lock_phase_nxt;
      slot_r       <= slot_nxt;
      miss_r       <= miss_nxt;
      early_r      <= early_nxt;
      slot_seen_r  <= slot_seen_nxt;
      judge_r      <= judge_nxt;
    end
  end

  assign o_locked = locked_r;
  assign o_phase  = lock_phase_r;
  assign o_event  = event_nxt;
  assign o_loss   = event_nxt && !locked_nxt;
  assign o_back   = back_nxt;
  assign o_hold   = i_step && judge_r && slot_seen_r;

  // Good syncs that keep or start a lock; a move is its own anchor
  assign o_anchor = i_step && i_sync_like && ((locked_r && at_slot) || (!locked_r && confirm));

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  // A judgement is pending only while locked.
  a_judge_locked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) judge_r |-> locked_r);

  // A lock event happens only at a step and only while locked.
  a_event_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) event_nxt |-> i_step && locked_r);

  // A new lock starts at slot 0 of the alignment that confirmed it.
  a_lock_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !locked_r && locked_nxt |=> slot_r == '0 && lock_phase_r == $past(
      i_phase
  ));

  // A good sync at the slot is always followed by a judgement that keeps
  // the lock.
  a_anchor_holds :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_anchor && locked_r) |=> judge_r && slot_seen_r);

  a_anchor_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_anchor |-> !event_nxt);

  a_hold_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_hold |-> !event_nxt && locked_nxt);

  a_back_event :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_back || o_loss) |-> event_nxt);

  // Hunter age never passes the no-anchor value.
  for (genvar p = 0; p < 4; p++) begin : g_age
    a_age_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) hunt_age_r[p] <= AGE_NONE);
  end

endmodule
