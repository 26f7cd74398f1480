// =============================================================================
// guard_window.sv : guard window strobe and restart proof harness
// =============================================================================

module guard_window
  import erc_pkg::*;
#(
    parameter int unsigned N_DC = 2
) (
    input logic                   i_clk,
    input logic                   i_rst_n,
    input logic                   i_bx_stb,
    input logic       [ BX_W-1:0] i_bx_count,
    input dc_status_t [ N_DC-1:0] i_status,
    input cfg_t                   i_cfg,
    input bx_cmd_t                i_sync,
    input bx_cmd_t                i_bcr,
    input logic                   i_evq_ovf_err,
    input cmd_slip_t              i_cmd_slip,
    input logic                   i_cnt_clear,
    input logic                   i_ctrl_ready
);

  localparam int unsigned SPAN_W = 17;

  bc_guard_t bc;

  erc_guard #(
      .N_DC(N_DC)
  ) u_dut (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_bx_stb     (i_bx_stb),
      .i_bx_count   (i_bx_count),
      .i_status     (i_status),
      .i_cfg        (i_cfg),
      .i_sync       (i_sync),
      .i_bcr        (i_bcr),
      .i_evq_ovf_err(i_evq_ovf_err),
      .i_cmd_slip   (i_cmd_slip),
      .i_cnt_clear  (i_cnt_clear),
      .o_bc         (bc),
      .o_xflags     (),
      .o_ctrl       (),
      .o_ctrl_valid (),
      .i_ctrl_ready (i_ctrl_ready),
      .o_stat       ()
  );

  // ---------------------------------------------------------------------------
  // Environment
  // ---------------------------------------------------------------------------
  // Only the first cycle is constrained. The crossing strobe may come in any
  // cycle, which covers the one in ten of the design, and the configuration,
  // GUARD_WINDOW included, may change in any cycle.
  logic init_r = 1'b1;

  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
  end

  always_comb begin
    if (init_r) begin
      assume (!i_rst_n);
    end
  end

  // ---------------------------------------------------------------------------
  // Crossing record
  // ---------------------------------------------------------------------------
  // Each register holds its value as of the crossing that set the present
  // broadcast. span_r counts the crossings from the strobe before to that
  // crossing and saturates above the widest GUARD_WINDOW. stopped_r is set
  // while no window runs, after a reset or a crossing with GUARD_WINDOW 0,
  // and was_stopped_r is its value before that crossing. The rest serve the
  // cover statements.
  logic              crossed_r;
  logic [SPAN_W-1:0] span_r;
  logic [    15:0]   window_r;
  logic [RATE_W-1:0] rate_thr_r;
  logic              stopped_r;
  logic              was_stopped_r;
  logic              zero_r;
  logic              was_zero_r;
  logic              restarted_r;
  logic              ended_r;
  logic [SPAN_W-1:0] span_next;

  assign span_next = bc.win_stb ? SPAN_W'(1) : (span_r == '1) ? span_r : span_r + SPAN_W'(1);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      crossed_r     <= 1'b0;
      span_r        <= '0;
      window_r      <= '0;
      rate_thr_r    <= '0;
      stopped_r     <= 1'b1;
      was_stopped_r <= 1'b1;
      zero_r        <= 1'b0;
      was_zero_r    <= 1'b0;
      restarted_r   <= 1'b0;
      ended_r       <= 1'b0;
    end else if (i_bx_stb) begin
      crossed_r     <= 1'b1;
      span_r        <= span_next;
      window_r      <= i_cfg.guard_window;
      rate_thr_r    <= i_cfg.rate_thr;
      stopped_r     <= (i_cfg.guard_window == '0);
      was_stopped_r <= stopped_r;
      zero_r        <= (i_cfg.guard_window == '0);
      was_zero_r    <= zero_r;
      if (bc.win_stb) begin
        restarted_r <= bc.win_restart;
        ended_r     <= ended_r || !bc.win_restart;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Window rules
  // ---------------------------------------------------------------------------
  logic window_end;
  logic window_run;

  assign window_end = bc.win_stb && !bc.win_restart;
  assign window_run = crossed_r && !was_stopped_r && (window_r != '0);

  always_comb begin
    if (!init_r) begin
      // Restart only with a strobe
      a_restart_strobe : assert (!bc.win_restart || bc.win_stb);

      // Nothing before the first crossing
      if (!crossed_r) begin
        a_idle_reset : assert (!bc.win_stb && !bc.win_restart && bc.rate_thr == '0);
      end

      // GUARD_WINDOW 0 at the crossing
      if (crossed_r && window_r == '0) begin
        a_off_quiet : assert (!bc.win_stb && !bc.win_restart && bc.rate_thr == '0);
      end
      if (crossed_r && window_r != '0) begin
        a_on_thr : assert (bc.rate_thr == rate_thr_r);
      end

      // First crossing after a reset or a crossing with GUARD_WINDOW 0
      if (crossed_r && was_stopped_r && window_r != '0) begin
        a_first_restart : assert (bc.win_stb && bc.win_restart);
      end
      if (!crossed_r || !was_stopped_r || window_r == '0) begin
        a_restart_first : assert (!bc.win_restart);
      end

      // Window length against the GUARD_WINDOW of its closing crossing
      if (window_end) begin
        a_window_long : assert (span_r >= SPAN_W'(window_r));
      end
      if (window_run && span_r >= SPAN_W'(window_r)) begin
        a_window_ends : assert (bc.win_stb);
      end

      // Induction support
      a_stopped : assert (stopped_r == !u_dut.win_on_r);
      if (crossed_r) begin
        a_stopped_zero : assert (stopped_r == (window_r == '0));
      end else begin
        a_stopped_reset : assert (stopped_r && was_stopped_r);
      end
      if (bc.win_stb) begin
        a_count_zero : assert (u_dut.win_cnt_r == '0);
      end else if (!stopped_r) begin
        a_count_span : assert (SPAN_W'(u_dut.win_cnt_r) == span_r);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Reach, run by guard_window_reach
  // ---------------------------------------------------------------------------
  always_comb begin
    if (!init_r && i_rst_n) begin
      cover (window_end && restarted_r && window_r >= 16'd3 && span_r == SPAN_W'(window_r));
      cover (bc.win_restart && was_zero_r && ended_r);
      cover (window_end && !restarted_r && span_r > SPAN_W'(window_r));
    end
  end

endmodule
