// =============================================================================
// tb_region.sv : core testbench against the cycle model
// =============================================================================

module tb_region;

  import erc_pkg::*;
  import region_model_pkg::*;

  localparam int CCOL = 1;
  localparam int CROW = 2;
  localparam int NPIXEL = CORE_PIX * CORE_PIX;
  localparam int KEYS = 1 << TS_W;

  // ---------------------------------------------------------------------------
  // Device under test
  // ---------------------------------------------------------------------------
  logic                              clk;
  logic                              rst_n;
  logic      [            7:0][ 7:0] disc;
  logic      [            7:0][ 7:0][FT_MAX-1:0] ft;
  logic      [            7:0][ 7:0] inj;
  logic      [       TS_W-1:0]       ts;
  bcast_t                            bc;
  pcfg_req_t                         pcfg;
  pcfg_rsp_t [DC_PER_CORE-1:0]       pcfg_rsp;
  logic      [       NREG-1:0]       req;
  logic      [       NREG-1:0]       gnt;
  logic      [       NREG-1:0][CORE_WORD_W-1:0] word;
  core_st_t  [DC_PER_CORE-1:0]       st;
  logic      [       NREG-1:0]       hot;
  logic      [       NREG-1:0]       stuck;

  erc_core #(
      .STREAM(1'b0)
  ) dut (
      .i_clk     (clk),
      .i_rst_n   (rst_n),
      .i_ccol    (CCOL_W'(CCOL)),
      .i_crow    (CROW_W'(CROW)),
      .i_disc    (disc),
      .i_ft      (ft),
      .o_inj     (inj),
      .i_ts      (ts),
      .i_bcast   (bc),
      .i_pcfg    (pcfg),
      .o_pcfg_rsp(pcfg_rsp),
      .o_req     (req),
      .i_gnt     (gnt),
      .o_word    (word),
      .o_st      (st),
      .o_hot     (hot),
      .o_stuck   (stuck)
  );

  // The same core without fine time and with one bit of it. Only their
  // requests and words are checked.
  localparam int NARROW = 2;
  localparam int NARROW_BITS[NARROW] = '{0, 1};

  logic [NARROW-1:0][NREG-1:0] narrow_req;
  logic [NARROW-1:0][NREG-1:0][CORE_WORD_W-1:0] narrow_word;

  for (genvar n = 0; n < NARROW; n++) begin : g_narrow
    /* verilator lint_off PINCONNECTEMPTY */
    erc_core #(
        .STREAM (1'b0),
        .FT_BITS(NARROW_BITS[n])
    ) u_core (
        .i_clk     (clk),
        .i_rst_n   (rst_n),
        .i_ccol    (CCOL_W'(CCOL)),
        .i_crow    (CROW_W'(CROW)),
        .i_disc    (disc),
        .i_ft      (ft),
        .o_inj     (),
        .i_ts      (ts),
        .i_bcast   (bc),
        .i_pcfg    (pcfg),
        .o_pcfg_rsp(),
        .o_req     (narrow_req[n]),
        .i_gnt     (gnt),
        .o_word    (narrow_word[n]),
        .o_st      (),
        .o_hot     (),
        .o_stuck   ()
    );
    /* verilator lint_on PINCONNECTEMPTY */
  end

  logic [NREG-1:0][NPIX-1:0] dut_amask;
  logic [NREG-1:0][NPIX-1:0] dut_mask;
  logic [NREG-1:0]           dut_empty;

  for (genvar r = 0; r < NREG; r++) begin : g_probe
    assign dut_amask[r] = dut.g_region[r].u_region.o_automask;
    assign dut_mask[r]  = dut.g_region[r].u_region.o_cfg.mask;
    assign dut_empty[r] = dut.g_region[r].u_region.state_r == '0;
  end

  // ---------------------------------------------------------------------------
  // STREAM regions of one core, driven directly
  // ---------------------------------------------------------------------------
  localparam int SWORD_W = TS_W + WORD_W;

  // Region row rr is built with FT_BITS = 3 - rr, so every width is tested.
  function automatic int stream_ft_bits(int r);
    return FT_MAX - r % 4;
  endfunction

  logic      [       7:0][ 7:0]        s_disc;
  logic      [       7:0][ 7:0][FT_MAX-1:0] s_ft;
  bcast_t                              s_bc;
  logic      [  NREG-1:0]              s_cfg_wr;
  logic      [  NREG-1:0]              s_clr_auto;
  pix_cfg_t                            s_cfg_data;
  logic      [  NREG-1:0]              s_flag_clr;
  logic      [  NREG-1:0]              s_req;
  logic      [  NREG-1:0]              s_gnt;
  logic      [  NREG-1:0][SWORD_W-1:0] s_word;
  logic      [  NREG-1:0][   NPIX-1:0] s_inj;
  pix_cfg_t  [  NREG-1:0]              s_cfg;
  logic      [  NREG-1:0][   NPIX-1:0] s_amask;
  logic      [  NREG-1:0]              s_hot;
  logic      [  NREG-1:0]              s_stuck;
  logic      [  NREG-1:0][        2:0] s_cnt_acc;
  logic      [  NREG-1:0][        2:0] s_cnt_full;
  logic      [  NREG-1:0][        2:0] s_cnt_age;
  logic      [  NREG-1:0][        2:0] s_cnt_storm;
  logic      [  NREG-1:0][        5:0] s_cnt_flush;
  logic      [  NREG-1:0][       17:0] s_cnt_now;
  logic      [  NREG-1:0]              s_empty;

  for (genvar r = 0; r < NREG; r++) begin : g_stream
    localparam int SLICE = r / 4;
    localparam int RROW = r % 4;

    logic [NPIX-1:0] disc_r;
    logic [NPIX-1:0][FT_MAX-1:0] ft_r;

    for (genvar p = 0; p < NPIX; p++) begin : g_pix
      assign disc_r[p] = s_disc[2*RROW+p/2][2*SLICE+p%2];
      assign ft_r[p]   = s_ft[2*RROW+p/2][2*SLICE+p%2];
    end

    /* verilator lint_off PINCONNECTEMPTY */
    erc_region #(
        .STREAM (1'b1),
        .FT_BITS(stream_ft_bits(r))
    ) u_region (
        .i_clk         (clk),
        .i_rst_n       (rst_n),
        .i_disc        (disc_r),
        .i_ft          (ft_r),
        .o_inj         (s_inj[r]),
        .i_ts          (ts),
        .i_bcast       (s_bc),
        .i_cfg_wr      (s_cfg_wr[r]),
        .i_cfg_clr_auto(s_clr_auto[r]),
        .i_cfg_data    (s_cfg_data),
        .i_flag_clr    (s_flag_clr[r]),
        .o_cfg         (s_cfg[r]),
        .o_automask    (s_amask[r]),
        .o_hot         (s_hot[r]),
        .o_stuck       (s_stuck[r]),
        .o_lead        (),
        .o_lead_ft     (),
        .o_full        (),
        .i_pool_ok     (1'b0),
        .i_pool_idx    ('0),
        .o_pool_tot_wr (),
        .o_pool_tot_idx(),
        .o_pool_tot    (),
        .o_alias       (),
        .i_pool_alias  (1'b0),
        .i_pool_dec_map('0),
        .o_req         (s_req[r]),
        .i_gnt         (s_gnt[r]),
        .o_word        (s_word[r]),
        .o_cnt_accepted(s_cnt_now[r][17:15]),
        .o_cnt_full    (s_cnt_now[r][14:12]),
        .o_cnt_alias   (s_cnt_now[r][11:9]),
        .o_cnt_purge   (s_cnt_now[r][8:6]),
        .o_cnt_flush   (s_cnt_now[r][5:0])
    );
    /* verilator lint_on PINCONNECTEMPTY */

    // The counts leave the region unregistered and are registered as in the
    // core, so that they line up with the model.
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        {s_cnt_acc[r], s_cnt_full[r], s_cnt_age[r], s_cnt_storm[r], s_cnt_flush[r]} <= '0;
      end else begin
        {s_cnt_acc[r], s_cnt_full[r], s_cnt_age[r], s_cnt_storm[r], s_cnt_flush[r]} <= s_cnt_now[r];
      end
    end

    assign s_empty[r] = u_region.state_r == '0;
  end

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // ---------------------------------------------------------------------------
  // Test knobs
  // ---------------------------------------------------------------------------
  string     test;
  int        seed;
  int        traffic_cycles;
  int        latency;
  int        window;
  int        spacing;
  int        p_trig;  // per mille per crossing
  int        p_hit;  // per mille per pixel and crossing
  int        p_cluster;
  int        p_abort;
  int        p_purge_only;
  int        p_flush_wait;
  int        p_flush_all;
  int        p_cfg;
  int        p_storm;
  int        p_flag_clr;
  int        p_gnt;
  int        p_burst;
  int        p_stuck;
  int        p_restart;  // per mille of periodic strobes
  int        p_late_restart;  // per mille of periods
  int        max_tot;
  int        win_period;
  int        rate_thr;
  int        hot_regions;
  int        hold_at;
  int        hold_len;
  int        key_span;
  int        reset_every;
  int        burst_at;
  bit        stream;
  int        lag;  // STREAM decision lag in crossings
  int        p_loss;  // per mille of STREAM decisions lost

  // ---------------------------------------------------------------------------
  // Checking
  // ---------------------------------------------------------------------------
  core_model model;
  stream_model smodel;
  longint    checks;
  longint    cycle;
  int        rsp_seen;
  int        resets_done;
  int        reset_access;
  int        max_key_age;
  int        late_holds;

  task automatic fail(input string what);
    $display("FAIL test=%s seed=%0d cycle=%0d %s", test, seed, cycle, what);
    $fatal(1);
  endtask

  task automatic check_bus(input logic [NREG-1:0] mreq, input word_t [NREG-1:0] mword);
    for (int r = 0; r < NREG; r++) begin
      checks++;
      if (req[r] !== mreq[r]) begin
        fail($sformatf(
             "o_req[%0d] sw_key=%0d sw_en=%0b expected %0b seen %0b",
             r,
             bc.trig.sw_key,
             bc.trig.sw_en,
             mreq[r],
             req[r]
             ));
      end
      if (mreq[r] && word[r] !== CORE_WORD_W'(mword[r])) begin
        fail($sformatf(
             "o_word[%0d] key=%0d expected %08h seen %08h", r, bc.trig.sw_key, mword[r], word[r]));
      end
      for (int n = 0; n < NARROW; n++) begin
        checks++;
        if (narrow_req[n][r] !== mreq[r]
            || (mreq[r] && narrow_word[n][r] !== CORE_WORD_W'(core_model::narrow(mword[r], NARROW_BITS[n])))) begin
          fail($sformatf("core with FT_BITS=%0d o_req[%0d] %0b o_word %h expected %0b %h", NARROW_BITS[n],
                         r, narrow_req[n][r], narrow_word[n][r], mreq[r],
                         core_model::narrow(mword[r], NARROW_BITS[n])));
        end
      end
    end
  endtask

  task automatic check_regs();
    logic [7:0][7:0] minj;
    minj = model.inj_out();
    checks++;
    if (inj !== minj) fail($sformatf("o_inj expected %016h seen %016h", minj, inj));
    for (int s = 0; s < DC_PER_CORE; s++) begin
      checks++;
      if (st[s] !== model.st_out[s]) begin
        fail($sformatf(
             "o_st[%0d] expected acc %0d full %0d alias %0d purge %0d flush %0d seen acc %0d full %0d alias %0d purge %0d flush %0d",
             s,
             model.st_out[s].accepted,
             model.st_out[s].drop_full,
             model.st_out[s].drop_alias,
             model.st_out[s].drop_purge,
             model.st_out[s].drop_flush,
             st[s].accepted,
             st[s].drop_full,
             st[s].drop_alias,
             st[s].drop_purge,
             st[s].drop_flush
             ));
      end
      checks++;
      if (pcfg_rsp[s] !== model.rsp[s]) begin
        fail($sformatf("o_pcfg_rsp[%0d] expected %h seen %h", s, model.rsp[s], pcfg_rsp[s]));
      end
      if (pcfg_rsp[s].valid) rsp_seen++;
    end
    for (int r = 0; r < NREG; r++) begin
      logic [3:0] am;
      logic [3:0] mk;
      for (int p = 0; p < NPIX; p++) begin
        am[p] = model.amask[r][p];
        mk[p] = model.mask[r][p];
      end
      checks += 4;
      if (hot[r] !== model.hot[r]) fail($sformatf("o_hot[%0d] expected %0b", r, model.hot[r]));
      if (stuck[r] !== model.stuck[r]) begin
        fail($sformatf("o_stuck[%0d] expected %0b", r, model.stuck[r]));
      end
      if (dut_amask[r] !== am) begin
        fail($sformatf("auto-mask of region %0d expected %h seen %h", r, am, dut_amask[r]));
      end
      if (dut_mask[r] !== mk) begin
        fail($sformatf("mask of region %0d expected %h seen %h", r, mk, dut_mask[r]));
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Trigger table of the testbench
  // ---------------------------------------------------------------------------
  typedef struct {
    int first;
    int width;
    int key0;
    int sweeps_left;
  } tag_t;

  typedef struct {
    int tag_first;
    int key;
    int issued;
  } sweep_t;

  tag_t   tags         [$];
  sweep_t sweeps       [$];
  int     key_next;
  int     last_tag;
  bit     sweep_active;
  bit     sweep_first;
  sweep_t sweep_now;
  int     hold_left;
  int     burst_left;
  bit     storm_at     [int];

  function automatic bit urand_pm(int per_mille);
    return ($urandom % 1000) < per_mille;
  endfunction

  function automatic void tag_sweep_done(int first);
    foreach (tags[i]) begin
      if (tags[i].first == first) begin
        tags[i].sweeps_left--;
        if (tags[i].sweeps_left == 0) tags.delete(i);
        return;
      end
    end
  endfunction

  // Decision for the crossing whose latency expires in this cycle
  task automatic drive_decision(input bit allow_triggers);
    int x;
    int n;
    int key;
    bit in_burst;
    x = int'(cycle) - latency;
    bc.trig.dec_valid = 1'b0;
    bc.trig.dec_ts    = TS_W'($urandom);
    bc.trig.dec_keep  = 1'b0;
    bc.trig.dec_nm1   = NREAD_W'($urandom);
    bc.trig.dec_key   = TS_W'($urandom);
    bc.trig.dec_storm = 1'b0;
    if (x < 0) return;
    if (allow_triggers && burst_left == 0 && urand_pm(p_burst)) burst_left = WIN_MAX;
    in_burst = burst_left > 0;
    if (in_burst) burst_left--;
    if (allow_triggers && x - last_tag >= spacing && tags.size() < TAGS_MAX
        && (in_burst || urand_pm(
            p_trig
        ))) begin
      tags.push_back('{first: x, width: window, key0: -1, sweeps_left: window});
      last_tag = x;
    end
    n = 0;
    foreach (tags[i]) begin
      if (x >= tags[i].first && x < tags[i].first + tags[i].width) n++;
    end
    bc.trig.dec_valid = 1'b1;
    bc.trig.dec_ts    = TS_W'(x);
    bc.trig.dec_storm = storm_at.exists(x) || urand_pm(p_storm / 4);
    if (n > 0) begin
      key = key_next;
      key_next = (key_next + 1) % key_span;
      bc.trig.dec_keep = 1'b1;
      bc.trig.dec_nm1 = NREAD_W'(n - 1);
      bc.trig.dec_key = TS_W'(key);
      foreach (tags[i]) begin
        if (tags[i].first == x) tags[i].key0 = key;
        if (tags[i].first + tags[i].width - 1 == x) begin
          for (int k = 0; k < tags[i].width; k++) begin
            sweeps.push_back('{tag_first: tags[i].first, key: (tags[i].key0 + k) % key_span,
                             issued: int'(cycle)});
          end
        end
      end
    end
    if (storm_at.exists(x)) storm_at.delete(x);
  endtask

  // Sweep sequencer: start, enable until no region requests, or abort and purge
  task automatic drive_sweep();
    bc.trig.sw_start = 1'b0;
    bc.trig.sw_en    = 1'b0;
    bc.trig.sw_abort = 1'b0;
    bc.trig.purge    = 1'b0;
    bc.trig.sw_key   = TS_W'($urandom);
    bc.trig.sw_seq   = SEQ_W'($urandom);
    if (hold_left > 0) begin
      hold_left--;
      if (!sweep_active) return;
    end
    // A sweep starts after the keep of its last crossing has been applied.
    if (!sweep_active && sweeps.size() > 0 && longint'(sweeps[0].issued) < cycle) begin
      sweep_now    = sweeps.pop_front();
      sweep_active = 1'b1;
      sweep_first  = 1'b1;
      if (int'(cycle) - sweep_now.issued > max_key_age)
        max_key_age = int'(cycle) - sweep_now.issued;
    end
    if (!sweep_active) return;
    bc.trig.sw_key   = TS_W'(sweep_now.key);
    bc.trig.sw_start = sweep_first;
    bc.trig.sw_en    = 1'b1;
    if ((sweep_first && urand_pm(p_purge_only)) || (!sweep_first && urand_pm(p_abort))) begin
      bc.trig.sw_en    = 1'($urandom);
      bc.trig.sw_abort = 1'b1;
      bc.trig.purge    = 1'b1;
    end
    sweep_first = 1'b0;
  endtask

  // ---------------------------------------------------------------------------
  // Pixel stimulus
  // ---------------------------------------------------------------------------
  int high_left[NPIXEL];
  int low_left [NPIXEL];

  function automatic int pixel_of(int r, int p);
    return (2 * (r % 4) + p / 2) * CORE_PIX + 2 * (r / 4) + p % 2;
  endfunction

  task automatic start_pulse(int pix, int len);
    if (high_left[pix] == 0 && low_left[pix] == 0) high_left[pix] = len;
  endtask

  task automatic drive_pixels(input bit quiet);
    if (!quiet) begin
      for (int pix = 0; pix < NPIXEL; pix++) begin
        if (urand_pm(p_hit)) start_pulse(pix, 1 + $urandom % max_tot);
      end
      for (int r = 0; r < hot_regions; r++) begin
        for (int p = 0; p < NPIX; p++) begin
          if (urand_pm(400)) start_pulse(pixel_of(r, p), 1 + $urandom % 2);
        end
      end
      if (urand_pm(p_cluster)) begin
        int r;
        r = $urandom % NREG;
        for (int p = 0; p < NPIX; p++) start_pulse(pixel_of(r, p), 1 + $urandom % max_tot);
      end
      if (urand_pm(p_stuck)) start_pulse($urandom % NPIXEL, 100 + $urandom % 100);
      if (urand_pm(p_storm)) begin
        for (int pix = 0; pix < NPIXEL; pix++) start_pulse(pix, 1 + $urandom % 4);
        storm_at[int'(cycle)+1] = 1'b1;
      end
    end
    // A fresh random code at every edge, so that a code taken at any other
    // sample than the rising one is seen
    for (int pix = 0; pix < NPIXEL; pix++) begin
      ft[pix/CORE_PIX][pix%CORE_PIX] = FT_MAX'($urandom);
      if (high_left[pix] > 0) begin
        disc[pix/CORE_PIX][pix%CORE_PIX] = 1'b1;
        high_left[pix]--;
        if (high_left[pix] == 0) low_left[pix] = 1;
      end else begin
        disc[pix/CORE_PIX][pix%CORE_PIX] = 1'b0;
        if (low_left[pix] > 0) low_left[pix]--;
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Guard broadcast and pixel configuration
  // ---------------------------------------------------------------------------
  int restart_at;
  bit late_restart;
  int restarts;

  function automatic int restart_flags();
    return stream ? smodel.restart_stucks : model.restart_stucks;
  endfunction

  // Some periodic strobes are restarts, and a further restart may come 2 to
  // 8 crossings after a periodic strobe, as after a reset of the periphery.
  // A pixel goes high just before that strobe, so it is armed and high at
  // the restart. Most of these pulses end before the next strobe and must
  // never be flagged. The others last past it and must be flagged there,
  // until the run has seen one, and in the guard tests at random.
  task automatic drive_guard(input bit quiet);
    bit periodic;
    bit long_pulse;
    periodic = (cycle % longint'(win_period)) == 0;
    if (!quiet && (cycle + 3) % longint'(win_period) == 0 && restart_at < 0
        && urand_pm(p_late_restart)) begin
      restart_at = int'(cycle) + 5 + int'($urandom % 7);
      long_pulse = restart_flags() == 0 || (p_stuck != 0 && urand_pm(300));
      start_pulse($urandom % NPIXEL, long_pulse ? win_period + 6 + $urandom % 8 : 12 + $urandom % 20);
    end
    late_restart = int'(cycle) == restart_at;
    if (late_restart) restart_at = -1;
    bc.guard.win_stb     = periodic || late_restart;
    bc.guard.win_restart = late_restart || (periodic && restart_at < 0 && urand_pm(p_restart));
    if (bc.guard.win_restart) restarts++;
    bc.guard.rate_thr    = RATE_W'(rate_thr);
    if (cycle % 500 == 0) bc.guard.automask_en = urand_pm(800);
    bc.guard.flag_clr     = urand_pm(p_flag_clr);
    bc.guard.flag_clr_dc  = DC_W'(4 * CCOL + int'($urandom % 5));
    bc.guard.flag_clr_row = ROW_W'(4 * CROW + int'($urandom % 5));
  endtask

  task automatic drive_pcfg();
    pcfg = '0;
    if (!urand_pm(p_cfg)) return;
    pcfg.valid     = 1'b1;
    pcfg.op        = pcfg_op_e'($urandom % 4);
    pcfg.dc_all    = urand_pm(200);
    pcfg.dc        = DC_W'(4 * CCOL - 1 + int'($urandom % 6));
    pcfg.row_all   = urand_pm(200);
    pcfg.row       = ROW_W'(4 * CROW - 1 + int'($urandom % 6));
    pcfg.data.inj  = PIX_PER_REGION'($urandom);
    pcfg.data.mask = PIX_PER_REGION'($urandom & $urandom & $urandom);
  endtask

  // ---------------------------------------------------------------------------
  // One crossing
  // ---------------------------------------------------------------------------
  task automatic crossing(input bit quiet);
    logic [NREG-1:0] mreq;
    word_t [NREG-1:0] mword;

    @(negedge clk);
    cycle++;
    ts = TS_W'(cycle);

    drive_pixels(quiet);
    drive_decision(!quiet);
    drive_sweep();
    drive_guard(quiet);
    drive_pcfg();
    bc.trig.flush_wait = !quiet && urand_pm(p_flush_wait);
    bc.trig.flush_all = !quiet && urand_pm(p_flush_all);
    gnt = '0;

    // Periphery reset: the broadcast holds its reset value and the table restarts
    if (!quiet && burst_at > 0 && int'(cycle) >= burst_at && int'(cycle) < burst_at + 20) begin
      bc.trig = BC_TRIG_RESET;
      tags.delete();
      sweeps.delete();
      sweep_active = 1'b0;
    end

    // Matrix reset alone, then a hit and a readback in the first cycle after it
    if (!quiet && reset_every > 0 && cycle % longint'(reset_every) < 4) begin
      rst_n = 1'b0;
    end else begin
      if (!rst_n && cycle > 10) begin
        pcfg                    = '0;
        pcfg.valid              = 1'b1;
        pcfg.op                 = PCFG_READ;
        pcfg.dc                 = DC_W'(4 * CCOL + 1);
        pcfg.row                = ROW_W'(4 * CROW + 2);
        disc[4][2]              = 1'b1;
        high_left[4*CORE_PIX+2] = 2;
        reset_access++;
      end
      rst_n = 1'b1;
    end

    #1;
    model.bus(bc, mreq, mword);
    if (cycle > 2) begin
      check_bus(mreq, mword);
    end

    // Bus: one grant per DC slice, with back-pressure
    for (int s = 0; s < DC_PER_CORE; s++) begin
      int pick[$];
      for (int rr = 0; rr < 4; rr++) begin
        if (mreq[4*s+rr]) pick.push_back(4 * s + rr);
      end
      if (pick.size() > 0 && urand_pm(p_gnt)) gnt[pick[$urandom%pick.size()]] = 1'b1;
    end
    if (sweep_active && !bc.trig.sw_abort && bc.trig.sw_en && mreq == '0) begin
      sweep_active = 1'b0;
      tag_sweep_done(sweep_now.tag_first);
    end else if (sweep_active && bc.trig.sw_abort) begin
      sweep_active = 1'b0;
      tag_sweep_done(sweep_now.tag_first);
    end

    #1;
    if (cycle > 2) begin
      check_regs();
    end

    if (!rst_n) begin
      model.reset();
      resets_done++;
    end else begin
      int holds;
      holds = model.restart_holds;
      model.step(disc, ft, ts, bc, pcfg, gnt);
      if (late_restart && model.restart_holds > holds) late_holds++;
    end
  endtask

  // ---------------------------------------------------------------------------
  // STREAM crossing
  // ---------------------------------------------------------------------------
  // The storm decision of crossing x arrives lag crossings later. Sweep, keep
  // and flush_wait fields carry noise, which the STREAM region must ignore.
  task automatic drive_stream_decision(input bit quiet);
    int x;
    x = int'(cycle) - lag;
    s_bc.trig            = bc_trig_t'({$urandom, $urandom});
    s_bc.trig.dec_valid  = 1'b0;
    s_bc.trig.dec_storm  = 1'($urandom);
    s_bc.trig.flush_all  = !quiet && urand_pm(p_flush_all);
    if (x >= 0 && !urand_pm(p_loss)) begin
      s_bc.trig.dec_valid = 1'b1;
      s_bc.trig.dec_ts    = TS_W'(x);
      s_bc.trig.dec_storm = storm_at.exists(x) || urand_pm(p_storm / 4);
    end
    if (storm_at.exists(x)) storm_at.delete(x);
  endtask

  task automatic check_stream_bus(input logic [NREG-1:0] mreq,
                                  input logic [NREG-1:0][SWORD_W-1:0] mword);
    for (int r = 0; r < NREG; r++) begin
      checks++;
      if (s_req[r] !== mreq[r]) begin
        fail($sformatf("STREAM o_req[%0d] ts=%0d expected %0b seen %0b", r, ts, mreq[r], s_req[r]));
      end
      if (mreq[r] && s_word[r] !== {mword[r][SWORD_W-1:WORD_W],
                                    pixel_model::narrow(mword[r][WORD_W-1:0], stream_ft_bits(r))}) begin
        fail($sformatf("STREAM o_word[%0d] (FT_BITS=%0d) expected %0h seen %0h", r, stream_ft_bits(r),
                       mword[r], s_word[r]));
      end
    end
  endtask

  task automatic check_stream_regs();
    for (int r = 0; r < NREG; r++) begin
      logic [3:0] am;
      logic [3:0] mk;
      logic [3:0] ij;
      for (int p = 0; p < NPIX; p++) begin
        am[p] = smodel.amask[r][p];
        mk[p] = smodel.mask[r][p];
        ij[p] = smodel.inj[r][p];
      end
      checks += 10;
      if (s_cnt_acc[r] !== 3'(smodel.cnt_acc[r])
          || s_cnt_full[r] !== 3'(smodel.cnt_full[r])
          || s_cnt_age[r] !== 3'(smodel.cnt_age[r])
          || s_cnt_storm[r] !== 3'(smodel.cnt_storm[r])
          || s_cnt_flush[r] !== 6'(smodel.cnt_flush[r])) begin
        fail($sformatf(
             "STREAM counts of region %0d expected acc %0d full %0d age %0d storm %0d flush %0d seen acc %0d full %0d age %0d storm %0d flush %0d",
             r, smodel.cnt_acc[r], smodel.cnt_full[r], smodel.cnt_age[r], smodel.cnt_storm[r],
             smodel.cnt_flush[r], s_cnt_acc[r], s_cnt_full[r], s_cnt_age[r], s_cnt_storm[r],
             s_cnt_flush[r]));
      end
      if (s_hot[r] !== smodel.hot[r]) fail($sformatf("STREAM hot[%0d] expected %0b", r, smodel.hot[r]));
      if (s_stuck[r] !== smodel.stuck[r]) begin
        fail($sformatf("STREAM stuck[%0d] expected %0b", r, smodel.stuck[r]));
      end
      if (s_amask[r] !== am) fail($sformatf("STREAM auto-mask[%0d] expected %h seen %h", r, am, s_amask[r]));
      if (s_cfg[r].mask !== mk) fail($sformatf("STREAM mask[%0d] expected %h seen %h", r, mk, s_cfg[r].mask));
      if (s_inj[r] !== ij || s_cfg[r].inj !== ij) begin
        fail($sformatf("STREAM injection[%0d] expected %h seen %h", r, ij, s_inj[r]));
      end
    end
  endtask

  task automatic crossing_stream(input bit quiet);
    logic [NREG-1:0] mreq;
    logic [NREG-1:0][SWORD_W-1:0] mword;
    bit holding;

    @(negedge clk);
    cycle++;
    ts = TS_W'(cycle);

    drive_pixels(quiet);
    s_disc = disc;
    s_ft   = ft;
    disc   = '0;
    ft     = '0;
    drive_stream_decision(quiet);
    drive_guard(quiet);
    s_bc.guard = bc.guard;
    bc.guard   = '0;
    s_cfg_data.mask = PIX_PER_REGION'($urandom & $urandom & $urandom);
    s_cfg_data.inj  = PIX_PER_REGION'($urandom);
    for (int r = 0; r < NREG; r++) begin
      s_cfg_wr[r]   = urand_pm(p_cfg / 4);
      s_clr_auto[r] = urand_pm(p_cfg / 8);
      s_flag_clr[r] = urand_pm(p_flag_clr / 4);
    end
    s_gnt = '0;

    // Periphery reset: the broadcast holds its reset value
    if (!quiet && burst_at > 0 && int'(cycle) >= burst_at && int'(cycle) < burst_at + 20) begin
      s_bc.trig = BC_TRIG_RESET;
    end

    // Matrix reset alone, then a hit in the first cycle after it
    if (!quiet && reset_every > 0 && cycle % longint'(reset_every) < 4) begin
      rst_n = 1'b0;
    end else begin
      if (!rst_n && cycle > 10) begin
        s_disc[4][2]            = 1'b1;
        high_left[4*CORE_PIX+2] = 2;
        reset_access++;
      end
      rst_n = 1'b1;
    end

    #1;
    smodel.bus(int'(ts), s_bc.trig, mreq, mword);
    if (cycle > 2) begin
      check_stream_bus(mreq, mword);
    end

    // Grants, held back for hold_len crossings from hold_at
    holding = hold_len > 0 && int'(cycle) >= hold_at && int'(cycle) < hold_at + hold_len;
    for (int r = 0; r < NREG; r++) begin
      if (mreq[r] && !holding && urand_pm(p_gnt)) s_gnt[r] = 1'b1;
    end

    #1;
    if (cycle > 2) begin
      check_stream_regs();
    end

    if (!rst_n) begin
      smodel.reset();
      resets_done++;
    end else begin
      int holds;
      holds = smodel.restart_holds;
      smodel.step(s_disc, s_ft, int'(ts), s_bc, s_cfg_wr, s_clr_auto, s_cfg_data, s_flag_clr, s_gnt);
      if (late_restart && smodel.restart_holds > holds) late_holds++;
    end
  endtask

  // ---------------------------------------------------------------------------
  // Concurrent checks on the buffers
  // ---------------------------------------------------------------------------
  // Per region entry: reads owed since the keep, and whether the entry was
  // granted in the current sweep.
  int owed[NREG][REGION_ENTRIES];
  bit granted[NREG][REGION_ENTRIES];

  for (genvar r = 0; r < NREG; r++) begin : g_ledger
    for (genvar i = 0; i < REGION_ENTRIES; i++) begin : g_entry
      logic       is_trig;
      logic       keep;
      logic       read;
      logic       grant;
      logic [2:0] nm1;
      logic       last_read_r;
      logic       trig_r;
      logic       check_r;

      assign is_trig = dut.g_region[r].u_region.state_r[i] == 2'd2;
      assign keep    = dut.g_region[r].u_region.keep[i];
      assign read    = dut.g_region[r].u_region.read[i];
      assign grant   = dut.g_region[r].u_region.req[i] & gnt[r];
      assign nm1     = dut.g_region[r].u_region.g_entry[i].u_entry.g_trig.nm1_r;

      always @(posedge clk) begin
        if (!rst_n || bc.trig.flush_all) begin
          owed[r][i]    <= 0;
          granted[r][i] <= 1'b0;
          check_r       <= 1'b0;
        end else begin
          if (keep) owed[r][i] <= int'(bc.trig.dec_nm1) + 1;
          else if (read) owed[r][i] <= owed[r][i] - 1;
          if (keep || bc.trig.sw_start) granted[r][i] <= grant;
          else if (grant) granted[r][i] <= 1'b1;
          check_r <= 1'b1;
        end
        trig_r      <= is_trig;
        last_read_r <= read && nm1 == 3'd0;
      end

      // The same rules as SVA over sampled testbench state
      a_read_once_per_sweep :
      assert property (@(posedge clk) disable iff (!rst_n)
                       grant && !bc.trig.sw_start |-> !granted[r][i]);

      a_owed_tracks_count :
      assert property (@(posedge clk) disable iff (!rst_n || bc.trig.flush_all)
                       is_trig |-> owed[r][i] == int'(nm1) + 1);

      a_freed_after_last_read :
      assert property (@(posedge clk) disable iff (!rst_n)
                       check_r && trig_r && !is_trig |-> last_read_r);
    end
  end

  // ---------------------------------------------------------------------------
  // Test sequence
  // ---------------------------------------------------------------------------
  task automatic set_knobs();
    traffic_cycles = 12000;
    latency        = 24 + $urandom % 40;
    window         = 1 + $urandom % 8;
    spacing        = 1 + $urandom % 3;
    p_trig         = 300;
    p_hit          = 8;
    p_cluster      = 100;
    p_abort        = 0;
    p_purge_only   = 0;
    p_flush_wait   = 0;
    p_flush_all    = 0;
    p_cfg          = 0;
    p_storm        = 0;
    p_flag_clr     = 0;
    p_gnt          = 700;
    p_burst        = 0;
    p_stuck        = 0;
    p_restart      = 250;
    p_late_restart = 250;
    max_tot        = 20;
    win_period     = 64;
    rate_thr       = 0;
    hot_regions    = 0;
    hold_at        = 0;
    hold_len       = 0;
    key_span       = KEYS;
    reset_every    = 0;
    burst_at       = 0;
    stream         = test.substr(0, 5) == "stream";
    lag            = 1 + $urandom % 30;
    p_loss         = 0;
    case (test)
      "basic": begin
        window  = 8;
        spacing = 1;
        p_trig  = 20;
        p_burst = 8;
      end
      "random": begin
        p_abort      = 20;
        p_purge_only = 50;
        p_cfg        = 20;
        p_storm      = 5;
        p_flag_clr   = 20;
        rate_thr     = 10 + $urandom % 20;
      end
      "full": begin
        latency     = 150;
        hot_regions = 6;
        p_trig      = 200;
      end
      "hold": begin
        latency  = 30;
        hold_at  = 300;
        hold_len = 800;
        p_trig   = 150;
        window   = 1 + $urandom % 4;
      end
      // Keys repeat after a few dozen keeps while sweeps are held, so kept
      // crossings meet triggered entries of the same key.
      "alias": begin
        latency  = 30;
        hold_at  = 300;
        hold_len = 400;
        p_trig   = 300;
        window   = 1 + $urandom % 4;
        key_span = 16 + $urandom % 16;
      end
      "purge": begin
        window       = 4 + $urandom % 5;
        spacing      = 1;
        p_trig       = 500;
        p_abort      = 150;
        p_purge_only = 200;
        p_gnt        = 300;
      end
      "flush": begin
        p_flush_wait = 10;
        p_flush_all  = 4;
        burst_at     = 1500;
      end
      "guard", "stream_guard": begin
        p_storm     = 10;
        p_flag_clr  = 30;
        rate_thr    = 4 + $urandom % 6;
        win_period  = 40;
        hot_regions = 2;
        p_stuck     = 3;
      end
      "cfg": begin
        p_cfg = 150;
      end
      "reset": begin
        reset_every = 700;
        p_cfg       = 20;
      end
      "stream_basic": begin
        lag       = 2 + $urandom % 8;
        p_hit     = 12;
        p_cluster = 200;
        p_storm   = 5;
        p_cfg     = 20;
        rate_thr  = 10 + $urandom % 20;
        p_gnt     = 500;
      end
      "stream_hold": begin
        hold_at  = 1000;
        hold_len = 600;
        p_loss   = 20;
        p_gnt    = 300;
      end
      "stream_lag": begin
        lag            = AGE_LIMIT - 2;
        traffic_cycles = 6000;
        p_gnt          = 300;
      end
      "stream_flush": begin
        p_flush_all = 4;
        burst_at    = 1500;
        reset_every = 900;
        hot_regions = 3;
        p_cfg       = 20;
      end
      default: begin
        $display("FAIL unknown test %s", test);
        $fatal(1);
      end
    endcase
  endtask

  task automatic require(input string what, input int value);
    checks++;
    if (value <= 0) fail($sformatf("test did not reach: %s", what));
  endtask

  // STREAM run: traffic, then a drain in which decisions go on, grants are
  // given and every entry must become free
  task automatic run_stream();
    int guard_cycles;
    while (cycle < longint'(traffic_cycles)) begin
      crossing_stream(1'b0);
    end
    rst_n        = 1'b1;
    guard_cycles = 0;
    while (!(smodel.all_free() && cycle > longint'(traffic_cycles + lag + 2))) begin
      crossing_stream(1'b1);
      guard_cycles++;
      if (guard_cycles > 4000) fail("watchdog: STREAM entries did not drain");
    end
    repeat (4) crossing_stream(1'b1);

    checks++;
    if (s_empty != '1) fail($sformatf("STREAM entries left after drain, empty regions %04h", s_empty));

    require("ready entries", smodel.cov.ready);
    require("grants", smodel.cov.grants);
    require("fine-time codes", smodel.ft_codes);
    require("pixel armed and high at a restart", smodel.restart_holds);
    require("pixel armed and high at a restart just after a strobe", late_holds);
    require("pixel held across a restart and flagged at the next strobe", smodel.restart_stucks);
    case (test)
      "stream_basic": begin
        require("leading pixels of one crossing with different codes", smodel.ft_multi);
        require("pixel unmasked while high", smodel.ft_held);
        require("two requesting entries in a region", smodel.cov.choice);
        require("decision before the end of ToT", smodel.cov.ready_before_tot);
        require("saturated ToT", smodel.cov.tot_sat);
        require("storm drops", smodel.cov.storm_drops);
      end
      "stream_hold": begin
        require("age drop of a ready entry", smodel.cov.age_ready);
        require("age drop of a waiting entry", smodel.cov.age_wait);
        require("full drops", smodel.cov.full_drops);
      end
      "stream_lag": begin
        require("age drop at the last crossing", smodel.cov.age_ready);
      end
      "stream_flush": begin
        require("flushed entries", smodel.cov.flushed);
        require("hit in the first sample after reset", smodel.ft_reset);
        require("matrix resets", resets_done);
        require("access after reset", reset_access);
        require("full drops", smodel.cov.full_drops);
      end
      "stream_guard": begin
        require("hot", smodel.hot_sets);
        require("stuck", smodel.stuck_sets);
        require("storm crossing left out", smodel.storm_skips);
        require("storm drops", smodel.cov.storm_drops);
      end
      default: ;
    endcase

    $display("tb_region fine time: codes %0d multi %0d held %0d reset %0d", smodel.ft_codes,
             smodel.ft_multi, smodel.ft_held, smodel.ft_reset);
    $display("tb_region guard: hot %0d stuck %0d restarts %0d holds %0d late %0d flagged later %0d",
             smodel.hot_sets, smodel.stuck_sets, restarts, smodel.restart_holds, late_holds,
             smodel.restart_stucks);
    $display(
        "PASS tb_region test=%s seed=%0d lag=%0d checks=%0d cycles=%0d ready=%0d grants=%0d storm=%0d age=%0d/%0d full=%0d flushes=%0d",
        test, seed, lag, checks, cycle, smodel.cov.ready, smodel.cov.grants, smodel.cov.storm_drops,
        smodel.cov.age_wait, smodel.cov.age_ready, smodel.cov.full_drops, smodel.cov.flushed);
    $finish;
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("test=%s", test)) test = "basic";
    void'($urandom(seed));
    set_knobs();
    $display("tb_region: test=%s seed=%0d latency=%0d window=%0d spacing=%0d lag=%0d", test, seed,
             latency, window, spacing, lag);

    model       = new(CCOL, CROW);
    smodel      = new();
    checks      = 0;
    cycle       = 0;
    key_next    = $urandom % key_span;
    last_tag    = -100;
    hold_left   = 0;
    burst_left  = 0;
    max_key_age = 0;
    late_holds  = 0;
    restarts    = 0;
    restart_at  = -1;
    disc        = '0;
    ft          = '0;
    s_ft        = '0;
    bc          = '0;
    s_bc        = '0;
    s_disc      = '0;
    s_cfg_wr    = '0;
    s_clr_auto  = '0;
    s_cfg_data  = '0;
    s_flag_clr  = '0;
    s_gnt       = '0;
    pcfg        = '0;
    gnt         = '0;
    ts          = '0;
    rst_n       = 1'b0;
    foreach (high_left[i]) begin
      high_left[i] = 0;
      low_left[i]  = 0;
    end
    bc.guard.automask_en = 1'b1;

    // Reset from random state
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    // The regions take one sample of the idle inputs before the first
    // crossing, so their fine time is live at its edge.
    model.idle_edge();
    smodel.idle_edge();

    if (stream) begin
      run_stream();
    end

    // Traffic
    while (cycle < longint'(traffic_cycles)) begin
      if (hold_at > 0 && cycle == longint'(hold_at)) hold_left = hold_len;
      crossing(1'b0);
    end

    // Drain: no new hits or triggers, every owed sweep runs, every entry frees
    rst_n = 1'b1;
    p_abort = 0;
    p_purge_only = 0;
    hold_left = 0;
    begin
      int guard_cycles;
      guard_cycles = 0;
      while (!(tags.size() == 0 && sweeps.size() == 0 && !sweep_active && model.all_free()
               && cycle > longint'(traffic_cycles + latency + 2))) begin
        crossing(1'b1);
        guard_cycles++;
        if (guard_cycles > 20000) begin
          fail($sformatf(
               "watchdog: buffers did not drain, tags %0d sweeps %0d active %0b free %0b",
               tags.size(),
               sweeps.size(),
               sweep_active,
               model.all_free()
               ));
        end
      end
    end
    repeat (4) crossing(1'b1);

    // Every DUT entry is free again
    checks++;
    if (dut_empty != '1 || dut.g_pool.u_pool.state_r != '0) begin
      fail($sformatf("entries left after drain, empty regions %04h", dut_empty));
    end

    // A legal trigger table never makes an alias
    if (test == "alias") begin
      require("alias drops", model.cov.aliased);
    end else begin
      require("no alias drop", model.cov.aliased == 0 ? 1 : 0);
    end
    require("kept crossings", model.cov.keeps);
    require("grants", model.cov.grants);
    require("fine-time codes", model.ft_codes);
    require("expiry of a hit", model.cov.expire_hit);
    require("pixel armed and high at a restart", model.restart_holds);
    require("pixel armed and high at a restart just after a strobe", late_holds);
    require("pixel held across a restart and flagged at the next strobe", model.restart_stucks);
    case (test)
      "basic": begin
        require("leading pixels of one crossing with different codes", model.ft_multi);
        require("n = 1", model.cov.keep_n[0]);
        require("n = 8", model.cov.keep_n[7]);
        require("saturated ToT", model.cov.tot_sat);
      end
      "full": begin
        require("pool allocation", model.cov.alloc_pool);
        require("pool entry with a code", model.cov.ft_pool);
        require("two regions into the pool", model.cov.multi_pool);
        require("pool grants", model.cov.grants_pool);
        require("full drops", model.cov.drop_groups);
      end
      "hold": begin
        require("key held past 512 crossings", max_key_age > KEYS ? 1 : 0);
      end
      "purge": begin
        require("purge reads", model.cov.purge_reads);
        require("served entries left by a purge", model.cov.purge_skipped);
      end
      "flush": begin
        require("flushed entries", model.cov.flushed);
      end
      "guard": begin
        require("hot", model.hot_sets);
        require("stuck", model.stuck_sets);
        require("storm crossing left out", model.storm_skips);
      end
      "cfg": begin
        require("readback", rsp_seen);
        require("read of a masked pixel", model.cov.masked_read);
        require("pixel unmasked while high", model.ft_held);
      end
      "reset": begin
        require("matrix resets", resets_done);
        require("access after reset", reset_access);
        require("hit in the first sample after reset", model.ft_reset);
      end
      default: ;
    endcase

    $display("tb_region fine time: codes %0d multi %0d pool %0d held %0d reset %0d", model.ft_codes,
             model.ft_multi, model.cov.ft_pool, model.ft_held, model.ft_reset);
    $display("tb_region guard: hot %0d stuck %0d restarts %0d holds %0d late %0d flagged later %0d",
             model.hot_sets, model.stuck_sets, restarts, model.restart_holds, late_holds,
             model.restart_stucks);
    $display(
        "PASS tb_region test=%s seed=%0d checks=%0d cycles=%0d keeps=%0d grants=%0d pool=%0d drops=%0d purges=%0d flushes=%0d",
        test, seed, checks, cycle, model.cov.keeps, model.cov.grants, model.cov.alloc_pool,
        model.cov.drop_groups, model.cov.purge_reads, model.cov.flushed);
    $finish;
  end

  // Cycle watchdog
  initial begin
    #(10 * 200000);
    $display("FAIL tb_region watchdog at cycle %0d", cycle);
    $fatal(1);
  end

endmodule
