// =============================================================================
// tb_check_pkg.sv : expected-file comparer and latency meter
// =============================================================================

// Classes are named for what they model, not for the file.
/* verilator lint_off DECLFILENAME */

package tb_check_pkg;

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
      int    file;
      string line;
      int    events;
      name      = title;
      got_count = 0;
      events    = 0;
      file      = $fopen(expected_path, "r");
      if (file == 0) begin
        message = $sformatf("cannot open expected file %s", expected_path);
        return;
      end
      forever begin
        if ($feof(file)) break;
        line = "";
        if ($fgets(line, file) == 0) break;
        line = trim(line);
        if (line.len() == 0 || line.substr(0, 0) == "#") continue;
        if (line.len() >= 5 && line.substr(0, 4) == "EVENT") events++;
        expected.push_back(line);
        expected_event.push_back(events - 1);
      end
      $fclose(file);
      got_file = $fopen(got_path, "w");
      if (got_file == 0) message = $sformatf("cannot write %s", got_path);
    endfunction

    static function string trim(string line);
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
        if (expected_field != "*" && expected_field != seen_field) return 1'b0;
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

endpackage
