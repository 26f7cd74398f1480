// =============================================================================
// tb_tx_pkg.sv : event encoder and lane transmitter for loopback
// =============================================================================

// Classes are named for what they model, not for the file.
/* verilator lint_off DECLFILENAME */

package tb_tx_pkg;

  import tb_event_pkg::FLAG_W;

  // ---------------------------------------------------------------------------
  // Event description
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [3:0]   frame;
    logic [5:0]   ccol;
    logic [5:0]   crow;
    logic [63:0]  map;
    logic [255:0] tot;
  } core_t;

  // Lint reports members read only through handles as unused
  /* verilator lint_off UNUSEDSIGNAL */
  class tx_event;
    int          label;
    int          bcid;
    int          trig_cnt;
    bit          tot_drop;
    int          frames;
    core_t       cores    [$];
    bit    [FLAG_W-1:0] flags;
    int          dropped;
    int          evq_lost;
  endclass
  /* verilator lint_on UNUSEDSIGNAL */

  // ===========================================================================
  // Event encoder
  // ===========================================================================
  class event_encoder;
    bit    bits[$];
    string lines[$];

    function void put(bit [31:0] value, int width);
      for (int i = width - 1; i >= 0; i--) bits.push_back(value[i]);
    endfunction

    function void exp_golomb(int value, int order);
      bit [31:0] shifted;
      int        width;
      shifted = 32'(value + (1 << order));
      width   = 0;
      for (int i = 0; i < 32; i++) begin
        if (shifted[i]) width = i + 1;
      end
      put('0, width - order - 1);
      put(shifted, width);
    endfunction

    function void pick(bit first, bit second);
      if (!second) put(0, 1);
      else if (!first) put(32'b10, 2);
      else put(32'b11, 2);
    endfunction

    function void child_mask(bit [3:0] mask);
      pick(mask[0] | mask[2], mask[1] | mask[3]);
      if (mask[0] | mask[2]) pick(mask[0], mask[2]);
      if (mask[1] | mask[3]) pick(mask[1], mask[3]);
    endfunction

    function bit [3:0] quadrants(bit [63:0] map, int x0, int y0, int side);
      bit [3:0] mask;
      int       half;
      half = side / 2;
      mask = '0;
      for (int i = 0; i < 4; i++) begin
        for (int y = 0; y < half; y++) begin
          for (int x = 0; x < half; x++) begin
            if (map[8*(y0+(i/2)*half+y)+x0+(i%2)*half+x]) mask[i] = 1'b1;
          end
        end
      end
      return mask;
    endfunction

    // Depth-first tree code, returns the pixels in tree order
    function void tree(bit [63:0] map, ref int order[$]);
      bit [3:0] mask8;
      bit [3:0] mask4;
      bit [3:0] mask2;
      int       x4;
      int       y4;
      int       x2;
      int       y2;
      mask8 = quadrants(map, 0, 0, 8);
      child_mask(mask8);
      for (int i = 0; i < 4; i++) begin
        if (!mask8[i]) continue;
        x4    = 4 * (i % 2);
        y4    = 4 * (i / 2);
        mask4 = quadrants(map, x4, y4, 4);
        child_mask(mask4);
        for (int j = 0; j < 4; j++) begin
          if (!mask4[j]) continue;
          x2    = x4 + 2 * (j % 2);
          y2    = y4 + 2 * (j / 2);
          mask2 = quadrants(map, x2, y2, 2);
          child_mask(mask2);
          for (int p = 0; p < 4; p++) begin
            if (mask2[p]) order.push_back(8 * (y2 + p / 2) + x2 + p % 2);
          end
        end
      end
    endfunction

    function void encode(tx_event ev);
      int core_index;
      int hits;
      int prev_col;
      int prev_row;
      int order[$];
      bits.delete();
      lines.delete();

      put(0, 1);
      put(32'(ev.tot_drop), 1);
      put(ev.label, 8);
      put(ev.bcid, 12);
      put(ev.trig_cnt, 16);
      lines.push_back($sformatf("EVENT %0d %0d %0d", ev.label, ev.bcid, ev.trig_cnt));

      hits       = 0;
      core_index = 0;
      for (int f = 0; f < ev.frames; f++) begin
        put(1, 1);
        lines.push_back($sformatf("FRAME %0d", f));
        prev_col = 0;
        prev_row = -1;
        while (core_index < ev.cores.size()) begin
          core_t core;
          core = ev.cores[core_index];
          if (int'(core.frame) != f) break;
          if (int'(core.ccol) == prev_col) begin
            put(1, 1);
            exp_golomb(int'(core.crow) - prev_row - 1, 1);
          end else begin
            put(32'b01, 2);
            exp_golomb(int'(core.ccol) - prev_col - 1, 0);
            exp_golomb(int'(core.crow), 1);
          end
          prev_col = int'(core.ccol);
          prev_row = int'(core.crow);
          order.delete();
          tree(core.map, order);
          foreach (order[k]) begin
            if (!ev.tot_drop) put(32'(core.tot[4*order[k]+:4]), 4);
            lines.push_back($sformatf(
                            "HIT %0d %0d %s",
                            8 * int'(core.ccol) + order[k] % 8,
                            8 * int'(core.crow) + order[k] / 8,
                            ev.tot_drop ? "-" : $sformatf(
                                "%0d", core.tot[4*order[k]+:4]
                            )
                            ));
            hits++;
          end
          core_index++;
        end
        put(32'b00, 2);
      end
      put(0, 1);

      if (ev.flags != '0 || ev.dropped != 0 || ev.evq_lost != 0) begin
        put(1, 1);
        put(32'(ev.flags), FLAG_W);
        put(ev.dropped, 16);
        put(ev.evq_lost, 16);
      end else begin
        put(0, 1);
      end
      lines.push_back($sformatf("END %0d %0d %0d %03h", hits, ev.dropped, ev.evq_lost, ev.flags));
    endfunction
  endclass

  // ===========================================================================
  // Four-lane transmitter
  // ===========================================================================
  class link_tx;
    int        align_period;
    int        ctrl_cap;
    bit        data         [$];
    bit [63:0] ctrl         [$];
    int        index;
    int        marker_count;
    int        last_ctrl    [4];
    bit [57:0] scrambled    [4];
    bit        lane_bits    [4] [$];
    int        data_blocks;

    function new(int marker_period, int cap);
      align_period = marker_period;
      ctrl_cap     = cap;
      data_blocks  = 0;
      reset();
    endfunction

    function void reset();
      data.delete();
      ctrl.delete();
      index        = 0;
      marker_count = 0;
      for (int l = 0; l < 4; l++) begin
        last_ctrl[l] = -1000000;
        scrambled[l] = '1;
        lane_bits[l].delete();
      end
    endfunction

    function void push_bits(bit stream[$]);
      foreach (stream[i]) data.push_back(stream[i]);
    endfunction

    // Closes a partial block with a 1 and random bits
    function void close_block();
      if (data.size() % 64 == 0) return;
      data.push_back(1'b1);
      while (data.size() % 64 != 0) data.push_back(1'($urandom()));
    endfunction

    function bit drained();
      return data.size() == 0 && ctrl.size() == 0;
    endfunction

    function void send(bit [1:0] lane, bit [1:0] header, bit [63:0] payload);
      bit s;
      lane_bits[lane].push_back(header[1]);
      lane_bits[lane].push_back(header[0]);
      for (int k = 63; k >= 0; k--) begin
        s               = payload[k] ^ scrambled[lane][38] ^ scrambled[lane][57];
        scrambled[lane] = {scrambled[lane][56:0], s};
        lane_bits[lane].push_back(s);
      end
    endfunction

    function void next_index();
      bit [63:0] payload;
      bit        marker;
      marker = (index == 0) || (align_period != 0 && index % align_period == 0);
      for (int l = 0; l < 4; l++) begin
        if (marker) begin
          payload        = '0;
          payload[63:56] = 8'h78;
          payload[55:52] = 4'(l);
          payload[51:36] = 16'(marker_count);
          send(2'(l), 2'b10, payload);
        end else if (ctrl.size() > 0 && (ctrl_cap <= 1 || index - last_ctrl[l] >= ctrl_cap)) begin
          send(2'(l), 2'b10, ctrl.pop_front());
          last_ctrl[l] = index;
        end else if (data.size() >= 64) begin
          for (int k = 63; k >= 0; k--) payload[k] = data.pop_front();
          send(2'(l), 2'b01, payload);
          data_blocks++;
        end else begin
          send(2'(l), 2'b10, {8'h1E, 56'h0});
        end
      end
      if (marker) marker_count++;
      index++;
    endfunction

    function bit [3:0][31:0] words();
      bit [3:0][31:0] word;
      while (lane_bits[0].size() < 32) next_index();
      for (int l = 0; l < 4; l++) begin
        for (int b = 31; b >= 0; b--) word[l][b] = lane_bits[l].pop_front();
      end
      return word;
    endfunction
  endclass

endpackage
