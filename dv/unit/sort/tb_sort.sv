// =============================================================================
// tb_sort.sv : erc_sort test against a model of its document
// =============================================================================

module tb_sort;

  import erc_pkg::*;

  // ===========================================================================
  // Settings
  // ===========================================================================
  localparam int N_DC      = 8;
  localparam int ROWS      = 32;
  localparam int PERIOD    = 10;
  localparam int RELEASE   = 64;
  localparam int AGE_DROP  = 480;
  localparam int HIST_BACK = 384;
  localparam int GROUP     = 16;
  localparam int TABLE     = 512;
  localparam longint WATCHDOG = 4_000_000;

  typedef enum int {
    EXP_ANY,
    EXP_ONTIME,
    EXP_LATE,
    EXP_DROP,
    EXP_STALE
  } expect_e;

  typedef struct {
    int      dc;
    int      row;
    int      hitmap;
    int      tot;
    int      ft;
    longint  x;
    longint  hs;
    longint  next_hs;
    int      epoch;
    bit      taken;
    bit      sent;
    expect_e want;
  } entry_t;

  typedef struct {
    int kind;
    int ccol;
    int crow;
    int dc_in_core;
    int row_in_core;
    int hitmap;
    int tot;
    int ft;
  } hit_t;

  int seed = 1;
  int ready_pct = 100;
  int xings = 1500;
  int bcr_gap = 3564;
  int bcr_phase = 5;
  int bcr_spacing = 4;
  int start_x = 1000;
  int rate = 3;
  int young_pml = 110;
  int ram_upsets = 0;
  int buf_upsets = 0;
  int bcr_upsets = 0;
  int double_pct = 0;
  bit verbose = 1'b0;

  function automatic int rnd(int n);
    return int'($urandom % n);
  endfunction

  // ===========================================================================
  // DUT
  // ===========================================================================
  logic                   clk = 1'b0;
  logic                   rst_n;
  logic                   bx_stb;
  logic       [BX_W-1:0]  bx_count;
  bx_cmd_t                bcr;
  xflags_t                xflags;
  logic                   mat_rst;
  logic                   cnt_clear;
  str_item_t  [N_DC-1:0]  in_item;
  logic       [N_DC-1:0]  in_valid;
  logic       [N_DC-1:0]  in_ready;
  evb_item_t              out_item;
  logic                   out_valid;
  logic                   out_ready;
  sort_stat_t             stat;

  always #1 clk = !clk;

  erc_sort #(
    .N_DC(N_DC)
  ) u_dut (
    .i_clk      (clk),
    .i_rst_n    (rst_n),
    .i_bx_stb   (bx_stb),
    .i_bx_count (bx_count),
    .i_bcr      (bcr),
    .i_xflags   (xflags),
    .i_mat_rst  (mat_rst),
    .i_cnt_clear(cnt_clear),
    .i_item     (in_item),
    .i_valid    (in_valid),
    .o_ready    (in_ready),
    .o_item     (out_item),
    .o_valid    (out_valid),
    .i_ready    (out_ready),
    .o_stat     (stat)
  );

  // A copy with one fine-time bit takes the same inputs and must keep step,
  // with the fine time of its hit items cut to one bit per pixel.
  localparam int unsigned NARROW_BITS = 1;

  logic       [N_DC-1:0]  narrow_ready;
  evb_item_t              narrow_item;
  logic                   narrow_valid;
  sort_stat_t             narrow_stat;
  int unsigned            narrow_checks = 0;

  erc_sort #(
    .N_DC   (N_DC),
    .FT_BITS(NARROW_BITS)
  ) u_narrow (
    .i_clk      (clk),
    .i_rst_n    (rst_n),
    .i_bx_stb   (bx_stb),
    .i_bx_count (bx_count),
    .i_bcr      (bcr),
    .i_xflags   (xflags),
    .i_mat_rst  (mat_rst),
    .i_cnt_clear(cnt_clear),
    .i_item     (in_item),
    .i_valid    (in_valid),
    .o_ready    (narrow_ready),
    .o_item     (narrow_item),
    .o_valid    (narrow_valid),
    .i_ready    (out_ready),
    .o_stat     (narrow_stat)
  );

  function automatic evb_item_t ft_cut(input evb_item_t item, input int unsigned bits);
    logic [FT_FIELD_W-1:0] cut;
    cut = '0;
    for (int p = 0; p < PIX_PER_REGION; p++) begin
      for (int b = 0; b < int'(bits); b++) cut[p*FT_MAX+b] = item.ft[p*FT_MAX+b];
    end
    item.ft = cut;
    return item;
  endfunction

  // Fine-time bins of an entry, binary and zero outside the hit map, from its
  // id so that the random stream of the test is left as it was
  function automatic int ft_of(int id, int hitmap);
    int unsigned mix = 32'(id) * 32'd2654435761;
    int          ft = 0;
    for (int p = 0; p < PIX_PER_REGION; p++) begin
      if (hitmap[p]) ft |= int'((mix >> (7 + 3 * p)) & 7) << (FT_MAX * p);
    end
    return ft;
  endfunction

  // ===========================================================================
  // Model state
  // ===========================================================================
  longint      cyc = -1;
  longint      xabs;
  longint      xabs_log[$];
  longint      strobe_of[longint];
  bit          in_rst_x[longint];
  bit          drop_of[longint];
  longint      xflag_cycle[longint];
  longint      bcrs[$];
  entry_t      ents[int];
  int          tot2id[int];
  int          fifo[N_DC][$];
  int          next_id = 0;
  int          epoch = 0;
  longint      rst_end_cycle = 0;
  int          last_taken = -1;
  int          errors = 0;
  int          checks = 0;
  int          frames_seen = 0;
  int          late_seen = 0;
  int          late_frames_of[int];
  int          drops_seen = 0;
  int          bcid_unknown = 0;
  int          stale_drops = 0;
  int          stall_base = 0;
  int          seu_seen = 0;
  int          derr_seen = 0;
  int          derr_frames = 0;
  int          bcr_at_pop = 0;
  int          derr_slot_frames = 0;
  // flipped BCID bits of each crossing read from a line with two flips
  int          derr_flips[longint];

  // cycles in which drop_age was seen to step
  longint      drop_step_cyc[$];
  int          drop_age_last = 0;
  longint      last_take_cyc = -1;

  // knobs driven by the phases
  bit          gen_on = 1'b0;
  int          gen_old_pct = 0;
  bit          bcr_on = 1'b1;
  longint      next_bcr_x = 0;
  longint      bcr_pend_x = -1;
  longint      bcr_send_x = 0;
  bit          hold_out = 1'b0;
  int          mat_rst_left = 0;
  bit          rst_q = 1'b0;
  bit          rst_accum = 1'b0;
  bit          clear_q = 1'b0;
  longint      xflag_pend[$];

  // open frame
  bit          in_frame = 1'b0;
  longint      frame_start;
  int          frame_bx;
  int          frame_bcid;
  bit          frame_late;
  bit          frame_bcid_err;
  bit          frame_hits_lost;
  bit          frame_hist_lost;
  hit_t        frame_hits[$];
  longint      last_x = -1;

  function automatic void fail(string msg);
    errors++;
    $display("ERROR cycle %0d x %0d: %s", cyc, xabs, msg);
    if (errors > 20) $fatal(1, "FAIL too many errors");
  endfunction

  function automatic void check(bit ok, string msg);
    checks++;
    if (!ok) fail(msg);
  endfunction

  function automatic longint x_at(longint c);
    if (c < 0) return xabs_log[0];
    if (c >= xabs_log.size()) return xabs;
    return xabs_log[c];
  endfunction

  // BCID of crossing x: crossings since the latest BCR at or before x, or
  // since count 0 before the first BCR after a periphery reset. Crossings
  // from before the end of that reset have no defined BCID.
  function automatic int bcid_of(longint x, output bit known);
    longint base = -1;
    foreach (bcrs[i]) if (bcrs[i] <= x && bcrs[i] > base) base = bcrs[i];
    known = (base >= 0);
    if (!known && strobe_of.exists(x) && strobe_of[x] > rst_end_cycle) begin
      known = 1'b1;
      base  = x - (x & 64'hFFFF);
    end
    return int'((x - base) % 4096);
  endfunction

  // ===========================================================================
  // Stimulus helpers
  // ===========================================================================
  function automatic int push_entry(int dc, longint x, expect_e want);
    entry_t e;
    int     id = next_id++;
    e.dc      = dc;
    e.row     = rnd(ROWS);
    e.hitmap  = 1 + rnd(15);
    e.tot     = id & 16'hFFFF;
    e.ft      = ft_of(id, e.hitmap);
    e.x       = x;
    e.hs      = -1;
    e.next_hs = -1;
    e.epoch   = epoch;
    e.taken   = 1'b0;
    e.sent    = 1'b0;
    e.want  = want;
    ents[id]  = e;
    fifo[dc].push_back(id);
    return id;
  endfunction

  function automatic longint random_delay();
    int r = rnd(1000);
    if (r < gen_old_pct * 10 / 2) return 480 + rnd(120);
    if (r < gen_old_pct * 10) return 66 + rnd(410);
    if (r < gen_old_pct * 10 + young_pml) return rnd(9);
    return 9 + rnd(45);
  endfunction

  function automatic bit fifos_empty();
    for (int d = 0; d < N_DC; d++) if (fifo[d].size() != 0) return 1'b0;
    return 1'b1;
  endfunction

  // ===========================================================================
  // Drive, on the falling edge
  // ===========================================================================
  always @(negedge clk) begin : drive
    cyc++;
    bx_stb <= 1'b0;
    if (cyc % PERIOD == 0) begin
      xabs++;
      bx_stb <= 1'b1;
      strobe_of[xabs] = cyc;
    end
    xabs_log.push_back(xabs);
    bx_count <= BX_W'(xabs);

    // traffic of one crossing
    if (gen_on && (cyc % PERIOD == 3)) begin
      int n;
      n = rnd(2 * rate + 1);
      for (int i = 0; i < n; i++) void'(push_entry(rnd(N_DC), xabs - random_delay(), EXP_ANY));
    end

    // BCR: acts at next_bcr_x, given one to four crossings later. Given at
    // phase 1, it reaches the table in the cycle after the strobe, where the
    // BCR at the head of the queue leaves.
    bcr <= '0;
    if (bcr_on && rst_q && (cyc % PERIOD == bcr_phase)) begin
      if (bcr_pend_x < 0 && xabs >= next_bcr_x) begin
        bcr_pend_x = xabs;
        bcr_send_x = xabs + 1 + rnd(3);
      end else if (bcr_pend_x >= 0 && xabs >= bcr_send_x) begin
        bcr <= '{valid: 1'b1, bx: BX_W'(bcr_pend_x)};
        bcrs.push_back(bcr_pend_x);
        bcr_pend_x = -1;
        next_bcr_x = xabs + bcr_spacing + rnd(bcr_gap);
      end
    end

    // guard flags of crossing x, eight crossings later
    xflags <= '0;
    if (rst_q && (cyc % PERIOD == 7)) begin
      longint fx;
      bit     drop;
      fx   = xabs - 8;
      drop = (rnd(8) == 0);
      xflags <= '{valid: 1'b1, ts: TS_W'(fx), storm: 1'(rnd(2)), drop: drop};
      drop_of[fx] = drop;
      xflag_cycle[fx] = cyc;
    end

    rst_n     <= rst_q;
    mat_rst   <= (mat_rst_left > 0);
    if (mat_rst_left > 0) mat_rst_left--;
    cnt_clear <= clear_q;
    clear_q = 1'b0;
    out_ready <= !hold_out && (rnd(100) < ready_pct);
    for (int d = 0; d < N_DC; d++) begin
      if (fifo[d].size() != 0) begin
        entry_t e;
        e = ents[fifo[d][0]];
        in_valid[d] <= 1'b1;
        in_item[d]  <= '{bx: BX_W'(e.x), row: ROW_W'(e.row), hitmap: PIX_PER_REGION'(e.hitmap),
                         tot: (PIX_PER_REGION * TOT_W)'(e.tot), ft: FT_FIELD_W'(e.ft)};
      end else begin
        in_valid[d] <= 1'b0;
        in_item[d]  <= '0;
      end
    end
  end

  // ===========================================================================
  // Monitors, on the rising edge
  // ===========================================================================
  bit rst_prev = 1'b0;

  always @(posedge clk) begin
    if (cyc > WATCHDOG) $fatal(1, "FAIL watchdog");

    // matrix reset per crossing, as the document defines it
    if (bx_stb) begin
      in_rst_x[xabs] = rst_accum || mat_rst;
      rst_accum = 1'b0;
    end else if (mat_rst) begin
      rst_accum = 1'b1;
    end

    if (rst_n && stat.seu_corr) seu_seen++;
    if (rst_n && bcr.valid && u_dut.u_bcid.queue_pop) bcr_at_pop++;
    if (rst_n && stat.bcid_derr) derr_seen++;

    if (rst_n) begin
      narrow_checks++;
      if (narrow_ready !== in_ready || narrow_valid !== out_valid
          || (out_valid && narrow_item.kind !== out_item.kind)
          || (out_valid && out_item.kind == ITEM_HIT && narrow_item !== ft_cut(out_item, NARROW_BITS))
          || narrow_stat.frames !== stat.frames || narrow_stat.late !== stat.late
          || narrow_stat.drop_age !== stat.drop_age || narrow_stat.stalls !== stat.stalls)
        fail($sformatf("copy of %0d fine-time bits out of step: ft %h, full copy %h", NARROW_BITS,
                       narrow_item.ft, out_item.ft));
    end

    if (!rst_n) begin
      check(in_ready == '0 && !out_valid, "transfer offered in reset");
      if (rst_prev) reset_model();
    end else begin
      if (!rst_prev) begin
        rst_end_cycle = cyc;
        // an access in the first cycle after reset
        if (in_valid != '0) check(in_ready != '0, "no access in the first cycle after reset");
      end
      monitor_in();
      monitor_out();
    end
    rst_prev = rst_n;
  end

  function automatic void reset_model();
    epoch++;
    tot2id.delete();
    bcrs.delete();
    in_frame = 1'b0;
    frame_hits.delete();
    last_x = -1;
    last_taken = -1;
    frames_seen = 0;
    late_seen = 0;
    drops_seen = 0;
    stall_base = 0;
    drop_step_cyc.delete();
    drop_age_last = 0;
    last_take_cyc = -1;
  endfunction

  function automatic void monitor_in();
    for (int d = 0; d < N_DC; d++) begin
      if (in_ready[d]) begin
        int id;
        check(in_valid[d], "ready without valid");
        id = fifo[d].pop_front();
        ents[id].hs    = cyc;
        ents[id].epoch = epoch;
        ents[id].taken = 1'b1;
        check(!tot2id.exists(ents[id].tot), "test reuses a tag in flight");
        tot2id[ents[id].tot] = id;
        if (last_taken >= 0) ents[last_taken].next_hs = cyc;
        last_taken = id;
      end
    end
    if (cnt_clear) begin
      frames_seen = 0;
      late_seen = 0;
      drops_seen = 0;
      stall_base = 0;
      drop_age_last = 0;
    end else if (int'(stat.drop_age) != drop_age_last) begin
      drop_step_cyc.push_back(cyc);
      drop_age_last = int'(stat.drop_age);
    end
  endfunction

  function automatic void monitor_out();
    if (!(out_valid && out_ready)) return;
    case (out_item.kind)
      ITEM_START: begin
        check(!in_frame, "start item inside a frame");
        // The frame was loaded no earlier than the take of the item before
        // it, so its crossing was younger than TABLE then.
        if (last_take_cyc >= 0) begin
          longint wrap = longint'(BX_W'(BX_W'(xabs) - out_item.bx));
          longint age_before = x_at(last_take_cyc) - (x_at(cyc) - wrap);
          check(age_before < TABLE, $sformatf("frame %0d loaded at an age of %0d or more",
                                              out_item.bx, age_before));
        end
        in_frame        = 1'b1;
        frame_start     = cyc;
        frame_bx        = int'(out_item.bx);
        frame_bcid      = int'(out_item.bcid);
        frame_late      = out_item.late;
        frame_bcid_err  = out_item.flags.bcid_err;
        frame_hits_lost = out_item.flags.hits_lost;
        frame_hist_lost = out_item.flags.hist_lost;
        frame_hits.delete();
        check(out_item.label == '0 && out_item.trig_cnt == '0 && out_item.hitmap == '0,
              "start item carries other fields");
      end
      ITEM_HIT: begin
        hit_t h;
        check(in_frame, "hit item outside a frame");
        h.ccol        = int'(out_item.ccol);
        h.crow        = int'(out_item.crow);
        h.dc_in_core  = int'(out_item.dc_in_core);
        h.row_in_core = int'(out_item.row_in_core);
        h.hitmap      = int'(out_item.hitmap);
        h.tot         = int'(out_item.tot);
        h.ft          = int'(out_item.ft);
        frame_hits.push_back(h);
        check(out_item.bx == '0 && !out_item.late && out_item.flags == '0,
              "hit item carries other fields");
      end
      ITEM_END: begin
        check(in_frame, "end item outside a frame");
        check(out_item.flags == '0 && out_item.hits == '0, "end item carries other fields");
        in_frame = 1'b0;
        check_frame();
      end
      default: fail("frame item of an unknown kind");
    endcase
    last_take_cyc = cyc;
  endfunction

  // ===========================================================================
  // Frame checks
  // ===========================================================================
  function automatic void check_frame();
    longint x = -1;
    longint xs = x_at(frame_start);
    int     n = frame_hits.size();
    bit     known;
    int     exp_bcid;
    bit     must_hist = 1'b0;
    bit     may_hist = 1'b0;
    int     first_id = -1;

    frames_seen++;
    if (frame_late) late_seen++;
    check(n >= 1, "frame without hits");
    if (frame_late) begin
      check(n <= GROUP, $sformatf("late frame with %0d entries", n));
      late_frames_of[frame_bx]++;
    end

    // groups of 16 in core order, late frames in arrival order
    for (int i = 1; i < n; i++) begin
      if (!frame_late && (i % GROUP != 0)) begin
        int k0 = frame_hits[i-1].ccol * 64 + frame_hits[i-1].crow;
        int k1 = frame_hits[i].ccol * 64 + frame_hits[i].crow;
        check(k0 <= k1, $sformatf("group not in core order at hit %0d of %0d", i, n));
      end
    end

    foreach (frame_hits[i]) begin
      hit_t   h = frame_hits[i];
      int     id;
      entry_t e;
      longint age_lo;
      longint age_hi;
      if (!tot2id.exists(h.tot)) begin
        fail($sformatf("hit %0d is unknown or sent twice", h.tot));
        continue;
      end
      id = tot2id[h.tot];
      tot2id.delete(h.tot);
      e = ents[id];
      ents[id].sent = 1'b1;
      if (first_id < 0) first_id = id;
      check(h.ccol * 4 + h.dc_in_core == e.dc && h.crow * 4 + h.row_in_core == e.row
            && h.hitmap == e.hitmap && h.ft == e.ft, $sformatf("hit %0d fields", h.tot));
      check(frame_bx == int'(e.x & 64'hFFFF), $sformatf("hit %0d in frame %0d, crossing %0d",
            h.tot, frame_bx, e.x));
      if (x < 0) x = e.x;
      check(e.x == x, "frame mixes crossings");
      age_lo = x_at(e.hs + 1) - e.x;
      age_hi = x_at(e.next_hs < 0 ? frame_start : e.next_hs) - e.x;
      check(age_lo < AGE_DROP, $sformatf("hit %0d sent at age %0d", h.tot, age_lo));
      if (frame_late) check(age_hi >= RELEASE, $sformatf("late frame at age %0d", age_hi));
      if (e.want == EXP_LATE) check(frame_late, $sformatf("entry of age %0d not late", age_lo));
      if (e.want == EXP_ONTIME) check(!frame_late, $sformatf("entry of age %0d late", age_lo));
      if (e.want == EXP_DROP) fail($sformatf("entry of age %0d not dropped", age_lo));
      if (e.want == EXP_STALE) fail($sformatf("entry %0d of crossing %0d sent after TABLE",
                                              h.tot, e.x));
    end
    if (x < 0) return;

    // order, release time
    if (!frame_late) begin
      check(x > last_x, $sformatf("frame %0d after frame %0d", x, last_x));
      last_x = x;
      check(xs - x >= RELEASE, $sformatf("frame %0d released at %0d", x, xs));
    end

    // group throughput: one item per cycle with the output always ready
    if (ready_pct == 100 && !hold_out && n > GROUP)
      check(cyc - frame_start <= n + 3, $sformatf("frame of %0d hits took %0d cycles", n,
            cyc - frame_start));

    // BCID, as stored and flagged when read from a line with two flips
    exp_bcid = bcid_of(x, known);
    if (derr_flips.exists(x)) begin
      exp_bcid = exp_bcid ^ derr_flips[x];
      derr_frames++;
      if (derr_flips[x] != 0) derr_slot_frames++;
    end
    // A crossing with no defined BCID can read a line never written
    if (known) check(frame_bcid_err == derr_flips.exists(x), $sformatf("frame %0d bcid_err %0d", x,
                                                                      frame_bcid_err));
    if (known) check(frame_bcid == exp_bcid, $sformatf("frame %0d BCID %0d, expected %0d", x,
                                                      frame_bcid, exp_bcid));
    else begin
      bcid_unknown++;
      if (verbose) $display("unknown BCID frame %0d late %0d bcrs %0d", x, frame_late, bcrs.size());
    end

    // hits_lost
    check(frame_hits_lost == (drop_of.exists(x) && drop_of[x] && xflag_after_reset(x)),
          $sformatf("frame %0d hits_lost %0d", x, frame_hits_lost));

    // hist_lost
    for (longint c = x; c <= x + HIST_BACK; c++) begin
      if (in_rst_x.exists(c) && in_rst_x[c] && strobe_of[c] > rst_end_cycle) begin
        if (strobe_of[c] + 3 <= frame_start) may_hist = 1'b1;
        if (!frame_late && c <= x + RELEASE - 1) must_hist = 1'b1;
        if (frame_late && strobe_of[c] + 2 <= ents[first_id].hs + 1) must_hist = 1'b1;
      end
    end
    if (verbose) $display("frame %0d late %0d hits %0d hist %0d must %0d may %0d", x, frame_late, n,
                          frame_hist_lost, must_hist, may_hist);
    if (frame_hist_lost) check(may_hist, $sformatf("frame %0d hist_lost with no reset", x));
    else check(!must_hist, $sformatf("frame %0d hist_lost missing", x));

  endfunction

  function automatic bit xflag_after_reset(longint x);
    return xflag_cycle.exists(x) && xflag_cycle[x] >= rst_end_cycle;
  endfunction

  // A drop_age step seen after the entry was taken, when its crossing had
  // reached an age of TABLE. The step is seen a few cycles after the drop,
  // so the age is taken at the cycle it is seen.
  function automatic bit stale_step(int id);
    foreach (drop_step_cyc[i]) begin
      if (drop_step_cyc[i] > ents[id].hs && x_at(drop_step_cyc[i]) - ents[id].x >= TABLE)
        return 1'b1;
    end
    return 1'b0;
  endfunction

  // Entries taken and not yet sent that are too young to have been dropped
  // at the input and were not dropped with their frame
  function automatic int owed();
    int n = 0;
    foreach (ents[id]) begin
      if (ents[id].taken && !ents[id].sent && ents[id].epoch == epoch
          && x_at(ents[id].next_hs < 0 ? cyc : ents[id].next_hs) - ents[id].x < AGE_DROP
          && !(x_at(cyc) - ents[id].x >= TABLE && stale_step(id))) n++;
    end
    return n;
  endfunction

  // Every entry taken and not sent must be old enough to have been dropped.
  function automatic void settle(string phase);
    int lost = 0;
    foreach (ents[id]) begin
      if (ents[id].taken && !ents[id].sent && ents[id].epoch == epoch) begin
        longint age_hi = x_at(ents[id].next_hs < 0 ? cyc : ents[id].next_hs) - ents[id].x;
        longint age_lo = x_at(ents[id].hs + 1) - ents[id].x;
        // The last entry taken has no end to its window, so one that was
        // taken young and is expected with a stale frame is judged as such.
        if (age_hi >= AGE_DROP && !(ents[id].want == EXP_STALE && age_lo < AGE_DROP)) begin
          drops_seen++;
          if (ents[id].want != EXP_ANY && ents[id].want != EXP_DROP)
            fail($sformatf("%s: entry %0d dropped", phase, ents[id].tot));
        end else if (stale_step(id)) begin
          // dropped with its frame, which could not load before TABLE
          drops_seen++;
          stale_drops++;
          if (ents[id].want != EXP_ANY && ents[id].want != EXP_STALE)
            fail($sformatf("%s: entry %0d of crossing %0d dropped with its frame", phase,
                           ents[id].tot, ents[id].x));
        end else begin
          lost++;
          fail($sformatf("%s: entry %0d of crossing %0d (age %0d) never sent", phase,
                         ents[id].tot, ents[id].x, age_hi));
        end
        tot2id.delete(ents[id].tot);
      end
      if (ents[id].taken) ents.delete(id);
    end
    check(!in_frame, $sformatf("%s: frame left open", phase));
    check(int'(stat.frames) == frames_seen, $sformatf("%s: frames %0d, seen %0d", phase,
          stat.frames, frames_seen));
    check(int'(stat.late) == late_seen, $sformatf("%s: late %0d, seen %0d", phase, stat.late,
          late_seen));
    check(int'(stat.drop_age) == drops_seen, $sformatf("%s: drop_age %0d, expected %0d", phase,
          stat.drop_age, drops_seen));
    $display("[%0d] %s: frames %0d late %0d drops %0d stalls %0d", cyc, phase, frames_seen,
             late_seen, drops_seen, stat.stalls);
  endfunction

  // ===========================================================================
  // Upsets of the BCID table, its line buffer and the BCR state
  // ===========================================================================
  localparam int PER_LINE = BCID_PER_LINE;
  localparam int LINES    = TABLE / PER_LINE;
  localparam int LINE_W   = BCID_LINE_W;
  localparam int BASE_LSB = 0;
  localparam int CNT_LSB  = BX_W;
  localparam int QUEUE_LSB = BX_W + 3;

  function automatic void flip_ram(int line, int bit_index);
    u_dut.u_bcid.u_table.g_macro.g_bank[0].g_slice[0].u_tile.mem_r[line][bit_index] =
      !u_dut.u_bcid.u_table.g_macro.g_bank[0].g_slice[0].u_tile.mem_r[line][bit_index];
  endfunction

  function automatic void flip_buf(int slot, int bit_index);
    if (bit_index < BCID_W) begin
      u_dut.u_bcid.slot_r[slot][bit_index] = !u_dut.u_bcid.slot_r[slot][bit_index];
    end else begin
      u_dut.u_bcid.slot_check_r[slot][bit_index-BCID_W] =
        !u_dut.u_bcid.slot_check_r[slot][bit_index-BCID_W];
    end
  endfunction

  function automatic void flip_copy(int copy, int bit_index);
    u_dut.u_bcid.u_bcr.copy_r[copy][bit_index] = !u_dut.u_bcid.u_bcr.copy_r[copy][bit_index];
  endfunction

  // Line bit of bit b of buffered slot s, b counting the BCID bits first
  function automatic int buf_line_bit(int slot, int bit_index);
    return (bit_index < BCID_W) ? slot * BCID_W + bit_index : PER_LINE * BCID_W + bit_index - BCID_W;
  endfunction

  // The frames of the line from x0 carry the flipped bits of their slots
  function automatic void expect_derr(longint x0, logic [LINE_W-1:0] mask);
    for (int slot = 0; slot < PER_LINE; slot++) derr_flips[x0 + slot] = int'(mask[slot*BCID_W+:BCID_W]);
  endfunction

  // Entries of every crossing of the line from x0, two on the slot of the
  // flipped bit. Every one of them must be reported once.
  function automatic int send_line(longint x0, int bit_index);
    int n = 0;
    for (int slot = 0; slot < PER_LINE; slot++) begin
      int copies = (slot == bit_index / BCID_W) ? 2 : 1 + rnd(2);
      for (int i = 0; i < copies; i++) begin
        void'(push_entry(rnd(N_DC), x0 + slot, EXP_ONTIME));
        n++;
      end
    end
    return n;
  endfunction

  // RAM flips go to complete lines, and buffer flips to a slot of the line
  // being filled, which the rest of its writes carry to the RAM. Only the
  // entries sent for the flipped lines read them. BCR flips go to one copy
  // in random traffic and must be reported once each.
  // A flip is a double flip with probability double_pct. The entries of a
  // line with two flips are reported as double errors instead of corrections.
  task automatic phase_upset();
    int seen0;
    int derr0;
    int expected = 0;
    int expected_derr = 0;
    int n_ram = 0;
    int n_buf = 0;
    int n_bcr = 0;
    int n_slot_hits = 0;
    int n_double = 0;
    gen_on = 1'b0;
    wait_xings(70);
    seen0 = seu_seen;
    derr0 = derr_seen;

    for (int i = 0; i < ram_upsets; i++) begin
      longint            x0;
      int                bit_index;
      int                bit2;
      bit                double;
      logic [LINE_W-1:0] mask;
      wait_strobe();
      x0 = (xabs - 24) & ~longint'(PER_LINE - 1);
      bit_index = rnd(LINE_W);
      flip_ram(int'((x0 / PER_LINE) % LINES), bit_index);
      if (bit_index < PER_LINE * BCID_W) n_slot_hits++;
      double = (double_pct > 0) && (rnd(100) < double_pct);
      if (double) begin
        do bit2 = rnd(LINE_W); while (bit2 == bit_index);
        flip_ram(int'((x0 / PER_LINE) % LINES), bit2);
        mask = '0;
        mask[bit_index] = 1'b1;
        mask[bit2] = 1'b1;
        expect_derr(x0, mask);
        expected_derr += send_line(x0, bit_index);
        n_double++;
      end else begin
        expected += send_line(x0, bit_index);
      end
      n_ram++;
      wait_xings(8);
    end

    for (int i = 0; i < buf_upsets; i++) begin
      int                slot;
      int                bit_index;
      int                slot2;
      int                bit2;
      int                last;
      bit                double;
      logic [LINE_W-1:0] mask;
      longint            x0;
      longint            back;
      do @(negedge clk);
      while (!(u_dut.u_bcid.stage2_r && u_dut.u_bcid.write_bx2_r[1:0] inside {2'd1, 2'd2}));
      last = int'(u_dut.u_bcid.write_bx2_r[1:0]);
      back = longint'(BX_W'(BX_W'(xabs) - u_dut.u_bcid.write_bx2_r));
      x0   = xabs - back - last;
      @(negedge clk);
      slot = rnd(last + 1);
      bit_index = rnd(BCID_W + BCID_CHECK_W);
      flip_buf(slot, bit_index);
      if (bit_index < BCID_W) n_slot_hits++;
      double = (double_pct > 0) && (rnd(100) < double_pct);
      // Equal check bits of two slots cancel, so the second flip takes
      // another line bit.
      if (double) begin
        do begin
          slot2 = rnd(last + 1);
          bit2  = rnd(BCID_W + BCID_CHECK_W);
        end while (buf_line_bit(slot2, bit2) == buf_line_bit(slot, bit_index));
        flip_buf(slot2, bit2);
        mask = '0;
        mask[buf_line_bit(slot, bit_index)] = 1'b1;
        mask[buf_line_bit(slot2, bit2)] = 1'b1;
        expect_derr(x0, mask);
        n_double++;
      end
      // The line and the slot of the next line are written again first
      wait_xings(14);
      if (double) begin
        expected_derr += send_line(x0, (bit_index < BCID_W) ? slot * BCID_W : PER_LINE * BCID_W);
      end else begin
        expected += send_line(x0, (bit_index < BCID_W) ? slot * BCID_W : PER_LINE * BCID_W);
      end
      n_buf++;
      wait_xings(8);
    end

    wait_xings(70);
    gen_old_pct = 0;
    gen_on = 1'b1;
    for (int i = 0; i < bcr_upsets; i++) begin
      int r = rnd(4);
      int bit_index;
      wait_xings(3 + rnd(20));
      repeat (rnd(PERIOD)) @(negedge clk);
      if (r < 2) bit_index = BASE_LSB + rnd(BX_W);
      else if (r == 2) bit_index = CNT_LSB + rnd(3);
      else bit_index = QUEUE_LSB + rnd(BX_W);
      flip_copy(i % 3, bit_index);
      expected++;
      n_bcr++;
      repeat (2) @(negedge clk);
      check(u_dut.u_bcid.u_bcr.copy_r[0] == u_dut.u_bcid.u_bcr.copy_r[1] &&
            u_dut.u_bcid.u_bcr.copy_r[1] == u_dut.u_bcid.u_bcr.copy_r[2],
            "BCR copies still differ two cycles after an upset");
    end
    drain("upset");

    check(n_ram == ram_upsets && n_buf == buf_upsets && n_bcr == bcr_upsets, "upsets not all made");
    check(seu_seen - seen0 == expected, $sformatf("%0d corrections reported, %0d expected",
                                                 seu_seen - seen0, expected));
    check(derr_seen - derr0 == expected_derr, $sformatf("%0d double errors reported, %0d expected",
                                                        derr_seen - derr0, expected_derr));
    if (double_pct > 0) check(n_double > 0 && derr_slot_frames > 0,
                              "no frame read a flipped BCID from a line with two flips");
    if (double_pct < 100) check(n_double < n_ram + n_buf, "no single flip");
    $display("[%0d] upset: %0d RAM, %0d buffer and %0d BCR flips, %0d on BCID bits, %0d double, %0d corrections, %0d double errors, %0d frames flagged, %0d of them with a flipped BCID",
             cyc, n_ram, n_buf, n_bcr, n_slot_hits, n_double, seu_seen - seen0, derr_seen - derr0, derr_frames,
             derr_slot_frames);
  endtask

  // ===========================================================================
  // Phases
  // ===========================================================================
  task automatic wait_xings(int n);
    repeat (n * PERIOD) @(negedge clk);
  endtask

  task automatic wait_strobe();
    do @(negedge clk); while (cyc % PERIOD != 1);
  endtask

  task automatic drain(string phase);
    int budget = 2000;
    gen_on = 1'b0;
    hold_out = 1'b0;
    while (!fifos_empty() && budget > 0) begin
      wait_xings(1);
      budget--;
    end
    check(fifos_empty(), $sformatf("%s: input not taken", phase));
    wait_xings(RELEASE + 20);
    // A backlog behind a slow output can take hundreds of crossings to leave.
    budget = 300;
    while (owed() != 0 && budget > 0) begin
      wait_xings(10);
      budget--;
    end
    settle(phase);
  endtask

  task automatic do_reset(int cycles);
    rst_q = 1'b0;
    repeat (cycles) @(negedge clk);
    rst_q = 1'b1;
    bcr_pend_x = -1;
    next_bcr_x = xabs + 2;
  endtask

  // Random traffic with BCRs, late and old entries and output backpressure
  task automatic phase_random();
    gen_old_pct = 4;
    gen_on = 1'b1;
    wait_xings(xings);
    drain("random");
  endtask

  // One crossing with more than one group, taken at one entry per cycle
  task automatic phase_group();
    longint x;
    int     ids[$];
    int     n = 40 + rnd(10);
    wait_strobe();
    x = xabs - 20;
    for (int i = 0; i < n; i++) ids.push_back(push_entry(rnd(N_DC), x, EXP_ONTIME));
    wait_xings(8);
    begin
      longint first = ents[ids[0]].hs;
      longint last = first;
      foreach (ids[i]) begin
        if (ents[ids[i]].hs < first) first = ents[ids[i]].hs;
        if (ents[ids[i]].hs > last) last = ents[ids[i]].hs;
      end
      check(last - first <= n + 1, $sformatf("%0d group entries taken in %0d cycles", n,
            last - first));
    end
    drain("group");
  endtask

  // Ages around the late and drop limits, one entry at a time, each followed
  // by a filler so that its arrival time is known.
  task automatic phase_limits();
    int ages[$] = '{9, 40, 62, 66, 70, 300, 470, 478, 479, 480, 481, 520, 700, 62000};
    foreach (ages[i]) begin
      expect_e ex;
      wait_strobe();
      ex = (ages[i] >= AGE_DROP) ? EXP_DROP : (ages[i] >= RELEASE + 2) ? EXP_LATE : EXP_ONTIME;
      void'(push_entry(0, xabs - ages[i], ex));
      void'(push_entry(1, xabs - 20, EXP_ONTIME));
      wait_xings(3);
    end
    // young entries wait until their BCID entry is final
    for (int i = 0; i < 4; i++) begin
      wait_strobe();
      void'(push_entry(2, xabs - i, EXP_ONTIME));
      wait_xings(2);
    end
    drain("limits");
  endtask

  // Late entries of one crossing behind a held output share late frames
  task automatic phase_late_share();
    longint x;
    int     n = 20 + rnd(12);
    int     limit = (n + GROUP - 1) / GROUP + 1;
    hold_out = 1'b1;
    wait_strobe();
    x = xabs - 100;
    late_frames_of.delete(int'(x & 64'hFFFF));
    for (int i = 0; i < n; i++) void'(push_entry(rnd(N_DC), x, EXP_LATE));
    wait_xings(10);
    drain("late share");
    check(late_frames_of[int'(x & 64'hFFFF)] <= limit,
          $sformatf("%0d late entries of one crossing in %0d late frames, at most %0d expected",
                    n, late_frames_of[int'(x & 64'hFFFF)], limit));
  endtask

  // A slot that still holds an earlier crossing stalls the input
  task automatic phase_slot();
    longint x0;
    int     stalls0 = int'(stat.stalls);
    hold_out = 1'b1;
    wait_strobe();
    x0 = xabs - 10;
    for (int i = 0; i < 20; i++) void'(push_entry(rnd(N_DC), x0, EXP_ONTIME));
    for (int k = 1; k <= 3; k++) void'(push_entry(rnd(N_DC), x0 + k, EXP_ONTIME));
    wait_xings(RELEASE + 140);
    void'(push_entry(3, x0 + 3 + 128, EXP_ONTIME));
    wait_xings(20);
    check(int'(stat.stalls) > stalls0, "no stall on an occupied slot");
    drain("slot");
  endtask

  // A full entry RAM stalls the input
  task automatic phase_full();
    int stalls0 = int'(stat.stalls);
    hold_out = 1'b1;
    wait_strobe();
    for (int i = 0; i < 560; i++) void'(push_entry(rnd(N_DC), xabs - 12 + i / 80, EXP_ANY));
    wait_xings(70);
    check(int'(stat.stalls) > stalls0, "no stall on a full entry RAM");
    drain("full");
  endtask

  // Frames held back until their crossing is TABLE crossings old. The output
  // is let go in the third cycle of a crossing, so the four items of the
  // frame ahead leave and the next frame is loaded within that crossing.
  task automatic release_at(longint x_release);
    while (xabs < x_release) @(negedge clk);
    while (cyc % PERIOD != 2) @(negedge clk);
    hold_out = 1'b0;
  endtask

  // Frame x1 falls due to load when its crossing is due_age old.
  task automatic stale_edge(int due_age, expect_e want, string phase);
    longint x0;
    longint x1;
    int     drops0;
    int     expected = (want == EXP_STALE) ? 3 : 0;
    hold_out = 1'b1;
    wait_strobe();
    x0 = xabs - 10;
    x1 = x0 + 1;
    for (int i = 0; i < 2; i++) void'(push_entry(rnd(N_DC), x0, EXP_ONTIME));
    for (int i = 0; i < 3; i++) void'(push_entry(rnd(N_DC), x1, want));
    wait_xings(RELEASE + 12);
    drops0 = stale_drops;
    release_at(x1 + due_age);
    drain(phase);
    check(stale_drops - drops0 == expected, $sformatf("%s: %0d entries dropped, %0d expected",
          phase, stale_drops - drops0, expected));
  endtask

  task automatic phase_stale();
    longint x0;
    longint x1;
    longint late_x;
    int     drops0;
    int     frames0;

    // sent with its own flags at TABLE - 1, dropped and counted at TABLE
    stale_edge(TABLE - 1, EXP_ONTIME, "stale edge sent");
    stale_edge(TABLE, EXP_STALE, "stale edge dropped");

    // A frame of two groups whose first group was loaded in time is sent
    // whole. A late frame and a slot frame of two groups held back past
    // TABLE are dropped.
    hold_out = 1'b1;
    wait_strobe();
    x0 = xabs - 10;
    for (int i = 0; i < 20; i++) void'(push_entry(rnd(N_DC), x0, EXP_ONTIME));
    wait_xings(RELEASE + 12);
    late_x = xabs - 100;
    x1 = xabs - 10;
    for (int i = 0; i < 3; i++) void'(push_entry(rnd(N_DC), late_x, EXP_STALE));
    for (int i = 0; i < 20; i++) void'(push_entry(rnd(N_DC), x1, EXP_STALE));
    wait_xings(RELEASE + 12);
    drops0 = stale_drops;
    frames0 = frames_seen;
    release_at(x1 + TABLE + 20);
    drain("stale frames");
    check(stale_drops - drops0 == 23, $sformatf("%0d entries dropped with stale frames, 23 expected",
          stale_drops - drops0));
    check(frames_seen - frames0 == 1, $sformatf("%0d frames sent, 1 expected",
          frames_seen - frames0));
  endtask

  // Matrix resets of a few crossings in mid-traffic
  task automatic phase_mat_rst();
    gen_old_pct = 6;
    gen_on = 1'b1;
    for (int i = 0; i < 4; i++) begin
      wait_xings(100 + rnd(400));
      mat_rst_left = 5 + rnd(200);
      repeat (mat_rst_left + 1) @(negedge clk);
    end
    wait_xings(200);
    drain("matrix reset");

    // one crossing in reset, and late entries on both sides of its reach
    begin
      longint c;
      wait_xings(HIST_BACK + 20);
      wait_strobe();
      repeat (4) @(negedge clk);
      mat_rst_left = 1;
      c = xabs + 1;
      @(negedge clk);
      wait_xings(3);
      for (int k = -2; k <= 1; k++) begin
        void'(push_entry(k + 2, c - HIST_BACK + k, EXP_LATE));
      end
      wait_xings(RELEASE + 10);
      drain("reset reach");
    end
  endtask

  // Periphery reset in mid-traffic, with entries waiting at the input
  task automatic phase_reset();
    gen_old_pct = 2;
    gen_on = 1'b1;
    for (int i = 0; i < 3; i++) begin
      wait_xings(90 + rnd(100));
      repeat (rnd(PERIOD)) @(negedge clk);
      do_reset(1 + rnd(30));
    end
    wait_xings(300);
    drain("reset");
  endtask

  // Counter clear
  task automatic phase_clear();
    @(negedge clk);
    clear_q = 1'b1;
    repeat (3) @(negedge clk);
    check(stat == '0, "counters not cleared");
  endtask

  initial begin
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("ready=%d", ready_pct));
    void'($value$plusargs("xings=%d", xings));
    void'($value$plusargs("bcr=%d", bcr_gap));
    void'($value$plusargs("bcr_phase=%d", bcr_phase));
    void'($value$plusargs("bcr_spacing=%d", bcr_spacing));
    void'($value$plusargs("start=%d", start_x));
    void'($value$plusargs("rate=%d", rate));
    void'($value$plusargs("young=%d", young_pml));
    void'($value$plusargs("upset_ram=%d", ram_upsets));
    void'($value$plusargs("upset_buf=%d", buf_upsets));
    void'($value$plusargs("upset_bcr=%d", bcr_upsets));
    void'($value$plusargs("double_pct=%d", double_pct));
    verbose = $test$plusargs("verbose");
    void'($urandom(seed));
    xabs = start_x;
    rst_q = 1'b0;
    repeat (25) @(negedge clk);
    rst_q = 1'b1;
    next_bcr_x = xabs + 1;
    wait_xings(20);

    phase_random();
    if (ram_upsets + buf_upsets + bcr_upsets > 0) phase_upset();
    phase_clear();
    ready_pct = 100;
    phase_group();
    phase_limits();
    phase_late_share();
    phase_slot();
    phase_full();
    phase_stale();
    phase_mat_rst();
    phase_clear();
    phase_reset();

    check(bcid_unknown < frames_seen + 200, "BCID rarely known");
    if (bcr_phase == 1) check(bcr_at_pop > 0, "no BCR arrived as another left the queue");
    if (errors != 0 || checks == 0) $fatal(1, "FAIL tb_sort seed %0d: %0d errors", seed, errors);
    check(narrow_checks != 0, "copy of fewer fine-time bits never compared");
    if (errors != 0) $fatal(1, "FAIL tb_sort seed %0d: %0d errors", seed, errors);
    $display("PASS tb_sort seed %0d: %0d checks, %0d frames without a known BCID, %0d entries dropped with frames that could not load before TABLE",
             seed, checks, bcid_unknown, stale_drops);
    $display("fine time: %0d cycles of the copy with %0d bit compared", narrow_checks, NARROW_BITS);
    $finish;
  end

endmodule
