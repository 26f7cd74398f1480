// =============================================================================
// erc_cmd.sv : command decoder
// =============================================================================

module erc_cmd
  import erc_pkg::*;
  import erc_cmd_pkg::*;
(
    input  logic                 i_clk,
    input  logic                 i_rst_n,
    input  logic                 i_bx_stb,
    input  logic      [BX_W-1:0] i_bx_count,
    input  logic      [     3:0] i_nibble,
    input  logic                 i_cnt_clear,
    output trig_cmd_t            o_trig,
    output bx_cmd_t              o_bcr,
    output bx_cmd_t              o_ecr,
    output bx_cmd_t              o_sync,
    output reg_req_t             o_reg,
    output logic                 o_cal,
    output logic                 o_anchor,
    output cmd_slip_t            o_slip,
    output cmd_stat_t            o_stat
);

  localparam int unsigned CNT_W = 16;

  // ---------------------------------------------------------------------------
  // Stage 1: nibble window
  // ---------------------------------------------------------------------------
  logic [SYM_W-1:0] window_r;
  logic [      1:0] nibble_count_r;
  logic             s1_valid_r;
  logic [      1:0] s1_phase_r;
  logic [ BX_W-1:0] s1_bx_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      window_r       <= '0;
      nibble_count_r <= '0;
      s1_valid_r     <= 1'b0;
      s1_phase_r     <= '0;
      s1_bx_r        <= '0;
    end else begin
      s1_valid_r <= i_bx_stb;
      if (i_bx_stb) begin
        window_r       <= {window_r[SYM_W-5:0], i_nibble};
        nibble_count_r <= nibble_count_r + 1'b1;
        s1_phase_r     <= nibble_count_r;
        s1_bx_r        <= i_bx_count - BX_W'(3);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 2: decode and sync search
  // ---------------------------------------------------------------------------
  sym_kind_e                 kind;
  logic      [PAYLOAD_W-1:0] payload;
  logic      [    SYM_W-1:0] sync_diff;
  logic                      sync_like;

  erc_cmd_sym u_sym (
      .i_sym    (window_r),
      .o_kind   (kind),
      .o_payload(payload)
  );

  // At most one bit set: the difference cleared of its lowest set bit is zero.
  assign sync_diff = window_r ^ SYNC_CODE;
  assign sync_like = ((sync_diff & (sync_diff - 1'b1)) == '0);

  logic                      s2_valid_r;
  logic      [          1:0] s2_phase_r;
  logic      [     BX_W-1:0] s2_bx_r;
  sym_kind_e                 s2_kind_r;
  logic      [PAYLOAD_W-1:0] s2_payload_r;
  logic                      s2_sync_like_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s2_valid_r     <= 1'b0;
      s2_phase_r     <= '0;
      s2_bx_r        <= '0;
      s2_kind_r      <= SYM_INVALID;
      s2_payload_r   <= '0;
      s2_sync_like_r <= 1'b0;
    end else begin
      s2_valid_r <= s1_valid_r;
      if (s1_valid_r) begin
        s2_phase_r     <= s1_phase_r;
        s2_bx_r        <= s1_bx_r;
        s2_kind_r      <= kind;
        s2_payload_r   <= payload;
        s2_sync_like_r <= sync_like;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 3: alignment, action and frames
  // ---------------------------------------------------------------------------
  logic       locked;
  logic [1:0] lock_phase;
  logic       lock_event;
  logic       lock_loss;
  logic       lock_back;
  logic       lock_hold;
  logic       anchor;
  logic       at_lock;
  logic       act;
  logic       invalid_now;
  logic       drop;
  logic       action_kind;

  erc_cmd_align u_align (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_step     (s2_valid_r),
      .i_phase    (s2_phase_r),
      .i_sync_like(s2_sync_like_r),
      .o_locked   (locked),
      .o_phase    (lock_phase),
      .o_event    (lock_event),
      .o_loss     (lock_loss),
      .o_back     (lock_back),
      .o_hold     (lock_hold),
      .o_anchor   (anchor)
  );

  assign at_lock     = s2_valid_r && (s2_phase_r == lock_phase);
  assign act         = at_lock && locked && !lock_event;
  assign action_kind = !(s2_kind_r inside {SYM_INVALID, SYM_IDLE, SYM_SYNC});
  assign invalid_now = act && (s2_kind_r == SYM_INVALID);
  assign drop        = at_lock && !locked && action_kind;

  logic frame_crc_err;
  logic frame_malformed;

  erc_cmd_frame u_frame (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_step     (act),
      .i_kind     (s2_kind_r),
      .i_byte     (s2_payload_r[7:0]),
      .i_cut      (lock_event),
      .o_reg      (o_reg),
      .o_crc_err  (frame_crc_err),
      .o_malformed(frame_malformed)
  );

  // ---------------------------------------------------------------------------
  // Command outputs
  // ---------------------------------------------------------------------------
  trig_cmd_t trig_r;
  bx_cmd_t   bcr_r;
  bx_cmd_t   ecr_r;
  bx_cmd_t   sync_r;
  logic      locked_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      trig_r   <= '0;
      bcr_r    <= '0;
      ecr_r    <= '0;
      sync_r   <= '0;
      locked_r <= 1'b0;
    end else begin
      trig_r.valid   <= act && (s2_kind_r == SYM_TRIG);
      trig_r.pattern <= s2_payload_r[9:6];
      trig_r.id      <= s2_payload_r[5:0];
      trig_r.bx      <= s2_bx_r;
      bcr_r.valid    <= act && (s2_kind_r == SYM_BCR);
      bcr_r.bx       <= s2_bx_r;
      ecr_r.valid    <= act && (s2_kind_r == SYM_ECR);
      ecr_r.bx       <= s2_bx_r;
      sync_r.valid   <= act && (s2_kind_r == SYM_SYNC);
      sync_r.bx      <= s2_bx_r;
      locked_r       <= locked;
    end
  end

  assign o_trig = trig_r;
  assign o_bcr  = bcr_r;
  assign o_ecr  = ecr_r;
  assign o_sync = sync_r;

  // ---------------------------------------------------------------------------
  // Slip report
  // ---------------------------------------------------------------------------
  localparam logic [BX_W-1:0] SPAN_MAX = BX_W'((1 << SLIP_SPAN_W) - 1);

  logic       [BX_W-1:0] anchor_bx_r;
  cmd_acted_t            acted_r;
  cmd_acted_t            acted_now;
  cmd_acted_t            acted_all;
  logic                  suspect_r;
  logic                  held_pend_r;
  logic       [BX_W-1:0] held_first_r;
  cmd_acted_t            held_acted_r;
  logic                  held;
  logic       [BX_W-1:0] report_first;
  logic       [BX_W-1:0] span_full;
  logic                  anchor_r;
  cmd_slip_t             slip_r;

  assign acted_now.trig      = act && (s2_kind_r == SYM_TRIG);
  assign acted_now.cal       = act && (s2_kind_r == SYM_CAL);
  assign acted_now.bcr       = act && (s2_kind_r == SYM_BCR);
  assign acted_now.ecr       = act && (s2_kind_r == SYM_ECR);
  assign acted_now.reg_frame = o_reg.valid;

  assign acted_all           = acted_r | acted_now;

  // A held lock is judged one nibble after its slot sync, which has already
  // restarted the interval, so the closing interval is kept for the report.
  assign held                = lock_hold && held_pend_r;
  assign report_first        = held ? held_first_r : anchor_bx_r;
  assign span_full           = s2_bx_r - report_first;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      suspect_r    <= 1'b0;
      held_pend_r  <= 1'b0;
      held_first_r <= '0;
      held_acted_r <= '0;
    end else begin
      if (anchor || lock_event) begin
        suspect_r <= 1'b0;
      end else if (invalid_now) begin
        suspect_r <= 1'b1;
      end

      if (anchor) begin
        held_pend_r  <= locked && (suspect_r || invalid_now) && (acted_all != '0);
        held_first_r <= anchor_bx_r;
        held_acted_r <= acted_all;
      end else if (s2_valid_r) begin
        held_pend_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      anchor_bx_r <= '0;
      acted_r     <= '0;
      anchor_r    <= 1'b0;
      slip_r      <= '0;
    end else begin
      anchor_r     <= anchor;
      slip_r.valid <= lock_event || held;
      slip_r.loss  <= lock_loss;
      slip_r.held  <= held;
      slip_r.first <= report_first;
      slip_r.span  <= (span_full > SPAN_MAX) ? SLIP_SPAN_W'(SPAN_MAX) : span_full[SLIP_SPAN_W-1:0];
      slip_r.acted <= held ? held_acted_r : acted_all;

      if (anchor || lock_event) begin
        acted_r <= '0;
      end else begin
        acted_r <= acted_all;
      end

      // The sync of a move to a - 1 ended two nibbles before this window.
      if (anchor) begin
        anchor_bx_r <= s2_bx_r;
      end else if (lock_event && !lock_loss) begin
        anchor_bx_r <= lock_back ? s2_bx_r - BX_W'(2) : s2_bx_r;
      end
    end
  end

  assign o_anchor = anchor_r;
  assign o_slip   = slip_r;

  // ---------------------------------------------------------------------------
  // Calibration schedule
  // ---------------------------------------------------------------------------
  logic [CAL_SLOTS-1:0] cal_pending_r;
  logic [CAL_SLOTS-1:0] cal_pending_nxt;
  logic                 cal_r;

  always_comb begin
    cal_pending_nxt = i_bx_stb ? (cal_pending_r >> 1) : cal_pending_r;
    if (act && (s2_kind_r == SYM_CAL)) begin
      cal_pending_nxt[s2_payload_r[3:0]] = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cal_pending_r <= '0;
      cal_r         <= 1'b0;
    end else begin
      cal_pending_r <= cal_pending_nxt;
      if (i_bx_stb) cal_r <= cal_pending_r[0];
    end
  end

  assign o_cal = cal_r;

  // ---------------------------------------------------------------------------
  // Error counters
  // ---------------------------------------------------------------------------
  logic [CNT_W-1:0] invalid_r;
  logic [CNT_W-1:0] crc_r;
  logic [CNT_W-1:0] malformed_r;
  logic [CNT_W-1:0] lock_loss_r;
  logic [CNT_W-1:0] unlocked_r;

  logic             invalid_inc_r;
  logic             lock_loss_inc_r;
  logic             unlocked_inc_r;

  function automatic logic [CNT_W-1:0] count_next(input logic [CNT_W-1:0] count, input logic clear,
                                                  input logic inc);
    if (clear) return CNT_W'(inc);
    if (inc && count != '1) return count + 1'b1;
    return count;
  endfunction

  // Stage-3 increments are registered so that every counter moves in the
  // cycle the frame assembler reports its own results.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      invalid_inc_r   <= 1'b0;
      lock_loss_inc_r <= 1'b0;
      unlocked_inc_r  <= 1'b0;
    end else begin
      invalid_inc_r   <= invalid_now;
      lock_loss_inc_r <= lock_event;
      unlocked_inc_r  <= drop;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      invalid_r   <= '0;
      crc_r       <= '0;
      malformed_r <= '0;
      lock_loss_r <= '0;
      unlocked_r  <= '0;
    end else begin
      invalid_r   <= count_next(invalid_r, i_cnt_clear, invalid_inc_r);
      crc_r       <= count_next(crc_r, i_cnt_clear, frame_crc_err);
      malformed_r <= count_next(malformed_r, i_cnt_clear, frame_malformed);
      lock_loss_r <= count_next(lock_loss_r, i_cnt_clear, lock_loss_inc_r);
      unlocked_r  <= count_next(unlocked_r, i_cnt_clear, unlocked_inc_r);
    end
  end

  assign o_stat.locked        = locked_r;
  assign o_stat.invalid_sym   = invalid_r;
  assign o_stat.crc_err       = crc_r;
  assign o_stat.malformed     = malformed_r;
  assign o_stat.lock_loss     = lock_loss_r;
  assign o_stat.unlocked_drop = unlocked_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  // The pipeline needs at least three cycles between strobes.
  a_stb_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_bx_stb |=> !i_bx_stb ##1 !i_bx_stb);

  a_one_command :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {o_trig.valid, o_bcr.valid, o_ecr.valid, o_sync.valid, o_reg.valid}
  ));

  a_trig_pattern :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_trig.valid |-> o_trig.pattern != '0);

  a_act_locked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) act |-> locked);

  a_slip_locked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) lock_event |-> locked && !anchor);

  // Every slip is reported in the cycle of the command pulses of its window.
  a_slip_timing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_slip.valid |-> $past(s2_valid_r));

  // A held lock is reported only where the slot kept the lock, and only for
  // an interval in which a command acted.
  a_held_at_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) held |-> locked && !lock_event);

  a_held_not_loss :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_slip.held |-> o_slip.valid && !o_slip.loss);

  a_held_acted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_slip.held |-> o_slip.acted != '0);

  a_held_pend_locked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) held_pend_r |-> locked);

  a_slip_no_command :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_slip.valid |-> !(o_trig.valid || o_bcr.valid || o_ecr.valid || o_sync.valid));

  a_cal_timing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$past(i_bx_stb) |-> $stable(o_cal));

endmodule
