// =============================================================================
// tb_dcol_stream.sv : STREAM core column with FIFOs
// =============================================================================

module tb_dcol_stream;
  import erc_pkg::*;

  localparam int unsigned N_CCOL = 1;
  localparam int unsigned N_CROW = 4;
  localparam int unsigned N_DC = DC_PER_CORE * N_CCOL;
  localparam int unsigned N_PROW = CORE_PIX * N_CROW;
  localparam int unsigned N_PCOL = CORE_PIX * N_CCOL;
  localparam int unsigned DEC_DELAY = 12;
  localparam int unsigned LIVE_MAX = STR_ENTRIES - 1;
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
  logic                                 rst_bx_n;
  logic                                 rst_per_n;
  logic      [N_PROW-1:0][N_PCOL-1:0]   disc;
  logic      [N_PROW-1:0][N_PCOL-1:0]   inj;
  logic      [  TS_W-1:0]               ts_seed;
  logic      [  BX_W-1:0]               bx_count;
  bcast_t                               bcast;
  logic      [  N_DC-1:0][EOC_FREE_W-1:0] free;
  dc_foot_t  [  N_DC-1:0]               foot;
  str_item_t [  N_DC-1:0]               item;
  logic      [  N_DC-1:0]               valid;
  logic      [  N_DC-1:0]               ready;
  logic      [  N_DC-1:0]               ovf;

  erc_matrix #(
    .N_CCOL(N_CCOL),
    .N_CROW(N_CROW),
    .STREAM(1'b1)
  ) u_matrix (
    .i_clk        (clk_bx),
    .i_rst_n      (rst_bx_n),
    .i_rst_root_n (rst_bx_n),
    .i_disc       (disc),
    .i_ft         ('0),
    .o_inj        (inj),
    .i_ts_seed    (ts_seed),
    .i_bcast      (bcast),
    .i_pcfg       ('0),
    .i_eoc_free   (free),
    .o_foot       (foot)
  );

  for (genvar dc = 0; dc < N_DC; dc++) begin : g_eoc
    erc_eoc #(
      .STREAM(1'b1)
    ) u_eoc (
      .i_clk      (clk_per),
      .i_rst_n    (rst_per_n),
      .i_bx_stb   (bx_stb),
      .i_bx_count (bx_count),
      .i_foot     (foot[dc]),
      .i_sweep    ('0),
      .i_col_limit('0),
      .i_cnt_clear(1'b0),
      .o_free     (free[dc]),
      .o_done_seq (),
      .o_item     (),
      .o_str_item (item[dc]),
      .o_valid    (valid[dc]),
      .i_ready    (ready[dc]),
      .o_ovf      (ovf[dc])
    );
  end

  // ---------------------------------------------------------------------------
  // Model state
  // ---------------------------------------------------------------------------
  typedef struct {
    int          crossing;
    int unsigned crow;
    int unsigned region;
    int unsigned dc;
    int unsigned rr;
    logic [3:0]  hitmap;
    logic [15:0] tot;
    bit          maybe;
    bit          done;
  } entry_t;

  entry_t      ents        [$];
  int          pix_entry   [N_PROW][N_PCOL];
  int unsigned pix_count   [N_PROW][N_PCOL];
  bit          pix_level   [N_PROW][N_PCOL];
  int unsigned live        [N_CROW][REGIONS_PER_CORE];
  int          by_key      [string];
  bit          storm       [int];
  int unsigned st_accepted [int][N_DC];

  // Generator state
  int unsigned pulse_left  [N_PROW][N_PCOL];
  bit          pix_drive   [N_PROW][N_PCOL];
  int unsigned hit_pct_x10;
  bit          hits_on;
  int unsigned storm_pct;
  int unsigned ready_pct;

  // Releases of the model's live count, by crossing
  int          release_at  [int][$];

  int          base;
  int unsigned cyc;
  int unsigned last_bx_reset;
  int unsigned seed;
  int unsigned checks;
  int unsigned words_seen;
  int unsigned status_checks;
  int unsigned age_hits [N_DC];
  int unsigned age_seen;
  int unsigned storm_hits [N_DC];
  int unsigned credit_stalls;
  int unsigned full_strobes;
  int unsigned wraps;

  function automatic int unsigned pop4(input logic [3:0] bits);
    return 32'(bits[0]) + 32'(bits[1]) + 32'(bits[2]) + 32'(bits[3]);
  endfunction

  function automatic void fail(input string msg);
    $display("FAIL cycle %0d: %s", cyc, msg);
    $fatal(1);
  endfunction

  function automatic string key_of(input int unsigned dc, input int unsigned row, input int bx);
    return $sformatf("%0d:%0d:%0d", dc, row, bx & 16'hFFFF);
  endfunction

  function automatic int unsigned pix_crow(input int unsigned prow);
    return prow / CORE_PIX;
  endfunction

  function automatic int unsigned pix_region(input int unsigned prow, input int unsigned pcol);
    return ROWS_PER_CORE * ((pcol % CORE_PIX) / 2) + (prow % CORE_PIX) / 2;
  endfunction

  function automatic int unsigned pix_bit(input int unsigned prow, input int unsigned pcol);
    return 2 * (prow % 2) + (pcol % 2);
  endfunction

  function automatic bit is_storm(input int x);
    return storm.exists(x) && storm[x];
  endfunction

  function automatic void release_entry(input int idx);
    if (ents[idx].done) return;
    ents[idx].done = 1'b1;
    live[ents[idx].crow][ents[idx].region]--;
  endfunction

  assign bx_count = BX_W'(base + int'(cyc));

  // ---------------------------------------------------------------------------
  // Matrix model and pixel generator, one step per clk_bx edge
  // ---------------------------------------------------------------------------
  always @(posedge clk_bx) begin
    // Foot status of the cycle that ends here
    if (rst_bx_n && cyc >= 8 && int'(cyc) - int'(STATUS_LAT) > int'(last_bx_reset)) begin
      for (int dc = 0; dc < N_DC; dc++) begin
        automatic int key = int'(cyc) - int'(STATUS_LAT);
        automatic int unsigned want = st_accepted.exists(key) ? st_accepted[key][dc] : 0;
        if (foot[dc].status.accepted !== DC_CNT_W'(want) || foot[dc].status.drop_full !== '0) begin
          fail($sformatf("status dc %0d for cycle %0d: expected acc %0d full 0, seen acc %0d full %0d",
                         dc, key, want, foot[dc].status.accepted, foot[dc].status.drop_full));
        end
        age_hits[dc]   += int'(foot[dc].status.drop_alias);
        age_seen       += int'(foot[dc].status.drop_alias);
        storm_hits[dc] += int'(foot[dc].status.drop_purge);
        status_checks++;
      end
      st_accepted.delete(int'(cyc) - int'(STATUS_LAT));
    end
    for (int dc = 0; dc < N_DC; dc++) begin
      if (rst_bx_n && !u_matrix.bus_en[dc]) credit_stalls++;
    end

    cyc = cyc + 1;
    ts_seed <= TS_W'(base + int'(cyc) + 1);
    if (((base + int'(cyc)) & 16'hFFFF) == 0) wraps++;

    if (release_at.exists(int'(cyc))) begin
      foreach (release_at[int'(cyc)][k]) release_entry(release_at[int'(cyc)][k]);
      release_at.delete(int'(cyc));
    end

    if (!rst_bx_n) begin
      // Every entry in the matrix is lost, words already granted may still
      // leave the FIFOs, and drop counts in the status pipeline are lost.
      // Only the entries after the reset are accounted for.
      foreach (ents[i]) begin
        ents[i].maybe = 1'b1;
        release_entry(i);
      end
      foreach (age_hits[d]) begin
        age_hits[d]   = 0;
        storm_hits[d] = 0;
      end
      foreach (pix_entry[r, c]) pix_entry[r][c] = -1;
      foreach (pix_level[r, c]) pix_level[r][c] = 1'b0;
      foreach (pix_count[r, c]) pix_count[r][c] = 0;
      last_bx_reset = cyc;
    end else begin
      logic [3:0] lead[N_CROW][REGIONS_PER_CORE];
      foreach (lead[r, g]) lead[r][g] = '0;

      // ToT of running pixels, then leading edges sampled at this edge
      for (int r = 0; r < N_PROW; r++) begin
        for (int c = 0; c < N_PCOL; c++) begin
          automatic bit level = disc[r][c];
          if (pix_count[r][c] != 0) begin
            if (!level || pix_count[r][c] == 14) begin
              automatic int e = pix_entry[r][c];
              if (e >= 0) ents[e].tot[4*pix_bit(r, c)+:4] = level ? 4'hF : 4'(pix_count[r][c]);
              pix_count[r][c] = 0;
            end else begin
              pix_count[r][c]++;
            end
          end
          if (level && !pix_level[r][c]) lead[pix_crow(r)][pix_region(r, c)][pix_bit(r, c)] = 1'b1;
          pix_level[r][c] = level;
        end
      end

      for (int dc = 0; dc < N_DC; dc++) st_accepted[cyc][dc] = 0;
      for (int r = 0; r < N_CROW; r++) begin
        for (int g = 0; g < REGIONS_PER_CORE; g++) begin
          entry_t e;
          automatic int idx;
          if (lead[r][g] == '0) continue;
          e.crossing = base + int'(cyc);
          e.crow     = r;
          e.region   = g;
          e.dc       = g / ROWS_PER_CORE;
          e.rr       = g % ROWS_PER_CORE;
          e.hitmap   = lead[r][g];
          e.tot      = '0;
          e.maybe    = 1'b0;
          e.done     = 1'b0;
          if (live[r][g] >= STR_ENTRIES) fail("generator filled a region");
          live[r][g]++;
          ents.push_back(e);
          idx = ents.size() - 1;
          by_key[key_of(e.dc, ROWS_PER_CORE * r + e.rr, e.crossing)] = idx;
          st_accepted[cyc][e.dc] += pop4(e.hitmap);
          // The live count is given back late enough to never undercount
          release_at[int'(cyc) + int'(STR_AGE_MAX) + 4].push_back(idx);
          for (int p = 0; p < 4; p++) begin
            if (lead[r][g][p]) begin
              automatic int unsigned prow = CORE_PIX * r + 2 * e.rr + p / 2;
              automatic int unsigned pcol = 2 * e.dc + p % 2;
              pix_entry[prow][pcol] = idx;
              pix_count[prow][pcol] = 1;
            end
          end
        end
      end
    end

    // Pixel generator: short pulses into regions that the model keeps
    // below full
    for (int r = 0; r < N_PROW; r++) begin
      for (int c = 0; c < N_PCOL; c++) begin
        if (pulse_left[r][c] > 1) begin
          pulse_left[r][c]--;
        end else if (pulse_left[r][c] == 1) begin
          pulse_left[r][c] = 0;
          pix_drive[r][c]  = 1'b0;
        end else if (pix_drive[r][c]) begin
          pix_drive[r][c] = 1'b0;
        end else if (hits_on && ($urandom % 1000) < hit_pct_x10
                     && live[pix_crow(r)][pix_region(r, c)] < LIVE_MAX) begin
          pulse_left[r][c] = 1 + $urandom % 6;
          pix_drive[r][c]  = 1'b1;
        end
        disc[r][c] <= pix_drive[r][c];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Guard side: the storm decision of every crossing, DEC_DELAY later
  // ---------------------------------------------------------------------------
  always @(posedge clk_per) begin
    if (bx_stb) begin
      bcast_t bc;
      bc = '0;
      if (!rst_per_n) begin
        bc.trig = BC_TRIG_RESET;
      end else if (cyc >= DEC_DELAY) begin
        automatic int x = base + int'(cyc) - int'(DEC_DELAY);
        storm[x] = (($urandom % 100) < storm_pct);
        bc.trig.dec_valid = 1'b1;
        bc.trig.dec_ts    = TS_W'(x);
        bc.trig.dec_storm = storm[x];
        // A storm frees the crossing's waiting entries
        if (storm[x]) begin
          foreach (ents[i]) begin
            if (ents[i].crossing == x && !ents[i].done) begin
              release_at[int'(cyc) + 4].push_back(i);
            end
          end
        end
      end
      bcast <= bc;
    end
  end

  // ---------------------------------------------------------------------------
  // Sort side
  // ---------------------------------------------------------------------------
  always @(posedge clk_per) begin
    for (int dc = 0; dc < N_DC; dc++) begin
      ready[dc] <= ($urandom % 100) < ready_pct;
      if (rst_per_n && ovf[dc]) fail($sformatf("dc %0d: FIFO overflow under the credit", dc));
      if (rst_per_n && bx_stb && eoc_occ(dc) == EOC_DEPTH) full_strobes++;
      if (rst_per_n && valid[dc] && ready[dc]) begin
        automatic string k = key_of(dc, item[dc].row, int'(item[dc].bx));
        automatic int idx;
        if (!by_key.exists(k)) begin
          fail($sformatf("dc %0d: word row %0d bx %0d matches no entry", dc, item[dc].row,
                         item[dc].bx));
        end
        idx = by_key[k];
        by_key.delete(k);
        if (is_storm(ents[idx].crossing)) fail($sformatf("dc %0d: word of storm crossing %0d", dc,
                                                      ents[idx].crossing));
        if (item[dc].hitmap !== ents[idx].hitmap || item[dc].tot !== ents[idx].tot) begin
          fail($sformatf("dc %0d row %0d bx %0d: expected hitmap %h tot %h, seen hitmap %h tot %h",
                         dc, item[dc].row, item[dc].bx, ents[idx].hitmap, ents[idx].tot,
                         item[dc].hitmap, item[dc].tot));
        end
        release_entry(idx);
        words_seen++;
        checks++;
      end
    end
  end

  function automatic int unsigned eoc_occ(input int unsigned dc);
    case (dc)
      0: return int'(g_eoc[0].u_eoc.g_stream.u_fifo.occ);
      1: return int'(g_eoc[1].u_eoc.g_stream.u_fifo.occ);
      2: return int'(g_eoc[2].u_eoc.g_stream.u_fifo.occ);
      default: return int'(g_eoc[3].u_eoc.g_stream.u_fifo.occ);
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // Steps
  // ---------------------------------------------------------------------------
  task automatic crossings(input int unsigned n);
    repeat (n) @(posedge clk_bx);
  endtask

  task automatic matrix_reset();
    rst_bx_n <= 1'b0;
    crossings(3 + $urandom % 6);
    rst_bx_n <= 1'b1;
  endtask

  // Every entry never read must be one the status chain counted as dropped
  task automatic account();
    int unsigned lost_age [N_DC];
    int unsigned lost_storm [N_DC];
    foreach (lost_age[d]) begin
      lost_age[d]   = 0;
      lost_storm[d] = 0;
    end
    foreach (by_key[k]) begin
      automatic int i = by_key[k];
      if (ents[i].maybe) continue;
      if (is_storm(ents[i].crossing)) lost_storm[ents[i].dc] += pop4(ents[i].hitmap);
      else lost_age[ents[i].dc] += pop4(ents[i].hitmap);
    end
    for (int dc = 0; dc < N_DC; dc++) begin
      if (lost_age[dc] != age_hits[dc] || lost_storm[dc] != storm_hits[dc]) begin
        fail($sformatf("dc %0d: hits never read %0d by age and %0d by storm, counted %0d and %0d",
                       dc, lost_age[dc], lost_storm[dc], age_hits[dc], storm_hits[dc]));
      end
      checks++;
    end
  endtask

  // ---------------------------------------------------------------------------
  // Main
  // ---------------------------------------------------------------------------
  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));

    rst_bx_n      = 1'b0;
    rst_per_n     = 1'b0;
    base          = 16'hFFFF - 2000 - int'($urandom % 2000);
    ts_seed       = TS_W'(base + 1);
    bcast         = '{trig: BC_TRIG_RESET, guard: '0};
    ready         = '0;
    ready_pct     = 100;
    hit_pct_x10   = 6;
    hits_on       = 1'b1;
    storm_pct     = 4;
    cyc           = 0;
    last_bx_reset = 0;
    checks        = 0;
    words_seen    = 0;
    status_checks = 0;
    credit_stalls = 0;
    full_strobes  = 0;
    wraps         = 0;
    age_seen      = 0;
    foreach (age_hits[d]) begin
      age_hits[d]   = 0;
      storm_hits[d] = 0;
    end
    foreach (pulse_left[r, c]) pulse_left[r][c] = 0;
    foreach (pix_drive[r, c]) pix_drive[r][c] = 1'b0;
    foreach (pix_level[r, c]) pix_level[r][c] = 1'b0;
    foreach (pix_count[r, c]) pix_count[r][c] = 0;
    foreach (pix_entry[r, c]) pix_entry[r][c] = -1;
    foreach (live[r, g]) live[r][g] = 0;

    crossings(4);
    rst_per_n <= 1'b1;
    rst_bx_n  <= 1'b1;
    crossings(2);

    // Traffic with the output free, slow and stopped for longer than the age
    // limit, so FIFOs fill, feet run out of credit and entries age out
    for (int block = 0; block < 10; block++) begin
      case ((block == 3 || block == 8) ? 4 : $urandom % 4)
        0: ready_pct = 100;
        1: ready_pct = 20;
        2: ready_pct = 3;
        default: ready_pct = 0;
      endcase
      hit_pct_x10 = 3 + $urandom % 8;
      crossings((ready_pct == 0) ? STR_AGE_MAX + 120 : 300);
      if (block == 6) begin
        $display("step %s at cycle %0d", "matrix_reset", cyc);
        matrix_reset();
      end
    end

    // Drain
    hits_on   = 1'b0;
    ready_pct = 100;
    crossings(STR_AGE_MAX + 60);
    account();

    if (words_seen == 0 || credit_stalls == 0 || full_strobes == 0 || age_seen == 0
        || wraps == 0) begin
      fail($sformatf("coverage: words %0d stalls %0d full %0d age drops %0d wraps %0d", words_seen,
                     credit_stalls, full_strobes, age_seen, wraps));
    end
    $display(
        "PASS tb_dcol_stream seed %0d: %0d checks, %0d words, %0d status, %0d stalled, %0d full, %0d age hits",
        seed, checks + status_checks, words_seen, status_checks, credit_stalls, full_strobes,
        age_seen);
    $finish;
  end

  initial begin
    repeat (WATCHDOG) @(posedge clk_per);
    $display("FAIL watchdog after %0d cycles", WATCHDOG);
    $fatal(1);
  end

endmodule
