// =============================================================================
// tb_dcol.sv : core column with DC buses and end-of-column buffers
// =============================================================================

module tb_dcol;
  import erc_pkg::*;

  localparam int unsigned N_CCOL = 1;
  localparam int unsigned N_CROW = 4;
  localparam int unsigned N_DC = DC_PER_CORE * N_CCOL;
  localparam int unsigned N_PROW = CORE_PIX * N_CROW;
  localparam int unsigned N_PCOL = CORE_PIX * N_CCOL;
  localparam int unsigned N_REGIONS = REGIONS_PER_CORE * N_CCOL * N_CROW;
  localparam int unsigned LATENCY = 40;
  localparam int unsigned WATCHDOG = 2_000_000;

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
  // Devices under test
  // ---------------------------------------------------------------------------
  logic                                   rst_bx_n;
  logic                                   rst_per_n;
  logic        [  N_PROW-1:0][N_PCOL-1:0] disc;
  logic        [  N_PROW-1:0][N_PCOL-1:0] inj;
  logic        [    TS_W-1:0]             ts_seed;
  bcast_t                                 bcast;
  pcfg_req_t                              pcfg;
  bcast_t                                 bcast_edge;
  pcfg_req_t                              pcfg_edge;
  logic        [    N_DC-1:0][EOC_FREE_W-1:0] free;
  dc_foot_t    [    N_DC-1:0]             foot;
  sweep_desc_t                            sweep;
  logic        [DC_CNT_W-1:0]             col_limit;
  logic        [    N_DC-1:0][ SEQ_W-1:0] done_seq;
  eoc_item_t   [    N_DC-1:0]             item;
  logic        [    N_DC-1:0]             valid;
  logic        [    N_DC-1:0]             ready;

  erc_matrix #(
    .N_CCOL(N_CCOL),
    .N_CROW(N_CROW)
  ) u_matrix (
    .i_clk        (clk_bx),
    .i_rst_n      (rst_bx_n),
    .i_rst_root_n (rst_bx_n),
    .i_disc       (disc),
    .i_ft         ('0),
    .o_inj        (inj),
    .i_ts_seed    (ts_seed),
    .i_bcast      (bcast),
    .i_pcfg       (pcfg),
    .i_eoc_free   (free),
    .o_foot       (foot)
  );

  for (genvar dc = 0; dc < N_DC; dc++) begin : g_eoc
    erc_eoc #(
      .STREAM(1'b0)
    ) u_eoc (
      .i_clk      (clk_per),
      .i_rst_n    (rst_per_n),
      .i_bx_stb   (bx_stb),
      .i_bx_count ('0),
      .i_foot     (foot[dc]),
      .i_sweep    (sweep),
      .i_col_limit(col_limit),
      .i_cnt_clear(1'b0),
      .o_free     (free[dc]),
      .o_done_seq (done_seq[dc]),
      .o_item     (item[dc]),
      .o_str_item (),
      .o_valid    (valid[dc]),
      .i_ready    (ready[dc]),
      .o_ovf      ()
    );
  end

  // ---------------------------------------------------------------------------
  // Model state
  // ---------------------------------------------------------------------------
  typedef enum int {
    ENT_WAIT,
    ENT_TRIG,
    ENT_GONE
  } ent_state_e;

  typedef struct {
    int unsigned     cyc;
    int unsigned     crow;
    int unsigned     region;
    int unsigned     dc;
    int unsigned     rr;
    logic [3:0]      hitmap;
    logic [15:0]     tot;
    bit              pool;
    ent_state_e      state;
    int unsigned     reads;
    logic [TS_W-1:0] key;
  } entry_t;

  typedef struct {
    logic [TS_W-1:0] key;
    int unsigned     ready_cyc;
  } sweep_t;

  entry_t                  ents            [     $];
  int                      pix_entry       [N_PROW] [          N_PCOL];
  int unsigned             pix_count       [N_PROW] [          N_PCOL];
  bit                      pix_level       [N_PROW] [          N_PCOL];
  int unsigned             region_used     [N_CROW] [REGIONS_PER_CORE];
  int unsigned             pool_used       [N_CROW];
  int unsigned             rr_ptr          [  N_DC] [          N_CROW];
  pix_cfg_t                region_cfg      [N_CROW] [REGIONS_PER_CORE];
  bit                      region_stuck    [N_CROW] [REGIONS_PER_CORE];

  // Status expected per cycle of the leading-edge sample
  int unsigned             st_accepted     [int]    [            N_DC];
  int unsigned             st_full         [int]    [            N_DC];
  logic        [ TS_W-1:0] st_ts           [int];

  // Generator state
  int unsigned             pulse_left      [N_PROW] [          N_PCOL];
  bit                      pix_hold        [N_PROW] [          N_PCOL];
  bit                      pix_value       [N_PROW] [          N_PCOL];
  bit                      pix_drive       [N_PROW] [          N_PCOL];
  int unsigned             hit_pct_x10;
  bit                      hits_on;
  bit                      decisions_on;
  bit                      keep_all;
  bit                      overlap_on;
  int                      ov_first;
  int                      ov_last;
  logic        [ TS_W-1:0] ov_key          [int];
  int unsigned             back_to_back;
  int unsigned             full_crossings;

  // Periphery side
  sweep_t                  sweep_queue     [     $];
  eoc_item_t               expected        [  N_DC] [               $];
  int unsigned             tag_hits        [  N_DC];
  bit                      tag_ovf         [  N_DC];
  bit                      tag_drain;
  logic        [SEQ_W-1:0] seq;
  logic        [ TS_W-1:0] next_key;
  bit                      sweep_active;
  bit                      hold_sweeps;
  bit                      per_reset;
  int unsigned             ready_pct;
  bit                      win_stb_req;
  bit                      win_restart_req;
  bit                      flag_clr_req;
  logic        [ DC_W-1:0] flag_clr_dc;
  logic        [ROW_W-1:0] flag_clr_row;
  pcfg_req_t               pcfg_req;
  bit                      pcfg_pending;

  int unsigned             cyc;
  int unsigned             last_bx_reset;
  int unsigned             seed;
  int unsigned             checks;
  int unsigned             words_seen;
  int unsigned             markers_seen;
  int unsigned             status_checks;
  int unsigned             stall_crossings;
  int unsigned             pool_words;
  int unsigned             drop_full_seen;
  int unsigned             cfg_reads;
  int unsigned             flag_checks;
  int unsigned             sweeps_done;
  int unsigned             pending_reads   [     $];
  logic        [ DC_W-1:0] read_dc         [     $];
  logic        [ROW_W-1:0] read_row        [     $];

  function automatic int unsigned pop4(input logic [3:0] bits);
    return 32'(bits[0]) + 32'(bits[1]) + 32'(bits[2]) + 32'(bits[3]);
  endfunction

  function automatic string item_str(input eoc_item_t it);
    return $sformatf(
        "{marker %0d seq %0d row %0d hitmap %h tot %h dropped %0d col_ovf %0d}",
        it.marker,
        it.seq,
        it.row,
        it.hitmap,
        it.tot,
        it.dropped,
        it.col_ovf
    );
  endfunction

  function automatic void fail(input string msg);
    $display("FAIL cycle %0d: %s", cyc, msg);
    $fatal(1);
  endfunction

  // Pixel to region geometry
  function automatic int unsigned pix_crow(input int unsigned prow);
    return prow / CORE_PIX;
  endfunction

  function automatic int unsigned pix_region(input int unsigned prow, input int unsigned pcol);
    int unsigned dcs = (pcol % CORE_PIX) / 2;
    int unsigned rr = (prow % CORE_PIX) / 2;
    return ROWS_PER_CORE * dcs + rr;
  endfunction

  function automatic int unsigned pix_bit(input int unsigned prow, input int unsigned pcol);
    return 2 * (prow % 2) + (pcol % 2);
  endfunction

  function automatic void wipe_entries();
    for (int i = 0; i < ents.size(); i++) begin
      ents[i].state = ENT_GONE;
    end
    foreach (pix_entry[r, c]) pix_entry[r][c] = -1;
    foreach (region_used[r, g]) region_used[r][g] = 0;
    foreach (pool_used[r]) pool_used[r] = 0;
  endfunction

  function automatic void free_entry(input int idx);
    if (ents[idx].state == ENT_GONE) return;
    ents[idx].state = ENT_GONE;
    if (ents[idx].pool) pool_used[ents[idx].crow]--;
    else region_used[ents[idx].crow][ents[idx].region]--;
  endfunction

  // ---------------------------------------------------------------------------
  // Matrix model and pixel generator, one step per clk_bx edge
  // ---------------------------------------------------------------------------
  always @(posedge clk_bx) begin
    bc_trig_t trig;
    trig = bcast_edge.trig;

    // Foot status of the cycle that ends here
    if (rst_bx_n && cyc >= 8 && int'(cyc) - int'(STATUS_LAT) > int'(last_bx_reset)) begin
      for (int dc = 0; dc < N_DC; dc++) begin
        automatic int key = int'(cyc) - int'(STATUS_LAT);
        automatic int unsigned want_acc = st_accepted.exists(key) ? st_accepted[key][dc] : 0;
        automatic int unsigned want_full = st_full.exists(key) ? st_full[key][dc] : 0;
        if (foot[dc].status.ts !== st_ts[key] || foot[dc].status.accepted !== DC_CNT_W'(want_acc)
            || foot[dc].status.drop_full !== DC_CNT_W'(want_full)) begin
          fail($sformatf(
               "status dc %0d for cycle %0d: expected ts %0d acc %0d full %0d, seen ts %0d acc %0d full %0d",
               dc,
               key,
               st_ts[key],
               want_acc,
               want_full,
               foot[dc].status.ts,
               foot[dc].status.accepted,
               foot[dc].status.drop_full
               ));
        end
        status_checks++;
        if (want_full != 0) drop_full_seen++;
      end
      st_accepted.delete(int'(cyc) - int'(STATUS_LAT));
      st_full.delete(int'(cyc) - int'(STATUS_LAT));
    end

    // Readback at the foot
    for (int dc = 0; dc < N_DC; dc++) begin
      if (rst_bx_n && foot[dc].cfg_rsp.valid) begin
        int unsigned crow;
        int unsigned region;
        if (pending_reads.size() == 0 || pending_reads[0] != cyc || read_dc[0] != DC_W'(dc)) begin
          fail($sformatf("unexpected readback on dc %0d", dc));
        end
        crow   = read_row[0] / ROWS_PER_CORE;
        region = ROWS_PER_CORE * dc + read_row[0] % ROWS_PER_CORE;
        if (foot[dc].cfg_rsp.cfg !== region_cfg[crow][region] || foot[dc].cfg_rsp.automask !== '0
            || foot[dc].cfg_rsp.stuck !== region_stuck[crow][region] || foot[dc].cfg_rsp.hot !== 1'b0) begin
          fail($sformatf(
               "readback dc %0d row %0d: expected cfg %h stuck %0d, seen cfg %h stuck %0d",
               dc,
               read_row[0],
               region_cfg[crow][region],
               region_stuck[crow][region],
               foot[dc].cfg_rsp.cfg,
               foot[dc].cfg_rsp.stuck
               ));
        end
        void'(pending_reads.pop_front());
        void'(read_dc.pop_front());
        void'(read_row.pop_front());
        cfg_reads++;
        checks++;
      end
    end
    if (pending_reads.size() != 0 && pending_reads[0] < cyc) begin
      fail($sformatf("readback of dc %0d row %0d never came", read_dc[0], read_row[0]));
    end

    cyc = cyc + 1;
    ts_seed <= TS_W'(cyc + 1);

    if (!rst_bx_n) begin
      // Matrix reset: every entry and sample is lost
      wipe_entries();
      foreach (pix_level[r, c]) pix_level[r][c] = 1'b0;
      foreach (pix_count[r, c]) pix_count[r][c] = 0;
      foreach (rr_ptr[d, r]) rr_ptr[d][r] = 0;
      foreach (region_cfg[r, g]) region_cfg[r][g] = '0;
      foreach (region_stuck[r, g]) region_stuck[r][g] = 1'b0;
      last_bx_reset = cyc;
    end else begin
      // Broadcast of the cycle that ends here
      // Entries of the cycle that ends here are allocated at this edge, and
      // allocation wins over a flush.
      for (int i = 0; i < ents.size(); i++) begin
        if (ents[i].state == ENT_GONE || ents[i].cyc == cyc - 1) continue;
        if (trig.flush_all || (trig.flush_wait && ents[i].state == ENT_WAIT)) begin
          free_entry(i);
        end else if (trig.dec_valid && ents[i].state == ENT_WAIT
                     && TS_W'(ents[i].cyc) == trig.dec_ts) begin
          if (trig.dec_keep) begin
            ents[i].state = ENT_TRIG;
            ents[i].key   = trig.dec_key;
            ents[i].reads = trig.dec_nm1 + 1;
          end else begin
            free_entry(i);
          end
        end
      end
      if (pcfg_edge.valid && pcfg_edge.op == PCFG_WRITE) begin
        for (int r = 0; r < N_CROW; r++) begin
          for (int g = 0; g < REGIONS_PER_CORE; g++) begin
            if ((pcfg_edge.dc_all || pcfg_edge.dc == DC_W'(g / ROWS_PER_CORE))
                && (pcfg_edge.row_all || pcfg_edge.row == ROW_W'(ROWS_PER_CORE * r + g % ROWS_PER_CORE))) begin
              region_cfg[r][g] = pcfg_edge.data;
            end
          end
        end
      end
      if (bcast_edge.guard.flag_clr) begin
        for (int r = 0; r < N_CROW; r++) begin
          for (int g = 0; g < REGIONS_PER_CORE; g++) begin
            if (bcast_edge.guard.flag_clr_dc == DC_W'(g / ROWS_PER_CORE)
                && bcast_edge.guard.flag_clr_row == ROW_W'(ROWS_PER_CORE * r + g % ROWS_PER_CORE)) begin
              region_stuck[r][g] = 1'b0;
            end
          end
        end
      end

      // ToT of running pixels, then leading edges sampled at this edge
      begin
        logic [3:0] lead[N_CROW][REGIONS_PER_CORE];
        int unsigned wants[N_CROW];
        foreach (lead[r, g]) lead[r][g] = '0;
        for (int r = 0; r < N_PROW; r++) begin
          for (int c = 0; c < N_PCOL; c++) begin
            automatic
            bit
            level = disc[r][c] && !region_cfg[pix_crow(
                r
            )][pix_region(
                r, c
            )].mask[pix_bit(
                r, c
            )];
            if (pix_count[r][c] != 0) begin
              if (!level || pix_count[r][c] == 14) begin
                automatic int e = pix_entry[r][c];
                automatic logic [3:0] tot = level ? 4'hF : 4'(pix_count[r][c]);
                if (e >= 0 && ents[e].state != ENT_GONE) begin
                  ents[e].tot[4*pix_bit(r, c)+:4] = tot;
                end
                pix_count[r][c] = 0;
              end else begin
                pix_count[r][c]++;
              end
            end
            if (level && !pix_level[r][c]) begin
              lead[pix_crow(r)][pix_region(r, c)][pix_bit(r, c)] = 1'b1;
            end
            pix_level[r][c] = level;
          end
        end

        // Allocation: region, then pool in region order, else dropped
        st_ts[cyc] = TS_W'(cyc);
        for (int dc = 0; dc < N_DC; dc++) begin
          st_accepted[cyc][dc] = 0;
          st_full[cyc][dc]     = 0;
        end
        foreach (wants[r]) wants[r] = 0;
        for (int r = 0; r < N_CROW; r++) begin
          for (int g = 0; g < REGIONS_PER_CORE; g++) begin
            entry_t e;
            automatic int unsigned dc = g / ROWS_PER_CORE;
            if (lead[r][g] == '0) continue;
            e.cyc    = cyc;
            e.crow   = r;
            e.region = g;
            e.dc     = dc;
            e.rr     = g % ROWS_PER_CORE;
            e.hitmap = lead[r][g];
            e.tot    = '0;
            e.state  = ENT_WAIT;
            e.reads  = 0;
            e.key    = '0;
            if (region_used[r][g] < REGION_ENTRIES) begin
              e.pool = 1'b0;
              region_used[r][g]++;
            end else if (pool_used[r] < POOL_ENTRIES) begin
              e.pool = 1'b1;
              pool_used[r]++;
              wants[r]++;
            end else begin
              st_full[cyc][dc] += pop4(lead[r][g]);
              continue;
            end
            st_accepted[cyc][dc] += pop4(lead[r][g]);
            ents.push_back(e);
            for (int p = 0; p < 4; p++) begin
              if (lead[r][g][p]) begin
                automatic int unsigned prow = CORE_PIX * r + 2 * (g % ROWS_PER_CORE) + p / 2;
                automatic int unsigned pcol = 2 * (g / ROWS_PER_CORE) + p % 2;
                pix_entry[prow][pcol] = ents.size() - 1;
                pix_count[prow][pcol] = 1;
              end
            end
          end
        end
      end
    end

    // Pixel generator: short pulses, and no region is allowed near full so
    // that the random traffic never spills. Held pixels take their value
    // from the directed steps.
    for (int r = 0; r < N_PROW; r++) begin
      for (int c = 0; c < N_PCOL; c++) begin
        if (pix_hold[r][c]) begin
          pix_drive[r][c] = pix_value[r][c];
        end else if (pulse_left[r][c] > 1) begin
          pulse_left[r][c]--;
        end else if (pulse_left[r][c] == 1) begin
          pulse_left[r][c] = 0;
          pix_drive[r][c]  = 1'b0;
        end else if (pix_drive[r][c]) begin
          pix_drive[r][c] = 1'b0;
        end else if (hits_on && ($urandom % 1000) < hit_pct_x10 && region_used[pix_crow(
                r
            )][pix_region(
                r, c
            )] <= 5) begin
          pulse_left[r][c] = 1 + $urandom % 6;
          pix_drive[r][c]  = 1'b1;
        end
        disc[r][c] <= pix_drive[r][c];
      end
    end

    // Edge registers of the matrix: what the regions act on at the next edge
    bcast_edge = bcast;
    pcfg_edge  = rst_bx_n ? pcfg : '0;
  end

  // ---------------------------------------------------------------------------
  // Periphery: decisions, sweeps, configuration and guard strobes
  // ---------------------------------------------------------------------------
  function automatic void expect_sweep(input logic [TS_W-1:0] key, input bit first,
                                       input bit drain);
    for (int dc = 0; dc < N_DC; dc++) begin
      int unsigned dropped = 0;
      eoc_item_t   marker;
      if (first) begin
        tag_hits[dc] = 0;
        tag_ovf[dc]  = 1'b0;
      end
      for (int r = 0; r < N_CROW; r++) begin
        int idx[ROWS_PER_CORE];
        int last = -1;
        foreach (idx[k]) idx[k] = -1;
        for (int i = 0; i < ents.size(); i++) begin
          if (ents[i].state == ENT_TRIG && ents[i].key == key && ents[i].dc == dc
              && ents[i].crow == r && ents[i].reads > 0) begin
            if (idx[ents[i].rr] >= 0) fail("two entries of one region share a key");
            idx[ents[i].rr] = i;
          end
        end
        // Round robin from the slice pointer
        for (int step = 0; step < ROWS_PER_CORE; step++) begin
          int unsigned rr = (rr_ptr[dc][r] + step) % ROWS_PER_CORE;
          int i = idx[rr];
          int unsigned hits;
          if (i < 0) continue;
          last = rr;
          hits = pop4(ents[i].hitmap);
          ents[i].reads--;
          if (ents[i].pool) pool_words++;
          if (drain) begin
            dropped += hits;
          end else if (tag_ovf[dc] || (tag_hits[dc] + hits > col_limit)) begin
            dropped += hits;
            tag_ovf[dc] = 1'b1;
          end else begin
            eoc_item_t word;
            word        = '0;
            word.seq    = seq;
            word.row    = ROW_W'(ROWS_PER_CORE * r + rr);
            word.hitmap = ents[i].hitmap;
            word.tot    = ents[i].tot;
            expected[dc].push_back(word);
            tag_hits[dc] += hits;
          end
        end
        if (last >= 0) rr_ptr[dc][r] = (last + 1) % ROWS_PER_CORE;
      end
      marker         = '0;
      marker.marker  = 1'b1;
      marker.seq     = seq;
      marker.dropped = DC_CNT_W'(dropped);
      marker.col_ovf = tag_ovf[dc];
      expected[dc].push_back(marker);
    end
  endfunction

  function automatic void finish_sweep(input logic [TS_W-1:0] key);
    for (int i = 0; i < ents.size(); i++) begin
      if (ents[i].state == ENT_TRIG && ents[i].key == key && ents[i].reads == 0) begin
        free_entry(i);
      end
    end
  endfunction

  logic [TS_W-1:0] active_key;
  bit              ended_here;

  always @(posedge clk_per) begin
    sweep.start <= 1'b0;
    if (bx_stb) begin
      bc_trig_t  trig;
      bc_guard_t guard;
      trig  = '0;
      guard = '0;

      if (per_reset) begin
        trig         = BC_TRIG_RESET;
        sweep_active = 1'b0;
      end else begin
        // Decision for the crossing LATENCY cycles back. In the overlap
        // phase a tag of window WIN_MAX starts at every crossing from
        // ov_first to ov_last, and each tag's sweeps are queued once the last
        // crossing of its window is decided.
        if (cyc >= LATENCY && decisions_on) begin
          automatic int x = int'(cyc) - int'(LATENCY);
          automatic int tag_lo = (x - int'(WIN_MAX) + 1 > ov_first) ? x - int'(WIN_MAX) + 1 : ov_first;
          automatic int tag_hi = (x < ov_last) ? x : ov_last;
          trig.dec_valid = 1'b1;
          trig.dec_ts    = TS_W'(x);
          if (overlap_on) begin
            trig.dec_keep = (tag_hi >= tag_lo);
            trig.dec_nm1  = NREAD_W'(tag_hi - tag_lo);
          end else begin
            trig.dec_keep = keep_all || (($urandom % 100) < 20);
            trig.dec_nm1  = (($urandom % 4) == 0) ? 3'd1 : 3'd0;
          end
          trig.dec_key = next_key;
          if (trig.dec_keep) begin
            foreach (ents[i]) begin
              if (ents[i].state == ENT_TRIG && ents[i].key == next_key) begin
                fail($sformatf("test reuses key %0d while it is outstanding", next_key));
              end
            end
            if (overlap_on) begin
              ov_key[x] = next_key;
            end else begin
              for (int n = 0; n <= int'(trig.dec_nm1); n++) begin
                sweep_queue.push_back('{key: next_key, ready_cyc: cyc + 2 + EDGE_PIPE});
              end
            end
            next_key = next_key + 1'b1;
          end
          if (overlap_on && x - int'(WIN_MAX) + 1 >= ov_first && x - int'(WIN_MAX) + 1 <= ov_last) begin
            for (int k = x - int'(WIN_MAX) + 1; k <= x; k++) begin
              sweep_queue.push_back('{key: ov_key[k], ready_cyc: cyc + 2 + EDGE_PIPE});
            end
          end
        end

        // Sweep sequencer
        ended_here = 1'b0;
        if (sweep_active) begin
          automatic bit all_done = 1'b1;
          for (int dc = 0; dc < N_DC; dc++) begin
            if (done_seq[dc] != seq) all_done = 1'b0;
            if (!u_matrix.bus_en[dc]) stall_crossings++;
          end
          if (all_done) begin
            sweep_active = 1'b0;
            finish_sweep(active_key);
            sweeps_done++;
            ended_here   = 1'b1;
          end else begin
            trig.sw_en  = 1'b1;
            trig.sw_key = active_key;
            trig.sw_seq = seq;
          end
        end
        if (!sweep_active && !hold_sweeps && sweep_queue.size() != 0
            && sweep_queue[0].ready_cyc <= cyc) begin
          automatic bit first = ($urandom % 2) == 0;
          if (ended_here) back_to_back++;
          active_key = sweep_queue.pop_front().key;
          seq        = seq + 1'b1;
          if (first) tag_drain = ($urandom % 8) == 0;
          expect_sweep(active_key, first, tag_drain);
          sweep.start <= 1'b1;
          sweep.seq   <= seq;
          sweep.tag   <= TAG_W'(active_key);
          sweep.first <= first;
          sweep.drain <= tag_drain;
          sweep_active = 1'b1;
          trig.sw_start = 1'b1;
          trig.sw_en    = 1'b1;
          trig.sw_key   = active_key;
          trig.sw_seq   = seq;
        end
        if (!sweep_active) begin
          trig.sw_seq = seq;
        end
      end

      guard.win_stb      = win_stb_req;
      guard.win_restart  = win_restart_req;
      guard.flag_clr     = flag_clr_req;
      guard.flag_clr_dc  = flag_clr_dc;
      guard.flag_clr_row = flag_clr_row;
      win_stb_req        = 1'b0;
      win_restart_req    = 1'b0;
      flag_clr_req       = 1'b0;

      bcast.trig <= trig;
      bcast.guard <= guard;

      pcfg <= pcfg_pending ? pcfg_req : '0;
      if (pcfg_pending && pcfg_req.op == PCFG_READ) begin
        pending_reads.push_back(cyc + 2 + EDGE_PIPE);
        read_dc.push_back(pcfg_req.dc);
        read_row.push_back(pcfg_req.row);
      end
      pcfg_pending = 1'b0;
    end
  end

  function automatic void dump_entries(input int unsigned dc, input logic [ROW_W-1:0] row);
    foreach (ents[i]) begin
      if (ents[i].dc == dc && ROW_W'(ROWS_PER_CORE * ents[i].crow + ents[i].rr) == row) begin
        $display("  entry %0d cyc %0d state %0d key %0d reads %0d pool %0d hitmap %h tot %h", i,
                 ents[i].cyc, ents[i].state, ents[i].key, ents[i].reads, ents[i].pool,
                 ents[i].hitmap, ents[i].tot);
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Event builder side
  // ---------------------------------------------------------------------------
  always @(posedge clk_per) begin
    for (int dc = 0; dc < N_DC; dc++) begin
      ready[dc] <= ($urandom % 100) < ready_pct;
      if (rst_per_n && valid[dc] && ready[dc]) begin
        eoc_item_t want;
        if (expected[dc].size() == 0)
          fail($sformatf("dc %0d unexpected item %s", dc, item_str(item[dc])));
        want = expected[dc].pop_front();
        if (item[dc] !== want) begin
          dump_entries(dc, item[dc].row);
          fail($sformatf("dc %0d expected %s seen %s", dc, item_str(want), item_str(item[dc])));
        end
        checks++;
        if (want.marker) markers_seen++;
        else words_seen++;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Directed steps
  // ---------------------------------------------------------------------------
  task automatic crossings(input int unsigned n);
    repeat (n) @(posedge clk_bx);
  endtask

  function automatic int unsigned eoc_occ(input int unsigned dc);
    case (dc)
      0: return int'(g_eoc[0].u_eoc.g_trig.u_trig.occ);
      1: return int'(g_eoc[1].u_eoc.g_trig.u_trig.occ);
      2: return int'(g_eoc[2].u_eoc.g_trig.u_trig.occ);
      default: return int'(g_eoc[3].u_eoc.g_trig.u_trig.occ);
    endcase
  endfunction

  function automatic int unsigned live_entries();
    int unsigned n = 0;
    foreach (ents[i]) if (ents[i].state != ENT_GONE) n++;
    return n;
  endfunction

  task automatic wait_for(input string what, input bit cond_live, input bit cond_queue);
    int unsigned guard_count = 0;
    while (sweep_active || (cond_live && live_entries() != 0)
           || (cond_queue && sweep_queue.size() != 0)) begin
      crossings(1);
      guard_count++;
      if (guard_count > 20000) fail($sformatf("%s never happened", what));
    end
  endtask

  // Stops new sweeps and waits for the active one to finish
  task automatic hold_and_wait();
    hold_sweeps = 1'b1;
    wait_for("end of the active sweep", 1'b0, 1'b0);
  endtask

  task automatic pixel_config(input pcfg_op_e op, input bit all, input logic [DC_W-1:0] dc,
                              input logic [ROW_W-1:0] row, input pix_cfg_t data);
    @(posedge clk_per);
    while (phase != 0) @(posedge clk_per);
    pcfg_req.valid   = 1'b1;
    pcfg_req.op      = op;
    pcfg_req.dc_all  = all;
    pcfg_req.dc      = dc;
    pcfg_req.row_all = all;
    pcfg_req.row     = row;
    pcfg_req.data    = data;
    pcfg_pending     = 1'b1;
    crossings(2);
  endtask

  task automatic check_inj();
    crossings(3);
    for (int r = 0; r < N_PROW; r++) begin
      for (int c = 0; c < N_PCOL; c++) begin
        if (inj[r][c] !== region_cfg[pix_crow(r)][pix_region(r, c)].inj[pix_bit(r, c)]) begin
          fail($sformatf("injection enable of pixel row %0d col %0d", r, c));
        end
        checks++;
      end
    end
  endtask

  task automatic config_traffic(input int unsigned n);
    for (int k = 0; k < n; k++) begin
      pix_cfg_t data;
      data.mask = '0;
      data.inj  = 4'($urandom);
      if (($urandom % 3) == 0) begin
        pixel_config(PCFG_WRITE, 1'b0, DC_W'($urandom % N_DC),
                     ROW_W'($urandom % (ROWS_PER_CORE * N_CROW)), data);
      end
      pixel_config(PCFG_READ, 1'b0, DC_W'($urandom % N_DC),
                   ROW_W'($urandom % (ROWS_PER_CORE * N_CROW)), '0);
    end
    check_inj();
  endtask

  // Lowest stuck region per DC at the foot
  task automatic check_flags();
    crossings(10);
    for (int dc = 0; dc < N_DC; dc++) begin
      bit               want_valid = 1'b0;
      logic [ROW_W-1:0] want_row = '0;
      for (int row = ROWS_PER_CORE * N_CROW - 1; row >= 0; row--) begin
        if (region_stuck[row/ROWS_PER_CORE][ROWS_PER_CORE*dc+row%ROWS_PER_CORE]) begin
          want_valid = 1'b1;
          want_row   = ROW_W'(row);
        end
      end
      if (foot[dc].status.flag_valid !== want_valid
          || (want_valid && (foot[dc].status.flag_row !== want_row
                             || foot[dc].status.flag_kind !== FLAG_STUCK))) begin
        fail($sformatf(
             "flag dc %0d: expected valid %0d row %0d, seen valid %0d row %0d kind %0d",
             dc,
             want_valid,
             want_row,
             foot[dc].status.flag_valid,
             foot[dc].status.flag_row,
             foot[dc].status.flag_kind
             ));
      end
      flag_checks++;
      checks++;
    end
  endtask

  task automatic stuck_phase();
    int unsigned prows[$];
    int unsigned pcols[$];
    repeat (6) begin
      int unsigned r = $urandom % N_PROW;
      int unsigned c = $urandom % N_PCOL;
      prows.push_back(r);
      pcols.push_back(c);
      pix_value[r][c]  = pix_drive[r][c];
      pix_hold[r][c]   = 1'b1;
      pulse_left[r][c] = 0;
    end
    crossings(2);
    foreach (prows[i]) pix_value[prows[i]][pcols[i]] = 1'b1;
    crossings(3);
    win_stb_req = 1'b1;
    crossings(4);

    // A restart strobe with the pixels still high ends no window, so nothing
    // is flagged until the next normal strobe.
    win_stb_req     = 1'b1;
    win_restart_req = 1'b1;
    check_flags();
    win_stb_req = 1'b1;
    crossings(2);
    foreach (prows[i]) region_stuck[pix_crow(prows[i])][pix_region(prows[i], pcols[i])] = 1'b1;
    check_flags();
    pixel_config(PCFG_READ, 1'b0, DC_W'(pcols[0] / 2), ROW_W'(prows[0] / 2), '0);

    // Clear the flagged regions one at a time
    foreach (prows[i]) begin
      @(posedge clk_per);
      while (phase != 0) @(posedge clk_per);
      flag_clr_dc  = DC_W'(pcols[i] / 2);
      flag_clr_row = ROW_W'(prows[i] / 2);
      flag_clr_req = 1'b1;
      crossings(2);
      check_flags();
    end
    foreach (prows[i]) pix_value[prows[i]][pcols[i]] = 1'b0;
    crossings(1);
    foreach (prows[i]) pix_hold[prows[i]][pcols[i]] = 1'b0;
  endtask

  // One region takes 16 leading edges in a row with nothing else in its core
  task automatic burst_phase();
    int unsigned crow = $urandom % N_CROW;
    int unsigned prow = CORE_PIX * crow + $urandom % CORE_PIX;
    int unsigned pcol = $urandom % N_PCOL;
    hits_on = 1'b0;
    crossings(LATENCY + 10);
    wait_for("empty matrix", 1'b1, 1'b0);
    crossings(4);
    for (int r = 0; r < N_PROW; r++) begin
      for (int c = 0; c < N_PCOL; c++) begin
        if (pix_drive[r][c] || pix_count[r][c] != 0) begin
          fail($sformatf(
               "burst phase not quiet: pixel row %0d col %0d disc %b count %0d pulse %0d",
               r,
               c,
               disc[r][c],
               pix_count[r][c],
               pulse_left[r][c]
               ));
        end
      end
    end
    pix_value[prow][pcol] = 1'b0;
    pix_hold[prow][pcol] = 1'b1;
    keep_all = 1'b0;
    repeat (16) begin
      pix_value[prow][pcol] = 1'b1;
      crossings(1);
      pix_value[prow][pcol] = 1'b0;
      crossings(1);
    end
    pix_hold[prow][pcol] = 1'b0;
    hits_on = 1'b1;

    // Keep the burst crossings so that the pool entries are read out
    keep_all = 1'b1;
    crossings(LATENCY);
    keep_all = 1'b0;
  endtask

  // Output stopped while every crossing is kept: the buffers fill, the feet
  // run out of credit and hold the words in the regions until it resumes.
  task automatic fill_phase();
    int unsigned seen = 0;
    ready_pct   = 0;
    keep_all    = 1'b1;
    hit_pct_x10 = 8;
    repeat (240) begin
      crossings(1);
      for (int dc = 0; dc < N_DC; dc++) begin
        if (eoc_occ(dc) == EOC_DEPTH) seen++;
      end
    end
    keep_all  = 1'b0;
    ready_pct = 100;
    if (seen == 0) fail("fill phase: no end-of-column buffer filled");
    full_crossings += seen;
  endtask

  // Tags of window WIN_MAX at spacing 1, with each sweep started in the
  // crossing in which the previous one is seen done
  task automatic overlap_phase();
    int unsigned start_b2b = back_to_back;
    ready_pct   = 100;
    hit_pct_x10 = 7;
    ov_first    = int'(cyc) - int'(LATENCY) + 4;
    ov_last     = ov_first + 40;
    overlap_on  = 1'b1;
    crossings(4 + 40 + WIN_MAX + 2);
    wait_for("end of the overlap sweeps", 1'b0, 1'b1);
    overlap_on = 1'b0;
    ov_key.delete();
    if (back_to_back - start_b2b < 40 * WIN_MAX / 2) begin
      fail($sformatf("overlap phase: only %0d back-to-back sweeps", back_to_back - start_b2b));
    end
  endtask

  task automatic matrix_reset();
    hold_and_wait();
    crossings($urandom % 5);
    rst_bx_n <= 1'b0;
    crossings(2);
    hold_sweeps = 1'b0;
    crossings(8 + $urandom % 8);
    // Pixels high when the reset ends are leading edges in the first cycle
    for (int k = 0; k < 4; k++) begin
      int unsigned r = $urandom % N_PROW;
      int unsigned c = $urandom % N_PCOL;
      if (!pix_hold[r][c] && pulse_left[r][c] == 0 && !pix_drive[r][c]) begin
        pulse_left[r][c] = 4;
        pix_drive[r][c]  = 1'b1;
      end
    end
    crossings(1);
    rst_bx_n <= 1'b1;
    pixel_config(PCFG_WRITE, 1'b1, '0, '0, '{mask: '0, inj: 4'($urandom)});
    check_inj();
  endtask

  task automatic periphery_reset();
    ready_pct = 3;
    crossings(30);
    hold_and_wait();
    crossings($urandom % 7);
    @(posedge clk_per);
    while (phase != 0) @(posedge clk_per);
    rst_per_n <= 1'b0;
    per_reset   = 1'b1;
    hold_sweeps = 1'b1;
    crossings(1);
    foreach (expected[dc]) expected[dc].delete();
    foreach (tag_hits[dc]) tag_hits[dc] = 0;
    foreach (tag_ovf[dc]) tag_ovf[dc] = 1'b0;
    // The sequencer restarts with the periphery, and the feet take the
    // reset broadcast's sequence 0.
    seq = '0;
    crossings(4);
    per_reset = 1'b0;
    rst_per_n <= 1'b1;
    hold_sweeps = 1'b0;
  endtask

  // ---------------------------------------------------------------------------
  // Main
  // ---------------------------------------------------------------------------
  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));

    rst_bx_n      = 1'b0;
    rst_per_n     = 1'b0;
    ts_seed       = TS_W'(1);
    bcast         = '{trig: BC_TRIG_RESET, guard: '0};
    pcfg          = '0;
    bcast_edge    = bcast;
    pcfg_edge     = '0;
    sweep         = '0;
    ready         = '0;
    col_limit     = DC_CNT_W'(16383);
    ready_pct     = 100;
    hit_pct_x10   = 4;
    hits_on       = 1'b1;
    decisions_on  = 1'b1;
    keep_all      = 1'b0;
    overlap_on    = 1'b0;
    ov_first      = 0;
    ov_last       = -1;
    back_to_back  = 0;
    full_crossings = 0;
    // o_done_seq is 0 after reset, so sequence 0 counts as done and the
    // first sweep is 1.
    seq           = '0;
    next_key      = TS_W'($urandom);
    sweep_active  = 1'b0;
    hold_sweeps   = 1'b0;
    per_reset     = 1'b0;
    win_stb_req   = 1'b0;
    win_restart_req = 1'b0;
    flag_clr_req  = 1'b0;
    pcfg_pending  = 1'b0;
    tag_drain     = 1'b0;
    cyc           = 0;
    last_bx_reset = 0;
    checks        = 0;
    foreach (pulse_left[r, c]) pulse_left[r][c] = 0;
    foreach (pix_hold[r, c]) pix_hold[r][c] = 1'b0;
    foreach (pix_value[r, c]) pix_value[r][c] = 1'b0;
    foreach (pix_drive[r, c]) pix_drive[r][c] = 1'b0;
    foreach (pix_level[r, c]) pix_level[r][c] = 1'b0;
    foreach (pix_count[r, c]) pix_count[r][c] = 0;
    foreach (tag_hits[d]) tag_hits[d] = 0;
    foreach (tag_ovf[d]) tag_ovf[d] = 1'b0;
    wipe_entries();

    crossings(4);
    rst_per_n <= 1'b1;
    rst_bx_n  <= 1'b1;
    crossings(2);

    // Configuration broadcast, single writes and readback
    pixel_config(PCFG_WRITE, 1'b1, '0, '0, '{mask: '0, inj: 4'($urandom)});
    check_inj();
    config_traffic(6);

    // Random traffic under changing backpressure and column limits
    for (int block = 0; block < 8; block++) begin
      case ((block == 0) ? 4 : $urandom % 4)
        0: ready_pct = 100;
        1: ready_pct = 30;
        2: ready_pct = 10;
        3: ready_pct = 3;
        default: ready_pct = 1;
      endcase
      if (($urandom % 2) == 0) begin
        hold_and_wait();
        col_limit   = DC_CNT_W'((($urandom % 2) == 0) ? 16383 : 2 + $urandom % 12);
        hold_sweeps = 1'b0;
      end
      hit_pct_x10 = 2 + $urandom % 6;
      crossings(150);
      config_traffic(2);
    end

    $display("step %s at cycle %0d", "fill_phase", cyc);
    fill_phase();
    crossings(200);

    $display("step %s at cycle %0d", "overlap_phase", cyc);
    overlap_phase();
    crossings(100);

    ready_pct = 60;
    $display("step %s at cycle %0d", "burst_phase", cyc);
    burst_phase();
    crossings(200);

    $display("step %s at cycle %0d", "matrix_reset", cyc);
    matrix_reset();
    crossings(300);

    $display("step %s at cycle %0d", "stuck_phase", cyc);
    stuck_phase();
    crossings(200);

    $display("step %s at cycle %0d", "periphery_reset", cyc);
    periphery_reset();
    crossings(300);

    // Drain everything
    hits_on   = 1'b0;
    ready_pct = 100;
    crossings(LATENCY + 20);
    decisions_on = 1'b0;
    wait_for("end of all sweeps", 1'b1, 1'b1);
    crossings(20);
    foreach (expected[dc]) begin
      if (expected[dc].size() != 0)
        fail($sformatf("dc %0d: %0d items never came out", dc, expected[dc].size()));
    end
    if (words_seen == 0 || pool_words == 0 || drop_full_seen == 0 || stall_crossings == 0
        || cfg_reads == 0 || flag_checks == 0 || status_checks == 0 || full_crossings == 0
        || back_to_back == 0) begin
      fail($sformatf(
           "coverage: words %0d pool %0d drop_full %0d stalls %0d reads %0d flags %0d status %0d full %0d back-to-back %0d",
           words_seen,
           pool_words,
           drop_full_seen,
           stall_crossings,
           cfg_reads,
           flag_checks,
           status_checks,
           full_crossings,
           back_to_back
           ));
    end
    $display(
        "PASS tb_dcol seed %0d: %0d checks, %0d words, %0d markers, %0d sweeps (%0d back to back), %0d status, %0d stalled, %0d full",
        seed, checks + status_checks, words_seen, markers_seen, sweeps_done, back_to_back,
        status_checks, stall_crossings, full_crossings);
    $finish;
  end

  initial begin
    repeat (WATCHDOG) @(posedge clk_per);
    $display("FAIL watchdog after %0d cycles", WATCHDOG);
    $fatal(1);
  end

endmodule
