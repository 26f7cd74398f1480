// =============================================================================
// tb_cmd_pkg.sv : command code and trigger symbol finder
// =============================================================================

// Classes are named for what they model, not for the file.
/* verilator lint_off DECLFILENAME */

package tb_cmd_pkg;

  localparam bit [15:0] SYM_SYNC = 16'h04BF;
  localparam bit [15:0] SYM_IDLE = 16'h0213;
  localparam int SYNC_EDGES = 128;

  // Check-bit column of each data bit
  localparam bit [3:0] COLUMN[11] = '{
      4'b0011,
      4'b0101,
      4'b0110,
      4'b0111,
      4'b1001,
      4'b1010,
      4'b1011,
      4'b1100,
      4'b1101,
      4'b1110,
      4'b1111
  };

  function automatic bit [15:0] encode(bit [10:0] data);
    bit [ 3:0] check;
    bit [15:0] symbol;
    check = '0;
    for (int i = 0; i < 11; i++) begin
      if (data[i]) check ^= COLUMN[i];
    end
    symbol    = {data, check, 1'b0};
    symbol[0] = ^symbol;
    return symbol;
  endfunction

  function automatic bit is_codeword(bit [15:0] symbol);
    return encode(symbol[15:5]) == symbol;
  endfunction

  // ===========================================================================
  // Trigger finder on the sender's nibble stream
  // ===========================================================================
  class trigger_finder;
    bit [15:0] window;
    int        phase;
    int        triggers;

    function new();
      window   = '0;
      phase    = -1;
      triggers = 0;
    endfunction

    // Takes the nibble of one edge. A trigger symbol ending at this edge
    // returns its pattern and ID.
    function bit push(int edge_index, bit [3:0] nibble, output bit [3:0] pattern,
                      output bit [5:0] trig_id);
      window  = {window[11:0], nibble};
      pattern = '0;
      trig_id = '0;
      if (window == SYM_SYNC) phase = edge_index % 4;
      if (phase < 0 || edge_index % 4 != phase) return 1'b0;
      if (!is_codeword(window) || window[15] != 1'b1 || window[14:11] == '0) return 1'b0;
      pattern = window[14:11];
      trig_id = window[10:5];
      triggers++;
      return 1'b1;
    endfunction
  endclass

endpackage
