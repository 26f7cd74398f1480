// =============================================================================
// tb_check_pkg.sv : expected-file comparer and latency meter
// =============================================================================

// Classes are named for what they model, not for the file.
/* verilator lint_off DECLFILENAME */

package tb_check_pkg;

  import tb_event_pkg::FLAG_W;

  // ===========================================================================
  // Expected files
  // ===========================================================================
  function automatic string trim(string line);
    int first;
    int last;
    first = 0;
    last  = line.len() - 1;
    while (first <= last && (line[first] == " " || line[first] == "\t")) first++;
    while (last >= first && (line[last] == " " || line[last] == "\t" ||
                             line[last] == "\n" || line[last] == 8'd13))
    last--;
    return (first > last) ? "" : line.substr(first, last);
  endfunction

  // Trimmed lines without blanks and comments. Returns "" or the error.
  function automatic string read_lines(string path, ref string lines[$]);
    int    file;
    string line;
    lines.delete();
    file = $fopen(path, "r");
    if (file == 0) return $sformatf("cannot open expected file %s", path);
    forever begin
      if ($feof(file)) break;
      line = "";
      if ($fgets(line, file) == 0) break;
      line = trim(line);
      if (line.len() == 0 || line.substr(0, 0) == "#") continue;
      lines.push_back(line);
    end
    $fclose(file);
    return "";
  endfunction

  // ===========================================================================
  // Line comparer
  // ===========================================================================
  class line_checker;
    string name;
    string expected[$];
    int    expected_event[$];
    int    got_count;
    int    got_file;
    // Lint reports members read only through handles as unused
    /* verilator lint_off UNUSEDSIGNAL */
    string message;
    /* verilator lint_on UNUSEDSIGNAL */

    function new(string title, string expected_path, string got_path);
      string lines[$];
      int    events;
      name      = title;
      got_count = 0;
      events    = 0;
      message   = read_lines(expected_path, lines);
      if (message.len() > 0) return;
      foreach (lines[i]) begin
        if (is_directive(lines[i])) continue;
        if (lines[i].len() >= 5 && lines[i].substr(0, 4) == "EVENT") events++;
        expected.push_back(lines[i]);
        expected_event.push_back(events - 1);
      end
      got_file = $fopen(got_path, "w");
      if (got_file == 0) message = $sformatf("cannot write %s", got_path);
    endfunction

    // Conservation directives of the event file are read by event_checker
    static function bit is_directive(string line);
      return line.len() >= 5 && (line.substr(0, 4) == "LOSS " || line.substr(0, 4) == "DRAIN" ||
                                 line.substr(0, 4) == "EITHE" || line.substr(0, 4) == "MAYHI");
    endfunction

    // A hexadecimal expected field lo..hi matches a seen hexadecimal field
    // from lo to hi, both included
    static function bit in_range(string expected_field, string seen_field);
      bit [31:0] low;
      bit [31:0] high;
      bit [31:0] value;
      for (int i = 1; i + 2 < expected_field.len(); i++) begin
        if (expected_field.substr(i, i + 1) != "..") continue;
        low   = expected_field.substr(0, i - 1).atohex();
        high  = expected_field.substr(i + 2, expected_field.len() - 1).atohex();
        value = seen_field.atohex();
        return value >= low && value <= high;
      end
      return 1'b0;
    endfunction

    // Expected fields of a single '*' match any seen field
    static function bit same(string expected_line, string seen_line);
      int e;
      int g;
      string expected_field;
      string seen_field;
      if (expected_line == seen_line) return 1'b1;
      e = 0;
      g = 0;
      while (e < expected_line.len() || g < seen_line.len()) begin
        expected_field = "";
        seen_field = "";
        while (e < expected_line.len() && expected_line[e] != " ") begin
          expected_field = {expected_field, expected_line[e]};
          e++;
        end
        while (g < seen_line.len() && seen_line[g] != " ") begin
          seen_field = {seen_field, seen_line[g]};
          g++;
        end
        if (expected_field != "*" && expected_field != seen_field && !in_range(expected_field, seen_field))
          return 1'b0;
        e++;
        g++;
      end
      return 1'b1;
    endfunction

    // Returns 0 and fills message on the first difference
    function bit add(string line);
      $fdisplay(got_file, "%s", line);
      if (got_count >= expected.size()) begin
        message =
            $sformatf("%s line %0d: expected nothing more, seen '%s'", name, got_count + 1, line);
        got_count++;
        return 1'b0;
      end
      if (!same(expected[got_count], line)) begin
        message = $sformatf(
            "%s line %0d (event index %0d): expected '%s', seen '%s'",
            name,
            got_count + 1,
            expected_event[got_count],
            expected[got_count],
            line
        );
        got_count++;
        return 1'b0;
      end
      got_count++;
      return 1'b1;
    endfunction

    function bit complete();
      return got_count >= expected.size();
    endfunction

    function string missing();
      if (complete()) return "";
      return $sformatf(
          "%s: %0d of %0d lines seen, next expected '%s'",
          name,
          got_count,
          expected.size(),
          expected[got_count]
      );
    endfunction

    function void close();
      if (got_file != 0) $fclose(got_file);
      got_file = 0;
    endfunction
  endclass

  // ===========================================================================
  // Trigger to last lane word latency
  // ===========================================================================
  class latency_meter;
    int pending_edge [$];
    int pending_label[$];
    int samples      [$];
    int unmatched;
    int skipped;

    function new();
      unmatched = 0;
      skipped   = 0;
    endfunction

    function void trigger(int label, int last_nibble_edge);
      pending_edge.push_back(last_nibble_edge);
      pending_label.push_back(label);
    endfunction

    // Events leave in trigger order, so triggers ahead of the match gave no
    // event (dropped while unlocked, for example) and are discarded
    function void event_done(int label, int last_word_crossing);
      int found;
      found = -1;
      foreach (pending_label[i]) begin
        if (pending_label[i] == label) begin
          found = i;
          break;
        end
      end
      if (found < 0) begin
        unmatched++;
        return;
      end
      skipped += found;
      samples.push_back(last_word_crossing - pending_edge[found]);
      for (int i = 0; i <= found; i++) begin
        void'(pending_edge.pop_front());
        void'(pending_label.pop_front());
      end
    endfunction

    // Crossings at the given fraction, nearest rank
    function int percentile(real fraction);
      int sorted[$];
      int rank;
      if (samples.size() == 0) return -1;
      sorted = samples;
      sorted.sort();
      rank = int'($ceil(fraction * real'(sorted.size()))) - 1;
      if (rank < 0) rank = 0;
      return sorted[rank];
    endfunction

    function int maximum();
      int sorted[$];
      if (samples.size() == 0) return -1;
      sorted = samples;
      sorted.sort();
      return sorted[sorted.size()-1];
    endfunction
  endclass

  // ===========================================================================
  // Field helpers
  // ===========================================================================
  function automatic void split_fields(input string line, output string fields[$]);
    string word;
    word = "";
    fields.delete();
    for (int i = 0; i < line.len(); i++) begin
      if (line[i] == " " || line[i] == "\t") begin
        if (word.len() > 0) fields.push_back(word);
        word = "";
      end else begin
        word = {word, string'(line[i])};
      end
    end
    if (word.len() > 0) fields.push_back(word);
  endfunction

  // Bit of each flag in the flag word, timeout in bit 0
  function automatic int flag_bit(string name);
    case (name)
      "bcid_err":     return 10;
      "cmd_slip":     return 9;
      "rej_spacing":  return 8;
      "rej_capacity": return 7;
      "hist_lost":    return 6;
      "hits_lost":    return 5;
      "storm":        return 4;
      "evq_ovf":      return 3;
      "col_ovf":      return 2;
      "trunc":        return 1;
      "timeout":      return 0;
      default:        return -1;
    endcase
  endfunction

  function automatic string flag_name(int bit_index);
    case (bit_index)
      10:      return "bcid_err";
      9:       return "cmd_slip";
      8:       return "rej_spacing";
      7:       return "rej_capacity";
      6:       return "hist_lost";
      5:       return "hits_lost";
      4:       return "storm";
      3:       return "evq_ovf";
      2:       return "col_ovf";
      1:       return "trunc";
      default: return "timeout";
    endcase
  endfunction

  // ===========================================================================
  // Event comparer with conservation mode
  // ===========================================================================
  // An event preceded by LOSS may lose hits to the named flags. Its seen hits
  // must be an ordered subset of each expected frame, a lost hit needs one of
  // those flags, and the flags themselves are not compared. A DRAIN event has
  // no hits, and its dropped count may fall short of the model's hits by the
  // hits lost. Lost hits are tallied for the counter relations.
  //
  // An event preceded by "EITHER <mode>" may come with or without fine time,
  // because a write of ft_en may land on either side of its start. Its
  // expected lines carry fine time, which is struck from them when the seen
  // event has none. Mode is the one taken after the write, and once an
  // event of such a run shows it, no later event of the run may go back.
  //
  // "MAYHIT <group> <col> <row> <tot> <ft>" before an event allows one more
  // hit of that pixel in it, which is taken out before the comparison. The
  // hit of a group must be seen in exactly one event of the run.
  class event_checker;
    string name;
    string lines      [$];
    int    event_first[$];
    int    event_size [$];
    int    event_loss [$];
    int    event_must [$];
    int    event_cross[$];
    int    event_drain[$];
    bit    event_optional[$];
    int    event_either[$];
    string event_may[$];
    int    event_may_group[$];
    int    may_found[int];
    bit    either_taken;
    int    got_count;
    int    position;
    int    carry;
    int    skipped;
    longint evq_lost_sum;
    int    got_lines;
    int    got_file;
    int    missing_sum   [string];
    int    missing_unique[string];
    int    flagged       [string];
    int    unflagged     [string];
    bit    lost_key      [string];
    int    lossy_events;
    int    lossy_short;
    string pending_keys[$];
    /* verilator lint_off UNUSEDSIGNAL */
    string message;
    /* verilator lint_on UNUSEDSIGNAL */

    function new(string title, string expected_path, string got_path);
      string text[$];
      string fields[$];
      int    loss;
      int    must;
      int    first_crossing;
      int    drain;
      int    bit_index;
      bit    optional;
      int    either;
      string may;
      int    may_group;
      name           = title;
      got_count      = 0;
      position       = 0;
      carry          = 0;
      skipped        = 0;
      evq_lost_sum   = 0;
      optional       = 1'b0;
      got_lines      = 0;
      lossy_events   = 0;
      lossy_short    = 0;
      loss           = 0;
      must           = 0;
      first_crossing = 0;
      drain          = -1;
      either         = -1;
      either_taken   = 1'b0;
      may            = "";
      may_group      = -1;
      for (int b = 0; b < FLAG_W; b++) begin
        missing_sum[flag_name(b)]    = 0;
        missing_unique[flag_name(b)] = 0;
        flagged[flag_name(b)]        = 0;
        unflagged[flag_name(b)]      = 0;
      end
      message = read_lines(expected_path, text);
      if (message.len() > 0) return;
      foreach (text[i]) begin
        split_fields(text[i], fields);
        case (fields[0])
          "LOSS": begin
            if (fields.size() < 3) message = $sformatf("bad directive '%s'", text[i]);
            else first_crossing = fields[1].atoi();
            for (int k = 2; k < fields.size(); k++) begin
              if (fields[k].substr(fields[k].len() - 1, fields[k].len() - 1) == "!") begin
                fields[k] = fields[k].substr(0, fields[k].len() - 2);
                bit_index = flag_bit(fields[k]);
                if (bit_index >= 0) must |= 1 << bit_index;
              end
              bit_index = flag_bit(fields[k]);
              if (bit_index < 0) message = $sformatf("unknown flag in '%s'", text[i]);
              else loss |= 1 << bit_index;
            end
            continue;
          end
          "DRAIN": begin
            if (fields.size() != 2) message = $sformatf("bad directive '%s'", text[i]);
            else drain = fields[1].atoi();
            continue;
          end
          "OPTIONAL": begin
            optional = 1'b1;
            continue;
          end
          "MAYHIT": begin
            if (fields.size() != 6 || may.len() > 0) message = $sformatf("bad directive '%s'", text[i]);
            may_group = fields[1].atoi();
            may       = $sformatf("HIT %s %s %s %s", fields[2], fields[3], fields[4], fields[5]);
            if (!may_found.exists(may_group)) may_found[may_group] = 0;
            continue;
          end
          "EITHER": begin
            if (fields.size() != 2 || !(fields[1] inside {"0", "1"}))
              message = $sformatf("bad directive '%s'", text[i]);
            else either = fields[1].atoi();
            continue;
          end
          "EVENT": begin
            event_optional.push_back(optional);
            optional = 1'b0;
            event_first.push_back(lines.size());
            event_size.push_back(0);
            event_loss.push_back(loss);
            event_must.push_back(must);
            event_cross.push_back(first_crossing);
            event_drain.push_back(drain);
            event_either.push_back(either);
            event_may.push_back(may);
            event_may_group.push_back(may_group);
            may    = "";
            loss   = 0;
            must   = 0;
            drain  = -1;
            either = -1;
          end
          default: ;
        endcase
        if (event_first.size() == 0) begin
          message = $sformatf("line '%s' before the first EVENT", text[i]);
          return;
        end
        lines.push_back(text[i]);
        event_size[event_size.size()-1]++;
      end
      got_file = $fopen(got_path, "w");
      if (got_file == 0) message = $sformatf("cannot write %s", got_path);
    endfunction

    function int expected_count();
      return event_first.size();
    endfunction

    // Optional events left at the end count as lost to the event queue
    function bit complete();
      for (int i = position; i < event_first.size(); i++) begin
        if (!event_optional[i]) return 1'b0;
      end
      return 1'b1;
    endfunction

    function string missing();
      if (complete()) return "";
      return $sformatf("%s: %0d of %0d events seen, next expected '%s'", name, got_count,
                       event_first.size(), lines[event_first[position]]);
    endfunction

    // An optional event that does not arrive was lost to a full event queue.
    // Its own count and the triggers lost before it move to the next event
    // seen, whose evq_lost and evq_ovf flag are raised to match.
    function void skip_lost(string header);
      string fields[$];
      while (position < event_first.size() && event_optional[position] &&
             !line_checker::same(lines[event_first[position]], header)) begin
        split_fields(lines[event_first[position] + event_size[position] - 1], fields);
        carry += fields[3].atoi() + 1;
        skipped++;
        position++;
      end
      if (carry == 0 || position >= event_first.size()) return;
      split_fields(lines[event_first[position] + event_size[position] - 1], fields);
      lines[event_first[position] + event_size[position] - 1] = $sformatf(
          "END %s %s %0d %03h", fields[1], fields[2], fields[3].atoi() + carry,
          fields[4].atohex() | (1 << flag_bit("evq_ovf")));
      carry = 0;
    endfunction

    function void close();
      if (got_file != 0) $fclose(got_file);
      got_file = 0;
    endfunction

    function bit mismatch(int index, string expected_line, string seen_line);
      message = $sformatf("%s event index %0d: expected '%s', seen '%s'", name, index,
                          expected_line, seen_line);
      return 1'b0;
    endfunction

    static function bit has_fine_time(string header);
      string fields[$];
      split_fields(header, fields);
      return fields.size() == 5;
    endfunction

    // Expected lines of one event without their fine-time fields
    function void strike_fine_time(int index);
      string fields[$];
      string line;
      for (int i = event_first[index]; i < event_first[index] + event_size[index]; i++) begin
        split_fields(lines[i], fields);
        if (!(fields[0] inside {"EVENT", "HIT"}) || fields.size() != 5) continue;
        line = fields[0];
        for (int k = 1; k < 4; k++) line = {line, " ", fields[k]};
        lines[i] = line;
      end
    endfunction

    // Returns 0 when the seen event's fine-time mode is not allowed
    function bit take_mode(int index, string header);
      bit seen_ft;
      if (event_either[index] < 0) begin
        either_taken = 1'b0;
        return 1'b1;
      end
      seen_ft = has_fine_time(header);
      if (seen_ft == bit'(event_either[index])) begin
        either_taken = 1'b1;
      end else if (either_taken) begin
        return mismatch(index, seen_ft ? "no fine time, as the event before" :
                        "fine time, as the event before", header);
      end
      if (!seen_ft) strike_fine_time(index);
      return 1'b1;
    endfunction

    // Takes the allowed extra hit out of the seen lines
    function void take_may_hit(int index, ref string seen[$]);
      string fields[$];
      string wanted;
      if (event_may[index].len() == 0) return;
      split_fields(event_may[index], fields);
      wanted = $sformatf("HIT %s %s %s", fields[1], fields[2], fields[3]);
      if (has_fine_time(seen[0])) wanted = {wanted, " ", fields[4]};
      for (int i = 1; i < seen.size() - 1; i++) begin
        if (seen[i] != wanted) continue;
        seen.delete(i);
        split_fields(seen[seen.size()-1], fields);
        seen[seen.size()-1] = $sformatf("END %0d %s %s %s", fields[1].atoi() - 1, fields[2], fields[3],
                                        fields[4]);
        may_found[event_may_group[index]]++;
        return;
      end
    endfunction

    // Every group of allowed extra hits seen exactly once
    function bit may_hits_complete();
      foreach (may_found[group]) begin
        if (may_found[group] != 1) begin
          message = $sformatf("%s: the hit of MAYHIT group %0d was seen in %0d events, not 1", name,
                              group, may_found[group]);
          return 1'b0;
        end
      end
      return 1'b1;
    endfunction

    // Returns 0 and fills message on the first difference
    function bit add(string seen[$]);
      int    index;
      int    first;
      int    size;
      foreach (seen[i]) begin
        $fdisplay(got_file, "%s", seen[i]);
        got_lines++;
      end
      skip_lost(seen[0]);
      index = position;
      position++;
      got_count++;
      if (index >= event_first.size()) begin
        message = $sformatf("%s: event %0d seen and none expected: '%s'", name, index, seen[0]);
        return 1'b0;
      end
      if (!take_mode(index, seen[0])) return 1'b0;
      take_may_hit(index, seen);
      first = event_first[index];
      size  = event_size[index];
      if (event_loss[index] == 0) begin
        for (int i = 0; i < size || i < seen.size(); i++) begin
          if (i >= size) return mismatch(index, "(end of event)", seen[i]);
          if (i >= seen.size()) return mismatch(index, lines[first+i], "(end of event)");
          if (!line_checker::same(lines[first+i], seen[i]))
            return mismatch(index, lines[first+i], seen[i]);
        end
        count_flags(seen[seen.size()-1]);
        return 1'b1;
      end
      return add_lossy(index, seen);
    endfunction

    function void count_flags(string end_line);
      string    fields[$];
      bit [FLAG_W-1:0] flags;
      split_fields(end_line, fields);
      flags = FLAG_W'(fields[4].atohex());
      evq_lost_sum += longint'(fields[3].atoi());
      for (int b = 0; b < FLAG_W; b++) begin
        if (flags[b]) flagged[flag_name(b)]++;
      end
    endfunction

    function bit add_lossy(int index, string seen[$]);
      int       first;
      int       size;
      int       e;
      int       frame;
      int       lost;
      string    exp_end[$];
      string    got_end[$];
      bit [FLAG_W-1:0] loss;
      bit [FLAG_W-1:0] exp_flags;
      bit [FLAG_W-1:0] got_flags;
      string    reason;
      string    key;
      first = event_first[index];
      size  = event_size[index];
      loss  = FLAG_W'(event_loss[index]);
      pending_keys.delete();
      lossy_events++;
      if (!line_checker::same(lines[first], seen[0])) return mismatch(index, lines[first], seen[0]);

      // Seen hits an ordered subset of each expected frame
      e     = first + 1;
      frame = -1;
      lost  = 0;
      for (int i = 1; i < seen.size() - 1; i++) begin
        if (seen[i].substr(0, 4) == "FRAME") begin
          while (e < first + size - 1 && lines[e].substr(0, 3) == "HIT ") begin
            key = $sformatf("%0d %s", event_cross[index] + frame, lines[e]);
            note_lost(key);
            lost++;
            e++;
          end
          if (e >= first + size - 1 || lines[e] != seen[i]) return mismatch(index, lines[e], seen[i]);
          frame++;
          e++;
          continue;
        end
        while (e < first + size - 1 && lines[e].substr(0, 3) == "HIT " &&
               !line_checker::same(lines[e], seen[i])) begin
          key = $sformatf("%0d %s", event_cross[index] + frame, lines[e]);
          note_lost(key);
          lost++;
          e++;
        end
        if (e >= first + size - 1 || lines[e].substr(0, 3) != "HIT ")
          return mismatch(index, "(a hit of the model)", seen[i]);
        e++;
      end
      while (e < first + size - 1) begin
        if (lines[e].substr(0, 3) != "HIT ") return mismatch(index, lines[e], "(end of frames)");
        key = $sformatf("%0d %s", event_cross[index] + frame, lines[e]);
        note_lost(key);
        lost++;
        e++;
      end

      // Trailer: lost-hit flags are free, the others compared
      split_fields(lines[first+size-1], exp_end);
      split_fields(seen[seen.size()-1], got_end);
      exp_flags = FLAG_W'(exp_end[4].atohex());
      got_flags = FLAG_W'(got_end[4].atohex());
      if ((exp_flags & ~loss) != (got_flags & ~loss) || exp_end[3] != got_end[3])
        return mismatch(index, lines[first+size-1], seen[seen.size()-1]);
      if ((got_flags & FLAG_W'(event_must[index])) != FLAG_W'(event_must[index]))
        return mismatch(index, $sformatf("flags with %03h set", event_must[index]),
                        seen[seen.size()-1]);
      if (event_drain[index] >= 0) begin
        if (got_end[2].atoi() > event_drain[index])
          return mismatch(index, $sformatf("END 0 <= %0d ...", event_drain[index]),
                          seen[seen.size()-1]);
        lost += event_drain[index] - got_end[2].atoi();
      end else if (exp_end[2] != "*" && exp_end[2] != got_end[2]) begin
        return mismatch(index, lines[first+size-1], seen[seen.size()-1]);
      end
      count_flags(seen[seen.size()-1]);
      for (int b = 0; b < FLAG_W; b++) begin
        if (loss[b] && !got_flags[b]) unflagged[flag_name(b)]++;
      end
      if (lost == 0) return 1'b1;

      // A lost hit is charged to the first loss flag the event carries
      lossy_short++;
      reason = "";
      for (int b = 8; b >= 0; b--) begin
        if (loss[b] && got_flags[b] && reason.len() == 0) reason = flag_name(b);
      end
      if (reason.len() == 0) begin
        message = $sformatf("%s event index %0d: %0d hits of the model missing without a flag (%s)",
                            name, index, lost, seen[seen.size()-1]);
        return 1'b0;
      end
      missing_sum[reason] += lost;
      foreach (pending_keys[k]) begin
        if (!lost_key.exists({reason, " ", pending_keys[k]})) begin
          lost_key[{reason, " ", pending_keys[k]}] = 1'b1;
          missing_unique[reason]++;
        end
      end
      pending_keys.delete();
      return 1'b1;
    endfunction

    function void note_lost(string key);
      pending_keys.push_back(key);
    endfunction
  endclass

  // ===========================================================================
  // Status and error blocks against the model
  // ===========================================================================
  // Each expected line is "ERR <value> <care>" or "STAT <value> <care>" with
  // 14 hexadecimal digits of payload each, compared under the care mask.
  // The count field (bits 35:20) of every error block is summed by kind for
  // the counter relations.
  class block_checker;
    string       kinds [$];
    bit   [55:0] values[$];
    bit   [55:0] cares [$];
    longint      kind_sum  [int];
    longint      kind_count[int];
    int          got_count;
    int          position;
    int          repeats;
    int          got_file;
    /* verilator lint_off UNUSEDSIGNAL */
    string       message;
    /* verilator lint_on UNUSEDSIGNAL */

    function new(string expected_path, string got_path);
      string       text  [$];
      string       fields[$];
      bit   [55:0] value;
      bit   [55:0] care;
      got_count = 0;
      position  = 0;
      repeats   = 0;
      message   = read_lines(expected_path, text);
      if (message.len() > 0) return;
      foreach (text[i]) begin
        split_fields(text[i], fields);
        if (fields.size() != 3 || !(fields[0] inside {"ERR", "STAT", "ERR+", "STAT+", "ERR*", "STAT*"})) begin
          message = $sformatf("bad block line '%s'", text[i]);
          return;
        end
        void'($sscanf(fields[1], "%h", value));
        void'($sscanf(fields[2], "%h", care));
        kinds.push_back(fields[0]);
        values.push_back(value);
        cares.push_back(care);
      end
      got_file = $fopen(got_path, "w");
      if (got_file == 0) message = $sformatf("cannot write %s", got_path);
      for (int k = 0; k < 16; k++) begin
        kind_sum[k]   = 0;
        kind_count[k] = 0;
      end
    endfunction

    function string suffix(int index);
      return kinds[index].substr(kinds[index].len() - 1, kinds[index].len() - 1);
    endfunction

    function bit repeatable(int index);
      return suffix(index) == "+";
    endfunction

    function bit starred(int index);
      return suffix(index) == "*";
    endfunction

    function bit fits(int index, string kind, bit [55:0] payload);
      string base;
      base = (repeatable(index) || starred(index)) ? kinds[index].substr(0, kinds[index].len() - 2)
                                                   : kinds[index];
      return kind == base && (payload & cares[index]) == (values[index] & cares[index]);
    endfunction

    // A line ending in + stands for one or more blocks in a row. A run of
    // lines ending in * stands for any number of blocks, each matching one
    // line of the run, in any order.
    function bit add(bit [7:0] btype, bit [55:0] payload);
      string kind;
      kind = (btype == 8'h55) ? "ERR" : "STAT";
      $fdisplay(got_file, "%s %014h", kind, payload);
      got_count++;
      if (btype == 8'h55) begin
        kind_sum[int'(payload[55:52])] += longint'(payload[35:20]);
        kind_count[int'(payload[55:52])]++;
      end
      forever begin
        if (position >= kinds.size()) begin
          message = $sformatf("block %0d: expected none, seen %s %014h", got_count - 1, kind, payload);
          return 1'b0;
        end
        if (starred(position)) begin
          for (int i = position; i < kinds.size() && starred(i); i++) begin
            if (fits(i, kind, payload)) return 1'b1;
          end
          while (position < kinds.size() && starred(position)) position++;
          repeats = 0;
          continue;
        end
        if (fits(position, kind, payload)) begin
          if (repeatable(position)) repeats++;
          else position++;
          return 1'b1;
        end
        if (!repeatable(position) || repeats == 0) begin
          message = $sformatf("block %0d: expected %s %014h care %014h, seen %s %014h", got_count - 1,
                              kinds[position], values[position], cares[position], kind, payload);
          return 1'b0;
        end
        position++;
        repeats = 0;
      end
    endfunction

    function bit complete();
      int index;
      index = position;
      if (index < kinds.size() && repeatable(index) && repeats > 0) index++;
      while (index < kinds.size() && starred(index)) index++;
      return index >= kinds.size();
    endfunction

    function string missing();
      if (complete()) return "";
      return $sformatf("blocks: %0d seen, next expected %s %014h (line %0d of %0d)", got_count,
                       kinds[position], values[position], position + 1, kinds.size());
    endfunction

    function void close();
      if (got_file != 0) $fclose(got_file);
      got_file = 0;
    endfunction
  endclass

  // ===========================================================================
  // Counter relations checked at the end of a run
  // ===========================================================================
  // "CHECK <EQ|GE> <constant> <term>..." holds when the sum of the terms
  // compares so with the constant. A term is a sign and R<addr> (last readback
  // of that register), S<flag> (hits missing from events charged to the flag,
  // once per event), U<flag> (the same, once per hit), F<flag> (events seen
  // with the flag), N<flag> (events that could lose hits to the flag and
  // were seen without it), L (evq_lost summed over the events seen), B<kind>
  // (count field summed over the error blocks of that kind) or K<kind>
  // (error blocks of that kind).
  class relation_checker;
    string  relations[$];
    int     checked;
    /* verilator lint_off UNUSEDSIGNAL */
    string  message;
    /* verilator lint_on UNUSEDSIGNAL */

    function new(string path);
      checked = 0;
      message = read_lines(path, relations);
    endfunction

    function bit run(longint readback[int], event_checker events, block_checker blocks);
      string  fields[$];
      longint total;
      longint value;
      string  term;
      string  what;
      int     addr;
      foreach (relations[i]) begin
        split_fields(relations[i], fields);
        if (fields.size() < 4 || fields[0] != "CHECK") begin
          message = $sformatf("bad relation '%s'", relations[i]);
          return 1'b0;
        end
        total = 0;
        for (int k = 3; k < fields.size(); k++) begin
          term = fields[k];
          what = term.substr(2, term.len() - 1);
          case (term.substr(1, 1))
            "R": begin
              addr = what.atohex();
              if (!readback.exists(addr)) begin
                message = $sformatf("relation '%s': register %s never read back", relations[i], what);
                return 1'b0;
              end
              value = readback[addr];
            end
            "S": value = events.missing_sum.exists(what) ? longint'(events.missing_sum[what]) : -1;
            "U": value = events.missing_unique.exists(what) ? longint'(events.missing_unique[what]) : -1;
            "F": value = events.flagged.exists(what) ? longint'(events.flagged[what]) : -1;
            "N": value = events.unflagged.exists(what) ? longint'(events.unflagged[what]) : -1;
            "L": value = (what.len() == 0) ? events.evq_lost_sum : -1;
            "B": value = blocks.kind_sum.exists(what.atohex()) ? blocks.kind_sum[what.atohex()] : -1;
            "K": value = blocks.kind_count.exists(what.atohex()) ? blocks.kind_count[what.atohex()] : -1;
            default: value = -1;
          endcase
          if (value < 0) begin
            message = $sformatf("relation '%s': unknown term %s", relations[i], term);
            return 1'b0;
          end
          total += (term.substr(0, 0) == "-") ? -value : value;
        end
        value = longint'(fields[2].atoi());
        if ((fields[1] == "EQ" && total != value) || (fields[1] == "GE" && total < value) ||
            (fields[1] != "EQ" && fields[1] != "GE")) begin
          message = $sformatf("relation '%s' fails: terms sum to %0d", relations[i], total);
          return 1'b0;
        end
        $display("[tb_top] relation '%s' holds (%0d)", relations[i], total);
        checked++;
      end
      return 1'b1;
    endfunction
  endclass

endpackage
