// =============================================================================
// tb_stream_lanes.sv : STREAM frame decoder against model lane words
// =============================================================================

module tb_stream_lanes #(
    parameter int unsigned N_CCOL = 2,
    parameter int unsigned N_CROW = 2
);

  import tb_link_pkg::*;
  import tb_event_pkg::*;
  import tb_check_pkg::*;
  import tb_frame_pkg::*;

  link_rx       link;
  frame_parser  parser;
  frame_checker hit_check;
  line_checker  frame_check;
  line_checker  ctrl_check;
  bit    [31:0] values[int];

  // Two frames written by hand from the frame format: a full header with
  // pixel 0,0 (ToT 5), then an increment header with pixel 9,9 (ToT 3)
  localparam string EXAMPLE_BITS = {
    "0", "0", "0", "0000000001100100", "000000000111", "0000",
    "1", "000000", "000000", "00", "00", "00", "0101", "0",
    "0", "1", "1",
    "1", "000001", "000001", "00", "00", "1010", "0011", "0"
  };

  // The same frames with fine time: a full header with options (3 bits),
  // bin 6 after ToT 5, then an increment header that keeps the options,
  // bin 1 after ToT 3
  localparam string FINE_TIME_BITS = {
    "0", "1", "00000000", "0011", "0", "0000000001100100", "000000000111", "0000",
    "1", "000000", "000000", "00", "00", "00", "0101", "110", "0",
    "0", "1", "1",
    "1", "000001", "000001", "00", "00", "1010", "0011", "001", "0"
  };

  // Full header with a reserved option bit set
  localparam string BAD_OPTION_BITS = {
    "0", "1", "00000000", "0111", "0", "0000000001100100", "000000000111", "0000", "0"
  };

  task automatic fail(input string message);
    $display("FAIL stream-lanes %s", message);
    $fatal(1, "STREAM lane loopback failed");
  endtask

  // Text of the first frames of a bit string, joined with ';'
  function automatic string example_text(frame_parser example, link_rx source, string bits, int count);
    string lines[$];
    string seen;
    for (int i = 0; i < bits.len(); i++) source.data.push_back(bits[i] == "1");
    seen = "";
    for (int f = 0; f < count; f++) begin
      if (!example.decode_frame(source)) return $sformatf("frame %0d not decoded", f);
      example.text(lines);
      foreach (lines[i]) seen = {seen, lines[i], ";"};
    end
    return seen;
  endfunction

  task automatic worked_example();
    link_rx      source;
    frame_parser example;
    string       seen;
    source  = new();
    example = new(2, 2);
    seen    = example_text(example, source, EXAMPLE_BITS, 0);
    for (int i = EXAMPLE_BITS.len(); i % 64 != 0; i++) source.data.push_back(1'b1);
    seen = example_text(example, source, "", 2);
    if (seen != "FRAME 100 7 0;HIT 0 0 5;FRAME 101 8 0;HIT 9 9 3;")
      fail($sformatf("worked example decodes as '%s'", seen));
    if (example.decode_frame(source) || example.fill_skips != 1)
      fail("fill after the worked example is not skipped");

    // Fine time, and an option field that must be refused
    source  = new();
    example = new(2, 2);
    seen    = example_text(example, source, FINE_TIME_BITS, 2);
    if (seen != "FRAME 100 7 0 3;HIT 0 0 5 6;FRAME 101 8 0 3;HIT 9 9 3 1;")
      fail($sformatf("fine-time example decodes as '%s'", seen));
    source  = new();
    example = new(2, 2);
    void'(example_text(example, source, BAD_OPTION_BITS, 0));
    if (example.decode_frame(source) || example.error.len() == 0)
      fail("a reserved option bit is not reported");

    // A 32nd increment header in a row breaks the full-header period
    source  = new();
    example = new(2, 2);
    for (int f = 0; f <= 32; f++) begin
      string bits = {f == 0 ? {"00", "0", "0000000001100100", "000000000111", "0000"} : "011",
                     "1", "000000", "000000", "000000", "0101", "0"};
      for (int i = 0; i < bits.len(); i++) source.data.push_back(bits[i] == "1");
    end
    for (int f = 0; f < 32; f++) begin
      if (!example.decode_frame(source)) fail($sformatf("increment frame %0d not decoded", f));
    end
    if (example.decode_frame(source) || example.error.len() == 0)
      fail("a 32nd increment header in a row is not reported");
  endtask

  // Frames of a model lane file against their text. Returns the first
  // difference, or an empty string when every expected line was seen.
  function automatic string play_frames(string lanes_path, string frames_path);
    link_rx      source;
    frame_parser reader;
    line_checker check;
    string       lines [$];
    string       message;
    int          file;
    int          crossing;
    bit   [3:0][31:0] words;
    check = new("flag frames", frames_path, "/dev/null");
    if (check.message.len() > 0) return check.message;
    source  = new();
    reader  = new(2, 2);
    message = "";
    file    = $fopen(lanes_path, "r");
    if (file == 0) return $sformatf("cannot open %s", lanes_path);
    while (next_words(file, crossing, words, message)) begin
      source.push_words(words, crossing);
      message = source.error;
      while (message.len() == 0 && reader.decode_frame(source)) begin
        reader.text(lines);
        foreach (lines[i]) begin
          if (!check.add(lines[i])) begin
            message = check.message;
            break;
          end
        end
        source.release_data((reader.position / 64) * 64);
      end
      if (message.len() == 0) message = reader.error;
      if (message.len() == 0 && source.readbacks.size() > 0) message = "readback in the flag vector";
      if (message.len() > 0) break;
    end
    $fclose(file);
    if (message.len() == 0 && !check.complete()) message = check.missing();
    return message;
  endfunction

  // Model lanes with bcid_err alone and with the other flags, then a copy in
  // which one bcid_err bit is cleared and which must fail on that frame
  task automatic flag_vectors();
    string folder;
    string message;
    folder = "dv/tests/cases/flags";
    void'($value$plusargs("flag_dir=%s", folder));
    message = play_frames({folder, "/stream_lanes.txt"}, {folder, "/stream_frames.txt"});
    if (message.len() > 0) fail({"flag vector: ", message});
    message = play_frames({folder, "/stream_lanes_fault.txt"}, {folder, "/stream_frames.txt"});
    if (message.len() < 17 || message.substr(0, 15) != "flag frames line")
      fail({"flag vector fault not found as a frame difference: ", message});
    $display("[stream-lanes] flag vector passes, its fault is found: %s", message);
  endtask

  initial begin
    string           lanes_path;
    string           frames_path;
    string           hits_path;
    string           ctrl_path;
    string           line;
    string           lines  [$];
    int              file;
    int              crossing;
    int              fields;
    bit [3:0][31:0]  words;
    rdbk_t           rdbk;

    if (!$value$plusargs("lanes=%s", lanes_path)) fail("no +lanes=<file>");
    if (!$value$plusargs("exp_frames=%s", frames_path)) fail("no +exp_frames=<file>");
    if (!$value$plusargs("exp_hits=%s", hits_path)) fail("no +exp_hits=<file>");
    if (!$value$plusargs("exp_ctrl=%s", ctrl_path)) fail("no +exp_ctrl=<file>");
    worked_example();
    flag_vectors();
    link        = new();
    parser      = new(N_CCOL, N_CROW);
    hit_check     = new(hits_path);
    frame_check = new("frames", frames_path, "/dev/null");
    ctrl_check  = new("ctrl", ctrl_path, "/dev/null");
    if (hit_check.error.len() > 0) fail(hit_check.error);
    if (frame_check.message.len() > 0) fail(frame_check.message);
    if (ctrl_check.message.len() > 0) fail(ctrl_check.message);

    file = $fopen(lanes_path, "r");
    if (file == 0) fail($sformatf("cannot open %s", lanes_path));
    forever begin
      if ($feof(file)) break;
      line = "";
      if ($fgets(line, file) == 0) break;
      if (line.len() < 2 || line.substr(0, 1) != "W ") continue;
      fields = $sscanf(line, "W %d %h %h %h %h", crossing, words[0], words[1], words[2], words[3]);
      if (fields != 5) fail($sformatf("bad line '%s'", line));
      link.push_words(words, crossing);
      if (link.error.len() > 0) fail(link.error);
      forever begin
        if (!parser.decode_frame(link)) break;
        parser.text(lines);
        foreach (lines[i]) begin
          if (hit_check.exact && !frame_check.add(lines[i])) fail(frame_check.message);
        end
        if (!hit_check.check(parser, crossing)) fail($sformatf("crossing %0d: %s", crossing, hit_check.error));
        link.release_data((parser.position / 64) * 64);
      end
      if (parser.error.len() > 0) fail(parser.error);
      while (link.readbacks.size() > 0) begin
        rdbk = link.readbacks.pop_front();
        values[int'(rdbk.addr)] = rdbk.data;
        if (!ctrl_check.add($sformatf("RDBK %04h %08h", rdbk.addr, rdbk.data)))
          fail(ctrl_check.message);
      end
    end
    $fclose(file);

    // The model's lanes send every hit on time
    if (!hit_check.finish(values, 1'b0)) fail(hit_check.error);
    if (hit_check.exact && !frame_check.complete()) fail(frame_check.missing());
    if (!ctrl_check.complete()) fail(ctrl_check.missing());
    if (parser.frames == 0) fail("no frame decoded");
    $display("PASS stream-lanes %s (%0d frames, %0d full headers, %0d increments, %0d hits, %0d bins)",
             lanes_path, parser.frames, parser.full_headers, parser.increments, hit_check.hits_seen,
             hit_check.bins_checked);
    $finish;
  end

endmodule
