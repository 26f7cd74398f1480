// =============================================================================
// tb_core_hits.sv : random stimulus for the core hit properties
// =============================================================================

module tb_core_hits;

  import erc_pkg::*;

  localparam int NREG = REGIONS_PER_CORE;
  localparam int KEYS = 1 << TS_W;
  localparam int SWEEP_QUEUE = 400;

  // ---------------------------------------------------------------------------
  // Harness
  // ---------------------------------------------------------------------------
  logic                                      clk = 1'b0;
  logic                                      rst_n;
  logic      [   CORE_PIX-1:0][CORE_PIX-1:0] disc;
  logic      [   CORE_PIX-1:0][CORE_PIX-1:0][FT_MAX-1:0] ft;
  bcast_t                                    bc;
  pcfg_req_t                                 pcfg;
  logic      [DC_PER_CORE-1:0]               en;
  logic      [DC_PER_CORE-1:0]               req_below;
  logic                                      pick;
  logic      [     RIDX_W-1:0]               region;
  logic      [            1:0]               pix;
  logic      [       TS_W-1:0]               latency;

  core_hits u_hits (
      .i_clk      (clk),
      .i_rst_n    (rst_n),
      .i_disc     (disc),
      .i_ft       (ft),
      .i_bcast    (bc),
      .i_pcfg     (pcfg),
      .i_en       (en),
      .i_req_below(req_below),
      .i_pick     (pick),
      .i_region   (region),
      .i_pix      (pix),
      .i_latency  (latency)
  );

  always #5 clk = ~clk;

  // ---------------------------------------------------------------------------
  // Run settings
  // ---------------------------------------------------------------------------
  int seed;
  int cycles;
  int hit_pct;
  int keep_pct;
  int alias_pct;
  int abort_pct;
  int flush_pct;
  int reset_pct;

  // ---------------------------------------------------------------------------
  // Sweep queue: one sweep per read owed to each kept key
  // ---------------------------------------------------------------------------
  logic [TS_W-1:0] sweep_key[$];
  logic [TS_W-1:0] next_key;
  logic [TS_W-1:0] current_key;
  logic [SEQ_W-1:0] seq;
  logic sweeping;
  logic starting;
  logic restart_due;

  // Tracker events
  int picks;
  int kept;
  int reads;
  int done;
  int counted[6];

  function automatic logic [TS_W-1:0] ts_now();
    return u_hits.ts_r;
  endfunction

  task automatic reset_inputs();
    disc        = '0;
    ft          = '0;
    bc          = '0;
    bc.trig     = BC_TRIG_RESET;
    pcfg        = '0;
    pcfg.op     = PCFG_NOP;
    en          = '0;
    req_below   = '0;
    pick        = 1'b0;
    region      = '0;
    pix         = '0;
    sweeping    = 1'b0;
    starting    = 1'b0;
    restart_due = 1'b1;
    sweep_key.delete();
  endtask

  // Pixel levels: a hit starts at hit_pct per mille and lasts 1 to 20
  // crossings. The fine-time codes are random in every crossing.
  task automatic drive_pixels();
    for (int row = 0; row < CORE_PIX; row++) begin
      for (int col = 0; col < CORE_PIX; col++) begin
        ft[row][col] = FT_MAX'($urandom);
        if (disc[row][col]) begin
          disc[row][col] = $urandom_range(99) >= 15;
        end else begin
          disc[row][col] = $urandom_range(999) < hit_pct;
        end
      end
    end
  endtask

  // One crossing of the broadcast, as a trigger table with serial keys would
  // send it. A flush may change the latency.
  task automatic drive_broadcast();
    logic flush_all;
    logic flush_wait;

    bc.trig = '0;
    bc.guard = '0;
    flush_all = $urandom_range(999) < flush_pct;
    flush_wait = !flush_all && $urandom_range(999) < flush_pct;

    if (flush_all || flush_wait) begin
      bc.trig.flush_all  = flush_all;
      bc.trig.flush_wait = flush_wait;
      latency            = TS_W'($urandom_range(40, 1));
      if (flush_all) begin
        sweep_key.delete();
        sweeping = 1'b0;
      end
    end else begin
      bc.trig.dec_valid = 1'b1;
      bc.trig.dec_ts    = ts_now() - latency;
      bc.trig.dec_storm = $urandom_range(99) < 5;
      if (sweep_key.size() < SWEEP_QUEUE && $urandom_range(99) < keep_pct) begin
        bc.trig.dec_keep = 1'b1;
        bc.trig.dec_nm1  = NREAD_W'($urandom_range(3));
        if ($urandom_range(99) < alias_pct) begin
          bc.trig.dec_key = next_key - TS_W'($urandom_range(8, 1));
        end else begin
          bc.trig.dec_key = next_key;
          next_key++;
        end
        for (int n = 0; n <= int'(bc.trig.dec_nm1); n++) begin
          sweep_key.push_back(bc.trig.dec_key);
        end
      end
    end

    // Sweeps end when the core shows no request, or by an abort with purge
    if (!flush_all) begin
      if (sweeping) begin
        if ($urandom_range(99) < abort_pct) begin
          bc.trig.sw_abort = 1'b1;
          bc.trig.purge    = 1'b1;
          bc.trig.sw_key   = current_key;
          sweeping         = 1'b0;
        end else if (!starting && u_hits.req == '0) begin
          sweeping = 1'b0;
        end else begin
          bc.trig.sw_en  = 1'b1;
          bc.trig.sw_key = current_key;
        end
        starting = 1'b0;
      end else if (sweep_key.size() > 0 && $urandom_range(99) < 60) begin
        current_key = sweep_key.pop_front();
        seq++;
        sweeping         = 1'b1;
        starting         = 1'b1;
        bc.trig.sw_start = 1'b1;
        bc.trig.sw_key   = current_key;
        if ($urandom_range(99) < abort_pct) begin
          bc.trig.sw_abort = 1'b1;
          bc.trig.purge    = 1'b1;
          sweeping         = 1'b0;
        end else begin
          bc.trig.sw_en = 1'b1;
        end
      end
    end
    bc.trig.sw_seq       = seq;

    bc.guard.win_stb     = ts_now() [5:0] == '0;
    bc.guard.win_restart = bc.guard.win_stb && restart_due;
    if (bc.guard.win_stb) restart_due = 1'b0;
    bc.guard.rate_thr    = 8'd40;
    bc.guard.automask_en = seed % 2 == 1;
  endtask

  // Point the pick at a pixel with a leading edge in this cycle, if any
  task automatic pick_lead();
    int start;
    start = $urandom_range(NREG * PIX_PER_REGION - 1);
    for (int step = 0; step < NREG * PIX_PER_REGION; step++) begin
      int index;
      index = (start + step) % (NREG * PIX_PER_REGION);
      if (u_hits.lead[index/PIX_PER_REGION][index%PIX_PER_REGION]) begin
        region = RIDX_W'(index / PIX_PER_REGION);
        pix    = 2'(index % PIX_PER_REGION);
        return;
      end
    end
  endtask

  task automatic drive_rest();
    en        = DC_PER_CORE'($urandom) | DC_PER_CORE'($urandom);
    req_below = DC_PER_CORE'($urandom) & DC_PER_CORE'($urandom) & DC_PER_CORE'($urandom);
    pick      = $urandom_range(99) < 50;
    region    = RIDX_W'($urandom);
    pix       = 2'($urandom);
    pick_lead();
    pcfg    = '0;
    pcfg.op = PCFG_NOP;
    if ($urandom_range(999) < 3) begin
      pcfg.valid  = 1'b1;
      pcfg.op     = $urandom_range(1) == 1 ? PCFG_WRITE : PCFG_CLR_AUTO;
      pcfg.dc_all = 1'b1;
      pcfg.row    = ROW_W'($urandom_range(3));
      pcfg.data   = '{mask: 4'($urandom) & 4'($urandom), inj: '0};
    end
  endtask

  // Tracker events, taken at the edge as the tracker takes them
  localparam logic [1:0] PHASE_WAIT = 2'd1;
  localparam logic [1:0] PHASE_TRIG = 2'd2;

  always @(posedge clk) begin
    if (rst_n) begin
      picks += int'(u_hits.pick);
      kept += int'(u_hits.phase == PHASE_WAIT && !bc.trig.flush_all && !bc.trig.flush_wait
                   && bc.trig.dec_valid && bc.trig.dec_ts == u_hits.hit_key && bc.trig.dec_keep
                   && !u_hits.alias_hit[u_hits.region_r]);
      reads += int'(u_hits.granted);
      done += int'(u_hits.phase == PHASE_TRIG && !bc.trig.flush_all
                   && (u_hits.granted || u_hits.purged) && u_hits.owed == NREAD_W'(1));
      counted[u_hits.count_2.kind] += 1;
    end
  end

  task automatic require(string what, int value);
    if (value == 0) begin
      $display("FAIL tb_core_hits seed=%0d: no %s", seed, what);
      $fatal(1);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Main
  // ---------------------------------------------------------------------------
  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 40000;
    if (!$value$plusargs("hit=%d", hit_pct)) hit_pct = 20;
    if (!$value$plusargs("keep=%d", keep_pct)) keep_pct = 15;
    if (!$value$plusargs("alias=%d", alias_pct)) alias_pct = 0;
    if (!$value$plusargs("abort=%d", abort_pct)) abort_pct = 5;
    if (!$value$plusargs("flush=%d", flush_pct)) flush_pct = 2;
    if (!$value$plusargs("reset=%d", reset_pct)) reset_pct = 0;
    void'($urandom(seed));

    reset_inputs();
    latency  = TS_W'($urandom_range(40, 1));
    next_key = '0;
    seq      = '0;
    rst_n    = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    for (int cycle = 0; cycle < cycles; cycle++) begin
      if (reset_pct != 0 && $urandom_range(999) < reset_pct) begin
        rst_n = 1'b0;
        reset_inputs();
        repeat ($urandom_range(3, 1)) @(negedge clk);
        rst_n = 1'b1;
      end
      drive_pixels();
      drive_broadcast();
      drive_rest();
      @(negedge clk);
    end

    require("picked hits", picks);
    require("kept hits", kept);
    require("bus reads", reads);
    require("last reads", done);
    require("accepted counts", counted[1]);
    require("flush counts", counted[5]);
    if (abort_pct != 0) require("purge counts", counted[4]);
    if (alias_pct != 0) require("alias counts", counted[3]);
    if (hit_pct >= 100) require("full counts", counted[2]);

    $display(
        "PASS tb_core_hits seed=%0d cycles=%0d picks=%0d kept=%0d reads=%0d done=%0d accepted=%0d full=%0d alias=%0d purge=%0d flush=%0d",
        seed, cycles, picks, kept, reads, done, counted[1], counted[2], counted[3], counted[4],
        counted[5]);
    $finish;
  end

  // Cycle watchdog
  initial begin
    #(10 * 1000000);
    $display("FAIL tb_core_hits watchdog");
    $fatal(1);
  end

endmodule
