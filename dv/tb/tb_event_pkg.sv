// =============================================================================
// tb_event_pkg.sv : event stream decoder to the text form
// =============================================================================

// Classes are named for what they model, not for the file.
/* verilator lint_off DECLFILENAME */

package tb_event_pkg;

  import tb_link_pkg::*;

  localparam int unsigned EG_ZEROS_MAX = 24;
  localparam int unsigned FLAG_W = 11;
  localparam int unsigned FT_MAX = 3;

  class event_parser;
    int     n_ccol;
    int     n_crow;
    longint position;
    longint cursor;
    bit     short;
    // Lint reports members read only through handles as unused
    /* verilator lint_off UNUSEDSIGNAL */
    string  error;
    /* verilator lint_on UNUSEDSIGNAL */

    // Last decoded event
    string  lines      [$];
    int     hit_x      [$];
    int     hit_y      [$];
    int     hit_tot    [$];
    int     hit_ft     [$];
    int     frame_hits [$];
    int     label;
    int     ft_bits;
    /* verilator lint_off UNUSEDSIGNAL */
    longint last_bit;
    /* verilator lint_on UNUSEDSIGNAL */
    int     events;
    int     fill_skips;

    function new(int core_cols, int core_rows);
      n_ccol     = core_cols;
      n_crow     = core_rows;
      events     = 0;
      fill_skips = 0;
      reset();
    endfunction

    function void reset();
      position = 0;
      lines.delete();
    endfunction

    // =========================================================================
    // Bit reader over the link data stream
    // =========================================================================
    function bit [31:0] read(link_rx link, int width);
      bit [31:0] value;
      value = '0;
      if (short) return value;
      if (cursor + longint'(width) > link.data_end()) begin
        short = 1'b1;
        return value;
      end
      for (int i = 0; i < width; i++) begin
        value = {value[30:0], link.data_bit(cursor)};
        cursor++;
      end
      return value;
    endfunction

    function int exp_golomb(link_rx link, int order);
      int        zeros;
      bit [31:0] value;
      zeros = 0;
      forever begin
        if (short || read(link, 1) != 0) break;
        zeros++;
        if (zeros > EG_ZEROS_MAX) begin
          error = $sformatf("Exp-Golomb code with more than %0d zeros at bit %0d", EG_ZEROS_MAX,
                            cursor);
          short = 1'b1;
          return 0;
        end
      end
      value = 1;
      for (int i = 0; i < zeros + order; i++) value = {value[30:0], read(link, 1) == 1};
      return int'(value) - (1 << order);
    endfunction

    // Two-step child mask: columns first, then lower and upper bit in each
    function bit [3:0] child_mask(link_rx link);
      bit [1:0] columns;
      bit [1:0] left;
      bit [1:0] right;
      columns = pick(link);
      left    = columns[0] ? pick(link) : 2'b00;
      right   = columns[1] ? pick(link) : 2'b00;
      return {right[1], left[1], right[0], left[0]};
    endfunction

    // 0 first only, 10 second only, 11 both
    function bit [1:0] pick(link_rx link);
      if (read(link, 1) == 0) return 2'b01;
      if (read(link, 1) == 0) return 2'b10;
      return 2'b11;
    endfunction

    // =========================================================================
    // One event
    // =========================================================================
    // Returns 1 when a whole event was decoded into lines. Returns 0 when the
    // stream ends first, and the same event is decoded again with more data.
    // Quad tree of one core, depth first, then the hit fields in tree order.
    // The hits go to hit_x, hit_y, hit_tot and hit_ft, and the count is
    // returned.
    function int read_core(link_rx link, int core_col, int core_row, bit tot_drop);
      bit [3:0] mask8;
      bit [3:0] mask4;
      bit [3:0] mask2;
      int       pixel_x [$];
      int       pixel_y [$];

      mask8 = child_mask(link);
      for (int i = 0; i < 4; i++) begin
        if (!mask8[i]) continue;
        mask4 = child_mask(link);
        for (int j = 0; j < 4; j++) begin
          if (!mask4[j]) continue;
          mask2 = child_mask(link);
          for (int p = 0; p < 4; p++) begin
            if (!mask2[p]) continue;
            pixel_x.push_back(4 * (i % 2) + 2 * (j % 2) + (p % 2));
            pixel_y.push_back(4 * (i / 2) + 2 * (j / 2) + (p / 2));
          end
        end
      end
      if (short) return 0;

      foreach (pixel_x[k]) begin
        hit_x.push_back(8 * core_col + pixel_x[k]);
        hit_y.push_back(8 * core_row + pixel_y[k]);
        hit_tot.push_back(tot_drop ? -1 : int'(read(link, 4)));
        hit_ft.push_back(ft_bits > 0 ? int'(read(link, ft_bits)) : -1);
      end
      return pixel_x.size();
    endfunction

    function bit decode(link_rx link);
      bit       tot_drop;
      int       bcid;
      int       trig_cnt;
      int       frame;
      int       core_col;
      int       core_row;
      int       hits;
      bit [FLAG_W-1:0] flags;
      int       dropped;
      int       evq_lost;
      longint   after_header;
      bit [1:0] reserved;

      short = 1'b0;
      lines.delete();
      hit_x.delete();
      hit_y.delete();
      hit_tot.delete();
      hit_ft.delete();
      frame_hits.delete();

      // Fill up to the next block
      forever begin
        cursor = position;
        if (read(link, 1) == 0) break;
        if (short) return 1'b0;
        position = (position / 64 + 1) * 64;
        fill_skips++;
      end
      if (short) return 1'b0;

      // Header
      tot_drop = read(link, 1) != 0;
      label    = int'(read(link, 8));
      bcid     = int'(read(link, 12));
      trig_cnt = int'(read(link, 16));

      // Option field, announced by 00 directly after the header
      ft_bits      = 0;
      after_header = cursor;
      if (read(link, 1) == 0 && read(link, 1) == 0) begin
        reserved = 2'(read(link, 2));
        ft_bits  = int'(read(link, 2));
        if (short) return 1'b0;
        if (reserved != 2'b00 || ft_bits < 1 || ft_bits > FT_MAX) begin
          error = $sformatf("option field %b%b in event label %0d", reserved, 2'(ft_bits), label);
          return 1'b0;
        end
      end else begin
        if (short) return 1'b0;
        cursor = after_header;
      end

      // Frames
      hits     = 0;
      frame    = 0;
      forever begin
        if (short || read(link, 1) == 0) break;
        frame_hits.push_back(hits);
        frame++;
        core_col = 0;
        core_row = -1;
        forever begin
          if (read(link, 1) == 1) begin
            core_row = core_row + 1 + exp_golomb(link, 1);
          end else if (read(link, 1) == 1) begin
            core_col = core_col + 1 + exp_golomb(link, 0);
            core_row = exp_golomb(link, 1);
          end else begin
            break;
          end
          if (short) return 1'b0;
          if (core_col >= n_ccol || core_row >= n_crow) begin
            error = $sformatf(
                "core address %0d %0d outside the matrix in event label %0d frame %0d",
                core_col,
                core_row,
                label,
                frame - 1
            );
            return 1'b0;
          end

          hits += read_core(link, core_col, core_row, tot_drop);
          if (short) return 1'b0;
        end
      end
      if (short) return 1'b0;

      // Trailer
      flags    = '0;
      dropped  = 0;
      evq_lost = 0;
      if (read(link, 1) == 1) begin
        flags    = FLAG_W'(read(link, FLAG_W));
        dropped  = int'(read(link, 16));
        evq_lost = int'(read(link, 16));
      end
      if (short) return 1'b0;

      // Text form, written once the whole event is in
      if (ft_bits > 0)
        lines.push_back($sformatf("EVENT %0d %0d %0d %0d", label, bcid, trig_cnt, ft_bits));
      else lines.push_back($sformatf("EVENT %0d %0d %0d", label, bcid, trig_cnt));
      frame_hits.push_back(hits);
      for (int f = 0; f < frame; f++) begin
        lines.push_back($sformatf("FRAME %0d", f));
        for (int h = frame_hits[f]; h < frame_hits[f+1]; h++) begin
          string tot;
          tot = (hit_tot[h] < 0) ? "-" : $sformatf("%0d", hit_tot[h]);
          if (hit_ft[h] >= 0)
            lines.push_back($sformatf("HIT %0d %0d %s %0d", hit_x[h], hit_y[h], tot, hit_ft[h]));
          else lines.push_back($sformatf("HIT %0d %0d %s", hit_x[h], hit_y[h], tot));
        end
      end
      lines.push_back($sformatf("END %0d %0d %0d %03h", hits, dropped, evq_lost, flags));

      last_bit = cursor - 1;
      position = cursor;
      events++;
      return 1'b1;
    endfunction
  endclass

endpackage
