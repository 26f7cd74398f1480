// =============================================================================
// tb_eoc.sv : end-of-column buffer testbench
// =============================================================================

module tb_eoc;
  import erc_pkg::*;

  localparam int unsigned SWEEPS = 400;
  localparam int unsigned MAX_WORDS = 24;
  localparam int unsigned WATCHDOG = 400_000;
  localparam int unsigned RESET_CYCLES = 24;
  localparam int unsigned LIMIT_ROUNDS = 60;
  localparam int unsigned NEAR_FULL = EOC_DEPTH - 3;
  localparam int unsigned STR_WORDS = 3000;

  // ---------------------------------------------------------------------------
  // Clocks and crossing strobe
  // ---------------------------------------------------------------------------
  logic        clk_per;
  logic        clk_bx;
  int unsigned phase;
  logic        bx_stb;

  tb_bx_clocks u_clocks (
    .o_clk_per(clk_per),
    .o_clk_bx (clk_bx),
    .o_phase  (phase),
    .o_bx_stb (bx_stb)
  );

  // ---------------------------------------------------------------------------
  // Device under test
  // ---------------------------------------------------------------------------
  logic                       rst_n;
  dc_foot_t                   foot;
  sweep_desc_t                sweep;
  logic        [DC_CNT_W-1:0] col_limit;
  logic        [EOC_FREE_W-1:0] free;
  logic        [   SEQ_W-1:0] done_seq;
  eoc_item_t                  item;
  logic                       valid;
  logic                       ready;

  erc_eoc #(
    .STREAM(1'b0)
  ) u_dut (
    .i_clk      (clk_per),
    .i_rst_n    (rst_n),
    .i_bx_stb   (bx_stb),
    .i_bx_count ('0),
    .i_foot     (foot),
    .i_sweep    (sweep),
    .i_col_limit(col_limit),
    .i_cnt_clear(1'b0),
    .o_free     (free),
    .o_done_seq (done_seq),
    .o_item     (item),
    .o_str_item (),
    .o_valid    (valid),
    .i_ready    (ready),
    .o_ovf      ()
  );

  // ---------------------------------------------------------------------------
  // Fine time
  // ---------------------------------------------------------------------------
  // The testbench draws binary ft_bin and sends their Gray codes. Copies of the
  // buffer with fewer fine-time bits take the same words, with codes of the
  // ft_bin cut to their width, and must keep step with the full one.
  localparam int unsigned NARROW = 2;
  localparam int unsigned NARROW_BITS[NARROW] = '{0, 1};
  localparam int unsigned STR_NARROW_BITS[NARROW] = '{0, 2};

  function automatic logic [FT_FIELD_W-1:0] ft_cut(input logic [FT_FIELD_W-1:0] ft_bin,
                                                   input int unsigned bits);
    logic [FT_FIELD_W-1:0] cut;
    cut = '0;
    for (int p = 0; p < PIX_PER_REGION; p++) begin
      for (int b = 0; b < int'(bits); b++) cut[p*FT_MAX+b] = ft_bin[p*FT_MAX+b];
    end
    return cut;
  endfunction

  function automatic logic [FT_FIELD_W-1:0] ft_gray(input logic [FT_FIELD_W-1:0] ft_bin,
                                                    input int unsigned bits);
    logic [FT_FIELD_W-1:0] cut;
    logic [FT_FIELD_W-1:0] code;
    cut  = ft_cut(ft_bin, bits);
    code = '0;
    for (int p = 0; p < PIX_PER_REGION; p++) begin
      logic [FT_MAX-1:0] bin;
      bin = cut[p*FT_MAX+:FT_MAX];
      code[p*FT_MAX+:FT_MAX] = bin ^ (bin >> 1);
    end
    return code;
  endfunction

  function automatic eoc_item_t eoc_cut(input eoc_item_t it, input int unsigned bits);
    it.ft = ft_cut(it.ft, bits);
    return it;
  endfunction

  function automatic str_item_t str_cut(input str_item_t it, input int unsigned bits);
    it.ft = ft_cut(it.ft, bits);
    return it;
  endfunction

  function automatic logic [FT_FIELD_W-1:0] ft_draw(input logic [PIX_PER_REGION-1:0] hitmap);
    logic [FT_FIELD_W-1:0] ft_bin;
    ft_bin = '0;
    for (int p = 0; p < PIX_PER_REGION; p++) begin
      if (hitmap[p]) ft_bin[p*FT_MAX+:FT_MAX] = FT_MAX'($urandom);
    end
    return ft_bin;
  endfunction

  logic      [FT_FIELD_W-1:0] foot_bins;
  dc_foot_t  [    NARROW-1:0] narrow_foot;
  logic      [    NARROW-1:0][EOC_FREE_W-1:0] narrow_free;
  logic      [    NARROW-1:0][   SEQ_W-1:0] narrow_done_seq;
  eoc_item_t [    NARROW-1:0] narrow_item;
  logic      [    NARROW-1:0] narrow_valid;

  for (genvar n = 0; n < NARROW; n++) begin : g_narrow
    always_comb begin
      narrow_foot[n]         = foot;
      narrow_foot[n].word.ft = ft_gray(foot_bins, NARROW_BITS[n]);
    end

    erc_eoc #(
      .STREAM (1'b0),
      .FT_BITS(NARROW_BITS[n])
    ) u_dut (
      .i_clk      (clk_per),
      .i_rst_n    (rst_n),
      .i_bx_stb   (bx_stb),
      .i_bx_count ('0),
      .i_foot     (narrow_foot[n]),
      .i_sweep    (sweep),
      .i_col_limit(col_limit),
      .i_cnt_clear(1'b0),
      .o_free     (narrow_free[n]),
      .o_done_seq (narrow_done_seq[n]),
      .o_item     (narrow_item[n]),
      .o_str_item (),
      .o_valid    (narrow_valid[n]),
      .i_ready    (ready),
      .o_ovf      ()
    );
  end

  // STREAM variant with its own foot and crossing count
  logic      [      BX_W-1:0] str_count;
  dc_foot_t                   str_foot;
  logic      [EOC_FREE_W-1:0] str_free;
  str_item_t                  str_item;
  logic                       str_valid;
  logic                       str_ready;
  logic                       str_ovf;

  erc_eoc #(
    .STREAM(1'b1)
  ) u_str (
    .i_clk      (clk_per),
    .i_rst_n    (rst_n),
    .i_bx_stb   (bx_stb),
    .i_bx_count (str_count),
    .i_foot     (str_foot),
    .i_sweep    ('0),
    .i_col_limit('0),
    .i_cnt_clear(1'b0),
    .o_free     (str_free),
    .o_done_seq (),
    .o_item     (),
    .o_str_item (str_item),
    .o_valid    (str_valid),
    .i_ready    (str_ready),
    .o_ovf      (str_ovf)
  );

  // ---------------------------------------------------------------------------
  // Test state
  // ---------------------------------------------------------------------------
  int unsigned             seed;
  int unsigned             checks;
  int unsigned             stalls;
  int unsigned             words_sent;
  int unsigned             markers_seen;
  int unsigned             ovf_markers;
  int unsigned             drain_drops;

  eoc_item_t               expected     [$];
  bus_word_t               pending      [$];
  logic [FT_FIELD_W-1:0]   pending_bins [$];
  int unsigned             ft_items;
  logic                    bfm_go;
  logic                    bfm_finished;
  logic        [SEQ_W-1:0] bfm_seq;
  int unsigned             bfm_gap_pct;
  int unsigned             ready_pct;
  bit                      fill;
  bit                      stream;

  // Tag model
  int unsigned             tag_hits;
  bit                      tag_ovf;

  function automatic string item_str(input eoc_item_t it);
    return $sformatf(
        "{marker %0d seq %0d row %0d hitmap %h tot %h dropped %0d col_ovf %0d ft %h}",
        it.marker,
        it.seq,
        it.row,
        it.hitmap,
        it.tot,
        it.dropped,
        it.col_ovf,
        it.ft
    );
  endfunction

  function automatic int unsigned pop4(input logic [3:0] bits);
    return 32'(bits[0]) + 32'(bits[1]) + 32'(bits[2]) + 32'(bits[3]);
  endfunction

  // Pixel hits of each sweep sent on the foot and taken from the output
  int unsigned hits_in   [int];
  int unsigned hits_out  [int];
  bit          marker_out[int];

  function automatic bit sweep_conserved(input eoc_item_t it);
    int unsigned sent = hits_in.exists(int'(it.seq)) ? hits_in[int'(it.seq)] : 0;
    int unsigned kept = hits_out.exists(int'(it.seq)) ? hits_out[int'(it.seq)] : 0;
    return (kept + 32'(it.dropped)) == sent;
  endfunction

  function automatic bit after_marker(input eoc_item_t it);
    return marker_out.exists(int'(it.seq));
  endfunction

  // ---------------------------------------------------------------------------
  // Matrix side: words under the foot's credit, then done
  // ---------------------------------------------------------------------------
  // The foot takes o_free at every edge. It is short of the word on the foot
  // and of the word sent at the edge before, which the buffer has not yet
  // sampled.
  int unsigned free_edge = 0;
  bit          sent_edge = 1'b0;

  always @(posedge clk_bx) begin
    automatic int credit = int'(free_edge) - int'(foot.word.valid) - int'(sent_edge);
    sent_edge = foot.word.valid;
    free_edge = free;
    foot.word.valid <= 1'b0;
    if (bfm_go) begin
      if (pending.size() != 0) begin
        if (credit <= 0) begin
          stalls++;
        end else if (($urandom % 100) >= bfm_gap_pct) begin
          bus_word_t word;
          word = pending.pop_front();
          foot.word <= word;
          foot_bins <= pending_bins.pop_front();
          words_sent++;
          if (!hits_in.exists(int'(bfm_seq))) hits_in[int'(bfm_seq)] = 0;
          hits_in[int'(bfm_seq)] += pop4(word.hitmap);
        end
      end else if (!bfm_finished && ($urandom % 4) != 0) begin
        foot.done_seq <= bfm_seq;
        bfm_finished  <= 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Event builder side
  // ---------------------------------------------------------------------------
  always @(posedge clk_per) begin
    ready <= (($urandom % 100) < ready_pct);
  end

  always @(posedge clk_per) begin
    if (rst_n && valid && ready) begin
      eoc_item_t want;
      if (expected.size() == 0) begin
        $display("FAIL unexpected item %s", item_str(item));
        $fatal(1);
      end
      want = expected.pop_front();
      if (item !== want) begin
        $display("FAIL item mismatch: expected %s seen %s", item_str(want), item_str(item));
        $fatal(1);
      end
      checks++;
      if (!item.marker && item.ft != '0) ft_items++;
      if (item.marker) begin
        markers_seen++;
        if (item.col_ovf) ovf_markers++;
        marker_out[int'(item.seq)] = 1'b1;
      end else begin
        if (!hits_out.exists(int'(item.seq))) hits_out[int'(item.seq)] = 0;
        hits_out[int'(item.seq)] += pop4(item.hitmap);
      end
    end
  end

  // Same properties as the proof: a marker closes its sweep, and the stored
  // hits plus the dropped count equal the hits sent.
  a_marker_conserves :
  assert property (@(posedge clk_per) disable iff (!rst_n)
    (valid && ready && item.marker) |-> sweep_conserved(
      item
  ));

  a_marker_last :
  assert property (@(posedge clk_per) disable iff (!rst_n) (valid && ready) |-> !after_marker(
      item
  ));

  // Done sequence 0 out of reset, so that no sweep looks finished early
  logic rst_n_d;

  always_ff @(posedge clk_per) begin
    rst_n_d <= rst_n;
  end

  a_done_seq_reset :
  assert property (@(posedge clk_per) (rst_n && !rst_n_d) |-> (done_seq == '0));

  int unsigned reset_age = 0;

  always @(posedge clk_per) begin
    reset_age <= rst_n ? 0 : reset_age + 1;
    if (reset_age >= 2) begin
      if (free !== '0 || valid !== 1'b0) begin
        $display("FAIL free places or valid in reset: free %0d valid %b", free, valid);
        $fatal(1);
      end
      checks++;
    end
  end

  // ---------------------------------------------------------------------------
  // Free count model of the fill phase
  // ---------------------------------------------------------------------------
  // Every word is stored in this phase (no drain, largest column limit), so the
  // items written minus the items taken give the count that o_free is set from.
  bit          fill_watch;
  bit          marker_due;
  int unsigned items_in;
  int unsigned items_out;
  bit          free_due;
  int unsigned free_want;
  int unsigned held;
  int unsigned zero_checks;
  int unsigned full_crossings;
  int unsigned full_markers;

  always @(posedge clk_per) begin
    if (!rst_n || !fill_watch) begin
      items_in  = 0;
      items_out = 0;
      free_due  = 1'b0;
    end else begin
      if (free_due) begin
        if (free !== EOC_FREE_W'(free_want)) begin
          $display("FAIL free: %0d items held at the strobe, expected o_free %0d seen %0d", held,
                   free_want, free);
          $fatal(1);
        end
        checks++;
        if (free_want == 0) zero_checks++;
        free_due = 1'b0;
      end

      if (bx_stb) begin
        // A marker that finds the buffer full waits outside it, and the
        // free count counts it.
        held = items_in - items_out;
        if (held > EOC_DEPTH + 1) begin
          $display("FAIL overflow: %0d items held in a buffer of %0d", held, EOC_DEPTH);
          $fatal(1);
        end
        checks++;
        if (held >= EOC_DEPTH) full_crossings++;
        free_want = (held >= EOC_DEPTH) ? 0 : EOC_DEPTH - held;
        free_due  = 1'b1;
        if (foot.word.valid) items_in++;
        if (marker_due && foot.done_seq == bfm_seq) begin
          if (items_in - items_out > NEAR_FULL) full_markers++;
          items_in++;
          marker_due = 1'b0;
        end
      end

      if (valid && ready) items_out++;
    end
  end

  // ---------------------------------------------------------------------------
  // STREAM FIFO
  // ---------------------------------------------------------------------------
  // The crossing count changes at the clk_per edge at which bx_stb rises, and
  // its low bits are the matrix timestamp of the clk_bx cycle in progress. A
  // word on the foot was granted in the cycle before, so its entry is at least
  // one crossing old, and at most STR_AGE_MAX crossings old when granted.
  str_item_t   str_expected[$];
  bit          str_go;
  int unsigned str_sent;
  int unsigned str_checks;
  int unsigned str_stalls;
  int unsigned str_full;
  int unsigned str_wraps;
  int unsigned str_ready_pct;
  int unsigned str_free_edge = 0;
  bit          str_sent_edge = 1'b0;
  logic [BX_W-1:0] str_next;

  always @(posedge clk_per) begin
    if (!rst_n) begin
      str_count <= str_next;
    end else if (phase == 0) begin
      str_count <= str_count + 1'b1;
      if (str_count == '1) str_wraps++;
    end
  end

  always @(posedge clk_bx) begin
    automatic int credit = int'(str_free_edge) - int'(str_foot.word.valid) - int'(str_sent_edge);
    str_sent_edge = str_foot.word.valid;
    str_free_edge = str_free;
    str_foot.word.valid <= 1'b0;
    if (str_go && str_sent < STR_WORDS) begin
      if (credit <= 0) begin
        str_stalls++;
      end else if (($urandom % 100) < 70) begin
        bus_word_t   word;
        str_item_t   want;
        int unsigned age;
        // The crossing in progress after this edge has the count str_count + 1
        age         = 1 + $urandom % STR_AGE_MAX;
        if (($urandom % 8) == 0) age = (($urandom % 2) != 0) ? 1 : STR_AGE_MAX + 1;
        want.bx     = BX_W'(str_count + 1'b1 - BX_W'(age));
        want.row    = ROW_W'($urandom);
        want.hitmap = 4'($urandom % 15 + 1);
        want.tot    = 16'($urandom);
        want.ft     = ft_draw(want.hitmap);
        word.valid  = 1'b1;
        word.row    = want.row;
        word.ts     = want.bx[TS_W-1:0];
        word.hitmap = want.hitmap;
        word.tot    = want.tot;
        word.ft     = ft_gray(want.ft, FT_MAX);
        str_foot.word <= word;
        str_foot_bins <= want.ft;
        str_expected.push_back(want);
        str_sent++;
      end
    end
  end

  logic      [FT_FIELD_W-1:0] str_foot_bins;
  dc_foot_t  [    NARROW-1:0] str_narrow_foot;
  str_item_t [    NARROW-1:0] str_narrow_item;
  logic      [    NARROW-1:0] str_narrow_valid;
  logic      [    NARROW-1:0][EOC_FREE_W-1:0] str_narrow_free;
  logic      [    NARROW-1:0] str_narrow_ovf;

  for (genvar n = 0; n < NARROW; n++) begin : g_str_narrow
    always_comb begin
      str_narrow_foot[n]         = str_foot;
      str_narrow_foot[n].word.ft = ft_gray(str_foot_bins, STR_NARROW_BITS[n]);
    end

    erc_eoc #(
      .STREAM (1'b1),
      .FT_BITS(STR_NARROW_BITS[n])
    ) u_str (
      .i_clk      (clk_per),
      .i_rst_n    (rst_n),
      .i_bx_stb   (bx_stb),
      .i_bx_count (str_count),
      .i_foot     (str_narrow_foot[n]),
      .i_sweep    ('0),
      .i_col_limit('0),
      .i_cnt_clear(1'b0),
      .o_free     (str_narrow_free[n]),
      .o_done_seq (),
      .o_item     (),
      .o_str_item (str_narrow_item[n]),
      .o_valid    (str_narrow_valid[n]),
      .i_ready    (str_ready),
      .o_ovf      (str_narrow_ovf[n])
    );
  end

  // The narrow copies keep step with the full one and give its items with
  // their fine time cut to their width.
  int unsigned ft_checks;

  always @(posedge clk_per) begin
    if (rst_n) begin
      for (int n = 0; n < NARROW; n++) begin
        if (narrow_valid[n] !== valid || narrow_free[n] !== free
            || narrow_done_seq[n] !== done_seq) begin
          $display("FAIL copy of %0d fine-time bits out of step: valid %b free %0d done %0d, full copy %b %0d %0d",
                   NARROW_BITS[n], narrow_valid[n], narrow_free[n], narrow_done_seq[n], valid,
                   free, done_seq);
          $fatal(1);
        end
        if (valid && narrow_item[n] !== eoc_cut(item, NARROW_BITS[n])) begin
          $display("FAIL copy of %0d fine-time bits: item %s, full copy %s", NARROW_BITS[n],
                   item_str(narrow_item[n]), item_str(item));
          $fatal(1);
        end
        if (str_narrow_valid[n] !== str_valid || str_narrow_free[n] !== str_free
            || str_narrow_ovf[n] !== str_ovf) begin
          $display("FAIL stream copy of %0d fine-time bits out of step", STR_NARROW_BITS[n]);
          $fatal(1);
        end
        if (str_valid && str_narrow_item[n] !== str_cut(str_item, STR_NARROW_BITS[n])) begin
          $display("FAIL stream copy of %0d fine-time bits: ft %h, full copy %h", STR_NARROW_BITS[n],
                   str_narrow_item[n].ft, str_item.ft);
          $fatal(1);
        end
        if (valid || str_valid) ft_checks++;
      end
    end
  end

  always @(posedge clk_per) begin
    str_ready <= (($urandom % 100) < str_ready_pct);
    if (rst_n && str_valid && str_ready) begin
      str_item_t want;
      if (str_expected.size() == 0) begin
        $display("FAIL stream: unexpected item bx %0d row %0d", str_item.bx, str_item.row);
        $fatal(1);
      end
      want = str_expected.pop_front();
      if (str_item !== want) begin
        $display("FAIL stream: expected bx %0d row %0d hitmap %h tot %h ft %h, seen bx %0d row %0d hitmap %h tot %h ft %h",
                 want.bx, want.row, want.hitmap, want.tot, want.ft, str_item.bx, str_item.row,
                 str_item.hitmap, str_item.tot, str_item.ft);
        $fatal(1);
      end
      str_checks++;
      if (str_item.ft != '0) ft_items++;
    end
    if (rst_n && str_ovf) begin
      $display("FAIL stream: overflow under the foot's credit");
      $fatal(1);
    end
    if (rst_n && bx_stb && u_str.g_stream.u_fifo.occ == EOC_DEPTH) str_full++;
  end

  // Traffic in phases of free, slow and stopped output, with the count
  // passing its wrap
  task automatic run_stream();
    str_go = 1'b1;
    while (str_sent < STR_WORDS) begin
      case ($urandom % 4)
        0: str_ready_pct = 100;
        1: str_ready_pct = 20;
        2: str_ready_pct = 3;
        default: str_ready_pct = 0;
      endcase
      repeat (20 + $urandom % 60) @(posedge clk_bx);
    end
    str_ready_pct = 100;
    while (str_expected.size() != 0) @(posedge clk_per);
    str_go = 1'b0;
  endtask

  // ---------------------------------------------------------------------------
  // Sweeps
  // ---------------------------------------------------------------------------
  task automatic run_sweep(input logic [SEQ_W-1:0] seq, input bit first, input bit drain,
                           input bit reset_inside, input int unsigned n_words);
    int unsigned dropped;
    eoc_item_t   marker;

    if (first) begin
      tag_hits = 0;
      tag_ovf  = 1'b0;
    end
    dropped = 0;

    // Start pulse, then the matrix may send
    @(posedge clk_per);
    sweep.start <= 1'b1;
    sweep.seq   <= seq;
    sweep.tag   <= TAG_W'($urandom);
    sweep.first <= first;
    sweep.drain <= drain;
    @(posedge clk_per);
    sweep.start <= 1'b0;

    for (int unsigned w = 0; w < n_words; w++) begin
      bus_word_t             word;
      int unsigned           hits;
      logic [FT_FIELD_W-1:0] ft_bin;
      word.valid  = 1'b1;
      word.row    = ROW_W'($urandom);
      word.hitmap = 4'($urandom % 15 + 1);
      word.tot    = 16'($urandom);
      ft_bin        = ft_draw(word.hitmap);
      word.ft     = ft_gray(ft_bin, FT_MAX);
      hits        = pop4(word.hitmap);
      pending.push_back(word);
      pending_bins.push_back(ft_bin);
      if (drain) begin
        dropped += hits;
        drain_drops += hits;
      end else if (tag_ovf || (tag_hits + hits > col_limit)) begin
        dropped += hits;
        tag_ovf = 1'b1;
      end else begin
        eoc_item_t stored;
        stored        = '0;
        stored.seq    = seq;
        stored.row    = word.row;
        stored.hitmap = word.hitmap;
        stored.tot    = word.tot;
        stored.ft     = ft_bin;
        expected.push_back(stored);
        tag_hits += hits;
      end
    end
    marker         = '0;
    marker.marker  = 1'b1;
    marker.seq     = seq;
    marker.dropped = DC_CNT_W'(dropped);
    marker.col_ovf = tag_ovf;
    expected.push_back(marker);

    // The matrix sees a sweep start in a broadcast loaded at a strobe after
    // the last marker was written, and its foot takes o_free of that strobe
    // at the same edge. The first grant waits for such a count likewise.
    @(posedge clk_per iff bx_stb);
    @(posedge clk_bx);
    @(negedge clk_bx);

    bfm_seq      = seq;
    bfm_finished = 1'b0;
    bfm_go       = 1'b1;
    marker_due   = 1'b1;

    if (reset_inside) begin
      repeat ($urandom % 200) @(posedge clk_per);
      do_reset();
    end else begin
      while (done_seq !== seq) @(posedge clk_per);
      checks++;
      @(posedge clk_bx);
      bfm_go = 1'b0;
    end
  endtask

  // Periphery reset alone: the EOC empties and the matrix side stops
  task automatic do_reset();
    @(posedge clk_per);
    rst_n <= 1'b0;
    bfm_go = 1'b0;
    pending.delete();
    pending_bins.delete();
    @(posedge clk_per);
    expected.delete();
    hits_in.delete();
    hits_out.delete();
    marker_out.delete();
    repeat (RESET_CYCLES + $urandom % 20) @(posedge clk_per);
    rst_n <= 1'b1;
  endtask

  // Sweeps that fill the buffer while the output is stalled, so the foot
  // runs out of credit and the marker finds the buffer nearly full
  task automatic run_fill(inout logic [SEQ_W-1:0] seq);
    for (int unsigned r = 0; r < LIMIT_ROUNDS; r++) begin
      int unsigned lead;
      int unsigned words;
      int unsigned stall;
      int unsigned release_pct;

      lead        = $urandom % 4;
      words       = EOC_DEPTH - 2 + $urandom % 8;
      stall       = 8 + $urandom % 32;
      release_pct = (($urandom % 2) != 0) ? 100 : 5;

      // Short sweep held ahead of the filling one
      ready_pct   = 0;
      seq         = seq + 1'b1;
      hits_in.delete(int'(seq));
      hits_out.delete(int'(seq));
      marker_out.delete(int'(seq));
      run_sweep(seq, 1'b1, 1'b0, 1'b0, lead);

      // Filling sweep, output released later
      seq = seq + 1'b1;
      hits_in.delete(int'(seq));
      hits_out.delete(int'(seq));
      marker_out.delete(int'(seq));
      fork
        run_sweep(seq, 1'b0, 1'b0, 1'b0, words - lead - 1);
        begin
          repeat (stall) @(posedge clk_bx);
          ready_pct = release_pct;
        end
      join

      while (expected.size() != 0) @(posedge clk_per);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Main
  // ---------------------------------------------------------------------------
  initial begin
    logic [SEQ_W-1:0] seq;
    bit first;
    bit drain;
    int unsigned reset_sweep;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    fill            = $test$plusargs("fill");
    stream          = $test$plusargs("stream");

    rst_n           = 1'b0;
    foot            = '0;
    foot_bins       = '0;
    str_foot_bins   = '0;
    ft_items        = 0;
    ft_checks       = 0;
    sweep           = '0;
    ready           = 1'b0;
    bfm_go          = 1'b0;
    bfm_finished    = 1'b1;
    ready_pct       = 100;
    bfm_gap_pct     = 0;
    col_limit       = DC_CNT_W'(20 + $urandom % 40);
    reset_sweep     = SWEEPS / 4 + $urandom % (SWEEPS / 2);
    checks          = 0;
    stalls          = 0;
    words_sent      = 0;
    markers_seen    = 0;
    ovf_markers     = 0;
    drain_drops     = 0;
    fill_watch      = 1'b0;
    zero_checks     = 0;
    full_crossings  = 0;
    full_markers    = 0;

    str_foot        = '0;
    str_go          = 1'b0;
    str_sent        = 0;
    str_checks      = 0;
    str_stalls      = 0;
    str_full        = 0;
    str_wraps       = 0;
    str_ready_pct   = 100;
    str_next        = BX_W'(16'hFFFF - ($urandom % 3000));

    repeat (30) @(posedge clk_per);
    rst_n <= 1'b1;

    seq = SEQ_W'($urandom);
    foot.done_seq = seq;
    if (stream) begin
      run_stream();
    end else if (fill) begin
      col_limit   = '1;
      bfm_gap_pct = 0;
      fill_watch  = 1'b1;
      run_fill(seq);
    end else begin
      for (int unsigned s = 0; s < SWEEPS; s++) begin
        // Traffic mode changes every 40 sweeps
        if (s % 40 == 0) begin
          case ($urandom % 4)
            0: ready_pct = 100;
            1: ready_pct = 50;
            2: ready_pct = 3;
            default: ready_pct = 1;
          endcase
          bfm_gap_pct = ($urandom % 2) ? 0 : 30;
        end
        first = (s == 0) || (($urandom % 3) == 0);
        drain = first ? (($urandom % 8) == 0) : drain;
        seq   = seq + 1'b1;
        hits_in.delete(int'(seq));
        hits_out.delete(int'(seq));
        marker_out.delete(int'(seq));
        run_sweep(seq, first, drain, s == reset_sweep, $urandom % (MAX_WORDS + 1));
        if (s == reset_sweep) begin
          // Access in the first cycle after the reset: the next sweep starts
          // with the start pulse right away.
          seq = seq + 1'b1;
          hits_in.delete(int'(seq));
          hits_out.delete(int'(seq));
          marker_out.delete(int'(seq));
          sweep.start <= 1'b1;
          sweep.seq   <= seq;
          sweep.first <= 1'b1;
          sweep.drain <= 1'b0;
          tag_hits = 0;
          tag_ovf  = 1'b0;
          @(posedge clk_per);
          sweep.start <= 1'b0;
          begin
            eoc_item_t marker;
            marker        = '0;
            marker.marker = 1'b1;
            marker.seq    = seq;
            expected.push_back(marker);
          end
          bfm_seq      = seq;
          bfm_finished = 1'b0;
          bfm_go       = 1'b1;
          while (done_seq !== seq) @(posedge clk_per);
          checks++;
          @(posedge clk_bx);
          bfm_go = 1'b0;
        end
        if (($urandom % 16) == 0) begin
          col_limit = DC_CNT_W'((($urandom % 2) != 0) ? 16383 : 4 + $urandom % 60);
        end
      end
    end

    ready_pct = 100;
    repeat (200) @(posedge clk_per);
    if (expected.size() != 0) begin
      $display("FAIL %0d items never came out", expected.size());
      $fatal(1);
    end
    if (stream) begin
      if (str_checks != STR_WORDS || str_stalls == 0 || str_full == 0 || str_wraps == 0) begin
        $display("FAIL coverage: items %0d of %0d stalls %0d full %0d count wraps %0d", str_checks,
                 STR_WORDS, str_stalls, str_full, str_wraps);
        $fatal(1);
      end
    end else if (fill) begin
      if (checks == 0 || stalls == 0 || zero_checks == 0 || full_crossings == 0
          || full_markers == 0) begin
        $display("FAIL coverage: checks %0d stalls %0d free 0 %0d full %0d markers near full %0d",
                 checks, stalls, zero_checks, full_crossings, full_markers);
        $fatal(1);
      end
    end else if (checks == 0 || stalls == 0 || ovf_markers == 0 || drain_drops == 0) begin
      $display("FAIL coverage: checks %0d stalls %0d ovf markers %0d drain hits %0d", checks,
               stalls, ovf_markers, drain_drops);
      $fatal(1);
    end
    if (ft_items == 0 || ft_checks == 0) begin
      $display("FAIL coverage: %0d items with fine time, %0d checks of the narrow copies", ft_items,
               ft_checks);
      $fatal(1);
    end
    if (stream) begin
      $display("PASS tb_eoc stream seed %0d: %0d items, %0d stalled crossings, %0d full crossings",
               seed, str_checks, str_stalls, str_full);
    end else begin
      $display("PASS tb_eoc seed %0d: %0d checks, %0d words, %0d markers, %0d stalled crossings",
               seed, checks, words_sent, markers_seen, stalls);
    end
    $display("fine time: %0d items with fine time, %0d cycles of the narrow copies compared",
             ft_items, ft_checks);
    if (fill) begin
      $display("fill: %0d strobes with o_free 0, %0d full, %0d markers near full", zero_checks,
               full_crossings, full_markers);
    end
    $finish;
  end

  initial begin
    repeat (WATCHDOG) @(posedge clk_per);
    $display("FAIL watchdog after %0d cycles", WATCHDOG);
    $fatal(1);
  end

endmodule
