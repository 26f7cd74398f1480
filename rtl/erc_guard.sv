// =============================================================================
// erc_guard.sv : status sums, storms, flagged regions, error blocks
// =============================================================================

module erc_guard
  import erc_pkg::*;
#(
    parameter int unsigned N_DC     = 8,
    parameter int unsigned CLR_HOLD = STATUS_LAT + 4
) (
    input logic            i_clk,
    input logic            i_rst_n,
    input logic            i_bx_stb,
    input logic [BX_W-1:0] i_bx_count,

    input dc_status_t [N_DC-1:0] i_status,
    // The guard reads only its own fields of the configuration.
    /* verilator lint_off UNUSEDSIGNAL */
    input cfg_t                  i_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input bx_cmd_t               i_sync,
    input bx_cmd_t               i_bcr,
    input logic                  i_evq_ovf_err,
    input cmd_slip_t             i_cmd_slip,
    input logic                  i_cnt_clear,

    output bc_guard_t   o_bc,
    output xflags_t     o_xflags,
    output ctrl_blk_t   o_ctrl,
    output logic        o_ctrl_valid,
    input  logic        i_ctrl_ready,
    output guard_stat_t o_stat
);

  localparam int unsigned SUM_LVL = (N_DC > 1) ? $clog2(N_DC) : 1;
  localparam int unsigned SUM_W = DC_CNT_W + SUM_LVL;
  localparam int unsigned PHASE_W = 7;

  // ---------------------------------------------------------------------------
  // Status sample
  // ---------------------------------------------------------------------------
  // The DC feet are clk_bx registers, so they are sampled into clk_per flops
  // with no logic in between.
  dc_status_t [N_DC-1:0] status;
  logic                  sample_valid_r;

  erc_cg_reg #(
      .WIDTH($bits(dc_status_t) * N_DC)
  ) u_sample (
      .i_clk(i_clk),
      .i_en (i_bx_stb),
      .i_d  (i_status),
      .o_q  (status)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sample_valid_r <= 1'b0;
    end else begin
      sample_valid_r <= i_bx_stb;
    end
  end

  // ---------------------------------------------------------------------------
  // Sums over the double columns
  // ---------------------------------------------------------------------------
  logic [ N_DC-1:0][DC_CNT_W-1:0] in_accepted;
  logic [ N_DC-1:0][DC_CNT_W-1:0] in_full;
  logic [ N_DC-1:0][DC_CNT_W-1:0] in_alias;
  logic [ N_DC-1:0][DC_CNT_W-1:0] in_purge;
  logic [ N_DC-1:0][DC_CNT_W-1:0] in_flush;
  logic [SUM_W-1:0]               sum_accepted;
  logic [SUM_W-1:0]               sum_full;
  logic [SUM_W-1:0]               sum_alias;
  logic [SUM_W-1:0]               sum_purge;
  logic [SUM_W-1:0]               sum_flush;

  for (genvar d = 0; d < N_DC; d++) begin : g_fields
    assign in_accepted[d] = status[d].accepted;
    assign in_full[d]     = status[d].drop_full;
    assign in_alias[d]    = status[d].drop_alias;
    assign in_purge[d]    = status[d].drop_purge;
    assign in_flush[d]    = status[d].drop_flush;
  end

  erc_guard_sum #(
      .N   (N_DC),
      .IN_W(DC_CNT_W)
  ) u_sum_accepted (
      .i_clk(i_clk),
      .i_in (in_accepted),
      .o_sum(sum_accepted)
  );

  erc_guard_sum #(
      .N   (N_DC),
      .IN_W(DC_CNT_W)
  ) u_sum_full (
      .i_clk(i_clk),
      .i_in (in_full),
      .o_sum(sum_full)
  );

  erc_guard_sum #(
      .N   (N_DC),
      .IN_W(DC_CNT_W)
  ) u_sum_alias (
      .i_clk(i_clk),
      .i_in (in_alias),
      .o_sum(sum_alias)
  );

  erc_guard_sum #(
      .N   (N_DC),
      .IN_W(DC_CNT_W)
  ) u_sum_purge (
      .i_clk(i_clk),
      .i_in (in_purge),
      .o_sum(sum_purge)
  );

  erc_guard_sum #(
      .N   (N_DC),
      .IN_W(DC_CNT_W)
  ) u_sum_flush (
      .i_clk(i_clk),
      .i_in (in_flush),
      .o_sum(sum_flush)
  );

  // Valid and timestamp travel beside the tree
  logic [SUM_LVL-1:0]           tree_valid_r;
  logic [SUM_LVL-1:0][TS_W-1:0] tree_ts_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tree_valid_r <= '0;
    end else begin
      tree_valid_r[0] <= sample_valid_r;
      for (int i = 1; i < SUM_LVL; i++) begin
        tree_valid_r[i] <= tree_valid_r[i-1];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    tree_ts_r[0] <= status[0].ts;
    for (int i = 1; i < SUM_LVL; i++) begin
      tree_ts_r[i] <= tree_ts_r[i-1];
    end
  end

  logic            sums_valid;
  logic [TS_W-1:0] sums_ts;

  assign sums_valid = tree_valid_r[SUM_LVL-1];
  assign sums_ts    = tree_ts_r[SUM_LVL-1];

  // ---------------------------------------------------------------------------
  // Storm detector
  // ---------------------------------------------------------------------------
  logic    [ SUM_W:0] storm_sum_r;
  logic               storm_valid_r;
  logic    [TS_W-1:0] storm_ts_r;
  logic               storm_drop_r;
  logic               in_storm_r;
  logic    [     7:0] holdoff_r;
  logic               above;
  logic               storm_xing;
  logic               storm_start;
  xflags_t            xflags_r;

  always_ff @(posedge i_clk) begin
    storm_sum_r  <= (SUM_W + 1)'(sum_accepted) + (SUM_W + 1)'(sum_full);
    storm_ts_r   <= sums_ts;
    storm_drop_r <= (sum_full != '0);
  end

  // A threshold of 0 turns the detector off.
  assign above = (i_cfg.storm_thr != '0) && (storm_sum_r >= (SUM_W + 1)'(i_cfg.storm_thr));
  assign storm_xing = above || (in_storm_r && holdoff_r != '0);
  assign storm_start = storm_valid_r && above && !in_storm_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      storm_valid_r <= 1'b0;
      in_storm_r    <= 1'b0;
      holdoff_r     <= '0;
      xflags_r      <= '0;
    end else begin
      storm_valid_r  <= sums_valid;
      xflags_r.valid <= storm_valid_r;
      if (storm_valid_r) begin
        xflags_r.ts    <= storm_ts_r;
        xflags_r.storm <= storm_xing;
        xflags_r.drop  <= storm_drop_r;
        in_storm_r     <= storm_xing;
        if (above) begin
          holdoff_r <= i_cfg.storm_holdoff;
        end else if (holdoff_r != '0) begin
          holdoff_r <= holdoff_r - 8'd1;
        end
      end
    end
  end

  assign o_xflags = xflags_r;

  logic [15:0] storm_sum_sat;

  if (SUM_W + 1 > 16) begin : g_sat
    assign storm_sum_sat = (storm_sum_r > (SUM_W + 1)'(16'hFFFF)) ? 16'hFFFF : storm_sum_r[15:0];
  end else begin : g_fit
    assign storm_sum_sat = 16'(storm_sum_r);
  end

  // ---------------------------------------------------------------------------
  // Flagged regions
  // ---------------------------------------------------------------------------
  logic       [ N_DC-1:0]            flag_valid;
  logic       [ N_DC-1:0][ROW_W-1:0] flag_row;
  flag_kind_e [ N_DC-1:0]            flag_kind;
  logic                              pick;
  logic       [ DC_W-1:0]            pick_dc;
  logic       [ROW_W-1:0]            pick_row;
  flag_kind_e                        pick_kind;

  for (genvar d = 0; d < N_DC; d++) begin : g_flags
    assign flag_valid[d] = status[d].flag_valid && (status[d].flag_kind != FLAG_NONE);
    assign flag_row[d]   = status[d].flag_row;
    assign flag_kind[d]  = status[d].flag_kind;
  end

  erc_guard_flag #(
      .N_DC    (N_DC),
      .CLR_HOLD(CLR_HOLD)
  ) u_flag (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(sample_valid_r),
      .i_flag (flag_valid),
      .i_row  (flag_row),
      .i_kind (flag_kind),
      .o_pick (pick),
      .o_dc   (pick_dc),
      .o_row  (pick_row),
      .o_kind (pick_kind)
  );

  logic pick_hot;
  logic pick_stuck;

  assign pick_hot   = pick && (pick_kind == FLAG_HOT || pick_kind == FLAG_BOTH);
  assign pick_stuck = pick && (pick_kind == FLAG_STUCK || pick_kind == FLAG_BOTH);

  // ---------------------------------------------------------------------------
  // Counters
  // ---------------------------------------------------------------------------
  guard_stat_t stat_r;
  logic        count_sums;
  logic        bcid_err;
  logic        errq_drop;

  assign count_sums = sums_valid;

  function automatic logic [31:0] add_sat32(input logic [31:0] value, input logic clear,
                                            input logic [31:0] inc);
    logic [32:0] total;
    total = {1'b0, clear ? 32'd0 : value} + {1'b0, inc};
    return total[32] ? '1 : total[31:0];
  endfunction

  function automatic logic [15:0] inc_sat16(input logic [15:0] value, input logic clear,
                                            input logic inc);
    logic [15:0] base;
    base = clear ? 16'd0 : value;
    return (inc && base != '1) ? base + 16'd1 : base;
  endfunction

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stat_r <= '0;
    end else begin
      stat_r.hits_accepted <= add_sat32(
          stat_r.hits_accepted, i_cnt_clear, count_sums ? 32'(sum_accepted) : '0
      );
      stat_r.drop_full <= add_sat32(stat_r.drop_full, i_cnt_clear, count_sums ? 32'(sum_full) : '0);
      stat_r.drop_alias <= add_sat32(
          stat_r.drop_alias, i_cnt_clear, count_sums ? 32'(sum_alias) : '0
      );
      stat_r.drop_purge <= add_sat32(
          stat_r.drop_purge, i_cnt_clear, count_sums ? 32'(sum_purge) : '0
      );
      stat_r.drop_flush <= add_sat32(
          stat_r.drop_flush, i_cnt_clear, count_sums ? 32'(sum_flush) : '0
      );
      stat_r.storms <= inc_sat16(stat_r.storms, i_cnt_clear, storm_start);
      stat_r.hot_regions <= inc_sat16(stat_r.hot_regions, i_cnt_clear, pick_hot);
      stat_r.stuck_regions <= inc_sat16(stat_r.stuck_regions, i_cnt_clear, pick_stuck);
      stat_r.bcid_err <= inc_sat16(stat_r.bcid_err, i_cnt_clear, bcid_err);
      stat_r.errq_ovf <= inc_sat16(stat_r.errq_ovf, i_cnt_clear, errq_drop);
      if (i_cnt_clear) begin
        stat_r.budget_used <= 8'(pick);
      end else if (pick && stat_r.budget_used != '1) begin
        stat_r.budget_used <= stat_r.budget_used + 8'd1;
      end
    end
  end

  assign o_stat = stat_r;

  // ---------------------------------------------------------------------------
  // Auto-mask budget
  // ---------------------------------------------------------------------------
  logic automask_en;
  logic automask_en_r;
  logic budget_spent;

  // A budget of 0 is the off setting, not an exhaustion, so it sends no block.
  assign automask_en  = stat_r.budget_used < i_cfg.automask_budget;
  assign budget_spent = automask_en_r && !automask_en && (i_cfg.automask_budget != '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      automask_en_r <= 1'b0;
    end else begin
      automask_en_r <= automask_en;
    end
  end

  // ---------------------------------------------------------------------------
  // BCID check
  // ---------------------------------------------------------------------------
  logic [   BX_W-1:0] bcr_bx_r;
  logic               have_bcr_r;
  logic               phase_set_r;
  logic [PHASE_W-1:0] phase_r;
  logic [PHASE_W-1:0] sync_phase;

  assign sync_phase = PHASE_W'(i_sync.bx - bcr_bx_r);
  assign bcid_err   = i_sync.valid && have_bcr_r && phase_set_r && !i_bcr.valid
                      && (sync_phase != phase_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      have_bcr_r  <= 1'b0;
      phase_set_r <= 1'b0;
      bcr_bx_r    <= '0;
      phase_r     <= '0;
    end else if (i_bcr.valid) begin
      have_bcr_r  <= 1'b1;
      phase_set_r <= 1'b0;
      bcr_bx_r    <= i_bcr.bx;
    end else if (i_sync.valid && have_bcr_r && !phase_set_r) begin
      phase_set_r <= 1'b1;
      phase_r     <= sync_phase;
    end
  end

  // ---------------------------------------------------------------------------
  // Status block timer
  // ---------------------------------------------------------------------------
  logic [15:0] status_cnt_r;
  logic        status_due;

  assign status_due = i_bx_stb && (i_cfg.status_period != '0)
                      && (status_cnt_r + 16'd1 >= i_cfg.status_period);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      status_cnt_r <= '0;
    end else if (i_bx_stb) begin
      status_cnt_r <= status_due ? '0 : status_cnt_r + 16'd1;
    end
  end

  // ---------------------------------------------------------------------------
  // Error and status blocks
  // ---------------------------------------------------------------------------
  erc_guard_err u_err (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_bx_count     (i_bx_count),
      .i_storm        (storm_start),
      .i_storm_sum    (storm_sum_sat),
      .i_storm_ts     (storm_ts_r),
      .i_flag         (pick),
      .i_flag_dc      (pick_dc),
      .i_flag_row     (pick_row),
      .i_flag_kind    (pick_kind),
      .i_budget       (budget_spent),
      .i_budget_value (i_cfg.automask_budget),
      .i_bcid         (bcid_err),
      .i_bcid_expected(phase_r),
      .i_bcid_seen    (sync_phase),
      .i_evq_ovf      (i_evq_ovf_err),
      .i_slip         (i_cmd_slip),
      .i_status       (status_due),
      .i_status_data  ({stat_r.hits_accepted[15:0], stat_r.drop_full[15:0], stat_r.budget_used}),
      .o_drop         (errq_drop),
      .o_ctrl         (o_ctrl),
      .o_ctrl_valid   (o_ctrl_valid),
      .i_ctrl_ready   (i_ctrl_ready)
  );

  // ---------------------------------------------------------------------------
  // Broadcast
  // ---------------------------------------------------------------------------
  logic      [     15:0] win_cnt_r;
  logic                  win_on;
  logic                  win_on_r;
  logic                  win_restart;
  logic                  win_due;
  logic                  clr_pend_r;
  logic      [ DC_W-1:0] clr_dc_r;
  logic      [ROW_W-1:0] clr_row_r;
  bc_guard_t             bc_r;

  // GUARD_WINDOW 0 turns the rate guard off, so the regions get threshold 0
  // and no window strobe. The first crossing after a write from 0 strobes,
  // and so does the first after a periphery reset, because the region
  // counts and stuck arms live in the matrix and outlast both. That strobe
  // carries win_restart: it starts the count and arms the stuck check, but
  // ends no window, so no region flags a pixel stuck at it.
  assign win_on      = (i_cfg.guard_window != '0);
  assign win_restart = win_on && !win_on_r;
  assign win_due     = win_restart || (win_on && (win_cnt_r + 16'd1 >= i_cfg.guard_window));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      win_cnt_r  <= '0;
      win_on_r   <= 1'b0;
      clr_pend_r <= 1'b0;
      clr_dc_r   <= '0;
      clr_row_r  <= '0;
      bc_r       <= '0;
    end else begin
      if (pick) begin
        clr_pend_r <= 1'b1;
        clr_dc_r   <= pick_dc;
        clr_row_r  <= pick_row;
      end else if (i_bx_stb) begin
        clr_pend_r <= 1'b0;
      end

      if (i_bx_stb) begin
        win_cnt_r         <= win_due ? '0 : win_cnt_r + 16'd1;
        win_on_r          <= win_on;
        bc_r.win_stb      <= win_due;
        bc_r.win_restart  <= win_restart;
        bc_r.rate_thr     <= win_on ? i_cfg.rate_thr : '0;
        bc_r.automask_en  <= automask_en;
        bc_r.flag_clr     <= clr_pend_r;
        bc_r.flag_clr_dc  <= clr_pend_r ? clr_dc_r : '0;
        bc_r.flag_clr_row <= clr_pend_r ? clr_row_r : '0;
      end
    end
  end

  assign o_bc = bc_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_bc_at_strobe :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_bx_stb |=> $stable(o_bc));

  a_one_xflags_per_crossing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_xflags.valid |=> !o_xflags.valid ##1 !o_xflags.valid ##1 !o_xflags.valid
    ##1 !o_xflags.valid ##1 !o_xflags.valid ##1 !o_xflags.valid ##1 !o_xflags.valid
    ##1 !o_xflags.valid ##1 !o_xflags.valid);

  a_clear_taken :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pick |-> !clr_pend_r);

  a_pick_not_at_strobe :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pick |-> !i_bx_stb);

  a_one_crossing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    sample_valid_r |-> (status[0].ts == status[N_DC-1].ts));

  a_sync_bcr_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_sync.valid && i_bcr.valid));
`endif

endmodule
