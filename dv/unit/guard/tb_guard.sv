// =============================================================================
// tb_guard.sv : erc_guard testbench with matrix and guard models
// =============================================================================

// The models below update testbench state with blocking assignments on the
// clock edge, which is intended here.
/* verilator lint_off BLKSEQ */

module tb_guard;
  import erc_pkg::*;

  localparam int unsigned N_DC = 20;
  localparam int unsigned CLR_HOLD = STATUS_LAT + 4;
  localparam int unsigned BX_DIV = 10;
  localparam int unsigned ROWS = 16;
  localparam int unsigned WATCHDOG = 600_000;

  // ---------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------
  logic                   clk;
  logic                   rst_n;
  logic                   bx_stb;
  logic        [BX_W-1:0] bx_count;
  dc_status_t  [N_DC-1:0] status;
  cfg_t                   cfg;
  bx_cmd_t                sync;
  bx_cmd_t                bcr;
  logic                   evq_ovf;
  logic                   cnt_clear;
  cmd_slip_t              cmd_slip;
  bc_guard_t              bc;
  xflags_t                xflags;
  ctrl_blk_t              ctrl;
  logic                   ctrl_valid;
  logic                   ctrl_ready;
  guard_stat_t            stat;

  erc_guard #(
      .N_DC    (N_DC),
      .CLR_HOLD(CLR_HOLD)
  ) u_dut (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_bx_stb     (bx_stb),
      .i_bx_count   (bx_count),
      .i_status     (status),
      .i_cfg        (cfg),
      .i_sync       (sync),
      .i_bcr        (bcr),
      .i_evq_ovf_err(evq_ovf),
      .i_cmd_slip   (cmd_slip),
      .i_cnt_clear  (cnt_clear),
      .o_bc         (bc),
      .o_xflags     (xflags),
      .o_ctrl       (ctrl),
      .o_ctrl_valid (ctrl_valid),
      .i_ctrl_ready (ctrl_ready),
      .o_stat       (stat)
  );

  // ---------------------------------------------------------------------------
  // Clock, strobe, crossing count and watchdog
  // ---------------------------------------------------------------------------
  int unsigned seed;
  int unsigned cycle;
  int unsigned phase;

  initial clk = 1'b0;
  always #1 clk = ~clk;

  initial begin
    cycle    = 0;
    phase    = 0;
    bx_stb   = 1'b0;
    bx_count = '0;
  end

  always @(posedge clk) begin
    cycle  <= cycle + 1;
    phase  <= (phase == BX_DIV - 1) ? 0 : phase + 1;
    bx_stb <= (phase == BX_DIV - 1);
    if (phase == BX_DIV - 1) begin
      bx_count <= bx_count + 1'b1;
    end
    if (cycle > WATCHDOG) begin
      $display("FAIL watchdog at cycle %0d", cycle);
      $fatal(1);
    end
  end

  task automatic fail(input string msg);
    $display("FAIL cycle %0d seed %0d: %s", cycle, seed, msg);
    $fatal(1);
  endtask

  function automatic int unsigned rand_range(input int unsigned lo, input int unsigned hi);
    return lo + ($urandom % (hi - lo + 1));
  endfunction

  // ---------------------------------------------------------------------------
  // Check counters
  // ---------------------------------------------------------------------------
  int unsigned n_xflags;
  int unsigned n_bc;
  int unsigned n_blocks;
  int unsigned n_counter;
  int unsigned n_picks;
  int unsigned n_storm_starts;
  int unsigned n_bcid;
  int unsigned n_slip;
  int unsigned n_slip_held;
  int unsigned n_budget;
  int unsigned n_status;
  int unsigned n_lost;

  // ---------------------------------------------------------------------------
  // Matrix model: counts and flagged regions per double column
  // ---------------------------------------------------------------------------
  typedef enum int {
    MODE_NORMAL,
    MODE_QUIET,
    MODE_STORM,
    MODE_EDGE
  } mode_e;

  mode_e mode;
  flag_kind_e region_kind[N_DC][ROWS];
  int region_gone[N_DC][ROWS];  // crossing at which a cleared flag disappears
  int unsigned region_id[N_DC][ROWS];
  int unsigned next_id;
  int unsigned flag_pct;
  int unsigned xing;  // crossings since the start

  function automatic logic region_flagged(input int unsigned d, input int unsigned r);
    return region_kind[d%N_DC][r%ROWS] != FLAG_NONE;
  endfunction

  task automatic spread(input int unsigned total, output logic [N_DC-1:0][DC_CNT_W-1:0] out);
    int unsigned left;
    int unsigned part;
    left = total;
    for (int d = 0; d < N_DC; d++) begin
      part   = (d == N_DC - 1) ? left : ((left == 0) ? 0 : $urandom % (2 * left / (N_DC - d) + 1));
      part   = (part > left) ? left : part;
      part   = (part > 32'h3FFF) ? 32'h3FFF : part;
      out[d] = DC_CNT_W'(part);
      left -= part;
    end
  endtask

  task automatic make_status();
    logic [N_DC-1:0][DC_CNT_W-1:0] acc;
    logic [N_DC-1:0][DC_CNT_W-1:0] full;
    int unsigned total;
    int unsigned full_total;
    int unsigned thr;

    // Counts
    for (int d = 0; d < N_DC; d++) begin
      acc[d]  = '0;
      full[d] = '0;
    end
    thr = (cfg.storm_thr == 0) ? 1000 : int'(cfg.storm_thr);
    case (mode)
      MODE_QUIET: ;
      MODE_STORM: begin
        total = rand_range(thr, thr * 2 + 50);
        full_total = $urandom % (total / 4 + 1);
        spread(total - full_total, acc);
        spread(full_total, full);
      end
      MODE_EDGE: begin
        total = thr - 1 + ($urandom % 2);
        full_total = $urandom % (total / 3 + 1);
        spread(total - full_total, acc);
        spread(full_total, full);
      end
      default: begin
        for (int d = 0; d < N_DC; d++) begin
          acc[d]  = DC_CNT_W'($urandom % 6);
          full[d] = ($urandom % 40 == 0) ? DC_CNT_W'(rand_range(1, 3)) : '0;
        end
      end
    endcase

    for (int d = 0; d < N_DC; d++) begin
      status[d].ts        = TS_W'(xing);
      status[d].accepted  = acc[d];
      status[d].drop_full = full[d];
      if (mode == MODE_QUIET) begin
        status[d].drop_alias = '0;
        status[d].drop_purge = '0;
        status[d].drop_flush = '0;
      end else begin
        status[d].drop_alias = ($urandom % 30 == 0) ? DC_CNT_W'(rand_range(1, 4)) : '0;
        status[d].drop_purge = ($urandom % 30 == 0) ? DC_CNT_W'(rand_range(1, 200)) : '0;
        status[d].drop_flush = ($urandom % 30 == 0) ? DC_CNT_W'(rand_range(1, 900)) : '0;
      end
    end

    // Cleared flags leave the chain, new flags appear
    for (int d = 0; d < N_DC; d++) begin
      for (int r = 0; r < ROWS; r++) begin
        if (region_flagged(d, r) && region_gone[d][r] >= 0 && int'(xing) >= region_gone[d][r]) begin
          region_kind[d][r] = FLAG_NONE;
          region_gone[d][r] = -1;
        end
      end
    end
    if (mode != MODE_QUIET && $urandom % 100 < flag_pct) begin
      int d;
      int r;
      d = $urandom % N_DC;
      r = $urandom % ROWS;
      if (!region_flagged(d, r)) begin
        region_kind[d][r] = flag_kind_e'(rand_range(1, 3));
        region_gone[d][r] = -1;
        region_id[d][r]   = next_id++;
      end
    end

    // Lowest flagged row per DC
    for (int d = 0; d < N_DC; d++) begin
      status[d].flag_valid = 1'b0;
      status[d].flag_row   = ROW_W'($urandom);
      status[d].flag_kind  = flag_kind_e'($urandom % 4);
      for (int r = ROWS - 1; r >= 0; r--) begin
        if (region_flagged(d, r)) begin
          status[d].flag_valid = 1'b1;
          status[d].flag_row   = ROW_W'(r);
          status[d].flag_kind  = region_kind[d][r];
        end
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Guard model
  // ---------------------------------------------------------------------------
  longint unsigned            m_hits;
  longint unsigned            m_full;
  longint unsigned            m_alias;
  longint unsigned            m_purge;
  longint unsigned            m_flush;
  int unsigned                m_storms;
  int unsigned                m_hot;
  int unsigned                m_stuck;
  int unsigned                m_used;
  int unsigned                m_bcid;
  logic                       m_en;
  logic                       m_in_storm;
  int unsigned                m_holdoff;
  int unsigned                m_hold       [      N_DC];
  logic                       m_pick;
  int unsigned                m_pick_dc;
  int unsigned                m_pick_row;
  flag_kind_e                 m_pick_kind;
  int unsigned                m_pick_id;
  int unsigned                m_win_cnt;
  logic                       m_win_on;
  logic                       m_from_reset;
  int unsigned                n_restart_reset;
  int unsigned                n_restart_write;
  int unsigned                m_status_cnt;
  logic                       m_have_bcr;
  logic                       m_phase_set;
  logic            [BX_W-1:0] m_bcr_bx;
  logic            [     6:0] m_phase;
  int unsigned                m_evq;
  int unsigned                m_picked     [int unsigned];

  xflags_t                    exp_xflags   [         $];
  logic            [    55:0] exp_err      [err_kind_e]   [$];
  int unsigned                exp_err_bx   [err_kind_e]   [$];
  typedef struct {
    int unsigned bx;
    int unsigned hits[2];
    int unsigned full[2];
    int unsigned used[2];
  } status_exp_t;

  status_exp_t exp_status   [$];
  logic        status_fresh;

  task automatic model_reset();
    m_hits       = 0;
    m_full       = 0;
    m_alias      = 0;
    m_purge      = 0;
    m_flush      = 0;
    m_storms     = 0;
    m_hot        = 0;
    m_stuck      = 0;
    m_used       = 0;
    m_bcid       = 0;
    m_en         = (cfg.automask_budget != 0);
    m_in_storm   = 1'b0;
    m_holdoff    = 0;
    m_pick       = 1'b0;
    m_win_cnt    = 0;
    m_win_on     = 1'b0;
    m_from_reset = 1'b1;
    m_status_cnt = 0;
    m_have_bcr   = 1'b0;
    m_phase_set  = 1'b0;
    m_evq        = 0;
    status_fresh = 1'b0;
    for (int d = 0; d < N_DC; d++) begin
      m_hold[d] = 0;
    end
    m_picked.delete();
    exp_xflags.delete();
    exp_err.delete();
    exp_err_bx.delete();
    exp_status.delete();
  endtask

  function automatic longint unsigned sat32(input longint unsigned v);
    return (v > 64'hFFFF_FFFF) ? 64'hFFFF_FFFF : v;
  endfunction

  task automatic expect_err(input err_kind_e kind, input logic [35:0] spec);
    exp_err[kind].push_back({kind, 16'd0, spec});
    exp_err_bx[kind].push_back(int'(bx_count));
  endtask

  // Crossing sampled at this strobe edge
  task automatic model_crossing();
    int unsigned sum_acc;
    int unsigned sum_full;
    int unsigned storm_sum;
    logic        above;
    logic        storm;
    int          pick_d;

    sum_acc  = 0;
    sum_full = 0;
    for (int d = 0; d < N_DC; d++) begin
      sum_acc += int'(status[d].accepted);
      sum_full += int'(status[d].drop_full);
      m_alias += 64'(status[d].drop_alias);
      m_purge += 64'(status[d].drop_purge);
      m_flush += 64'(status[d].drop_flush);
    end
    m_hits = sat32(m_hits + 64'(sum_acc));
    m_full = sat32(m_full + 64'(sum_full));
    m_alias = sat32(m_alias);
    m_purge = sat32(m_purge);
    m_flush = sat32(m_flush);

    // Storm
    storm_sum = sum_acc + sum_full;
    above = (cfg.storm_thr != 0) && (storm_sum >= int'(cfg.storm_thr));
    storm = above || (m_in_storm && m_holdoff != 0);
    if (above && !m_in_storm) begin
      m_storms++;
      n_storm_starts++;
      expect_err(ERR_STORM, {16'(storm_sum > 65535 ? 65535 : storm_sum), status[0].ts, 11'd0});
    end
    m_in_storm = storm;
    if (above) begin
      m_holdoff = int'(cfg.storm_holdoff);
    end else if (m_holdoff != 0) begin
      m_holdoff--;
    end
    exp_xflags.push_back('{valid: 1'b1, ts: status[0].ts, storm: storm, drop: (sum_full != 0)});

    // Flagged region pick
    pick_d = -1;
    for (int d = N_DC - 1; d >= 0; d--) begin
      if (status[d].flag_valid && status[d].flag_kind != FLAG_NONE && m_hold[d] == 0) begin
        pick_d = d;
      end
    end
    for (int d = 0; d < N_DC; d++) begin
      if (m_hold[d] != 0) begin
        m_hold[d]--;
      end
    end
    m_pick = (pick_d >= 0);
    if (m_pick) begin
      m_hold[pick_d] = CLR_HOLD;
      m_pick_dc = pick_d;
      m_pick_row = int'(status[pick_d].flag_row);
      m_pick_kind = status[pick_d].flag_kind;
      m_pick_id = region_id[pick_d][m_pick_row];
      if (m_picked.exists(m_pick_id)) begin
        fail($sformatf("region %0d/%0d (flag %0d) counted twice", pick_d, m_pick_row, m_pick_id));
      end
      m_picked[m_pick_id] = 1;
      if (m_pick_kind != FLAG_STUCK) begin
        m_hot++;
      end
      if (m_pick_kind != FLAG_HOT) begin
        m_stuck++;
      end
      if (m_used < 255) begin
        m_used++;
      end
      expect_err((m_pick_kind == FLAG_STUCK) ? ERR_STUCK : ERR_HOT, {
                 8'(pick_d), 8'(m_pick_row), m_pick_kind, 18'd0});
      n_picks++;
    end
    if (m_en && !(m_used < int'(cfg.automask_budget))) begin
      expect_err(ERR_BUDGET, {cfg.automask_budget, 28'd0});
      n_budget++;
    end
    m_en = (m_used < int'(cfg.automask_budget));

    if (status_fresh) begin
      exp_status[$].hits[1] = 32'(m_hits);
      exp_status[$].full[1] = 32'(m_full);
      exp_status[$].used[1] = m_used;
      status_fresh = 1'b0;
    end
  endtask

  // Broadcast of this strobe edge, before the model takes the new crossing
  task automatic check_bc();
    logic              win_on;
    logic              win_restart;
    logic              win_due;
    logic [RATE_W-1:0] exp_thr;
    logic              status_due;

    // Window off at 0. The first crossing with the window on after a reset
    // or a write from 0 strobes as a restart.
    win_on      = (cfg.guard_window != 0);
    win_restart = win_on && !m_win_on;
    win_due     = win_restart || (win_on && (m_win_cnt + 1 >= int'(cfg.guard_window)));
    exp_thr     = win_on ? cfg.rate_thr : '0;
    if (win_restart && m_from_reset) begin
      n_restart_reset++;
    end else if (win_restart) begin
      n_restart_write++;
    end
    m_from_reset = 1'b0;
    m_win_on  = win_on;
    m_win_cnt = win_due ? 0 : m_win_cnt + 1;
    status_due = (cfg.status_period != 0) && (m_status_cnt + 1 >= int'(cfg.status_period));
    m_status_cnt = status_due ? 0 : m_status_cnt + 1;
    if (status_due) begin
      status_exp_t e;
      e.bx      = int'(bx_count);
      e.hits[0] = 32'(m_hits);
      e.full[0] = 32'(m_full);
      e.used[0] = m_used;
      exp_status.push_back(e);
      status_fresh = 1'b1;
    end

    if (bc.win_stb !== win_due || bc.win_restart !== win_restart || bc.rate_thr !== exp_thr
        || bc.automask_en !== m_en) begin
      fail($sformatf(
           "broadcast win_stb %b win_restart %b rate_thr %0d automask_en %b, expected %b %b %0d %b",
           bc.win_stb,
           bc.win_restart,
           bc.rate_thr,
           bc.automask_en,
           win_due,
           win_restart,
           exp_thr,
           m_en
           ));
    end
    if (bc.flag_clr !== m_pick
        || (m_pick && (bc.flag_clr_dc != DC_W'(m_pick_dc) || bc.flag_clr_row != ROW_W'(m_pick_row)))) begin
      fail($sformatf(
           "flag_clr %b %0d/%0d, expected %b %0d/%0d",
           bc.flag_clr,
           bc.flag_clr_dc,
           bc.flag_clr_row,
           m_pick,
           m_pick_dc,
           m_pick_row
           ));
    end
    if (m_pick) begin
      if (!region_flagged(m_pick_dc, m_pick_row)) begin
        fail($sformatf("clear of region %0d/%0d that is not flagged", m_pick_dc, m_pick_row));
      end
      if (region_gone[m_pick_dc][m_pick_row] < 0) begin
        region_gone[m_pick_dc][m_pick_row] = int'(xing) + int'(rand_range(1, STATUS_LAT + 2));
      end
    end
    n_bc++;
  endtask

  // ---------------------------------------------------------------------------
  // Output monitors
  // ---------------------------------------------------------------------------
  logic        rst_q;
  logic        stb_q;
  logic        check_bc_pending;
  bc_guard_t   bc_prev;
  int unsigned lost_seen;
  int unsigned skipped;
  int unsigned evq_seen;

  task automatic take_block(input ctrl_blk_t blk);
    err_kind_e   kind;
    int unsigned bx;
    int unsigned want_bx;
    logic        found;

    n_blocks++;
    bx = int'(blk.payload[51:36]);
    if (blk.btype == BLK_STAT) begin
      status_exp_t e;
      bx = int'(blk.payload[55:40]);
      while (exp_status.size() != 0 && exp_status[0].bx + 2 < bx) begin
        void'(exp_status.pop_front());
        skipped++;
      end
      if (exp_status.size() == 0 || bx < exp_status[0].bx || bx > exp_status[0].bx + 2) begin
        fail($sformatf("unexpected status block %h", blk.payload));
      end
      e = exp_status.pop_front();
      if (blk.payload[39:24] != 16'(e.hits[0]) && blk.payload[39:24] != 16'(e.hits[1])) begin
        fail($sformatf(
             "status hits %0d, model %0d or %0d", blk.payload[39:24], 16'(e.hits[0]), 16'(e.hits[1])
             ));
      end
      if (blk.payload[23:8] != 16'(e.full[0]) && blk.payload[23:8] != 16'(e.full[1])) begin
        fail($sformatf(
             "status drops %0d, model %0d or %0d", blk.payload[23:8], 16'(e.full[0]), 16'(e.full[1])
             ));
      end
      if (blk.payload[7:0] != 8'(e.used[0]) && blk.payload[7:0] != 8'(e.used[1])) begin
        fail($sformatf("status budget %0d, model %0d or %0d", blk.payload[7:0], e.used[0], e.used[1]
             ));
      end
      n_status++;
      return;
    end
    if (blk.btype != BLK_ERR) begin
      fail($sformatf("block type %h", blk.btype));
    end

    kind = err_kind_e'(blk.payload[55:52]);
    case (kind)
      ERR_ERRQ_OVF: begin
        lost_seen += 32'(blk.payload[35:20]);
        if (blk.payload[19:0] != '0) begin
          fail($sformatf("errq_ovf payload %h", blk.payload));
        end
        return;
      end
      ERR_EVQ_OVF: begin
        evq_seen += 32'(blk.payload[35:20]);
        if (blk.payload[35:20] == 0 || blk.payload[19:0] != '0) begin
          fail($sformatf("evq_ovf payload %h", blk.payload));
        end
        return;
      end
      ERR_HOT, ERR_STUCK, ERR_BUDGET, ERR_BCID, ERR_STORM, ERR_CMD_SLIP: ;
      default: fail($sformatf("unknown error kind %0d", kind));
    endcase

    // Blocks of one kind arrive in order. Any skipped block must be lost.
    found = 1'b0;
    while (exp_err[kind].size() != 0 && !found) begin
      want_bx = exp_err_bx[kind][0];
      if (exp_err[kind][0][35:0] == blk.payload[35:0] && bx >= want_bx && bx <= want_bx + 2) begin
        found = 1'b1;
      end else begin
        skipped++;
      end
      void'(exp_err[kind].pop_front());
      void'(exp_err_bx[kind].pop_front());
    end
    if (!found) begin
      fail($sformatf("unexpected error block %h", blk.payload));
    end
    if (skipped > int'(stat.errq_ovf)) begin
      fail($sformatf("%0d blocks missing, errq_ovf %0d", skipped, stat.errq_ovf));
    end
  endtask

  always @(posedge clk) begin
    if (rst_n) begin
      // Outputs of the cycle that ends here
      if (ctrl_valid && ctrl_ready) begin
        take_block(ctrl);
      end
      if (xflags.valid) begin
        if (exp_xflags.size() == 0) begin
          fail("unexpected xflags");
        end
        if (xflags != exp_xflags[0]) begin
          fail($sformatf(
               "xflags ts %0d storm %b drop %b, expected ts %0d storm %b drop %b",
               xflags.ts,
               xflags.storm,
               xflags.drop,
               exp_xflags[0].ts,
               exp_xflags[0].storm,
               exp_xflags[0].drop
               ));
        end
        void'(exp_xflags.pop_front());
        n_xflags++;
      end

      // Inputs taken at this edge
      if (evq_ovf) begin
        m_evq++;
      end
      if (cmd_slip.valid) begin
        logic [35:0] slip_spec;
        slip_spec        = '0;
        slip_spec[35:20] = cmd_slip.first;
        slip_spec[19:11] = cmd_slip.span;
        slip_spec[10]    = cmd_slip.loss;
        slip_spec[9]     = cmd_slip.acted.trig;
        slip_spec[8]     = cmd_slip.acted.cal;
        slip_spec[7]     = cmd_slip.acted.bcr;
        slip_spec[6]     = cmd_slip.acted.ecr;
        slip_spec[5]     = cmd_slip.acted.reg_frame;
        slip_spec[4]     = cmd_slip.held;
        expect_err(ERR_CMD_SLIP, slip_spec);
        n_slip++;
        n_slip_held += cmd_slip.held;
      end
      if (bcr.valid) begin
        m_have_bcr  = 1'b1;
        m_phase_set = 1'b0;
        m_bcr_bx    = bcr.bx;
      end else if (sync.valid && m_have_bcr) begin
        if (!m_phase_set) begin
          m_phase_set = 1'b1;
          m_phase     = 7'(sync.bx - m_bcr_bx);
        end else if (7'(sync.bx - m_bcr_bx) != m_phase) begin
          m_bcid++;
          expect_err(ERR_BCID, {m_phase, 7'(sync.bx - m_bcr_bx), 22'd0});
          n_bcid++;
        end
      end
      if (cnt_clear) begin
        m_hits    = 0;
        m_full    = 0;
        m_alias   = 0;
        m_purge   = 0;
        m_flush   = 0;
        m_storms  = 0;
        m_hot     = 0;
        m_stuck   = 0;
        m_used    = 0;
        m_bcid    = 0;
        m_en      = (cfg.automask_budget != 0);
        lost_seen = 0;
        skipped   = 0;
      end
      if (bx_stb) begin
        check_bc_pending = 1'b1;
      end
    end else begin
      if (rst_q == 1'b0 && (ctrl_valid || xflags.valid || bc != '0)) begin
        fail("outputs active during reset");
      end
    end
    rst_q <= rst_n;
  end

  // Strobe edge: check the new broadcast, then model the sampled crossing.

  always @(negedge clk) begin
    if (rst_n && check_bc_pending) begin
      check_bc_pending = 1'b0;
      check_bc();
      model_crossing();
      xing++;
      make_status();
    end
    if (rst_q && bc != bc_prev && !stb_q) begin
      fail("broadcast changed outside a crossing strobe");
    end
    bc_prev = bc;
  end

  always @(posedge clk) begin
    stb_q <= bx_stb && rst_n;
  end

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------
  int unsigned ready_pct;
  int unsigned evq_pct;
  logic        sync_slip;
  int unsigned sync_next;
  int unsigned bcr_next;
  int unsigned slip_next;

  always @(negedge clk) begin
    ctrl_ready <= ($urandom % 100 < ready_pct);
    evq_ovf    <= rst_n && ($urandom % 1000 < evq_pct);
  end

  // Slip reports with random fields, at least 128 crossings apart
  always @(negedge clk) begin
    cmd_slip.valid <= 1'b0;
    if (rst_n && phase == 6 && int'(bx_count) == slip_next) begin
      cmd_slip       <= cmd_slip_t'($urandom);
      cmd_slip.valid <= 1'b1;
      slip_next = int'(bx_count) + rand_range(128, 700);
    end
  end

  // Syncs every 128 crossings, BCRs now and then, each a one-cycle pulse
  always @(negedge clk) begin
    sync.valid <= 1'b0;
    bcr.valid  <= 1'b0;
    if (rst_n && phase == 4) begin
      if (int'(bx_count) == bcr_next) begin
        bcr.valid <= 1'b1;
        bcr.bx    <= bx_count;
        bcr_next = int'(bx_count) + rand_range(200, 3000);
      end else if (int'(bx_count) == sync_next) begin
        sync.valid <= 1'b1;
        sync.bx    <= bx_count - BX_W'(3);
        sync_next = int'(bx_count) + 128 +
            ((sync_slip && $urandom % 4 == 0) ? rand_range(1, 3) : 0);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  task automatic wait_xing(input int unsigned n);
    int unsigned target;
    target = xing + n;
    while (xing < target) begin
      @(negedge clk);
    end
  endtask

  task automatic run(input int unsigned n);
    for (int i = 0; i < int'(n); i++) begin
      case ($urandom % 100) inside
        [0 : 1]: mode = MODE_STORM;
        [2 : 5]: mode = MODE_EDGE;
        default:
        if (mode == MODE_STORM && $urandom % 3 != 0) mode = MODE_STORM;
        else mode = MODE_NORMAL;
      endcase
      wait_xing(1);
    end
    mode = MODE_NORMAL;
  endtask

  task automatic quiet_until_clear();
    logic busy;
    mode = MODE_QUIET;
    do begin
      wait_xing(1);
      busy = 1'b0;
      for (int d = 0; d < N_DC; d++) begin
        for (int r = 0; r < ROWS; r++) begin
          busy |= region_flagged(d, r);
        end
      end
    end while (busy);
    wait_xing(4);
  endtask

  task automatic check_counters(input string where);
    if (stat.hits_accepted != 32'(m_hits) || stat.drop_full != 32'(m_full)
        || stat.drop_alias != 32'(m_alias) || stat.drop_purge != 32'(m_purge)
        || stat.drop_flush != 32'(m_flush)) begin
      fail($sformatf(
           "%s: sums %0d %0d %0d %0d %0d, model %0d %0d %0d %0d %0d",
           where,
           stat.hits_accepted,
           stat.drop_full,
           stat.drop_alias,
           stat.drop_purge,
           stat.drop_flush,
           m_hits,
           m_full,
           m_alias,
           m_purge,
           m_flush
           ));
    end
    if (stat.storms != 16'(m_storms) || stat.hot_regions != 16'(m_hot)
        || stat.stuck_regions != 16'(m_stuck) || stat.budget_used != 8'(m_used)
        || stat.bcid_err != 16'(m_bcid)) begin
      fail($sformatf(
           "%s: storms %0d hot %0d stuck %0d budget %0d bcid %0d, model %0d %0d %0d %0d %0d",
           where,
           stat.storms,
           stat.hot_regions,
           stat.stuck_regions,
           stat.budget_used,
           stat.bcid_err,
           m_storms,
           m_hot,
           m_stuck,
           m_used,
           m_bcid
           ));
    end
    n_counter++;
  endtask

  task automatic drain_blocks(input string where);
    int unsigned t;
    int unsigned evq_lost;
    ready_pct = 100;
    t = 0;
    while (ctrl_valid && t < 1000) begin
      @(negedge clk);
      t++;
    end
    if (ctrl_valid) begin
      fail($sformatf("%s: error queue did not drain", where));
    end
    wait_xing(2);
    // Expected blocks that are older than two crossings were lost.
    for (int k = 0; k < 16; k++) begin
      if (exp_err.exists(err_kind_e'(k))) begin
        while (exp_err_bx[err_kind_e'(k)].size() != 0
               && exp_err_bx[err_kind_e'(k)][0] + 2 < int'(bx_count)) begin
          void'(exp_err[err_kind_e'(k)].pop_front());
          void'(exp_err_bx[err_kind_e'(k)].pop_front());
          skipped++;
        end
      end
    end
    while (exp_status.size() != 0 && exp_status[0].bx + 2 < int'(bx_count)) begin
      void'(exp_status.pop_front());
      skipped++;
    end

    if (lost_seen != int'(stat.errq_ovf)) begin
      fail($sformatf(
           "%s: errq_ovf blocks report %0d lost, counter %0d", where, lost_seen, stat.errq_ovf));
    end
    if (evq_seen > m_evq) begin
      fail($sformatf("%s: evq_ovf blocks report %0d, pulses %0d", where, evq_seen, m_evq));
    end

    // Event queue blocks merge a timing-dependent number of pulses, so a lost
    // one is bounded by the pulses that were not reported.
    if (skipped > int'(stat.errq_ovf)) begin
      fail($sformatf("%s: %0d blocks missing, errq_ovf %0d", where, skipped, stat.errq_ovf));
    end
    evq_lost = int'(stat.errq_ovf) - skipped;
    if ((evq_seen == m_evq && evq_lost != 0) || evq_lost > m_evq - evq_seen) begin
      fail($sformatf(
           "%s: errq_ovf %0d, %0d exact blocks missing, evq pulses %0d reported %0d",
           where,
           stat.errq_ovf,
           skipped,
           m_evq,
           evq_seen
           ));
    end
    n_lost += stat.errq_ovf;
  endtask

  task automatic apply_reset();
    @(negedge clk);
    rst_n = 1'b0;
    repeat (rand_range(1, 25)) @(negedge clk);
    model_reset();
    lost_seen = 0;
    skipped = 0;
    evq_seen = 0;
    check_bc_pending = 1'b0;
    rst_n = 1'b1;
  endtask

  initial begin
    int unsigned xings;
    int unsigned arg;
    logic [15:0] window_run;

    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    if (!$value$plusargs("xings=%d", xings)) begin
      xings = 3000;
    end
    void'($urandom(seed));

    cfg                 = '0;
    cfg.storm_thr       = 16'(rand_range(150, 3000));
    cfg.storm_holdoff   = 8'(rand_range(0, 12));
    cfg.rate_thr        = RATE_W'($urandom);
    cfg.guard_window    = ($urandom % 5 == 0) ? 16'd0 : 16'(rand_range(1, 300));
    cfg.automask_budget = 8'(($urandom % 2 == 0) ? rand_range(0, 6) : rand_range(20, 40));
    cfg.status_period   = ($urandom % 3 == 0) ? 16'd0 : 16'(rand_range(1, 120));
    arg                 = 0;
    if ($value$plusargs("budget=%d", arg)) begin
      cfg.automask_budget = 8'(arg);
    end
    if ($value$plusargs("thr=%d", arg)) begin
      cfg.storm_thr = 16'(arg);
    end
    if ($value$plusargs("window=%d", arg)) begin
      cfg.guard_window = 16'(arg);
    end
    flag_pct  = rand_range(5, 60);
    evq_pct   = rand_range(0, 20);
    ready_pct = rand_range(50, 100);
    sync_slip = 1'b1;
    $display(
        "seed %0d thr %0d holdoff %0d window %0d budget %0d status %0d flags %0d%% ready %0d%%",
        seed, cfg.storm_thr, cfg.storm_holdoff, cfg.guard_window, cfg.automask_budget,
        cfg.status_period, flag_pct, ready_pct);

    n_xflags = 0;
    n_bc = 0;
    n_restart_reset = 0;
    n_restart_write = 0;
    n_blocks = 0;
    n_counter = 0;
    n_picks = 0;
    n_storm_starts = 0;
    n_bcid = 0;
    n_slip = 0;
    n_slip_held = 0;
    n_budget = 0;
    n_status = 0;
    n_lost = 0;
    next_id = 0;
    xing = 0;
    mode = MODE_NORMAL;
    rst_q = 1'b1;
    bc_prev = '0;
    lost_seen = 0;
    skipped = 0;
    evq_seen = 0;
    cnt_clear = 1'b0;
    check_bc_pending = 1'b0;
    sync = '0;
    bcr = '0;
    cmd_slip = '0;
    slip_next = 60;
    sync_next = 40;
    bcr_next = 20;
    for (int d = 0; d < N_DC; d++) begin
      for (int r = 0; r < ROWS; r++) begin
        region_kind[d][r] = FLAG_NONE;
        region_gone[d][r] = -1;
      end
    end
    status = '0;

    // Reset from random state
    rst_n  = 1'b0;
    repeat (rand_range(3, 30)) @(negedge clk);
    model_reset();
    rst_n = 1'b1;

    // Normal traffic, checkpoint and counter clear
    run(xings / 3);
    quiet_until_clear();
    check_counters("first checkpoint");
    drain_blocks("first checkpoint");
    ready_pct = rand_range(50, 100);
    @(negedge clk);
    while (phase != 7) begin
      @(negedge clk);
    end
    cnt_clear = 1'b1;
    @(negedge clk);
    cnt_clear = 1'b0;
    lost_seen = 0;
    skipped   = 0;
    wait_xing(2);
    check_counters("after clear");

    // Error queue overflow: the link stalls while errors pile up, with the
    // guard window off, and the window is on again after it
    window_run = cfg.guard_window;
    cfg.guard_window = '0;
    flag_pct  = 90;
    ready_pct = 0;
    run(60);
    cfg.guard_window = (window_run != 0) ? window_run : 16'(rand_range(1, 300));
    ready_pct = rand_range(50, 100);
    flag_pct  = rand_range(5, 60);
    run(xings / 6);

    // A write between two non-zero windows is no restart
    cfg.guard_window = 16'(rand_range(1, 300));
    run(xings / 6);
    quiet_until_clear();
    check_counters("after overflow");
    drain_blocks("after overflow");
    if (stat.errq_ovf == 0) begin
      fail("overflow phase lost no block");
    end

    // Guard reset alone in mid-traffic
    mode = MODE_NORMAL;
    apply_reset();
    run(xings / 3);
    quiet_until_clear();
    check_counters("after reset");
    drain_blocks("after reset");

    $display(
        "crossings %0d xflags %0d broadcasts %0d blocks %0d picks %0d storms %0d bcid %0d slips %0d held %0d budget %0d status %0d lost %0d restarts %0d/%0d",
        xing, n_xflags, n_bc, n_blocks, n_picks, m_storms, n_bcid, n_slip, n_slip_held, n_budget,
        n_status, n_lost, n_restart_reset, n_restart_write);
    if (n_xflags < xings / 2 || n_picks == 0 || n_blocks == 0 || n_bcid == 0 || n_slip == 0
        || n_slip_held == 0 || n_slip_held == n_slip
        || (cfg.automask_budget != 0 && n_budget == 0)
        || (cfg.storm_thr != 0 && n_storm_starts == 0) || n_restart_reset == 0
        || n_restart_write == 0) begin
      fail("too little checked");
    end
    $display("PASS tb_guard seed %0d: %0d checks", seed, n_xflags + n_bc + n_blocks + n_counter);
    $finish;
  end

endmodule
