// =============================================================================
// tb_stim_player.sv : plays pixel, command and reset stimulus
// =============================================================================

module tb_stim_player
  import tb_cmd_pkg::*;
#(
    parameter int unsigned N_CCOL   = 2,
    parameter int unsigned N_CROW   = 2,
    parameter int unsigned TAG_BITS = 6,
    parameter int unsigned FT_BITS  = 3,
    parameter int unsigned DRIVE_PS = 5000
) (
    input  logic                              i_clk_bx,
    output logic [8*N_CROW-1:0][8*N_CCOL-1:0] o_disc,
    output logic [8*N_CROW-1:0][8*N_CCOL-1:0][2:0] o_ft,
    output logic [         3:0]               o_cmd,
    output logic                              o_rst_per_n,
    output logic                              o_rst_bx_n,
    output int                                o_last_edge,
    output logic                              o_done
);

  localparam int unsigned ROWS = 8 * N_CROW;
  localparam int unsigned COLS = 8 * N_CCOL;
  localparam int unsigned FT_DEFAULT = 3;

  int    file;
  string path;
  string pending[$];
  int    pending_edge;
  bit    have_pending;
  int    line_number;

  int    pulse_start[ROWS][COLS];
  int    pulse_end  [ROWS][COLS];
  int    pulse_bin  [ROWS][COLS];
  int    rst_per_end;
  int    rst_bx_end;
  int    keep_from;

  // ---------------------------------------------------------------------------
  // Line reader
  // ---------------------------------------------------------------------------
  function automatic void split(input string line, output string tokens[$]);
    string word = "";
    tokens.delete();
    for (int i = 0; i < line.len(); i++) begin
      byte c = line[i];
      if (c == " " || c == "\t" || c == "\n" || c == 8'd13) begin
        if (word.len() > 0) tokens.push_back(word);
        word = "";
      end else begin
        word = {word, string'(c)};
      end
    end
    if (word.len() > 0) tokens.push_back(word);
  endfunction

  task automatic fail(input string message);
    $display("FAIL stim %s line %0d: %s", path, line_number, message);
    $fatal(1, "stimulus error");
  endtask

  // Reads the next record into pending, skipping comments and blank lines
  task automatic read_record();
    string line;
    string tokens[$];
    have_pending = 1'b0;
    forever begin
      if ($feof(file)) break;
      line = "";
      if ($fgets(line, file) == 0) break;
      line_number++;
      split(line, tokens);
      if (tokens.size() == 0) continue;
      if (tokens[0].substr(0, 0) == "#") continue;
      if (tokens.size() < 2) fail($sformatf("short record '%s'", tokens[0]));
      pending      = tokens;
      pending_edge = tokens[1].atoi();
      have_pending = 1'b1;
      return;
    end
  endtask

  function automatic logic [2:0] gray(input int bin);
    return 3'(bin ^ (bin >> 1));
  endfunction

  // ---------------------------------------------------------------------------
  // Record actions
  // ---------------------------------------------------------------------------
  task automatic apply(input int edge_index);
    int        col;
    int        row;
    int        len;
    int        bin;
    int        phase;
    bit [15:0] symbol;
    while (have_pending && pending_edge <= edge_index) begin
      if (pending_edge < edge_index)
        fail($sformatf("record for edge %0d out of order", pending_edge));
      case (pending[0])
        "H": begin
          if (pending.size() != 5 && pending.size() != 6) fail("H needs 4 or 5 fields");
          col = pending[2].atoi();
          row = pending[3].atoi();
          len = pending[4].atoi();
          bin = (pending.size() == 6) ? pending[5].atoi() : 0;
          if (col < 0 || col >= COLS || row < 0 || row >= ROWS || len < 1) begin
            fail($sformatf("bad pixel pulse col %0d row %0d len %0d", col, row, len));
          end
          if (bin < 0 || bin >= (1 << FT_BITS)) fail($sformatf("fine-time bin %0d out of range", bin));

          // A pulse that joins the one before it has no leading edge of its own
          if (edge_index <= pulse_end[row][col] + 1) begin
            pulse_end[row][col] = (edge_index + len - 1 > pulse_end[row][col]) ?
                edge_index + len - 1 : pulse_end[row][col];
          end else begin
            pulse_start[row][col] = edge_index;
            pulse_end[row][col]   = edge_index + len - 1;
            pulse_bin[row][col]   = bin;
          end
        end
        "C": begin
          if (pending.size() != 3) fail("C needs 2 fields");
          if (keep_from >= 0) fail("C after K");
          o_cmd = 4'(pending[2].atohex());
        end
        "K": begin
          if (pending.size() != 2) fail("K needs 1 field");
          keep_from = edge_index;
        end
        "R": begin
          if (pending.size() != 4) fail("R needs 3 fields");
          len = pending[3].atoi();
          if (len < 1) fail("reset length below 1");
          if (pending[2] == "per") begin
            rst_per_end = edge_index + len - 1;
          end else if (pending[2] == "bx") begin
            rst_bx_end = edge_index + len - 1;
          end else begin
            fail($sformatf("unknown reset '%s'", pending[2]));
          end
        end
        "E": begin
          o_last_edge = edge_index;
          if (keep_from < 0 && o_cmd != '0 && is_codeword({4{o_cmd}})) begin
            $display("WARNING stim %s: the held nibble %h repeats as codeword %h after edge %0d",
                     path, o_cmd, {4{o_cmd}}, edge_index);
          end
        end
        default: fail($sformatf("unknown record '%s'", pending[0]));
      endcase
      read_record();
    end

    // Kept stream: SYNC every SYNC_EDGES edges from K, IDLE between
    if (keep_from >= 0) begin
      phase  = (edge_index - keep_from) % SYNC_EDGES;
      symbol = (phase < 4) ? SYM_SYNC : SYM_IDLE;
      o_cmd  = symbol[15-4*(phase%4)-:4];
    end

    o_rst_per_n = !(edge_index <= rst_per_end);
    o_rst_bx_n  = !(edge_index <= rst_bx_end);
    for (int r = 0; r < ROWS; r++) begin
      for (int c = 0; c < COLS; c++) begin
        o_disc[r][c] = (edge_index >= pulse_start[r][c]) && (edge_index <= pulse_end[r][c]);
        o_ft[r][c]   = gray(pulse_bin[r][c]);
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Header check and playback
  // ---------------------------------------------------------------------------
  initial begin
    int edge_index;

    o_disc      = '0;
    o_ft        = '0;
    o_cmd       = '0;
    o_rst_per_n = 1'b1;
    o_rst_bx_n  = 1'b1;
    o_last_edge = -1;
    o_done      = 1'b0;
    rst_per_end = -1;
    rst_bx_end  = -1;
    keep_from   = -1;
    line_number = 0;
    for (int r = 0; r < ROWS; r++) begin
      for (int c = 0; c < COLS; c++) begin
        pulse_start[r][c] = -1;
        pulse_end[r][c]   = -2;
        pulse_bin[r][c]   = 0;
      end
    end

    if (!$value$plusargs("stim=%s", path)) begin
      $display("FAIL stim: no +stim=<file>");
      $fatal(1, "no stimulus");
    end
    file = $fopen(path, "r");
    if (file == 0) begin
      $display("FAIL stim: cannot open %s", path);
      $fatal(1, "no stimulus");
    end

    read_record();
    if (!have_pending || pending[0] != "P" || (pending.size() != 4 && pending.size() != 5))
      fail("first record must be P");
    if (pending.size() == 4) pending.push_back($sformatf("%0d", FT_DEFAULT));
    if (pending[1].atoi() != N_CCOL || pending[2].atoi() != N_CROW || pending[3].atoi() != TAG_BITS ||
        pending[4].atoi() != FT_BITS) begin
      fail($sformatf(
           "case needs N_CCOL %s N_CROW %s TAG_BITS %s FT_BITS %s, testbench has %0d %0d %0d %0d",
           pending[1],
           pending[2],
           pending[3],
           pending[4],
           N_CCOL,
           N_CROW,
           TAG_BITS,
           FT_BITS
           ));
    end
    read_record();

    // Values for edge n are driven DRIVE_PS after edge n-1. Resets of edge 0
    // fall 1 ps after time 0, so the asynchronous assertion sees a real edge
    // whatever the initial state.
    #1ps;
    edge_index = 0;
    apply(edge_index);
    while (o_last_edge < 0) begin
      @(posedge i_clk_bx);
      #(DRIVE_PS * 1ps);
      edge_index++;
      apply(edge_index);
    end
    if (have_pending) fail("records after E");
    $fclose(file);

    // Pulses and resets that run past E still finish
    while (edge_index <= rst_per_end || edge_index <= rst_bx_end) begin
      @(posedge i_clk_bx);
      #(DRIVE_PS * 1ps);
      edge_index++;
      apply(edge_index);
    end
    o_done = 1'b1;
    forever begin
      @(posedge i_clk_bx);
      #(DRIVE_PS * 1ps);
      edge_index++;
      apply(edge_index);
    end
  end

endmodule
