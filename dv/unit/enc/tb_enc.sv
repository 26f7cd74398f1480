// =============================================================================
// tb_enc.sv : encoder round trip through a decoder, TRIG and STREAM
// =============================================================================

module tb_enc;

  import erc_pkg::*;

  // ===========================================================================
  // Clock, reset and watchdog
  // ===========================================================================
  localparam int unsigned WATCHDOG = 2_000_000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int   cycle = 0;

  always #1 clk = !clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) begin
      $fatal(1, "FAIL watchdog at cycle %0d", cycle);
    end
  end

  // ===========================================================================
  // DUTs, one per build and fine-time width, selected by +stream and +ft_bits
  // ===========================================================================
  localparam int unsigned FT_WIDTHS = 3;
  localparam int unsigned FT_SET[FT_WIDTHS] = '{3, 1, 0};
  localparam int unsigned DUTS = 2 * FT_WIDTHS;

  evb_item_t  in_item;
  logic       in_valid;
  logic       in_ready;
  logic       tot_drop;
  logic       ft_en;
  enc_chunk_t chunk;
  logic       out_valid;
  logic       out_ready;
  bit         stream_mode = 1'b0;
  int         ft_bits = 3;
  int         dut_sel = 0;

  logic       [DUTS-1:0] dut_ready;
  enc_chunk_t            dut_chunk [DUTS];
  logic       [DUTS-1:0] dut_valid;

  for (genvar w = 0; w < FT_WIDTHS; w++) begin : g_width
    for (genvar b = 0; b < 2; b++) begin : g_build
      localparam int unsigned D = 2 * w + b;

      erc_enc #(
          .STREAM (1'(b)),
          .FT_BITS(FT_SET[w])
      ) u_dut (
          .i_clk     (clk),
          .i_rst_n   (rst_n && (dut_sel == D)),
          .i_item    (in_item),
          .i_valid   (in_valid && (dut_sel == D)),
          .o_ready   (dut_ready[D]),
          .i_tot_drop(tot_drop),
          .i_ft_en   (ft_en),
          .o_chunk   (dut_chunk[D]),
          .o_valid   (dut_valid[D]),
          .i_ready   (out_ready)
      );
    end
  end

  assign in_ready  = dut_ready[dut_sel];
  assign chunk     = dut_chunk[dut_sel];
  assign out_valid = dut_valid[dut_sel];

  // ===========================================================================
  // Stimulus and expected text
  // ===========================================================================
  evb_item_t   items          [$];
  bit          item_td        [$];
  bit          item_fe        [$];
  string       exp_lines      [$];
  int          checks = 0;
  int          seed = 1;
  int          gap = 20;
  int          stall = 0;
  int          n_events = 300;

  int unsigned rng;

  function automatic int xorshift(ref int unsigned state, input int n);
    state ^= state << 13;
    state ^= state >> 17;
    state ^= state << 5;
    return int'(state % n);
  endfunction

  function automatic int rnd(int n);
    return xorshift(rng, n);
  endfunction

  // Fine time draws come from their own generator, so that the other
  // stimulus of a seed is the same with and without +ft.
  int unsigned ft_rng;
  bit          ft_runs = 0;
  int          ft_forced = 0;
  int          n_heads = 0;
  int          n_opt = 0;

  function automatic int ft_rnd(int n);
    return xorshift(ft_rng, n);
  endfunction

  // Random bins of the four pixels of a region, zero above ft_bits
  function automatic logic [FT_FIELD_W-1:0] random_ft();
    logic [FT_FIELD_W-1:0] ft = '0;
    for (int p = 0; p < PIX_PER_REGION; p++) ft[FT_MAX*p+:FT_MAX] = FT_MAX'(ft_rnd(1 << ft_bits));
    return ft;
  endfunction

  // Option text of an event or frame line, and the tail of a HIT line
  function automatic string opt_text(input bit fe);
    return fe ? $sformatf(" %0d", ft_bits) : "";
  endfunction

  function automatic string hit_text(input int x, input int y, input bit td, input int tot,
                                     input bit fe, input int ft);
    string text = td ? $sformatf("HIT %0d %0d -", x, y) : $sformatf("HIT %0d %0d %0d", x, y, tot);
    return fe ? $sformatf("%s %0d", text, ft) : text;
  endfunction

  // Pixel (x, y) of a core to region bit, region row and DC in core
  function automatic void pix_to_region(input int x, input int y, output int dc, output int rr,
                                        output int p);
    dc = x / 2;
    rr = y / 2;
    p  = 2 * (y % 2) + (x % 2);
  endfunction

  // 8 x 8 map of one core, by pattern class
  function automatic void make_map(input int cls, output bit map[8][8]);
    int x0, y0;
    for (int y = 0; y < 8; y++) for (int x = 0; x < 8; x++) map[y][x] = 0;
    x0 = rnd(8);
    y0 = rnd(8);
    unique case (cls)
      0: map[y0][x0] = 1;
      1: begin
        for (int dy = 0; dy < 2; dy++)
        for (int dx = 0; dx < 2; dx++) if (x0 + dx < 8 && y0 + dy < 8) map[y0+dy][x0+dx] = 1;
      end
      2: for (int dy = 0; dy < 4; dy++) if (y0 + dy < 8) map[y0+dy][x0] = 1;
      3: for (int y = 0; y < 8; y++) for (int x = 0; x < 8; x++) map[y][x] = 1;
      4: for (int y = 0; y < 8; y++) for (int x = 0; x < 8; x++) map[y][x] = (rnd(10) == 0);
      5: for (int y = 0; y < 8; y++) for (int x = 0; x < 8; x++) map[y][x] = (rnd(10) < 7);
      6: begin
        for (int y = 0; y < 4; y++) for (int x = 0; x < 4; x++) map[4*(y0%2)+y][4*(x0%2)+x] = 1;
      end
      default: begin
        // every 4-bit region mask once, at random region positions
        int perm[16];
        for (int i = 0; i < 16; i++) perm[i] = i;
        for (int i = 15; i > 0; i--) begin
          int j = rnd(i + 1);
          int t = perm[i];
          perm[i] = perm[j];
          perm[j] = t;
        end
        for (int r = 0; r < 16; r++) begin
          for (int p = 0; p < 4; p++) begin
            if (perm[r][p]) map[2*(r/4)+p/2][2*(r%4)+p%2] = 1;
          end
        end
      end
    endcase
    if (cls < 7) begin
      bit any = 0;
      for (int y = 0; y < 8; y++) for (int x = 0; x < 8; x++) any |= map[y][x];
      if (!any) map[y0][x0] = 1;
    end
  endfunction

  // One core: HIT items in DC order with random region order inside a DC,
  // and HIT lines in tree order.
  function automatic int add_core(input int ccol, input int crow, input int cls, input bit td,
                                  input bit fe);
    bit         map      [8] [8];
    logic [3:0] tot      [8] [8];
    int         hits = 0;
    int         order    [4];
    int         ft       [8] [8];
    make_map(cls, map);
    for (int y = 0; y < 8; y++) for (int x = 0; x < 8; x++) tot[y][x] = 4'(rnd(16));
    for (int dc = 0; dc < 4; dc++) begin
      for (int i = 0; i < 4; i++) order[i] = i;
      for (int i = 3; i > 0; i--) begin
        int j = rnd(i + 1);
        int t = order[i];
        order[i] = order[j];
        order[j] = t;
      end
      for (int i = 0; i < 4; i++) begin
        evb_item_t it = '0;
        int rr = order[i];
        it.kind        = ITEM_HIT;
        it.ccol        = CCOL_W'(ccol);
        it.crow        = CROW_W'(crow);
        it.dc_in_core  = 2'(dc);
        it.row_in_core = 2'(rr);
        for (int p = 0; p < 4; p++) begin
          it.hitmap[p]   = map[2*rr+p/2][2*dc+p%2];
          it.tot[4*p+:4] = map[2*rr+p/2][2*dc+p%2] ? tot[2*rr+p/2][2*dc+p%2] : 4'(rnd(16));
        end
        it.ft = random_ft();
        for (int p = 0; p < 4; p++) ft[2*rr+p/2][2*dc+p%2] = int'(it.ft[FT_MAX*p+:FT_MAX]);
        if (it.hitmap != 0) begin
          items.push_back(it);
          item_td.push_back(0);
          item_fe.push_back(0);
        end
      end
    end
    for (int q = 0; q < 4; q++)
    for (int s = 0; s < 4; s++)
    for (int p = 0; p < 4; p++) begin
      int x = 4 * (q % 2) + 2 * (s % 2) + p % 2;
      int y = 4 * (q / 2) + 2 * (s / 2) + p / 2;
      if (map[y][x]) begin
        hits++;
        exp_lines.push_back(hit_text(8 * ccol + x, 8 * crow + y, td, int'(tot[y][x]), fe, ft[y][x]));
      end
    end
    return hits;
  endfunction

  // Mode 1 is the throughput burst of single-pixel cores, and mode 2 the
  // longest core record: a full core at the farthest address, closed by an
  // extended trailer.
  function automatic void add_event(input int mode);
    evb_item_t st = '0;
    evb_item_t en = '0;
    bit        td = bit'(rnd(4) == 0);
    bit        rej = (mode == 0) && (rnd(8) == 0);
    int        frames = rej ? 0 : 1 + rnd(8);
    int        hits = 0;
    bit        fe_in = ft_runs && ((mode != 0) || (ft_rnd(2) == 0));
    bit        fe = fe_in && (ft_bits > 0);
    st.kind     = ITEM_START;
    st.label    = 8'(rnd(256));
    st.bcid     = 12'(rnd(4096));
    st.trig_cnt = 16'(rnd(65536));
    items.push_back(st);
    item_td.push_back(td);
    item_fe.push_back(fe_in);
    exp_lines.push_back($sformatf("EVENT %0d %0d %0d%s", st.label, st.bcid, st.trig_cnt,
                                  opt_text(fe)));
    if (mode == 1) frames = 1;
    if (mode == 2) begin
      evb_item_t fr = '0;
      fr.kind = ITEM_FRAME;
      items.push_back(fr);
      item_td.push_back(0);
      item_fe.push_back(0);
      exp_lines.push_back("FRAME 0");
      hits = add_core(63, 63, 3, td, fe);
      frames = 0;
      rej = 1;
    end
    for (int f = 0; f < frames; f++) begin
      evb_item_t fr = '0;
      int        ccol = 0;
      int        crow = -1;
      int        ncores = (mode == 1) ? 40 : rnd(6);
      fr.kind  = ITEM_FRAME;
      fr.frame = 3'(f);
      items.push_back(fr);
      item_td.push_back(0);
      item_fe.push_back(0);
      exp_lines.push_back($sformatf("FRAME %0d", f));
      for (int c = 0; c < ncores; c++) begin
        int step = rnd(4);
        if (mode == 1) begin
          crow++;
          if (crow > 47) begin
            crow = 0;
            ccol++;
          end
        end else if (step == 0 && crow < 47) begin
          crow = crow + 1 + rnd(47 - crow);
        end else if (step == 1 && crow < 47) begin
          crow++;
        end else begin
          if (ccol + 1 > 49) break;
          ccol = (rnd(4) == 0) ? 49 : ccol + 1 + rnd(3);
          if (ccol > 49) ccol = 49;
          crow = (rnd(4) == 0) ? 47 : rnd(48);
        end
        hits += add_core(ccol, crow, (mode == 1) ? 0 : rnd(8), td, fe);
      end
    end
    en.kind = ITEM_END;
    en.hits = 16'(hits);
    if (rej || rnd(3) == 0) begin
      en.flags    = evt_flags_t'(rnd(1 << $bits(evt_flags_t)));
      en.dropped  = (rnd(2) == 0) ? 16'(rnd(65536)) : 16'(rnd(4));
      en.evq_lost = (rnd(2) == 0) ? 16'(rnd(65536)) : 16'(0);
      if (rej) en.flags.rej_spacing = 1'b1;
    end
    items.push_back(en);
    item_td.push_back(0);
    item_fe.push_back(0);
    exp_lines.push_back($sformatf("END %0d %0d %0d %03x", hits, en.dropped, en.evq_lost, en.flags));
  endfunction

  // ===========================================================================
  // STREAM frames
  // ===========================================================================
  // The expected header kind follows the rules of the frame format: an
  // increment header needs a previous frame, a step of 1 to 255 crossings, the
  // BCID stepping with it, the same tot_drop, no flag and fewer than 31
  // increments since the last full header.
  string       exp_kinds      [$];
  string       got_kinds      [$];
  int          n_frames = 1500;
  bit          m_have = 0;
  int          m_bx = 0;
  int          m_bcid = 0;
  bit          m_td = 0;
  bit          m_fe = 0;
  int          m_incs = 0;
  int          s_bx = 0;
  int          s_bcid = 0;
  bit          s_td = 0;
  bit          s_fe = 0;
  int          s_calm = 0;

  // HIT lines of a frame as a set, by pixel column then row
  function automatic void hit_lines(input int keys[$], input int tots[int], input bit td,
                                    input int fts[int], input bit fe, ref string lines[$]);
    keys.sort();
    foreach (keys[i]) begin
      lines.push_back(hit_text(keys[i] / 1024, keys[i] % 1024, td, tots[keys[i]], fe,
                               fts[keys[i]]));
    end
  endfunction

  // Mode 1 is the throughput burst of single-pixel cores, and mode 2 the
  // longest core record, one full core.
  function automatic void add_frame(input int mode);
    evb_item_t st = '0;
    evb_item_t en = '0;
    evb_item_t ent[$];
    evb_item_t grp[$];
    int        used[int];
    int        keys[$];
    int        tots[int];
    int        fts[int];
    bit        fe;
    bit        inc_but_ft;
    int        n_ent;
    int        step;
    bit        dense = 0;
    bit        plain;
    int        dense_cc = rnd(64);
    int        dense_cr = rnd(64);
    bit        late = 0;
    bit        bcid_err;
    int        flags;
    bit        inc;

    // Crossing, BCID, flags and tot_drop. Calm stretches of plain steps reach
    // the forced full header of every 32nd frame.
    step = rnd(100);
    if (s_calm > 0) s_calm--;
    else if (rnd(40) == 0) s_calm = 40 + rnd(40);
    plain = (mode != 0) || (s_calm > 0);
    if (plain) s_bx = s_bx + 1 + rnd(3);
    else if (step < 55) s_bx = s_bx + 1 + rnd(4);
    else if (step < 75) s_bx = s_bx + 1 + rnd(255);
    else if (step < 80) s_bx = s_bx + 255 + rnd(2);
    else if (step < 90) s_bx = s_bx + 256 + rnd(5000);
    else if (step < 95) begin
      late = 1;
      s_bx = (rnd(2) == 0) ? s_bx - rnd(70) : s_bx + 1 + rnd(3);
    end else s_bx = s_bx + 1;
    s_bx = s_bx & 32'hFFFF;
    if (plain || rnd(12) != 0) s_bcid = (m_have ? m_bcid + ((s_bx - m_bx) & 32'hFFFF) : s_bx) % 4096;
    else s_bcid = rnd(4096);
    if (!plain && rnd(15) == 0) s_td = !s_td;
    if (ft_runs && mode != 0) s_fe = 1;
    else if (ft_runs && ft_rnd(10) == 0) s_fe = !s_fe;
    fe = s_fe && (ft_bits > 0);
    flags = int'({late, (!plain && rnd(12) == 0) ? 2'(rnd(4)) : 2'b00});
    bcid_err = !plain && (rnd(20) == 0);
    flags[3] = bcid_err;

    inc_but_ft = m_have && (((s_bx - m_bx) & 32'hFFFF) inside {[1 : 255]})
                 && (s_bcid == (m_bcid + ((s_bx - m_bx) & 32'hFFFF)) % 4096) && (s_td == m_td)
                 && (flags == 0) && (m_incs < 31);
    inc = inc_but_ft && (fe == m_fe);
    if (inc_but_ft && !inc) ft_forced++;
    exp_kinds.push_back(inc ? "I" : "F");
    m_incs = inc ? m_incs + 1 : 0;
    m_have = 1;
    m_bx   = s_bx;
    m_bcid = s_bcid;
    m_td   = s_td;
    m_fe   = fe;

    st.kind            = ITEM_START;
    st.bx              = 16'(s_bx);
    st.bcid            = 12'(s_bcid);
    st.late            = late;
    st.flags.bcid_err  = flags[3];
    st.flags.hist_lost = flags[1];
    st.flags.hits_lost = flags[0];
    items.push_back(st);
    item_td.push_back(s_td);
    item_fe.push_back(s_fe);

    // Region entries, each region at most once in a frame
    if (late) n_ent = 1;
    else if (mode == 1) n_ent = 40;
    else if (mode == 2) n_ent = 16;
    else if (plain) n_ent = 1 + rnd(3);
    else if (rnd(6) == 0) n_ent = 17 + rnd(40);
    else if (rnd(8) == 0) begin
      dense = 1;
      n_ent = 4 + rnd(13);
    end else n_ent = 1 + rnd(6);
    while (ent.size() < n_ent) begin
      evb_item_t it = '0;
      int        cc = dense ? dense_cc : (rnd(3) == 0) ? rnd(64) : rnd(4);
      int        cr = dense ? dense_cr : (rnd(3) == 0) ? rnd(64) : rnd(4);
      int        dc = (mode == 2) ? ent.size() / 4 : rnd(4);
      int        rr = (mode == 2) ? ent.size() % 4 : rnd(4);
      int        key;
      if (mode == 2) begin
        cc = 63;
        cr = 63;
      end
      key = ((cc * 64 + cr) * 4 + dc) * 4 + rr;
      if (used.exists(key)) continue;
      used[key]      = 1;
      it.kind        = ITEM_HIT;
      it.ccol        = CCOL_W'(cc);
      it.crow        = CROW_W'(cr);
      it.dc_in_core  = 2'(dc);
      it.row_in_core = 2'(rr);
      it.hitmap      = (mode == 1) ? 4'(1 << rnd(4)) : (mode == 2) ? 4'hF : 4'(1 + rnd(15));
      it.tot         = 16'(rnd(65536));
      it.ft          = random_ft();
      ent.push_back(it);
      for (int p = 0; p < 4; p++) begin
        if (it.hitmap[p]) begin
          int k = (8 * cc + 2 * dc + p % 2) * 1024 + 8 * cr + 2 * rr + p / 2;
          keys.push_back(k);
          tots[k] = int'(it.tot[4*p+:4]);
          fts[k]  = int'(it.ft[FT_MAX*p+:FT_MAX]);
        end
      end
    end

    // Groups of at most SORT_GROUP entries in arrival order, each sorted by core
    while (ent.size() > 0) begin
      grp.delete();
      while (ent.size() > 0 && grp.size() < SORT_GROUP) grp.push_back(ent.pop_front());
      grp.sort() with (int'(item.ccol) * 64 + int'(item.crow));
      foreach (grp[i]) begin
        items.push_back(grp[i]);
        item_td.push_back(0);
        item_fe.push_back(0);
      end
    end

    en.kind = ITEM_END;
    items.push_back(en);
    item_td.push_back(0);
    item_fe.push_back(0);
    exp_lines.push_back($sformatf("FRAME %0d %0d %0x%s", s_bx, s_bcid, flags, opt_text(fe)));
    hit_lines(keys, tots, s_td, fts, fe, exp_lines);
  endfunction

  // ===========================================================================
  // Drivers
  // ===========================================================================
  int in_idx = 0;
  int tp_first = -1;
  int tp_last = -1;
  int tp_start = 0;
  int tp_end = 0;
  enc_chunk_t chunks[$];
  bit in_taken = 0;

  always @(posedge clk) begin
    in_taken <= rst_n && in_valid && in_ready;
    if (rst_n && in_valid && in_ready) begin
      if (in_idx == tp_start) tp_first <= cycle;
      if (in_idx == tp_end) tp_last <= cycle;
      in_idx <= in_idx + 1;
    end
    if (rst_n && out_valid && out_ready) begin
      chunks.push_back(chunk);
    end
  end

  always @(negedge clk) begin
    bit stall_now;
    if (!in_valid || in_taken) begin
      if (in_idx < items.size() && (rnd(
              100
          ) >= gap || (in_idx >= tp_start && in_idx <= tp_end))) begin
        in_valid <= 1'b1;
        in_item  <= items[in_idx];
      end else begin
        in_valid <= 1'b0;
        in_item  <= '0;
      end
    end
    tot_drop <= (in_idx < items.size() && items[in_idx].kind == ITEM_START) ? item_td[in_idx]
                                                                           : bit'(rnd(
        2
    ));
    ft_en <= (in_idx < items.size() && items[in_idx].kind == ITEM_START) ? item_fe[in_idx]
                                                                        : bit'(ft_rnd(2));
    stall_now = (stall != 0) && ((cycle / 300) % 3 == 1);
    if (in_idx >= tp_start && in_idx <= tp_end + 10) out_ready <= 1'b1;
    else out_ready <= !stall_now && (rnd(100) >= gap);
  end

  // ===========================================================================
  // Decoder
  // ===========================================================================
  int    chunk_idx = 0;
  bit    bits[$];
  bit    last_short;
  int    zero_chunks = 0;
  string got_lines[$];
  int    mask_seen[3][16];

  function automatic bit next_bit();
    if (bits.size() == 0) begin
      if (chunk_idx >= chunks.size()) $fatal(1, "FAIL decoder ran out of chunks");
      if (last_short) $fatal(1, "FAIL short chunk %0d inside an event", chunk_idx - 1);
      for (int i = 0; i < chunks[chunk_idx].nbits; i++)
      bits.push_back(chunks[chunk_idx].data[63-i]);
      last_short = (chunks[chunk_idx].nbits != 64);
      chunk_idx++;
    end
    return bits.pop_front();
  endfunction

  function automatic int get_bits(int n);
    int v = 0;
    for (int i = 0; i < n; i++) v = (v << 1) | int'(next_bit());
    return v;
  endfunction

  function automatic int get_eg(int k);
    int zeros = 0;
    int v;
    while (next_bit() == 0) zeros++;
    v = 1;
    for (int i = 0; i < zeros + k; i++) v = (v << 1) | int'(next_bit());
    return v - (1 << k);
  endfunction

  // Two-way flag pair: 0 first only, 10 second only, 11 both
  function automatic void get_pair(output bit a, output bit b);
    if (next_bit() == 0) begin
      a = 1;
      b = 0;
    end else begin
      a = next_bit();
      b = 1;
      if (a == 0) a = 0;
    end
  endfunction

  function automatic int get_mask(logic [1:0] lvl);
    bit l, r, b0, b1, b2, b3;
    int m;
    get_pair(l, r);
    b0 = 0;
    b1 = 0;
    b2 = 0;
    b3 = 0;
    if (l) get_pair(b0, b2);
    if (r) get_pair(b1, b3);
    m = int'(b0) | int'(b1) << 1 | int'(b2) << 2 | int'(b3) << 3;
    mask_seen[lvl][m]++;
    return m;
  endfunction

  // An event or frame ends in its last chunk, and one that fills that chunk is
  // closed by a 0-bit chunk.
  function automatic void close_record(input string what);
    if (bits.size() != 0) begin
      $fatal(1, "FAIL %s ends %0d bits before the end of chunk %0d", what, bits.size(),
             chunk_idx - 1);
    end
    if (!last_short) begin
      if (chunk_idx >= chunks.size() || chunks[chunk_idx].nbits != 0) begin
        $fatal(1, "FAIL %s filling chunk %0d is not closed by a 0-bit chunk", what, chunk_idx - 1);
      end
      chunk_idx++;
      zero_chunks++;
    end
    checks++;
  endfunction

  // Quad-tree of core (c, r) to pixel coordinates in tree order
  function automatic void get_tree(input int c, input int r, ref int px[$], ref int py[$]);
    int top = get_mask(0);
    for (int q = 0; q < 4; q++) begin
      if (top[q]) begin
        int qm = get_mask(1);
        for (int s = 0; s < 4; s++) begin
          if (qm[s]) begin
            int pm = get_mask(2);
            for (int p = 0; p < 4; p++) begin
              if (pm[p]) begin
                px.push_back(8 * c + 4 * (q % 2) + 2 * (s % 2) + p % 2);
                py.push_back(8 * r + 4 * (q / 2) + 2 * (s / 2) + p / 2);
              end
            end
          end
        end
      end
    end
  endfunction

  // Option field: reserved bits 0, then the fine-time width of the build
  function automatic void get_options(input string what);
    int opt = get_bits(4);
    if (opt != ft_bits) $fatal(1, "FAIL %s with option field %0d in a build of %0d fine-time bits",
                               what, opt, ft_bits);
  endfunction

  // After the header, 1 starts a frame, 00 the option field, and 01 is the
  // stop and the extended trailer of an event without frames.
  function automatic void decode_event();
    int label, bcid, trig, frame = 0, hits = 0;
    bit td, fe = 0, more, ext = 0, ext_read = 0;
    int flags = 0, dropped = 0, evq_lost = 0;
    bits.delete();
    last_short = 0;
    if (next_bit() != 0) $fatal(1, "FAIL event at chunk %0d does not start with 0", chunk_idx - 1);
    td    = bit'(get_bits(1));
    label = get_bits(8);
    bcid  = get_bits(12);
    trig  = get_bits(16);
    more  = next_bit();
    if (!more) begin
      if (next_bit() == 0) begin
        get_options("event");
        fe   = 1;
        more = next_bit();
      end else begin
        ext      = 1;
        ext_read = 1;
      end
    end
    got_lines.push_back($sformatf("EVENT %0d %0d %0d%s", label, bcid, trig, opt_text(fe)));
    while (more) begin
      int pc = 0, pr = -1;
      got_lines.push_back($sformatf("FRAME %0d", frame));
      frame++;
      forever begin
        int c, r;
        int px[$], py[$];
        if (next_bit() == 1) begin
          c = pc;
          r = pr + 1 + get_eg(1);
        end else if (next_bit() == 1) begin
          c = pc + 1 + get_eg(0);
          r = get_eg(1);
        end else begin
          break;
        end
        pc = c;
        pr = r;
        get_tree(c, r, px, py);
        foreach (px[i]) begin
          int tot = td ? 0 : get_bits(4);
          int ft = fe ? get_bits(ft_bits) : 0;
          hits++;
          got_lines.push_back(hit_text(px[i], py[i], td, tot, fe, ft));
        end
      end
      more = next_bit();
    end
    if (!ext_read) ext = next_bit();
    if (ext) begin
      flags    = get_bits($bits(evt_flags_t));
      dropped  = get_bits(16);
      evq_lost = get_bits(16);
    end
    got_lines.push_back($sformatf("END %0d %0d %0d %03x", hits, dropped, evq_lost, flags));
    close_record("event");
  endfunction

  int d_bx = -1;
  int d_bcid = 0;
  bit d_td = 0;
  bit d_fe = 0;

  // A 1 followed by eight 0 bits is the full header with options, and fewer
  // zeros are the prefix of EG0(delta - 1).
  function automatic void decode_frame();
    int fbx, fbcid, flags;
    int keys[$];
    int tots[int];
    int fts[int];
    bit full = 1;
    bits.delete();
    last_short = 0;
    if (next_bit() != 0) $fatal(1, "FAIL frame at chunk %0d does not start with 0", chunk_idx - 1);
    if (next_bit() == 1) begin
      int zeros = 0;
      while (zeros < 8 && next_bit() == 0) zeros++;
      if (zeros == 8) begin
        get_options("frame");
        d_fe = 1;
      end else begin
        int delta = 1;
        for (int i = 0; i < zeros; i++) delta = (delta << 1) | int'(next_bit());
        if (d_bx < 0) $fatal(1, "FAIL increment header in the first frame");
        fbx   = (d_bx + delta) % 65536;
        fbcid = (d_bcid + delta) % 4096;
        flags = 0;
        full  = 0;
        got_kinds.push_back("I");
      end
    end else begin
      d_fe = 0;
    end
    if (full) begin
      d_td  = bit'(get_bits(1));
      fbx   = get_bits(16);
      fbcid = get_bits(12);
      flags = get_bits(4);
      got_kinds.push_back("F");
    end
    d_bx   = fbx;
    d_bcid = fbcid;
    while (next_bit() == 1) begin
      int c = get_bits(6);
      int r = get_bits(6);
      int px[$], py[$];
      get_tree(c, r, px, py);
      foreach (px[i]) begin
        int k = px[i] * 1024 + py[i];
        if (tots.exists(k)) $fatal(1, "FAIL pixel %0d %0d twice in frame %0d", px[i], py[i], fbx);
        keys.push_back(k);
        tots[k] = d_td ? 0 : get_bits(4);
        fts[k]  = d_fe ? get_bits(ft_bits) : 0;
      end
    end
    got_lines.push_back($sformatf("FRAME %0d %0d %0x%s", fbx, fbcid, flags, opt_text(d_fe)));
    hit_lines(keys, tots, d_td, fts, d_fe, got_lines);
    close_record("frame");
  endfunction

  // ===========================================================================
  // Sequence
  // ===========================================================================
  initial begin
    int    n_items;
    string dump_file;
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("gap=%d", gap));
    void'($value$plusargs("stall=%d", stall));
    void'($value$plusargs("events=%d", n_events));
    void'($value$plusargs("frames=%d", n_frames));
    void'($value$plusargs("ft_bits=%d", ft_bits));
    stream_mode = $test$plusargs("stream");
    ft_runs     = $test$plusargs("fine_time");
    dut_sel     = -1;
    foreach (FT_SET[w]) if (FT_SET[w] == ft_bits) dut_sel = 2 * w + int'(stream_mode);
    if (dut_sel < 0) $fatal(1, "FAIL no DUT of %0d fine-time bits", ft_bits);
    rng = 32'h9E37_79B9 ^ (32'(seed) * 32'd2654435761);
    if (rng == 0) rng = 1;
    ft_rng = 32'h85EB_CA6B ^ (32'(seed) * 32'd2246822519);
    if (ft_rng == 0) ft_rng = 1;
    in_valid  = 1'b0;
    in_item   = '0;
    out_ready = 1'b0;
    tot_drop  = 1'b0;
    ft_en     = 1'b0;

    // Throughput burst of single-region cores first, then random events or
    // frames. STREAM starts near the wrap of the crossing count.
    tp_start = 2;
    if (stream_mode) begin
      s_bx = 65536 - 3000 + rnd(2000);
      add_frame(1);
      tp_end = items.size() - 3;
      if (ft_runs) add_frame(2);
      for (int f = 0; f < n_frames; f++) add_frame(0);
    end else begin
      add_event(1);
      tp_end = items.size() - 3;
      if (ft_runs) add_event(2);
      for (int e = 0; e < n_events; e++) add_event(0);
    end
    n_items = items.size();

    repeat (5) @(posedge clk);
    rst_n = 1'b1;

    wait (in_idx == n_items);
    repeat (2000) @(posedge clk);

    // Throughput of the burst
    if (tp_last - tp_first > (tp_end - tp_start) + (tp_end - tp_start) / 20) begin
      $fatal(1, "FAIL throughput: %0d items took %0d cycles", tp_end - tp_start + 1,
             tp_last - tp_first + 1);
    end
    checks++;
    $display("throughput: %0d items in %0d cycles", tp_end - tp_start + 1, tp_last - tp_first + 1);

    // Chunks as sent, one per line, for a comparison between two trees
    if ($value$plusargs("dump=%s", dump_file)) begin
      int fd;
      fd = $fopen(dump_file, "w");
      if (fd == 0) $fatal(1, "FAIL cannot write %s", dump_file);
      foreach (chunks[i]) $fdisplay(fd, "%016x %0d", chunks[i].data, chunks[i].nbits);
      $fclose(fd);
    end

    // Decode and compare
    if (stream_mode) begin
      while (chunk_idx < chunks.size()) decode_frame();
      if (got_kinds.size() != exp_kinds.size()) begin
        $fatal(1, "FAIL decoded %0d frame headers, expected %0d", got_kinds.size(),
               exp_kinds.size());
      end
      foreach (exp_kinds[i]) begin
        if (got_kinds[i] != exp_kinds[i]) begin
          $fatal(1, "FAIL frame %0d: expected header %s got %s", i, exp_kinds[i], got_kinds[i]);
        end
        checks++;
      end
    end else begin
      while (chunk_idx < chunks.size()) decode_event();
    end
    if (got_lines.size() != exp_lines.size()) begin
      $fatal(1, "FAIL decoded %0d lines, expected %0d", got_lines.size(), exp_lines.size());
    end
    foreach (exp_lines[i]) begin
      if (got_lines[i] != exp_lines[i]) begin
        $fatal(1, "FAIL line %0d: expected '%s' got '%s'", i, exp_lines[i], got_lines[i]);
      end
      checks++;
    end
    for (int l = 0; l < 3; l++) begin
      for (int m = 1; m < 16; m++) begin
        if (mask_seen[l][m] == 0) $fatal(1, "FAIL mask %0d never coded at tree level %0d", m, l);
      end
    end
    if (checks == 0) $fatal(1, "FAIL no checks");
    foreach (exp_lines[i]) begin
      string line;
      string head;
      int    spaces;
      line   = exp_lines[i];
      head   = stream_mode ? "FRAME" : "EVENT";
      spaces = 0;
      if (line.substr(0, 4) == head) begin
        for (int c = 0; c < line.len(); c++) spaces += int'(line.getc(c) == 8'h20);
        n_heads++;
        n_opt += int'(spaces == 4);
      end
    end
    if (ft_runs && ft_bits > 0 && (n_opt == 0 || n_opt == n_heads)) begin
      $fatal(1, "FAIL events or frames with and without fine time not both sent");
    end
    if (stream_mode) begin
      int n_inc = 0;
      foreach (exp_kinds[i]) n_inc += (exp_kinds[i] == "I");
      if (n_inc == 0 || n_inc == exp_kinds.size()) $fatal(1, "FAIL header kinds not both used");
      if (ft_runs && ft_bits > 0 && ft_forced == 0) begin
        $fatal(1, "FAIL no full header forced by a change of ft_en alone");
      end
      $display("PASS tb_enc STREAM seed %0d: %0d frames (%0d increment headers, %0d with %0d fine-time bits, %0d full headers forced by ft_en), %0d chunks (%0d of 0 bits), %0d checks",
               seed, exp_kinds.size(), n_inc, n_opt, ft_bits, ft_forced, chunks.size(), zero_chunks,
               checks);
    end else begin
      $display("PASS tb_enc seed %0d: %0d events (%0d with %0d fine-time bits), %0d chunks (%0d of 0 bits), %0d checks",
               seed, n_heads, n_opt, ft_bits, chunks.size(), zero_chunks, checks);
    end
    $finish;
  end

endmodule
