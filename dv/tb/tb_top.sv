// =============================================================================
// tb_top.sv : top-level testbench of erc_top against expected files
// =============================================================================

module tb_top #(
    parameter int unsigned N_CCOL    = 2,
    parameter int unsigned N_CROW    = 2,
    parameter int unsigned TAG_BITS  = 6,
    parameter int unsigned EOC_GROUP = 8,
    parameter int unsigned FT_BITS   = 3
);

  import tb_link_pkg::*;
  import tb_event_pkg::*;
  import tb_check_pkg::*;
  import tb_cmd_pkg::*;

  localparam int unsigned ROWS = 8 * N_CROW;
  localparam int unsigned COLS = 8 * N_CCOL;
  localparam int unsigned FT_PORT_W = FT_BITS > 0 ? ROWS * COLS * FT_BITS : 1;
  localparam int unsigned SAMPLE_PS = 12500;
  localparam int unsigned MARGIN = 1000;
  localparam int unsigned WATCHDOG = 20000;
  localparam int unsigned MAX_CROSSINGS = 2000000;
  localparam real CROSSING_US = 0.025;

  // ===========================================================================
  // Models and design
  // ===========================================================================
  logic                      clk_per;
  logic                      clk_bx;
  logic [ROWS-1:0][COLS-1:0] stim_disc;
  logic [ROWS-1:0][COLS-1:0] disc;
  logic [ROWS-1:0][COLS-1:0][2:0] stim_ft;
  logic [ROWS-1:0][COLS-1:0][2:0] ft;
  logic [ FT_PORT_W-1:0]          ft_port;
  logic [ROWS-1:0][COLS-1:0] inj;
  logic                      cal;
  logic [     3:0]           stim_cmd;
  logic [     3:0]           cmd;
  logic                      rst_per_n;
  logic                      rst_bx_n;
  logic [     3:0][    31:0] lane;
  int                        last_edge;
  logic                      stim_done;
  int                        cal_count;
  int                        flips;
  int                        slips;

  tb_pll u_pll (
      .o_clk_per(clk_per),
      .o_clk_bx (clk_bx)
  );

  tb_stim_player #(
      .N_CCOL  (N_CCOL),
      .N_CROW  (N_CROW),
      .TAG_BITS(TAG_BITS),
      .FT_BITS (FT_BITS)
  ) u_player (
      .i_clk_bx   (clk_bx),
      .o_disc     (stim_disc),
      .o_ft       (stim_ft),
      .o_cmd      (stim_cmd),
      .o_rst_per_n(rst_per_n),
      .o_rst_bx_n (rst_bx_n),
      .o_last_edge(last_edge),
      .o_done     (stim_done)
  );

  tb_front_end #(
      .N_CCOL (N_CCOL),
      .N_CROW (N_CROW),
      .FT_BITS(FT_BITS)
  ) u_front_end (
      .i_clk_bx   (clk_bx),
      .i_stim_disc(stim_disc),
      .i_stim_ft  (stim_ft),
      .i_inj      (inj),
      .i_cal      (cal),
      .o_disc     (disc),
      .o_ft       (ft),
      .o_cal_count(cal_count)
  );

  // Flat fine-time port, pixel by pixel in the order of i_disc
  if (FT_BITS > 0) begin : g_ft
    always_comb begin
      for (int r = 0; r < ROWS; r++) begin
        for (int c = 0; c < COLS; c++) begin
          ft_port[(r*COLS+c)*FT_BITS+:FT_BITS] = ft[r][c][FT_BITS-1:0];
        end
      end
    end
  end else begin : g_no_ft
    assign ft_port = '0;
  end

  tb_cmd_cdr u_cdr (
      .i_clk_bx(clk_bx),
      .i_nibble(stim_cmd),
      .o_nibble(cmd),
      .o_flips (flips),
      .o_slips (slips)
  );

  erc_top #(
      .N_CCOL   (N_CCOL),
      .N_CROW   (N_CROW),
      .TAG_BITS (TAG_BITS),
      .EOC_GROUP(EOC_GROUP),
      .FT_BITS  (FT_BITS)
  ) u_dut (
      .i_clk_per  (clk_per),
      .i_clk_bx   (clk_bx),
      .i_rst_per_n(rst_per_n),
      .i_rst_bx_n (rst_bx_n),
      .i_disc     (disc),
      .i_ft       (ft_port),
      .o_inj      (inj),
      .o_cal      (cal),
      .i_cmd      (cmd),
      .o_lane     (lane)
  );

  tb_targets_cover #(
      .N_CCOL(N_CCOL),
      .N_CROW(N_CROW)
  ) u_cover ();

  // Power-up
  // The reset synchronizers clear at their first clock edge with the pin low,
  // so up to that edge the design's assertions would judge the random
  // power-up state. They are switched on after two crossings.
  initial begin
    $assertoff;
    repeat (2) @(posedge clk_bx);
    $asserton;
  end

  // ===========================================================================
  // Lane monitor and comparison
  // ===========================================================================
  link_rx        link;
  event_parser   parser;
  event_checker  event_check;
  line_checker   ctrl_check;
  block_checker  block_check;
  relation_checker relations;
  longint        readback[int];
  int            times_file;
  int            lane_file;
  latency_meter  latency;
  trigger_finder finder;
  string         case_name;
  string         out_dir;
  int            margin;
  int            watchdog;
  real           latency_limit;
  int            expected_events;
  int            expected_readbacks;
  bit            record_events;
  longint        event_bits;
  int            event_hits;

  task automatic fail(input string message);
    $display("FAIL top %s %s", case_name, message);
    if (event_check != null) event_check.close();
    if (ctrl_check != null) ctrl_check.close();
    if (block_check != null) block_check.close();
    $fatal(1, "top-level comparison failed");
  endtask

  function automatic int count_prefix(line_checker check, string prefix);
    int    count = 0;
    string head;
    foreach (check.expected[i]) begin
      head = check.expected[i].substr(0, prefix.len() - 1);
      if (head == prefix) count++;
    end
    return count;
  endfunction

  // Status and error blocks in arrival order against the model
  task automatic take_blocks();
    while (link.guard_blocks.size() > 0) begin
      bit [63:0] payload = link.guard_blocks.pop_front();
      if (payload[63:56] == BLK_ERR) begin
        u_cover.error_block(payload[55:52]);
        $display("[tb_top] error block kind %0d crossing count %0d payload %h", payload[55:52],
                 payload[51:36], payload);
      end
      if (!block_check.add(payload[63:56], payload[55:0])) fail(block_check.message);
    end
    link.error_payloads.delete();
  endtask

  function automatic string folder_of(string path);
    for (int i = path.len() - 1; i >= 0; i--) begin
      if (path[i] == "/") return path.substr(0, i - 1);
    end
    return ".";
  endfunction

  task automatic take_events(int crossing);
    longint first;
    int     skips;
    forever begin
      first = parser.position;
      skips = parser.fill_skips;
      if (!parser.decode(link)) break;
      u_cover.take_event(parser);

      // Encoded length from the start bit, after any fill skipped in this call
      if (parser.fill_skips > skips)
        first = (first / 64 + (longint'(parser.fill_skips) - longint'(skips))) * 64;
      event_bits += parser.last_bit + 1 - first;
      event_hits += parser.hit_x.size();

      // With +record_events the events are written for a later check and not compared here
      if (record_events) begin
        foreach (parser.lines[i]) $fdisplay(event_check.got_file, "%s", parser.lines[i]);
      end else if (!event_check.add(parser.lines)) begin
        fail(event_check.message);
      end
      latency.event_done(parser.label, link.crossing_of_data_bit(parser.last_bit));
      $fdisplay(times_file, "%0d %0d", parser.label, link.crossing_of_data_bit(parser.last_bit));
      link.release_data((parser.position / 64) * 64);
    end
    if (parser.error.len() > 0) fail($sformatf("crossing %0d: %s", crossing, parser.error));
  endtask

  task automatic take_readbacks();
    while (link.readbacks.size() > 0) begin
      rdbk_t rdbk = link.readbacks.pop_front();
      if (!ctrl_check.add($sformatf("RDBK %04h %08h", rdbk.addr, rdbk.data)))
        fail(ctrl_check.message);
      readback[int'(rdbk.addr)] = longint'(rdbk.data);
    end
  endtask

  task automatic summary(int crossing);
    int p999;
    int worst;
    p999  = latency.percentile(0.999);
    worst = latency.maximum();
    $display(
        "[tb_top] crossings %0d, data blocks %0d, markers %0d, idle %0d, status %0d, error %0d",
        crossing, link.data_blocks, link.markers, link.idle_blocks, link.status_blocks,
        link.error_blocks);
    $display("[tb_top] calibration strobes %0d, command bit flips %0d, slips %0d, fill skips %0d",
             cal_count, flips, slips, parser.fill_skips);
    if (p999 >= 0) begin
      $display(
          "LATENCY p99.9 %.3f us, max %.3f us, over %0d events (%0d trigger symbols, %0d skipped, %0d unmatched)",
          real'(p999) * CROSSING_US, real'(worst) * CROSSING_US, latency.samples.size(),
          finder.triggers, latency.skipped, latency.unmatched);
    end else begin
      $display("LATENCY no event matched to a trigger");
    end
    $display("BITS %0d event bits, %0d events, %0d pixel hits", event_bits, parser.events,
             event_hits);
    $display(
        "CHECKS %0d events (%0d in conservation mode, %0d short of the model, %0d optional absent), %0d readbacks, %0d %s",
        event_check.got_count, event_check.lossy_events, event_check.lossy_short, event_check.skipped,
        ctrl_check.got_count, block_check.got_count,
        $sformatf("blocks, %0d relations", relations.checked));
    if (latency_limit > 0.0) begin
      if (p999 < 0) fail("no latency sample for the latency limit");
      if (real'(p999) * CROSSING_US >= latency_limit) begin
        fail($sformatf(
             "99.9th percentile latency %.3f us is not under %.3f us",
             real'(p999) * CROSSING_US,
             latency_limit
             ));
      end
    end
  endtask

  initial begin
    string events_path;
    string ctrl_path;
    string text;
    int    crossing;
    int    sample_edge;
    int    finish_at;
    bit    reset_before;
    bit    reset_now;
    bit [3:0] pattern;
    bit [5:0] trig_id;

    // Options
    margin        = MARGIN;
    watchdog      = WATCHDOG;
    latency_limit = 0.0;
    if (!$value$plusargs("exp_events=%s", events_path)) fail("no +exp_events=<file>");
    if (!$value$plusargs("exp_ctrl=%s", ctrl_path)) fail("no +exp_ctrl=<file>");
    if (!$value$plusargs("out=%s", out_dir)) fail("no +out=<dir>");
    if (!$value$plusargs("case=%s", case_name)) begin
      case_name = out_dir;
      for (int i = out_dir.len() - 1; i >= 0; i--) begin
        if (out_dir[i] == "/") begin
          case_name = out_dir.substr(i + 1, out_dir.len() - 1);
          break;
        end
      end
    end
    void'($value$plusargs("margin=%d", margin));
    void'($value$plusargs("watchdog=%d", watchdog));
    if ($value$plusargs("latency_limit_us=%s", text)) latency_limit = text.atoreal();
    record_events = $test$plusargs("record_events");
    lane_file     = 0;
    if ($value$plusargs("lane_log=%s", text)) begin
      lane_file = $fopen(text, "w");
      if (lane_file == 0) fail($sformatf("cannot write %s", text));
    end
    event_bits    = 0;
    event_hits    = 0;

    link        = new();
    parser      = new(N_CCOL, N_CROW);
    latency     = new();
    finder      = new();
    event_check = new("events", events_path, {out_dir, "/got_events.txt"});
    ctrl_check  = new("ctrl", ctrl_path, {out_dir, "/got_ctrl.txt"});
    block_check = new({folder_of(events_path), "/blocks.txt"}, {out_dir, "/got_blocks.txt"});
    relations   = new({folder_of(events_path), "/relations.txt"});
    times_file  = $fopen({out_dir, "/got_times.txt"}, "w");
    if (event_check.message.len() > 0) fail(event_check.message);
    if (ctrl_check.message.len() > 0) fail(ctrl_check.message);
    if (block_check.message.len() > 0) fail(block_check.message);
    if (relations.message.len() > 0) fail(relations.message);
    expected_events    = event_check.expected_count();
    expected_readbacks = count_prefix(ctrl_check, "RDBK");
    if (expected_events + expected_readbacks == 0)
      fail("expected files hold no event and no readback");

    crossing     = -1;
    finish_at    = -1;
    reset_before = 1'b0;
    forever begin
      @(posedge clk_bx);
      crossing++;

      // Values that the next edge samples
      #(SAMPLE_PS * 1ps);
      sample_edge = crossing + 1;

      if (finder.push(sample_edge, stim_cmd, pattern, trig_id)) begin
        for (int k = 0; k < 4; k++) begin
          if (pattern[k]) latency.trigger(int'({trig_id, 2'(k)}), sample_edge);
        end
      end

      u_cover.crossing(sample_edge, rst_per_n, rst_bx_n, disc, stim_cmd);

      // Lanes carry zero words in periphery reset, and the receiver restarts
      reset_now = (rst_per_n == 1'b0);
      if (reset_before && reset_now && lane != '0) begin
        fail($sformatf(
             "crossing %0d: lane words %h %h %h %h in periphery reset",
             sample_edge,
             lane[0],
             lane[1],
             lane[2],
             lane[3]
             ));
      end
      reset_before = reset_now;
      if (lane_file != 0)
        $fdisplay(lane_file, "W %0d %h %h %h %h", sample_edge, lane[0], lane[1], lane[2], lane[3]);
      if (reset_now) begin
        link.reset();
        parser.reset();
      end else begin
        link.push_words(lane, sample_edge);
        if (link.error.len() > 0) fail(link.error);
        take_events(sample_edge);
        take_readbacks();
        take_blocks();
      end

      // End of run
      if (finish_at < 0 && stim_done && ctrl_check.complete() && block_check.complete() &&
          (record_events ? parser.events >= expected_events : event_check.complete())) begin
        finish_at = sample_edge + margin;
      end
      if (finish_at >= 0 && sample_edge >= finish_at) break;
      if ((last_edge >= 0 && sample_edge > last_edge + watchdog) || sample_edge > MAX_CROSSINGS) begin
        fail($sformatf(
             "watchdog at crossing %0d (last stimulus edge %0d): %s %s %s",
             sample_edge,
             last_edge,
             event_check.missing(),
             ctrl_check.missing(),
             block_check.missing()
             ));
      end
    end

    if (!record_events && !relations.run(readback, event_check, block_check))
      fail(relations.message);
    if (!record_events && !event_check.may_hits_complete()) fail(event_check.message);
    u_cover.finish(flips, slips);
    summary(finish_at);
    event_check.close();
    ctrl_check.close();
    block_check.close();
    if (lane_file != 0) $fclose(lane_file);
    if (record_events)
      $display("PASS top %s (%0d events recorded, %0d readbacks compared)", case_name,
               parser.events, expected_readbacks);
    else
      $display("PASS top %s (%0d events, %0d readbacks compared)", case_name, expected_events,
               expected_readbacks);
    $finish;
  end

endmodule
