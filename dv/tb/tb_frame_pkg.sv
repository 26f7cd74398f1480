// =============================================================================
// tb_frame_pkg.sv : STREAM frame decoder and hit conservation checker
// =============================================================================

// Classes are named for what they model, not for the file.
/* verilator lint_off DECLFILENAME */

package tb_frame_pkg;

  import tb_link_pkg::*;
  import tb_event_pkg::*;

  localparam int unsigned BX_MOD = 65536;
  localparam int unsigned FRAME_DELTA_MAX = 255;
  localparam int unsigned FRAME_FULL_PERIOD = 32;
  localparam int unsigned BCID_MOD = 4096;
  localparam int unsigned FRAME_FLAG_W = 4;
  localparam int unsigned FLAG_LATE = 4;
  localparam int unsigned FLAG_HITS_LOST = 1;
  localparam int unsigned OPTION_ZEROS = 8;
  localparam int unsigned OPTION_W = 4;
  localparam int unsigned FT_MAX = 3;
  // Region entries in one late frame, the sorter's group size
  localparam int unsigned LATE_REGIONS = 16;

  // ===========================================================================
  // Frame decoder over the link data stream
  // ===========================================================================
  class frame_parser extends event_parser;
    // Last decoded frame
    int     crossing;
    int     bcid;
    int     flags;
    bit     tot_drop;
    int     ft_bits;
    bit     increment;
    int     hit_bin      [$];
    longint frame_bits;
    int     frames;
    int     full_headers;
    int     increments;
    longint payload_bits;

    // Header state of the previous frame
    bit     have_previous;
    int     since_full;
    int     previous_crossing;
    int     previous_bcid;
    bit     previous_tot_drop;
    int     previous_ft_bits;

    function new(int core_cols, int core_rows);
      super.new(core_cols, core_rows);
      frames       = 0;
      full_headers = 0;
      increments   = 0;
      payload_bits = 0;
      restart();
    endfunction

    // Periphery reset: the next frame must carry a full header
    function void restart();
      reset();
      have_previous = 1'b0;
      since_full    = 0;
    endfunction

    // Returns 1 when a whole frame was decoded. Returns 0 when the stream ends
    // first, and the same frame is decoded again with more data.
    function bit decode_frame(link_rx link);
      longint   start;
      int       core_col;
      int       core_row;
      int       zeros;
      int       first;
      bit [OPTION_W-1:0] options;

      short = 1'b0;
      hit_x.delete();
      hit_y.delete();
      hit_tot.delete();
      hit_bin.delete();

      // Fill up to the next block
      forever begin
        cursor = position;
        if (read(link, 1) == 0) break;
        if (short) return 1'b0;
        position = (position / 64 + 1) * 64;
        fill_skips++;
      end
      if (short) return 1'b0;
      start = position;

      // Header. Eight zeros after a 1 start the full header with options,
      // because EG0(delta - 1) has at most seven leading zeros.
      increment = read(link, 1) != 0;
      ft_bits   = 0;
      if (increment) begin
        zeros = 0;
        while (!short && zeros < OPTION_ZEROS && read(link, 1) == 0) zeros++;
        if (short) return 1'b0;
        if (zeros == OPTION_ZEROS) begin
          increment = 1'b0;
          options   = OPTION_W'(read(link, OPTION_W));
          if (short) return 1'b0;
          if (options[3:2] != '0 || options[1:0] == '0) begin
            error = $sformatf("full header at bit %0d with option field %b", start, options);
            return 1'b0;
          end
          ft_bits = int'(options[1:0]);
        end
      end
      if (increment) begin
        int delta;
        if (!have_previous) begin
          error = $sformatf("increment header at bit %0d with no full header before it", start);
          return 1'b0;
        end
        if (since_full >= FRAME_FULL_PERIOD - 1) begin
          error = $sformatf("increment header at bit %0d after %0d increments", start, since_full);
          return 1'b0;
        end
        delta    = (1 << zeros) | int'(read(link, zeros));
        crossing = (previous_crossing + delta) % BX_MOD;
        bcid     = (previous_bcid + ((crossing - previous_crossing + BX_MOD) % BX_MOD)) % BCID_MOD;
        tot_drop = previous_tot_drop;
        ft_bits  = previous_ft_bits;
        flags    = 0;
      end else begin
        tot_drop = read(link, 1) != 0;
        crossing = int'(read(link, 16));
        bcid     = int'(read(link, 12));
        flags    = int'(read(link, FRAME_FLAG_W));
      end
      if (short) return 1'b0;

      // Core records with absolute addresses
      forever begin
        if (short || read(link, 1) == 0) break;
        core_col = int'(read(link, 6));
        core_row = int'(read(link, 6));
        if (short) return 1'b0;
        if (core_col >= n_ccol || core_row >= n_crow) begin
          error = $sformatf("core address %0d %0d outside the matrix in the frame of crossing %0d",
                            core_col, core_row, crossing);
          return 1'b0;
        end
        // Tree first, then ToT and fine time of each pixel in tree order
        first = hit_x.size();
        void'(read_core(link, core_col, core_row, 1'b1));
        for (int k = first; k < hit_x.size(); k++) begin
          if (!tot_drop) hit_tot[k] = int'(read(link, 4));
          hit_bin.push_back(ft_bits > 0 ? int'(read(link, ft_bits)) : -1);
        end
        if (short) return 1'b0;
      end
      if (short) return 1'b0;

      // Commit
      if (increment) begin
        increments++;
        since_full++;
      end else begin
        full_headers++;
        since_full = 0;
      end
      have_previous     = 1'b1;
      previous_crossing = crossing;
      previous_bcid     = bcid;
      previous_tot_drop = tot_drop;
      previous_ft_bits  = ft_bits;
      frame_bits        = cursor - start;
      payload_bits += frame_bits;
      last_bit = cursor - 1;
      position = cursor;
      frames++;
      return 1'b1;
    endfunction

    // Text form with HIT lines sorted by column, then row
    function void text(output string out[$]);
      int order[$];
      int key  [$];
      string ft;
      out.delete();
      ft = ft_bits > 0 ? $sformatf(" %0d", ft_bits) : "";
      out.push_back($sformatf("FRAME %0d %0d %0h%s", crossing, bcid, flags, ft));
      foreach (hit_x[i]) begin
        order.push_back(i);
        key.push_back(hit_x[i] * 65536 + hit_y[i]);
      end
      order.sort() with (key[item]);
      foreach (order[k]) begin
        int i = order[k];
        ft = hit_bin[i] >= 0 ? $sformatf(" %0d", hit_bin[i]) : "";
        if (hit_tot[i] < 0) out.push_back($sformatf("HIT %0d %0d -%s", hit_x[i], hit_y[i], ft));
        else out.push_back($sformatf("HIT %0d %0d %0d%s", hit_x[i], hit_y[i], hit_tot[i], ft));
      end
    endfunction
  endclass

  // ===========================================================================
  // Every stimulus hit once, in the frame of its own crossing
  // ===========================================================================
  class frame_checker;
    // Stimulus from hits.txt. Lint reports members read only through
    // handles as unused.
    /* verilator lint_off UNUSEDSIGNAL */
    bit          exact;
    /* verilator lint_on UNUSEDSIGNAL */
    int          hit_index       [string];
    int          hit_edge        [$];
    int          hit_tot         [$];
    string       hit_fate        [$];
    bit          hit_seen        [$];
    int          hit_bin         [$];
    int          span_pixel      [string];
    int          span_first      [$];
    int          span_last       [$];
    int          span_hit        [$];
    int          ft_bits;
    string       x_mode          [int];
    string       x_bcid          [int];
    int          x_may           [int];
    int          x_must          [int];
    int          epoch_first     [$];
    int          epoch_offset    [$];
    int          late_min;
    int          balance_at;
    string       balance         [$];

    // Seen so far
    int          frames;
    int          late_frames;
    int          late_entries;
    int          epoch_frames;
    int          epoch_late;
    int          flagged         [$];
    int          last_normal;
    bit          have_normal;
    int          max_lag;
    int          hits_seen;
    int          bins_checked;
    int          frames_with_ft;
    int          ft_switches;
    int          ft_switch_count;
    bit          bins_all;
    int          previous_ft;
    /* verilator lint_off UNUSEDSIGNAL */
    int          max_lag_edge;
    string       error;
    /* verilator lint_on UNUSEDSIGNAL */

    function new(string path);
      int    file;
      int    line_number;
      string line;
      string tokens[$];
      exact        = 1'b0;
      late_min     = 0;
      balance_at   = -1;
      frames       = 0;
      late_frames  = 0;
      late_entries = 0;
      restart();
      have_normal  = 1'b0;
      max_lag      = 0;
      hits_seen    = 0;
      bins_checked = 0;
      frames_with_ft = 0;
      ft_switches  = 0;
      ft_switch_count = -1;
      bins_all     = 1'b0;
      previous_ft  = -1;
      ft_bits      = -1;
      line_number  = 0;
      file         = $fopen(path, "r");
      if (file == 0) begin
        error = $sformatf("cannot open %s", path);
        return;
      end
      forever begin
        if ($feof(file)) break;
        line = "";
        if ($fgets(line, file) == 0) break;
        line_number++;
        split(line, tokens);
        if (tokens.size() == 0 || tokens[0].substr(0, 0) == "#") continue;
        if (!well_formed(tokens)) begin
          error = $sformatf("%s line %0d: bad record '%s'", path, line_number, line);
          break;
        end
        case (tokens[0])
          "MODE": exact = tokens[1] == "exact";
          "FT_BITS": ft_bits = tokens[1].atoi();
          "FT_SWITCHES": ft_switch_count = tokens[1].atoi();
          "BINS_ALL": bins_all = 1'b1;
          "EPOCH": begin
            epoch_first.push_back(tokens[1].atoi());
            epoch_offset.push_back(tokens[2].atoi());
          end
          "X": begin
            x_bcid[tokens[1].atoi()] = tokens[2];
            x_may[tokens[1].atoi()]  = tokens[3].atohex();
            x_must[tokens[1].atoi()] = tokens[4].atohex();
            x_mode[tokens[1].atoi()] = tokens[5];
          end
          "HIT": begin
            hit_index[$sformatf("%s %s %s", tokens[1], tokens[2], tokens[3])] = hit_edge.size();
            hit_edge.push_back(tokens[1].atoi());
            hit_tot.push_back(tokens[4] == "-" ? -1 : tokens[4].atoi());
            hit_fate.push_back(tokens[5]);
            hit_seen.push_back(1'b0);
            hit_bin.push_back(tokens[6].atoi());
          end
          // The hit of SPAN <edge> <col> <row> may come in the frame of any
          // crossing from <first> to <last>
          "SPAN": begin
            string key = $sformatf("%s %s %s", tokens[1], tokens[2], tokens[3]);
            if (!hit_index.exists(key)) begin
              error = $sformatf("%s line %0d: span of no hit '%s'", path, line_number, line);
              break;
            end
            span_pixel[$sformatf("%s %s", tokens[2], tokens[3])] = span_hit.size();
            span_hit.push_back(hit_index[key]);
            span_first.push_back(tokens[4].atoi());
            span_last.push_back(tokens[5].atoi());
          end
          "LATE_MIN": late_min = tokens[1].atoi();
          "BALANCE_AT": balance_at = tokens[1].atoi();
          default: balance.push_back(line);
        endcase
      end
      $fclose(file);
      if (error.len() == 0 && epoch_first.size() == 0) error = $sformatf("%s has no EPOCH", path);
      if (error.len() == 0 && hit_edge.size() == 0) error = $sformatf("%s has no hit", path);
      if (error.len() == 0 && (ft_bits < 0 || ft_bits > FT_MAX))
        error = $sformatf("%s gives no fine-time width", path);
    endfunction

    // Field count of every record
    static function bit well_formed(string tokens[$]);
      case (tokens[0])
        "MODE", "LATE_MIN", "LATE_COUNT", "FRAME_COUNT", "BALANCE_AT", "FT_BITS", "FT_SWITCHES":
        return tokens.size() == 2;
        "BINS_ALL": return tokens.size() == 1;
        "EPOCH": return tokens.size() == 3;
        "X": return tokens.size() == 6;
        "HIT": return tokens.size() == 7;
        "SPAN": return tokens.size() == 6;
        "ACCOUNT": return tokens.size() >= 2 && tokens[tokens.size()-2] == "ENTRIES";
        "ACCEPT": return tokens.size() == 5;
        default: return 1'b0;
      endcase
    endfunction

    static function void split(input string line, output string tokens[$]);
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

    // Periphery reset: the sorter counters start again
    function void restart();
      epoch_frames = 0;
      epoch_late   = 0;
    endfunction

    // Crossing count of an edge, and the edge of a count seen at edge now
    function int epoch_of(int edge_index);
      int found = -1;
      foreach (epoch_first[i]) if (epoch_first[i] <= edge_index) found = i;
      return found;
    endfunction

    function int count_of(int edge_index);
      int e = epoch_of(edge_index);
      return (edge_index + epoch_offset[e] + BX_MOD * 4) % BX_MOD;
    endfunction

    function int edge_of(int crossing, int now);
      int e;
      int back;
      e = epoch_of(now);
      if (e < 0) return -1;
      back = (count_of(now) - crossing + BX_MOD) % BX_MOD;
      return now - back;
    endfunction

    // =========================================================================
    // One decoded frame
    // =========================================================================
    function bit check(frame_parser frame, int now);
      int    edge_index;
      string key;
      int    index;

      frames++;
      epoch_frames++;
      edge_index = edge_of(frame.crossing, now);
      if (edge_index < 0 || epoch_of(edge_index) != epoch_of(now)) begin
        error = $sformatf("frame of crossing %0d seen at edge %0d has no crossing of this reset epoch at or before it",
                          frame.crossing, now);
        return 1'b0;
      end
      if (!x_may.exists(edge_index)) begin
        error = $sformatf("frame of crossing %0d (edge %0d) has no stimulus hit", frame.crossing,
                          edge_index);
        return 1'b0;
      end
      if (x_bcid[edge_index] != "*" && x_bcid[edge_index].atoi() != frame.bcid) begin
        error = $sformatf("frame of crossing %0d (edge %0d) has BCID %0d, expected %s",
                          frame.crossing, edge_index, frame.bcid, x_bcid[edge_index]);
        return 1'b0;
      end
      if ((frame.flags & ~x_may[edge_index]) != 0 || (frame.flags & x_must[edge_index]) != x_must[edge_index]) begin
        error = $sformatf("frame of crossing %0d (edge %0d) has flags %0h, allowed %0h, required %0h",
                          frame.crossing, edge_index, frame.flags, x_may[edge_index],
                          x_must[edge_index]);
        return 1'b0;
      end
      if (frame.hit_x.size() == 0) begin
        error = $sformatf("frame of crossing %0d (edge %0d) has no hit", frame.crossing, edge_index);
        return 1'b0;
      end

      // Fine time as ft_en gives it at the frame's start, either way near a
      // CTRL write
      if (frame.ft_bits > 0) frames_with_ft++;
      if (previous_ft >= 0 && frame.ft_bits != previous_ft) ft_switches++;
      previous_ft = frame.ft_bits;
      if (x_mode[edge_index] == "*" ? frame.ft_bits != 0 && frame.ft_bits != ft_bits
                                    : frame.ft_bits != x_mode[edge_index].atoi()) begin
        error = $sformatf("frame of crossing %0d (edge %0d) carries fine time of %0d bits, expected %s",
                          frame.crossing, edge_index, frame.ft_bits, x_mode[edge_index]);
        return 1'b0;
      end

      // Order, and the region entries of a late frame
      if ((frame.flags & FLAG_LATE) != 0) begin
        bit regions[int];
        late_frames++;
        epoch_late++;
        foreach (frame.hit_x[i]) regions[(frame.hit_x[i] / 2) * 4096 + frame.hit_y[i] / 2] = 1'b1;
        late_entries += regions.num();
        if (regions.num() > LATE_REGIONS) begin
          error = $sformatf("late frame of crossing %0d (edge %0d) holds %0d regions, at most %0d",
                            frame.crossing, edge_index, regions.num(), LATE_REGIONS);
          return 1'b0;
        end
      end else begin
        if (have_normal && edge_index <= last_normal) begin
          error = $sformatf(
              "frame of crossing %0d (edge %0d) follows the frame of edge %0d and is not flagged late",
              frame.crossing, edge_index, last_normal);
          return 1'b0;
        end
        have_normal = 1'b1;
        last_normal = edge_index;
      end
      if ((frame.flags & FLAG_HITS_LOST) != 0) flagged.push_back(edge_index);
      if (now - edge_index > max_lag) begin
        max_lag      = now - edge_index;
        max_lag_edge = edge_index;
      end

      // Every hit once, with its own ToT and bin
      foreach (frame.hit_x[i]) begin
        key = $sformatf("%0d %0d %0d", edge_index, frame.hit_x[i], frame.hit_y[i]);
        index = -1;
        if (hit_index.exists(key)) index = hit_index[key];
        else index = spanned(frame.hit_x[i], frame.hit_y[i], edge_index);
        if (index < 0) begin
          error = $sformatf("frame of crossing %0d (edge %0d) holds pixel %0d %0d, which has no hit then",
                            frame.crossing, edge_index, frame.hit_x[i], frame.hit_y[i]);
          return 1'b0;
        end
        if (hit_seen[index]) begin
          error = $sformatf("pixel %0d %0d of edge %0d sent twice", frame.hit_x[i], frame.hit_y[i],
                            edge_index);
          return 1'b0;
        end
        if (hit_fate[index] == "lost") begin
          error = $sformatf("pixel %0d %0d of edge %0d sent, but the periphery reset frees it",
                            frame.hit_x[i], frame.hit_y[i], edge_index);
          return 1'b0;
        end
        if (hit_fate[index] == "purge") begin
          error = $sformatf("pixel %0d %0d of storm crossing edge %0d sent", frame.hit_x[i],
                            frame.hit_y[i], edge_index);
          return 1'b0;
        end
        if (hit_tot[index] != frame.hit_tot[i]) begin
          error = $sformatf("pixel %0d %0d of edge %0d has ToT %0d, expected %0d", frame.hit_x[i],
                            frame.hit_y[i], edge_index, frame.hit_tot[i], hit_tot[index]);
          return 1'b0;
        end
        if (frame.ft_bits > 0) begin
          if (frame.hit_bin[i] != hit_bin[index]) begin
            error = $sformatf("pixel %0d %0d of edge %0d has fine-time bin %0d, expected %0d",
                              frame.hit_x[i], frame.hit_y[i], edge_index, frame.hit_bin[i],
                              hit_bin[index]);
            return 1'b0;
          end
          bins_checked++;
        end
        hit_seen[index] = 1'b1;
        hits_seen++;
      end
      return 1'b1;
    endfunction

    // Hit of a pixel whose crossing the model gives as a range, or -1
    function int spanned(int x, int y, int edge_index);
      string pixel = $sformatf("%0d %0d", x, y);
      int    k;
      if (!span_pixel.exists(pixel)) return -1;
      k = span_pixel[pixel];
      if (edge_index < span_first[k] || edge_index > span_last[k]) return -1;
      return span_hit[k];
    endfunction

    // =========================================================================
    // End of the run
    // =========================================================================
    function bit sent_complete();
      foreach (hit_fate[i]) if (hit_fate[i] == "sent" && !hit_seen[i]) return 1'b0;
      return 1'b1;
    endfunction

    function string missing();
      foreach (hit_fate[i]) begin
        if (hit_fate[i] == "sent" && !hit_seen[i]) begin
          foreach (hit_index[key]) begin
            if (hit_index[key] == i) return $sformatf("hit '%s' (edge col row) never sent", key);
          end
        end
      end
      return "";
    endfunction

    function int unseen(string fate);
      int count = 0;
      foreach (hit_fate[i]) if (hit_fate[i] == fate && !hit_seen[i]) count++;
      return count;
    endfunction

    // Region entries (crossing and region) among the hits not sent that may drop
    function int unsent_entries();
      bit found[string];
      foreach (hit_index[key]) begin
        int    i = hit_index[key];
        string tokens[$];
        if ((hit_fate[i] != "drop" && hit_fate[i] != "purge") || hit_seen[i]) continue;
        split(key, tokens);
        found[$sformatf("%0d %0d %0d", hit_edge[i], tokens[1].atoi() / 2, tokens[2].atoi() / 2)] = 1'b1;
      end
      return found.size();
    endfunction

    function int seen(string fate);
      int count = 0;
      foreach (hit_fate[i]) if (hit_fate[i] == fate && hit_seen[i]) count++;
      return count;
    endfunction

    // values holds the last readback of every address. Without the balance
    // (the model's own lanes) the counters and late frames are not checked.
    function bit finish(bit [31:0] values[int], bit with_balance);
      string tokens[$];
      longint sum;
      int addr;
      bit absent[int];
      if (!sent_complete()) begin
        error = missing();
        return 1'b0;
      end
      foreach (hit_edge[i]) if (!hit_seen[i]) absent[hit_edge[i]] = 1'b1;
      foreach (flagged[k]) begin
        if (!absent.exists(flagged[k])) begin
          error = $sformatf("frame of edge %0d flags hits_lost, but every hit of it was sent",
                            flagged[k]);
          return 1'b0;
        end
      end
      if (bins_all && bins_checked != hits_seen) begin
        error = $sformatf("%0d of %0d hits sent came with a fine-time bin, all expected", bins_checked,
                          hits_seen);
        return 1'b0;
      end
      // Frames start in stream order, so each write of ft_en gives one change
      if (ft_switch_count >= 0 && ft_switches != ft_switch_count) begin
        error = $sformatf("fine time switched %0d times from frame to frame, %0d expected",
                          ft_switches, ft_switch_count);
        return 1'b0;
      end
      if (!with_balance) return 1'b1;
      if (late_entries < late_min) begin
        error = $sformatf("%0d region entries in late frames, at least %0d expected", late_entries,
                          late_min);
        return 1'b0;
      end
      foreach (balance[k]) begin
        longint entries;
        longint unsent;
        split(balance[k], tokens);
        sum     = 0;
        entries = -1;
        for (int t = 1; t < tokens.size(); t++) begin
          if (tokens[0] == "ACCEPT" && t > 2) break;
          if (tokens[t] == "ENTRIES") continue;
          addr = tokens[t].atohex();
          if (!values.exists(addr)) begin
            error = $sformatf("%s: register %04h was not read back", tokens[0], addr);
            return 1'b0;
          end
          if (tokens[t-1] == "ENTRIES") entries = longint'(values[addr]);
          else sum += longint'(values[addr]);
        end
        case (tokens[0])
          // Pixel-hit counters plus the hits of the dropped entries, 1 to 4
          // each. Hits freed by a reset may be counted as flushed when the
          // counters restart in time.
          "ACCOUNT": begin
            longint spare;
            unsent = longint'(unseen("drop")) + longint'(unseen("purge"));
            spare  = longint'(unseen("lost")) + longint'(unseen("wipe"));
            if (entries < 0) entries = 0;
            if (sum + entries > unsent + spare || sum + 4 * entries < unsent ||
                entries > longint'(unsent_entries())) begin
              error = $sformatf(
                  "drop counters count %0d pixel hits and %0d entries, but %0d hits in %0d entries that may drop and %0d freed by a reset were not sent",
                  sum, entries, unsent, unsent_entries(), spare);
              return 1'b0;
            end
          end
          "LATE_COUNT": begin
            if (sum != longint'(epoch_late)) begin
              error = $sformatf("late counter reads %0d, %0d late frames seen since the last periphery reset",
                                sum, epoch_late);
              return 1'b0;
            end
          end
          "FRAME_COUNT": begin
            if (sum != longint'(epoch_frames)) begin
              error = $sformatf("frame counter reads %0d, %0d frames seen since the last periphery reset",
                                sum, epoch_frames);
              return 1'b0;
            end
          end
          "ACCEPT": begin
            if (sum < longint'(tokens[3].atoi()) + longint'(seen("mask")) ||
                sum > longint'(tokens[4].atoi()) + longint'(seen("mask"))) begin
              error = $sformatf("accepted plus full drops read %0d, expected %0d to %0d", sum,
                                tokens[3].atoi() + seen("mask"), tokens[4].atoi() + seen("mask"));
              return 1'b0;
            end
          end
          default: ;
        endcase
      end
      return 1'b1;
    endfunction

    // =========================================================================
    // Status block: accepted hits between the count of STATUS_WINDOW
    // crossings before the block's crossing and the count at it
    // =========================================================================
    /* verilator lint_off UNUSEDSIGNAL */
    function bit check_status(bit [63:0] payload, int now, int window, int budget);
    /* verilator lint_on UNUSEDSIGNAL */
      int edge_index;
      int low;
      int high;
      int value;
      edge_index = edge_of(int'(payload[55:40]), now);
      low  = 0;
      high = 0;
      foreach (hit_edge[i]) begin
        if (epoch_of(hit_edge[i]) != epoch_of(edge_index)) continue;
        if (hit_edge[i] <= edge_index - window) low++;
        if (hit_edge[i] <= edge_index) high++;
      end
      value = int'(payload[39:24]);
      if ((value - low + BX_MOD) % BX_MOD > high - low) begin
        error = $sformatf("status block of crossing %0d (edge %0d) counts %0d hits, expected %0d to %0d",
                          payload[55:40], edge_index, value, low % BX_MOD, high % BX_MOD);
        return 1'b0;
      end
      if (payload[23:8] != '0 || int'(payload[7:0]) != budget) begin
        error = $sformatf("status block of crossing %0d has full drops %0d and budget %0d",
                          payload[55:40], payload[23:8], payload[7:0]);
        return 1'b0;
      end
      return 1'b1;
    endfunction
  endclass

  // ===========================================================================
  // Error blocks as text
  // ===========================================================================
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic string error_line(bit [63:0] payload);
  /* verilator lint_on UNUSEDSIGNAL */
    case (payload[55:52])
      4'd1: return $sformatf("ERR HOT %0d %0d %0d", payload[35:28], payload[27:20], payload[19:18]);
      4'd2: return $sformatf("ERR STUCK %0d %0d %0d", payload[35:28], payload[27:20], payload[19:18]);
      4'd3: return $sformatf("ERR BUDGET %0d", payload[35:28]);
      4'd4: return $sformatf("ERR BCID %0d %0d", payload[35:29], payload[28:22]);
      4'd5: return $sformatf("ERR EVQ_OVF %0d", payload[35:20]);
      4'd6: return $sformatf("ERR STORM %0d %0d", payload[35:20], payload[19:11]);
      4'd7: return $sformatf("ERR ERRQ_OVF %0d", payload[35:20]);
      4'd8:
      return $sformatf("ERR CMD_SLIP %0d %0d %0d %02h %0d", payload[35:20], payload[19:11], payload[10],
                       payload[9:5], payload[4]);
      default: return $sformatf("ERR KIND%0d %h", payload[55:52], payload[35:0]);
    endcase
  endfunction

endpackage
