// =============================================================================
// tb_stream_top.sv : STREAM top-level testbench against model files
// =============================================================================

module tb_stream_top #(
    parameter int unsigned N_CCOL    = 2,
    parameter int unsigned N_CROW    = 2,
    parameter int unsigned EOC_GROUP = 8,
    parameter int unsigned FT_BITS   = 3
);

  import tb_link_pkg::*;
  import tb_event_pkg::*;
  import tb_check_pkg::*;
  import tb_frame_pkg::*;

  localparam int unsigned ROWS = 8 * N_CROW;
  localparam int unsigned COLS = 8 * N_CCOL;
  localparam int unsigned FT_PORT_W = FT_BITS > 0 ? ROWS * COLS * FT_BITS : 1;
  localparam int unsigned SAMPLE_PS = 12500;
  localparam int unsigned MARGIN = 1000;
  localparam int unsigned WATCHDOG = 4000;
  localparam int unsigned STATUS_WINDOW = 24;
  localparam int unsigned MAX_CROSSINGS = 2000000;
  localparam real LINK_PAYLOAD = 4.0 * 32.0 * 64.0 / 66.0;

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
      .TAG_BITS(6),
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

  // Flat fine-time port in the pixel order of i_disc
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

  erc_stream_top #(
      .N_CCOL   (N_CCOL),
      .N_CROW   (N_CROW),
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
  link_rx              link;
  lane_rx              status_lanes    [4];
  frame_parser         parser;
  frame_checker        hit_check;
  line_checker         frame_check;
  line_checker         ctrl_check;
  string               case_name;
  string               out_dir;
  int                  margin;
  int                  watchdog;
  int                  got_frames_file;
  int                  lane_file;
  bit           [31:0] values          [int];
  bit           [31:0] balance_values  [int];
  string               errors_seen     [$];
  string               errors_expected [$];
  int                  status_checked;
  int                  first_frame_edge;
  int                  last_frame_now;

  task automatic fail(input string message);
    if (link != null && parser != null) begin
      $display("[tb_stream_top] at the failure: data blocks %0d, frames %0d, readbacks %0d, error blocks %0d",
               link.data_blocks, parser.frames, ctrl_check == null ? 0 : ctrl_check.got_count,
               link.error_blocks);
    end
    $display("FAIL stream %s %s", case_name, message);
    if (frame_check != null) frame_check.close();
    if (ctrl_check != null) ctrl_check.close();
    if (got_frames_file != 0) $fclose(got_frames_file);
    if (lane_file != 0) $fclose(lane_file);
    $fatal(1, "STREAM top-level comparison failed");
  endtask

  function automatic void read_errors(string path);
    int    file;
    string line;
    file = $fopen(path, "r");
    if (file == 0) return;
    forever begin
      if ($feof(file)) break;
      line = "";
      if ($fgets(line, file) == 0) break;
      line = tb_check_pkg::trim(line);
      if (line.len() == 0 || line.substr(0, 0) == "#") continue;
      errors_expected.push_back(line);
    end
    $fclose(file);
  endfunction

  // Error blocks are compared as a set, because the guard takes flagged
  // regions in an order that depends on readout timing
  function automatic string compare_errors();
    string seen[$];
    bit    used[$];
    seen = errors_seen;
    seen.sort();
    foreach (seen[i]) used.push_back(1'b0);
    foreach (errors_expected[k]) begin
      bit found = 1'b0;
      foreach (seen[i]) begin
        if (!used[i] && line_checker::same(errors_expected[k], seen[i])) begin
          used[i] = 1'b1;
          found   = 1'b1;
          break;
        end
      end
      if (!found) return $sformatf("error block '%s' expected and not seen", errors_expected[k]);
    end
    foreach (seen[i]) if (!used[i]) return $sformatf("error block '%s' not expected", seen[i]);
    return "";
  endfunction

  task automatic take_frames(int crossing);
    string lines[$];
    forever begin
      if (!parser.decode_frame(link)) break;
      parser.text(lines);
      foreach (lines[i]) $fdisplay(got_frames_file, "%s", lines[i]);
      foreach (lines[i]) begin
        if (hit_check.exact && !frame_check.add(lines[i])) begin
          foreach (lines[k]) $display("[tb_stream_top] crossing %0d decoded: %s", crossing, lines[k]);
          fail(frame_check.message);
        end
      end
      if (!hit_check.check(parser, crossing)) fail($sformatf("crossing %0d: %s", crossing, hit_check.error));
      if (first_frame_edge < 0) first_frame_edge = hit_check.edge_of(parser.crossing, crossing);
      last_frame_now = crossing;
      link.release_data((parser.position / 64) * 64);
    end
    if (parser.error.len() > 0) fail($sformatf("crossing %0d: %s", crossing, parser.error));
  endtask

  task automatic take_control(int crossing);
    while (link.readbacks.size() > 0) begin
      rdbk_t rdbk = link.readbacks.pop_front();
      values[int'(rdbk.addr)] = rdbk.data;
      if (!ctrl_check.add($sformatf("RDBK %04h %08h", rdbk.addr, rdbk.data)))
        fail(ctrl_check.message);
      if (ctrl_check.got_count == hit_check.balance_at) balance_values = values;
    end
    while (link.error_payloads.size() > 0) begin
      bit [63:0] payload = link.error_payloads.pop_front();
      errors_seen.push_back(error_line(payload));
      $display("[tb_stream_top] crossing %0d error block: %s", crossing, errors_seen[$]);
    end
  endtask

  // Status payloads from a second descrambler on the same words
  task automatic take_status(bit [3:0][31:0] words, int crossing);
    for (int l = 0; l < 4; l++) begin
      status_lanes[l].push_word(words[l], crossing);
      while (status_lanes[l].blocks.size() > 0) begin
        block_t blk = status_lanes[l].blocks.pop_front();
        if (!blk.ctrl || blk.payload[63:56] != BLK_STAT) continue;
        status_checked++;
        if (hit_check.exact && !hit_check.check_status(blk.payload, crossing, STATUS_WINDOW, 0))
          fail($sformatf("crossing %0d: %s", crossing, hit_check.error));
      end
    end
  endtask

  task automatic summary(int crossing);
    real    load;
    real    per_word;
    longint data_words;
    int     results;
    int     span;
    span = last_frame_now - first_frame_edge;
    load = span > 0 ? real'(parser.payload_bits) / (real'(span) * LINK_PAYLOAD) : 0.0;

    // A data block carries two 32-bit link words
    data_words = 2 * longint'(link.data_blocks);
    per_word   = data_words > 0 ? real'(hit_check.hits_seen) / real'(data_words) : 0.0;
    $display("[tb_stream_top] crossings %0d, data blocks %0d, markers %0d, idle %0d, status %0d, error %0d",
             crossing, link.data_blocks, link.markers, link.idle_blocks, link.status_blocks,
             link.error_blocks);
    $display("[tb_stream_top] frames %0d (%0d full headers, %0d increments, %0d late), %0d hits, fill skips %0d",
             parser.frames, parser.full_headers, parser.increments, hit_check.late_frames,
             hit_check.hits_seen, parser.fill_skips);
    $display("[tb_stream_top] calibration strobes %0d, command bit flips %0d, slips %0d",
             cal_count, flips, slips);
    $display("LOAD payload %0d bits over %0d crossings, %.2f %% of the link", parser.payload_bits,
             span, 100.0 * load);
    $display("LAG largest %0d crossings from a frame's crossing to its last bit (edge %0d)",
             hit_check.max_lag, hit_check.max_lag_edge);
    $display("WORDS %0d pixel hits in %0d data words, %.3f hits per link word, %0d late frames",
             hit_check.hits_seen, data_words, per_word, hit_check.late_frames);
    $display("FT %0d frames with fine time, %0d hit bins compared, %0d mode changes", hit_check.frames_with_ft,
             hit_check.bins_checked, hit_check.ft_switches);
    results = $fopen({out_dir, "/results.txt"}, "w");
    if (results != 0) begin
      $fdisplay(results, "case                  %s", case_name);
      $fdisplay(results, "frames                %0d", parser.frames);
      $fdisplay(results, "full headers          %0d", parser.full_headers);
      $fdisplay(results, "increment headers     %0d", parser.increments);
      $fdisplay(results, "late frames           %0d", hit_check.late_frames);
      $fdisplay(results, "pixel hits sent       %0d", hit_check.hits_seen);
      $fdisplay(results, "hits not sent         %0d", hit_check.unseen("drop") + hit_check.unseen("wipe") +
                hit_check.unseen("mask") + hit_check.unseen("lost") + hit_check.unseen("purge"));
      $fdisplay(results, "payload bits          %0d", parser.payload_bits);
      $fdisplay(results, "crossings             %0d", span);
      $fdisplay(results, "link load             %.2f %%", 100.0 * load);
      $fdisplay(results, "data words            %0d", data_words);
      $fdisplay(results, "hits per link word    %.3f", per_word);
      $fdisplay(results, "frames with fine time %0d", hit_check.frames_with_ft);
      $fdisplay(results, "hit bins compared     %0d", hit_check.bins_checked);
      $fdisplay(results, "largest lag           %0d crossings", hit_check.max_lag);
      $fdisplay(results, "status blocks checked %0d", status_checked);
      $fclose(results);
    end
  endtask

  initial begin
    string frames_path;
    string hits_path;
    string ctrl_path;
    string errors_path;
    string lane_path;
    string message;
    int    crossing;
    int    sample_edge;
    int    finish_at;
    bit    reset_before;
    bit    reset_now;

    // Options
    margin   = MARGIN;
    watchdog = WATCHDOG;
    if (!$value$plusargs("exp_frames=%s", frames_path)) fail("no +exp_frames=<file>");
    if (!$value$plusargs("exp_hits=%s", hits_path)) fail("no +exp_hits=<file>");
    if (!$value$plusargs("exp_ctrl=%s", ctrl_path)) fail("no +exp_ctrl=<file>");
    if (!$value$plusargs("exp_errors=%s", errors_path)) fail("no +exp_errors=<file>");
    if (!$value$plusargs("out=%s", out_dir)) fail("no +out=<dir>");
    if (!$value$plusargs("case=%s", case_name)) case_name = out_dir;
    void'($value$plusargs("margin=%d", margin));
    void'($value$plusargs("watchdog=%d", watchdog));
    lane_file = 0;
    if ($value$plusargs("lane_log=%s", lane_path)) begin
      lane_file = $fopen(lane_path, "w");
      if (lane_file == 0) fail($sformatf("cannot write %s", lane_path));
    end

    link    = new();
    parser  = new(N_CCOL, N_CROW);
    hit_check = new(hits_path);
    for (int l = 0; l < 4; l++) status_lanes[l] = new(l);
    if (hit_check.error.len() > 0) fail(hit_check.error);
    frame_check = new("frames", frames_path, "/dev/null");
    ctrl_check  = new("ctrl", ctrl_path, {out_dir, "/got_ctrl.txt"});
    if (frame_check.message.len() > 0) fail(frame_check.message);
    if (ctrl_check.message.len() > 0) fail(ctrl_check.message);
    if (hit_check.exact && frame_check.expected.size() == 0) fail("exact case with no expected frame");
    if (ctrl_check.expected.size() == 0) fail("no expected readback");
    read_errors(errors_path);
    got_frames_file = $fopen({out_dir, "/got_frames.txt"}, "w");
    if (got_frames_file == 0) fail("cannot write got_frames.txt");

    status_checked   = 0;
    first_frame_edge = -1;
    last_frame_now   = 0;
    crossing         = -1;
    finish_at        = -1;
    reset_before     = 1'b0;
    forever begin
      @(posedge clk_bx);
      crossing++;

      // Values that the next edge samples
      #(SAMPLE_PS * 1ps);
      sample_edge = crossing + 1;

      // Lanes carry zero words in periphery reset, and the receivers restart
      reset_now = (rst_per_n == 1'b0);
      if (reset_before && reset_now && lane != '0) begin
        fail($sformatf("crossing %0d: lane words %h %h %h %h in periphery reset", sample_edge,
                       lane[0], lane[1], lane[2], lane[3]));
      end
      reset_before = reset_now;
      if (lane_file != 0)
        $fdisplay(lane_file, "W %0d %h %h %h %h", sample_edge, lane[0], lane[1], lane[2], lane[3]);
      if (reset_now) begin
        link.reset();
        parser.restart();
        hit_check.restart();
        for (int l = 0; l < 4; l++) status_lanes[l].reset();
      end else begin
        link.push_words(lane, sample_edge);
        if (link.error.len() > 0) fail(link.error);
        take_frames(sample_edge);
        take_control(sample_edge);
        take_status(lane, sample_edge);
      end

      // End of run
      if (finish_at < 0 && stim_done && hit_check.sent_complete() && ctrl_check.complete() &&
          (!hit_check.exact || frame_check.complete())) begin
        finish_at = sample_edge + margin;
      end
      if (finish_at >= 0 && sample_edge >= finish_at) break;
      if ((last_edge >= 0 && sample_edge > last_edge + watchdog) || sample_edge > MAX_CROSSINGS) begin
        fail($sformatf("watchdog at crossing %0d (last stimulus edge %0d): %s %s %s", sample_edge,
                       last_edge, hit_check.missing(), frame_check.missing(), ctrl_check.missing()));
      end
    end

    // Final checks
    // A case that clears the counters balances its drops at an earlier read
    if (hit_check.balance_at < 0) balance_values = values;
    if (!hit_check.finish(balance_values, 1'b1)) fail(hit_check.error);
    message = compare_errors();
    if (message.len() > 0) fail(message);
    summary(finish_at);
    frame_check.close();
    ctrl_check.close();
    $fclose(got_frames_file);
    if (lane_file != 0) $fclose(lane_file);
    $display("PASS stream %s (%0d frames, %0d hits, %0d bins, %0d readbacks, %0d error blocks compared)",
             case_name, parser.frames, hit_check.hits_seen, hit_check.bins_checked, ctrl_check.got_count,
             errors_expected.size());
    $finish;
  end

endmodule
