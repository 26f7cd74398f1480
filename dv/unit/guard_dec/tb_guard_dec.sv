// =============================================================================
// tb_guard_dec.sv : erc_guard_dec testbench with its own model
// =============================================================================

// The model updates testbench state with blocking assignments on the clock
// edge, which is intended here.
/* verilator lint_off BLKSEQ */

module tb_guard_dec;
  import erc_pkg::*;

  localparam int unsigned BX_DIV = 10;
  localparam int unsigned WATCHDOG = 200_000;

  // ---------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------
  logic     clk;
  logic     rst_n;
  logic     bx_stb;
  xflags_t  xflags;
  bc_trig_t bc;

  erc_guard_dec u_dut (
      .i_clk   (clk),
      .i_rst_n (rst_n),
      .i_bx_stb(bx_stb),
      .i_xflags(xflags),
      .o_bc    (bc)
  );

  // ---------------------------------------------------------------------------
  // Clock, strobe and watchdog
  // ---------------------------------------------------------------------------
  int unsigned seed;
  int unsigned cycle;
  int unsigned phase;

  initial clk = 1'b0;
  always #1 clk = ~clk;

  initial begin
    cycle  = 0;
    phase  = 0;
    bx_stb = 1'b0;
    rst_n  = 1'b0;
    xflags = '0;
  end

  always @(posedge clk) begin
    cycle  <= cycle + 1;
    phase  <= (phase == BX_DIV - 1) ? 0 : phase + 1;
    bx_stb <= (phase == BX_DIV - 1);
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
  // Model
  // ---------------------------------------------------------------------------
  // Every xflags pulse is one storm decision. It is broadcast in the crossing
  // that starts at the first edge ending a bx_stb cycle after the pulse, with
  // dec_ts and dec_storm of the pulse, once and in order. A pulse in a bx_stb
  // cycle itself may go out at the edge ending that cycle or one crossing
  // later, and the run must keep to one of the two.
  typedef struct packed {
    logic [TS_W-1:0] ts;
    logic            storm;
    int unsigned     arrival;
  } decision_t;

  decision_t   pending[$];
  bc_trig_t    expected;
  bc_trig_t    held;
  logic        in_reset;
  logic        reset_seen;
  logic        fresh;
  logic        bx_stb_ended;
  int          stb_lag;
  int unsigned n_decisions;
  int unsigned n_checks;
  int unsigned n_resets;
  int unsigned n_first;

  function automatic string show(bc_trig_t value);
    return $sformatf("{dec_valid %0b dec_ts %0d dec_storm %0b flush_all %0b sweep %0b%0b%0b%0b}",
                     value.dec_valid, value.dec_ts, value.dec_storm, value.flush_all, value.sw_start,
                     value.sw_en, value.sw_abort, value.purge);
  endfunction

  // Fields the STREAM matrix reads. The others must only hold still.
  function automatic bit same_read(bc_trig_t seen, bc_trig_t want);
    return seen.dec_valid == want.dec_valid && seen.flush_all == want.flush_all &&
        (!want.dec_valid || (seen.dec_ts == want.dec_ts && seen.dec_storm == want.dec_storm)) &&
        seen.sw_start == 1'b0 && seen.sw_en == 1'b0 && seen.sw_abort == 1'b0 &&
        seen.sw_key == '0 && seen.sw_seq == '0 && seen.purge == 1'b0;
  endfunction

  always @(posedge clk) begin
    bx_stb_ended = 1'b0;
    fresh        = 1'b0;
    if (!rst_n) begin
      in_reset   = 1'b1;
      reset_seen = 1'b1;
      pending.delete();
      expected           = '0;
      expected.flush_all = 1'b1;
    end else begin
      if (xflags.valid) begin
        if (in_reset) n_first++;
        pending.push_back('{ts: xflags.ts, storm: xflags.storm, arrival: cycle});
        n_decisions++;
      end
      if (bx_stb) begin
        in_reset     = 1'b0;
        bx_stb_ended = 1'b1;
        expected     = '0;
        fresh        = pending.size() > 0 && pending[0].arrival == cycle;
        if (pending.size() > 0 && (!fresh || stb_lag == 0)) begin
          expected.dec_valid = 1'b1;
          expected.dec_ts    = pending[0].ts;
          expected.dec_storm = pending[0].storm;
        end
      end
    end
  end

  // Checked half a cycle after every edge
  always @(negedge clk) begin
    if (reset_seen) begin
      if (in_reset) begin
        if (!same_read(bc, expected)) fail({"reset value expected, seen ", show(bc)});
      end else if (bx_stb_ended) begin
        // The first pulse of a bx_stb cycle fixes the lag of the run
        if (fresh && stb_lag < 0) begin
          stb_lag = bc.dec_valid ? 0 : 1;
          if (bc.dec_valid) begin
            expected.dec_valid = 1'b1;
            expected.dec_ts    = pending[0].ts;
            expected.dec_storm = pending[0].storm;
          end
        end
        if (!same_read(bc, expected))
          fail({"crossing broadcast expected ", show(expected), ", seen ", show(bc)});
        if (expected.dec_valid) void'(pending.pop_front());
        if (pending.size() > 1) fail("two decisions wait for one crossing");
      end else if (bc != held) begin
        fail({"broadcast changed outside a bx_stb edge: ", show(bc), " after ", show(held)});
      end
      held = bc;
      n_checks++;
    end
  end

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------
  int unsigned     offset;
  int unsigned     skip_pct;
  int unsigned     storm_pct;
  int unsigned     reset_cycles;
  logic [TS_W-1:0] ts_next;

  // One pulse per crossing, in the cycle offset cycles after the start of
  // the bx_stb cycle, with an increasing timestamp. A reset lasts
  // reset_cycles and is released in a pulse cycle, so the first cycle after
  // it carries a pulse.
  always @(negedge clk) begin
    logic live;
    live = 1'b1;
    if (reset_cycles > 0) begin
      reset_cycles--;
      live = 1'b0;
    end else if (!rst_n && phase != offset % BX_DIV) begin
      live = 1'b0;
    end
    rst_n  <= live;
    xflags <= '0;
    if (phase == offset % BX_DIV) begin
      ts_next <= ts_next + 1'b1;
      if (live && (!rst_n || $urandom % 100 >= skip_pct)) begin
        xflags.valid <= 1'b1;
        xflags.ts    <= ts_next;
        xflags.storm <= ($urandom % 100 < storm_pct);
        xflags.drop  <= $urandom % 2;
      end
    end
  end

  task automatic reset_pulse(input int unsigned length);
    reset_cycles = length;
    @(negedge clk);
    while (reset_cycles > 0 || !rst_n) @(negedge clk);
    n_resets++;
  endtask

  initial begin
    int unsigned crossings;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("crossings=%d", crossings)) crossings = 4000;
    void'($urandom(seed));
    offset = rand_range(1, BX_DIV - 1);
    void'($value$plusargs("offset=%d", offset));
    skip_pct     = rand_range(0, 20);
    storm_pct    = rand_range(5, 50);
    ts_next      = TS_W'($urandom);
    stb_lag      = -1;
    n_decisions  = 0;
    n_checks     = 0;
    n_resets     = 0;
    n_first      = 0;
    reset_seen   = 1'b0;
    in_reset     = 1'b1;
    held         = '0;
    reset_cycles = 0;
    $display("[tb_guard_dec] seed %0d offset %0d skip %0d%% storm %0d%%", seed, offset, skip_pct,
             storm_pct);

    reset_pulse(rand_range(2, 20));
    for (int part = 0; part < 4; part++) begin
      repeat (BX_DIV * crossings / 4) @(negedge clk);
      if (part < 3) reset_pulse(rand_range(1, 3 * BX_DIV));
    end
    repeat (3 * BX_DIV) @(negedge clk);

    if (n_decisions < crossings / 2) fail($sformatf("only %0d decisions", n_decisions));
    if (n_first < n_resets) fail($sformatf("%0d resets, %0d first-cycle pulses", n_resets, n_first));
    if (n_resets != 4) fail($sformatf("%0d resets", n_resets));
    $display("PASS tb_guard_dec seed %0d: %0d decisions, %0d checks, %0d resets, %s", seed,
             n_decisions, n_checks, n_resets,
             (stb_lag < 0) ? "no pulse in a bx_stb cycle" :
             $sformatf("a pulse in a bx_stb cycle goes out %0d crossings later", stb_lag));
    $finish;
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  a_sweep_idle :
  assert property (@(posedge clk) rst_n |-> !bc.sw_start && !bc.sw_en && !bc.sw_abort && !bc.purge)
  else fail("sweep field set");

endmodule
