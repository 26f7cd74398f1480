// =============================================================================
// tb_targets_cover.sv : cover points of the top-level test plan
// =============================================================================

module tb_targets_cover #(
    parameter int unsigned N_CCOL = 2,
    parameter int unsigned N_CROW = 2
);

  import tb_cmd_pkg::*;
  import tb_check_pkg::latency_meter;
  import tb_event_pkg::event_parser;

  localparam int unsigned ROWS = 8 * N_CROW;
  localparam int unsigned COLS = 8 * N_CCOL;
  localparam bit [15:0] SYM_BCR = 16'h0816;
  localparam bit [15:0] SYM_WRITE = 16'h0C03;
  localparam bit [15:0] ADDR_PIXCFG = 16'h0010;
  localparam bit [15:0] ADDR_GUARD_WINDOW = 16'h000A;
  localparam int unsigned FRAME_BYTES = 8;
  localparam int unsigned BCID_MOD = 4096;
  localparam int unsigned TS_MOD = 512;
  localparam int unsigned LOAD_SPAN = 512;
  localparam int unsigned TRAFFIC_SPAN = 64;
  localparam int unsigned LATENCY_MIN = 24;
  localparam int unsigned LATENCY_MAX = 511;
  localparam int unsigned TRIG_DELAY = 5;
  localparam int unsigned RESET_HOLD = 8;
  localparam int unsigned REG_SETTLE = 8;
  localparam int unsigned RESTART_SPAN = REG_SETTLE + 4;

  // Leading edges per pixel and crossing at 3 GHz/cm2, 90 % of it counts as full load
  localparam real FULL_LOAD = 0.9 * 1.875e-3;

  typedef enum int {
    F_TIMEOUT,
    F_TRUNC,
    F_COL_OVF,
    F_EVQ_OVF,
    F_STORM,
    F_HITS_LOST,
    F_HIST_LOST,
    F_REJ_CAPACITY,
    F_REJ_SPACING,
    F_CMD_SLIP,
    F_BCID_ERR,
    F_COUNT
  } flag_e;

  typedef enum int {
    C_EXPIRY,
    C_OVERLAP,
    C_MASK_WAIT,
    C_TAG_WRAP,
    C_TS_WRAP,
    C_STORM_THEN_NORMAL,
    C_GUARD_RESTART_HIGH
  } corner_e;

  typedef enum int {
    B_NOISY,
    B_STUCK,
    B_STORM,
    B_CMD_FLIPS,
    B_CMD_SLIP,
    B_SPACING,
    B_CAPACITY,
    B_EVQ_FULL
  } bad_e;

  // ===========================================================================
  // Covergroups
  // ===========================================================================
  flag_e   flag;
  int      err_kind;
  corner_e corner;
  bad_e    bad;
  int      reset_domain;
  bit      reset_access;

  covergroup cg_flags;
    cp_flag: coverpoint flag {
      bins timeout = {F_TIMEOUT};
      bins trunc = {F_TRUNC};
      bins col_ovf = {F_COL_OVF};
      bins evq_ovf = {F_EVQ_OVF};
      bins storm = {F_STORM};
      bins hits_lost = {F_HITS_LOST};
      bins hist_lost = {F_HIST_LOST};
      bins rej_capacity = {F_REJ_CAPACITY};
      bins rej_spacing = {F_REJ_SPACING};
      bins cmd_slip = {F_CMD_SLIP};
    }
  endgroup

  covergroup cg_errors;
    cp_kind: coverpoint err_kind {
      bins hot = {1};
      bins stuck = {2};
      bins budget = {3};
      bins bcid = {4};
      bins evq_ovf = {5};
      bins storm = {6};
      bins errq_ovf = {7};
      bins cmd_slip = {8};
    }
  endgroup

  covergroup cg_corners;
    cp_corner: coverpoint corner {
      bins expiry = {C_EXPIRY};
      bins overlap_shared = {C_OVERLAP};
      bins mask_wait = {C_MASK_WAIT};
      bins tag_wrap_full_load = {C_TAG_WRAP};
      bins ts_wrap_full_load = {C_TS_WRAP};
      bins storm_then_normal = {C_STORM_THEN_NORMAL};
      bins guard_restart_high = {C_GUARD_RESTART_HIGH};
    }
  endgroup

  covergroup cg_bad_input;
    cp_bad: coverpoint bad {
      bins noisy_pixel = {B_NOISY};
      bins stuck_pixel = {B_STUCK};
      bins storm = {B_STORM};
      bins cmd_bit_flips = {B_CMD_FLIPS};
      bins cmd_slip = {B_CMD_SLIP};
      bins trig_spacing = {B_SPACING};
      bins trig_capacity = {B_CAPACITY};
      bins evq_full = {B_EVQ_FULL};
    }
  endgroup

  // Resets alone in mid-traffic, and with an access in the first cycle after
  covergroup cg_resets;
    cp_domain: coverpoint reset_domain {
      bins matrix = {0};
      bins periphery = {1};
    }
    cp_access: coverpoint reset_access {bins first_cycle = {1};}
    x_domain_access: cross cp_domain, cp_access;
  endgroup

  cg_flags     flags_cg = new;
  cg_errors    errors_cg = new;
  cg_corners   corners_cg = new;
  cg_bad_input bad_cg = new;
  cg_resets    resets_cg = new;

  function automatic void hit_corner(corner_e which);
    corner = which;
    corners_cg.sample();
  endfunction

  function automatic void hit_bad(bad_e which);
    bad = which;
    bad_cg.sample();
  endfunction

  // ===========================================================================
  // Command stream: triggers, BCRs and PIXCFG writes
  // ===========================================================================
  trigger_finder finder = new();
  latency_meter  pending = new();
  int            bcr_edges[$];
  bit            in_frame;
  bit            invalid_pending;
  bit      [7:0] frame_bytes[$];
  int            mask_edge[$];
  bit     [27:0] mask_word[$];
  bit            guard_on;

  function automatic bit [15:0] crc16(bit [7:0] bytes[$]);
    bit [15:0] crc = 16'hFFFF;
    foreach (bytes[i]) begin
      crc ^= {bytes[i], 8'h00};
      for (int b = 0; b < 8; b++) crc = crc[15] ? {crc[14:0], 1'b0} ^ 16'h1021 : {crc[14:0], 1'b0};
    end
    return crc;
  endfunction

  function automatic void take_symbol(int edge_index, bit [15:0] symbol);
    bit [ 7:0] payload[$];
    bit [31:0] data;
    if (symbol == SYM_BCR) bcr_edges.push_back(edge_index - 3);
    if (symbol == SYM_WRITE) begin
      in_frame = 1'b1;
      frame_bytes.delete();
      return;
    end
    if (!in_frame || symbol[15:13] != 3'b010 || !is_codeword(symbol)) return;
    frame_bytes.push_back(symbol[12:5]);
    if (frame_bytes.size() < FRAME_BYTES) return;
    in_frame = 1'b0;
    payload = frame_bytes[0:5];
    if (crc16(payload) != {frame_bytes[6], frame_bytes[7]}) return;
    data = {payload[2], payload[3], payload[4], payload[5]};

    // A write of GUARD_WINDOW from 0 restarts the windows once it acts
    if ({payload[0], payload[1]} == ADDR_GUARD_WINDOW) begin
      if (!guard_on && data != 0) watch_restart(edge_index + 1);
      guard_on = data != 0;
    end
    if ({payload[0], payload[1]} != ADDR_PIXCFG) return;
    mask_edge.push_back(edge_index);
    mask_word.push_back(28'(data));
  endfunction

  // ===========================================================================
  // Guard restart
  // ===========================================================================
  // The restart strobe after a periphery reset or a write of GUARD_WINDOW
  // from 0 reaches the matrix at some edge of a span of RESTART_SPAN edges
  // from the reset end or the last nibble of the write, so a pixel counts
  // only when it is high, with the matrix out of reset, at every edge of it.
  int                        restart_first;
  logic [ROWS-1:0][COLS-1:0] high_through;

  function automatic void watch_restart(int first);
    restart_first = first;
    high_through  = '1;
  endfunction

  function automatic void restart_sample(int edge_index, logic rst_bx_n,
                                         logic [ROWS-1:0][COLS-1:0] disc);
    if (restart_first < 0 || edge_index < restart_first) return;
    high_through &= rst_bx_n ? disc : '0;
    if (edge_index < restart_first + int'(RESTART_SPAN) - 1) return;
    if (|high_through) hit_corner(C_GUARD_RESTART_HIGH);
    restart_first = -1;
  endfunction

  // ===========================================================================
  // Load and resets
  // ===========================================================================
  logic [ROWS-1:0][COLS-1:0] disc_before;
  int                        edges_at[LOAD_SPAN];
  longint                    edges_in_span;
  int                        last_edges_crossing;
  int                        last_trigger_crossing;
  bit                        rst_before[2];
  bit                        other_seen[2];
  int                        reset_start[2];
  int                        access_due[2];
  bit                        traffic_at_start[2];
  bit          [15:0]        first_symbol;

  function automatic bit full_load();
    return real'(edges_in_span) >= FULL_LOAD * real'(ROWS * COLS) * real'(LOAD_SPAN);
  endfunction

  // Called once per crossing with the values that edge samples
  function automatic void crossing(int edge_index, logic rst_per_n, logic rst_bx_n,
                                   logic [ROWS-1:0][COLS-1:0] disc, logic [3:0] nibble);
    bit [3:0] pattern;
    bit [5:0] trig_id;
    bit       rst_now[2];
    int       leading;
    int       phase_before;

    // Command symbols, and errors written into the played stream
    phase_before = finder.phase;
    if (finder.push(edge_index, nibble, pattern, trig_id)) begin
      last_trigger_crossing = edge_index;
      for (int k = 0; k < 4; k++) if (pattern[k]) pending.trigger(int'({trig_id, 2'(k)}), edge_index);
    end
    if (finder.phase >= 0 && edge_index % 4 == finder.phase) begin
      take_symbol(edge_index, finder.window);

      // The held last nibble forms no codeword, so an invalid symbol counts
      // only once the stream goes on
      if (!is_codeword(finder.window)) invalid_pending = 1'b1;
      else if (invalid_pending) begin
        hit_bad(B_CMD_FLIPS);
        invalid_pending = 1'b0;
      end
    end
    if (phase_before >= 0 && finder.phase != phase_before) hit_bad(B_CMD_SLIP);

    // Leading edges over the last LOAD_SPAN crossings
    leading = $countones(disc & ~disc_before);
    disc_before = disc;
    edges_in_span += longint'(leading) - longint'(edges_at[edge_index%LOAD_SPAN]);
    edges_at[edge_index%LOAD_SPAN] = leading;
    if (leading > 0) last_edges_crossing = edge_index;

    // Resets: 0 is the matrix, 1 the periphery
    rst_now[0] = !rst_bx_n;
    rst_now[1] = !rst_per_n;
    for (int d = 0; d < 2; d++) begin
      if (rst_now[d] && !rst_before[d]) begin
        reset_start[d] = edge_index;
        other_seen[d] = rst_now[1-d];
        traffic_at_start[d] = edge_index - last_edges_crossing < TRAFFIC_SPAN &&
            edge_index - last_trigger_crossing < int'(LATENCY_MAX + TRAFFIC_SPAN);
      end
      if (rst_now[d]) other_seen[d] |= rst_now[1-d];
      if (!rst_now[d] && rst_before[d]) access_due[d] = edge_index;
    end

    // A periphery reset ends at its last low edge, or is held to the
    // seventh edge after its first, and restores GUARD_WINDOW to 4096
    if (rst_now[1]) guard_on = 1'b1;
    if (!rst_now[1] && rst_before[1]) begin
      watch_restart((edge_index > reset_start[1] + int'(RESET_HOLD) ? edge_index :
                     reset_start[1] + int'(RESET_HOLD)));
    end
    rst_before = rst_now;
    restart_sample(edge_index, rst_bx_n, disc);

    // Access in the first cycle after a reset: a pixel edge, or a command symbol
    if (access_due[0] == edge_index) reset_sample(0, |disc);
    if (access_due[1] >= 0) begin
      first_symbol = {first_symbol[11:0], nibble};
      if (edge_index == access_due[1] + 3) begin
        reset_sample(1, is_codeword(first_symbol) && first_symbol != SYM_IDLE &&
                     first_symbol != SYM_SYNC);
      end
    end
  endfunction

  function automatic void reset_sample(int domain, bit access);
    access_due[domain] = -1;
    if (other_seen[domain] || !traffic_at_start[domain] || reset_start[domain] < 16) return;
    reset_domain = domain;
    reset_access = access;
    resets_cg.sample();
  endfunction

  // ===========================================================================
  // Decoded events
  // ===========================================================================
  bit     decided_at[longint];
  bit     shared_hits[longint];
  bit     storm_seen;
  int     previous_id;

  // Crossing of a trigger from the BCID it reports and the BCR before it. The
  // trigger symbol ends TRIG_DELAY + bit - LATENCY edges after its crossing.
  function automatic int trigger_crossing(int last_edge, int bit_index, int bcid);
    int latest;
    int earliest;
    latest   = last_edge + TRIG_DELAY + bit_index - int'(LATENCY_MIN);
    earliest = last_edge + TRIG_DELAY + bit_index - int'(LATENCY_MAX);
    for (int i = bcr_edges.size() - 1; i >= 0; i--) begin
      for (int x = bcr_edges[i] + bcid; x <= latest; x += BCID_MOD) begin
        if (x >= earliest && (i == bcr_edges.size() - 1 || x < bcr_edges[i+1])) return x;
      end
    end
    return -1;
  endfunction

  function automatic longint key(int col, int row, int at);
    return (longint'(col) << 48) | (longint'(row) << 32) | longint'(at);
  endfunction

  function automatic bit masked_while_waiting(int col, int row, int hit_crossing, int decision);
    bit [27:0] word;
    int        dc;
    int        region_row;
    int        pixel;
    dc         = col / 2;
    region_row = row / 2;
    pixel      = col % 2 + 2 * (row % 2);
    foreach (mask_edge[i]) begin
      word = mask_word[i];
      if (mask_edge[i] <= hit_crossing || mask_edge[i] >= decision) continue;
      if (word[27:26] != 2'd0 || !word[4+pixel]) continue;
      if ((word[25] || int'(word[24:17]) == dc) && (word[16] || int'(word[15:8]) == region_row))
        return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic void take_event(event_parser parser);
    int       label;
    int       bcid;
    int       found;
    int       last_edge;
    int       x;
    int       latency;
    int       at;
    int       hits;
    int       evq_lost;
    // The trailer's hit and dropped counts are checked elsewhere
    /* verilator lint_off UNUSEDSIGNAL */
    int       counts;
    /* verilator lint_on UNUSEDSIGNAL */
    bit [F_COUNT-1:0] flags;
    string    text;

    void'($sscanf(parser.lines[0], "EVENT %d %d", label, bcid));
    text = parser.lines[parser.lines.size()-1];
    void'($sscanf(text, "END %d %d %d %h", counts, counts, evq_lost, flags));

    // Flags and the bad inputs they stand for
    for (int f = 0; f < F_COUNT; f++) begin
      if (flags[f]) begin
        flag = flag_e'(f);
        flags_cg.sample();
      end
    end
    if (flags[F_REJ_SPACING]) hit_bad(B_SPACING);
    if (flags[F_REJ_CAPACITY]) hit_bad(B_CAPACITY);
    if (flags[F_EVQ_OVF] || evq_lost > 0) hit_bad(B_EVQ_FULL);
    if (flags[F_STORM]) begin
      hit_bad(B_STORM);
      storm_seen = 1'b1;
    end
    hits = parser.hit_x.size();
    if (storm_seen && !flags[F_STORM] && hits > 0) hit_corner(C_STORM_THEN_NORMAL);

    // Trigger of the event, oldest first as the events leave in trigger order
    found = -1;
    foreach (pending.pending_label[i]) begin
      if (pending.pending_label[i] == label) begin
        found = i;
        break;
      end
    end
    if (found < 0) return;
    last_edge = pending.pending_edge[found];
    pending.event_done(label, last_edge);

    // Tag wrap at full load
    if (previous_id == 63 && label / 4 == 0 && hits > 0 && full_load()) hit_corner(C_TAG_WRAP);
    previous_id = label / 4;

    x = trigger_crossing(last_edge, label % 4, bcid);
    if (x < 0 || hits == 0) return;
    latency = last_edge + TRIG_DELAY + label % 4 - x;
    if (x >= int'(2 * TS_MOD) && full_load()) hit_corner(C_TS_WRAP);

    for (int f = 0; f + 1 < parser.frame_hits.size(); f++) begin
      at = x + f;
      for (int h = parser.frame_hits[f]; h < parser.frame_hits[f+1]; h++) begin
        int col;
        int row;
        longint here;
        col  = parser.hit_x[h];
        row  = parser.hit_y[h];
        here = key(col, row, at);

        // Shared by overlapping windows
        if (shared_hits.exists(here)) hit_corner(C_OVERLAP);
        shared_hits[here] = 1;

        // A hit of a region in the crossing that decides another of its hits
        if (decided_at.exists(key(col / 2, row / 2, at))) hit_corner(C_EXPIRY);
        decided_at[key(col / 2, row / 2, at + latency)] = 1'b1;

        if (masked_while_waiting(col, row, at, at + latency)) hit_corner(C_MASK_WAIT);
      end
    end
  endfunction

  // ===========================================================================
  // Control blocks and end of run
  // ===========================================================================
  function automatic void error_block(bit [3:0] kind);
    err_kind = int'(kind);
    errors_cg.sample();
    if (kind == 4'd1) hit_bad(B_NOISY);
    if (kind == 4'd2) hit_bad(B_STUCK);
  endfunction

  function automatic void finish(int flips, int slips);
    if (flips > 0) hit_bad(B_CMD_FLIPS);
    if (slips > 0) hit_bad(B_CMD_SLIP);
  endfunction

  initial begin
    in_frame              = 1'b0;
    invalid_pending       = 1'b0;
    disc_before           = '0;
    edges_in_span         = 0;
    last_edges_crossing   = -1000000;
    last_trigger_crossing = -1000000;
    rst_before            = '{1'b0, 1'b0};
    access_due            = '{-1, -1};
    first_symbol          = '0;
    storm_seen            = 1'b0;
    previous_id           = -1;
    guard_on              = 1'b1;
    restart_first         = -1;
    foreach (edges_at[i]) edges_at[i] = 0;
  end

endmodule
