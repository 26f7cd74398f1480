// =============================================================================
// core_hits.sv : one core and its bus slices, one hit followed
// =============================================================================

module core_hits
  import erc_pkg::*;
  import hit_pkg::*;
#(
    parameter int unsigned ACTIVE = REGIONS_PER_CORE
) (
    input logic                                      i_clk,
    input logic                                      i_rst_n,
    input logic      [   CORE_PIX-1:0][CORE_PIX-1:0] i_disc,
    input logic      [   CORE_PIX-1:0][CORE_PIX-1:0][FT_MAX-1:0] i_ft,
    input bcast_t                                    i_bcast,
    input pcfg_req_t                                 i_pcfg,
    input logic      [DC_PER_CORE-1:0]               i_en,
    input logic      [DC_PER_CORE-1:0]               i_req_below,
    input logic                                      i_pick,
    input logic      [     RIDX_W-1:0]               i_region,
    input logic      [            1:0]               i_pix,
    input logic      [       TS_W-1:0]               i_latency
);

  localparam int unsigned NREG = REGIONS_PER_CORE;
  localparam int unsigned NPIX = PIX_PER_REGION;
  localparam int unsigned READS_W = NREAD_W;
  localparam int unsigned READS_MAX = 4;
  localparam int unsigned ENTRY_W = INDEX_W;
  localparam int unsigned POOL_W = $clog2(POOL_ENTRIES);
  localparam int unsigned SLICE_W = $clog2(DC_PER_CORE);
  localparam int unsigned GROUP = REGION_ENTRIES + POOL_ENTRIES;

  // The proof keeps one pixel for the whole trace, so that the lemmas are
  // needed only for the regions of its DC slice. Simulation moves the pick
  // from pixel to pixel and checks the lemmas on every region.
`ifdef FORMAL
  localparam bit ALL_GROUPS = 1'b0;
`else
  localparam bit ALL_GROUPS = 1'b1;
`endif

  // ---------------------------------------------------------------------------
  // Design
  // ---------------------------------------------------------------------------
  logic init_r;
  logic [TS_W-1:0] ts_r;
  logic [TS_W-1:0] latency_r;
  logic [RIDX_W-1:0] choice_region_r;
  logic [1:0] choice_pix_r;
  logic [CORE_PIX-1:0][CORE_PIX-1:0] disc;
  logic [NREG-1:0] req;
  logic [NREG-1:0] gnt;
  logic [NREG-1:0][CORE_WORD_W-1:0] word;
  core_st_t [DC_PER_CORE-1:0] st;
  bus_word_t [DC_PER_CORE-1:0] bus;
  logic [POOL_ENTRIES-1:0][1:0] pool_state;
  logic [POOL_ENTRIES-1:0][TS_W-1:0] pool_key;
  logic [POOL_ENTRIES-1:0][NPIX-1:0] pool_map;
  logic [POOL_ENTRIES-1:0][RIDX_W-1:0] pool_region;
  logic [POOL_ENTRIES-1:0][NREAD_W-1:0] pool_nm1;
  logic [POOL_ENTRIES-1:0] pool_served;

  // Regions from ACTIVE upwards see no hits
  always_comb begin
    for (int row = 0; row < CORE_PIX; row++) begin
      for (int col = 0; col < CORE_PIX; col++) begin
        disc[row][col] = (col / 2) * ROWS_PER_CORE + row / 2 < ACTIVE && i_disc[row][col];
      end
    end
  end

  core_harness u_dut (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_disc       (disc),
      .i_ft         (i_ft),
      .i_bcast      (i_bcast),
      .i_pcfg       (i_pcfg),
      .i_en         (i_en),
      .i_req_below  (i_req_below),
      .i_region     (i_region),
      .i_pix        (i_pix),
      .i_latency    (i_latency),
      .o_init       (init_r),
      .o_ts         (ts_r),
      .o_latency    (latency_r),
      .o_region     (choice_region_r),
      .o_pix        (choice_pix_r),
      .o_req        (req),
      .o_gnt        (gnt),
      .o_word       (word),
      .o_st         (st),
      .o_bus        (bus),
      .o_pool_state (pool_state),
      .o_pool_key   (pool_key),
      .o_pool_map   (pool_map),
      .o_pool_region(pool_region),
      .o_pool_nm1   (pool_nm1),
      .o_pool_served(pool_served)
  );

  // The proof follows hits of the chosen pixel only. Simulation moves the
  // pick, so only the proof reads choice_ok.
  /* verilator lint_off UNUSEDSIGNAL */
  logic choice_ok;
  /* verilator lint_on UNUSEDSIGNAL */

  assign choice_ok = ALL_GROUPS || init_r || (i_region == choice_region_r && i_pix == choice_pix_r);

  // ---------------------------------------------------------------------------
  // Entry view for the lemmas
  // ---------------------------------------------------------------------------
  // Entry state, key, hit map, read count and served bit of every region and
  // pool entry, and the entry each region allocates next, read from inside
  // erc_core. Only the lemmas and the entry index of the tracked hit use them.
  localparam logic [1:0] ST_FREE = 2'd0;
  localparam logic [1:0] ST_WAIT = 2'd1;
  localparam logic [1:0] ST_TRIG = 2'd2;

  logic [NREG-1:0][REGION_ENTRIES-1:0][1:0] region_state;
  logic [NREG-1:0][REGION_ENTRIES-1:0][TS_W-1:0] region_key;
  logic [NREG-1:0][REGION_ENTRIES-1:0][NPIX-1:0] region_map;
  logic [NREG-1:0][REGION_ENTRIES-1:0][NREAD_W-1:0] region_nm1;
  logic [NREG-1:0][REGION_ENTRIES-1:0] region_served;
  logic [NREG-1:0][REGION_ENTRIES-1:0] region_req_flag;
  logic [NREG-1:0][REGION_ENTRIES-1:0] region_flushed;
  logic [NREG-1:0][REGION_ENTRIES-1:0] region_aliased;
  logic [NREG-1:0][REGION_ENTRIES-1:0] region_purged;
  logic [NREG-1:0][ENTRY_W-1:0] alloc_index;

  for (genvar q = 0; q < NREG; q++) begin : g_region_view
    assign region_state[q] = u_dut.u_core.g_region[q].u_region.state_r;
    assign region_key[q] = u_dut.u_core.g_region[q].u_region.key_q;
    assign region_map[q] = u_dut.u_core.g_region[q].u_region.map_q;
    assign alloc_index[q] = u_dut.u_core.g_region[q].u_region.alloc_idx;
    assign region_req_flag[q] = u_dut.u_core.g_region[q].u_region.req;
    assign region_flushed[q] = u_dut.u_core.g_region[q].u_region.flushed;
    assign region_aliased[q] = u_dut.u_core.g_region[q].u_region.aliased;
    assign region_purged[q] = u_dut.u_core.g_region[q].u_region.purged;
    for (genvar i = 0; i < REGION_ENTRIES; i++) begin : g_entry
      assign region_nm1[q][i] = u_dut.u_core.g_region[q].u_region.g_entry[i].u_entry.g_trig.nm1_r;
      assign region_served[q][i] = u_dut.u_core.g_region[q].u_region.g_entry[i].u_entry.g_trig.served_r;
    end
  end

  // ---------------------------------------------------------------------------
  // Hit tracker
  // ---------------------------------------------------------------------------
  // A hit of pixel i_pix in region i_region is picked at its leading edge.
  // The group size and the alias outcome are read from the nets of erc_core
  // that join the region and pool ports, because erc_core has no port for
  // them.
  logic [NREG-1:0][NPIX-1:0] lead;
  logic [NREG-1:0] full;
  logic [NREG-1:0] pool_ok;
  logic [NREG-1:0] alias_hit;

  assign lead      = u_dut.u_core.lead;
  assign full      = u_dut.u_core.full;
  assign pool_ok   = u_dut.u_core.pool_ok;
  assign alias_hit = u_dut.u_core.region_alias | u_dut.u_core.pool_alias;

  logic pick;
  logic request;
  logic granted;
  logic purged;
  logic flushed;
  logic aliased;
  phase_e phase;
  logic [TS_W-1:0] hit_key;
  logic in_pool;
  logic [ENTRY_W-1:0] index;
  logic [READS_W-1:0] owed;
  logic served;
  logic [SIZE_W-1:0] size;
  logic left;
  count_t count_1;
  count_t count_2;
  logic [RIDX_W-1:0] region_r;
  logic [1:0] pix_r;
  logic [RIDX_W-1:0] count_region_1_r;
  logic [RIDX_W-1:0] count_region_2_r;
  logic [SLICE_W-1:0] slice;

  hit_tracker u_track (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_trig(i_bcast.trig),
      .i_ts(ts_r),
      .i_edge(i_pick && 32'(i_region) < ACTIVE && lead[i_region][i_pix]),
      .i_accept(!full[i_region] || pool_ok[i_region]),
      .i_full(full[i_region]),
      .i_size(SIZE_W'($countones(lead[i_region]))),
      .i_index(full[i_region] ? ENTRY_W'(u_dut.u_core.pool_idx[i_region]) : alloc_index[i_region]),
      .i_alias(alias_hit[region_r]),
      .i_gnt(gnt[region_r]),
      .o_pick(pick),
      .o_request(request),
      .o_granted(granted),
      .o_purged(purged),
      .o_flushed(flushed),
      .o_aliased(aliased),
      .o_phase(phase),
      .o_key(hit_key),
      .o_in_pool(in_pool),
      .o_index(index),
      .o_owed(owed),
      .o_served(served),
      .o_size(size),
      .o_left(left),
      .o_count_1(count_1),
      .o_count_2(count_2)
  );

  // Region and pixel of the tracked hit, and the region of each count
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      region_r         <= '0;
      pix_r            <= '0;
      count_region_1_r <= '0;
      count_region_2_r <= '0;
    end else begin
      if (pick) begin
        region_r <= i_region;
        pix_r    <= i_pix;
      end
      count_region_1_r <= pick ? i_region : region_r;
      count_region_2_r <= count_region_1_r;
    end
  end

  assign slice = region_r[RIDX_W-1:SLICE_W];

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  logic [NPIX-1:0] word_map;
  logic [DC_CNT_W-1:0] count_seen;
  logic count_ok;
  logic req_ok;
  logic word_ok;
  logic bus_ok;
  logic gone_ok;
  logic owed_ok;

  logic [SLICE_W-1:0] count_2_slice;

  assign word_map = word[region_r][FT_FIELD_W+NPIX*TOT_W+:NPIX];
  assign count_2_slice = count_region_2_r[RIDX_W-1:SLICE_W];

  always_comb begin
    case (count_2.kind)
      CNT_ACCEPTED: count_seen = DC_CNT_W'(st[count_2_slice].accepted);
      CNT_FULL:     count_seen = DC_CNT_W'(st[count_2_slice].drop_full);
      CNT_ALIAS:    count_seen = DC_CNT_W'(st[count_2_slice].drop_alias);
      CNT_PURGE:    count_seen = DC_CNT_W'(st[count_2_slice].drop_purge);
      CNT_FLUSH:    count_seen = DC_CNT_W'(st[count_2_slice].drop_flush);
      default:      count_seen = '0;
    endcase
  end

  // The hits of the group are in the field of their outcome, two edges later
  assign count_ok = count_2.kind == CNT_NONE || count_seen >= DC_CNT_W'(count_2.size);

  // A kept entry requests in exactly the sweeps it owes, and no entry of its
  // region and pool answers its key after the last read
  assign req_ok = phase != PH_TRIG || i_bcast.trig.sw_key != hit_key || req[region_r] == request;
  assign word_ok = !request || word_map[pix_r];
  assign bus_ok = !granted || (bus[slice].valid && bus[slice].row == ROW_W'(region_r[1:0])
                               && bus[slice].hitmap[pix_r]);
  assign gone_ok = phase != PH_DONE || i_bcast.trig.sw_key != hit_key || !req[region_r];
  assign owed_ok = phase != PH_TRIG || (owed != '0 && 32'(owed) <= READS_MAX);


  // ---------------------------------------------------------------------------
  // Lemmas
  // ---------------------------------------------------------------------------
  // A waiting entry is 1 to L crossings old, and no two waiting or two
  // triggered entries of a region and its pool entries share a key. The
  // tracked hit sits in the entry it was placed in, with the key, read count
  // and served bit of the tracker. The counts of one edge never overflow the
  // fields of o_st, and a count the tracker expects is in its register (the
  // slice sum of the regions, or the pool's own count).
  logic [1:0] entry_state;
  logic [TS_W-1:0] entry_key;
  logic [NPIX-1:0] entry_map;
  logic [NREAD_W-1:0] entry_nm1;
  logic entry_served;
  logic entry_owner_ok;
  logic entry_req;
  logic entry_flushed;
  logic entry_aliased;
  logic entry_purged;
  logic outcome_ok;
  logic freed_ok;
  logic states_ok;
  logic keys_ok;
  logic entry_ok;
  logic done_ok;
  logic sums_ok;
  logic counted_ok;

  always_comb begin
    if (in_pool) begin
      entry_state    = pool_state[index[POOL_W-1:0]];
      entry_key      = pool_key[index[POOL_W-1:0]];
      entry_map      = pool_map[index[POOL_W-1:0]];
      entry_nm1      = pool_nm1[index[POOL_W-1:0]];
      entry_served   = pool_served[index[POOL_W-1:0]];
      entry_owner_ok = pool_region[index[POOL_W-1:0]] == region_r;
      entry_req      = u_dut.u_core.g_pool.u_pool.req[index[POOL_W-1:0]];
      entry_flushed  = u_dut.u_core.g_pool.u_pool.flushed[index[POOL_W-1:0]];
      entry_aliased  = u_dut.u_core.g_pool.u_pool.aliased[index[POOL_W-1:0]];
      entry_purged   = u_dut.u_core.g_pool.u_pool.purged[index[POOL_W-1:0]];
    end else begin
      entry_state    = region_state[region_r][index];
      entry_key      = region_key[region_r][index];
      entry_map      = region_map[region_r][index];
      entry_nm1      = region_nm1[region_r][index];
      entry_served   = region_served[region_r][index];
      entry_owner_ok = 1'b1;
      entry_req      = region_req_flag[region_r][index];
      entry_flushed  = region_flushed[region_r][index];
      entry_aliased  = region_aliased[region_r][index];
      entry_purged   = region_purged[region_r][index];
    end
  end

  // The entry raises exactly the count or read that the tracker expects, and
  // it is free in the cycle after the tracker leaves it.
  assign outcome_ok = !(phase == PH_WAIT || phase == PH_TRIG)
                      || (entry_flushed == flushed && entry_aliased == aliased
                          && entry_purged == purged && (entry_req && gnt[region_r]) == granted);
  assign freed_ok = !left || entry_state == ST_FREE;

  always_comb begin
    states_ok = count_1.kind <= CNT_FLUSH && count_2.kind <= CNT_FLUSH;
    if (!ALL_GROUPS) begin
      states_ok &= phase == PH_IDLE || region_r == i_region;
      states_ok &= count_1.kind == CNT_NONE || count_region_1_r == i_region;
      states_ok &= count_2.kind == CNT_NONE || count_region_2_r == i_region;
    end
    keys_ok = 1'b1;
    done_ok = 1'b1;
    for (int q = 0; q < NREG; q++) begin
      logic [GROUP-1:0][1:0] state;
      logic [GROUP-1:0][TS_W-1:0] key;
      logic [GROUP-1:0] own;

      // Entries of region q and the pool entries it owns
      for (int a = 0; a < GROUP; a++) begin
        state[a] = a < REGION_ENTRIES ? region_state[q][a] : pool_state[a-REGION_ENTRIES];
        key[a]   = a < REGION_ENTRIES ? region_key[q][a] : pool_key[a-REGION_ENTRIES];
        own[a]   = a < REGION_ENTRIES || pool_region[a-REGION_ENTRIES] == RIDX_W'(q);
      end

      if (ALL_GROUPS || RIDX_W'(q) >> SLICE_W == i_region >> SLICE_W) begin
        for (int a = 0; a < GROUP; a++) begin
          if (state[a] == 2'd3) begin
            states_ok = 1'b0;
          end
          if (state[a] == ST_WAIT && (ts_r - key[a] == '0 || ts_r - key[a] > latency_r)) begin
            states_ok = 1'b0;
          end
          if (phase == PH_DONE && own[a] && RIDX_W'(q) == region_r && state[a] == ST_TRIG
            && key[a] == hit_key) begin
            done_ok = 1'b0;
          end
          for (int b = a + 1; b < GROUP; b++) begin
            if (own[a] && own[b] && state[a] != ST_FREE && state[a] == state[b] && key[a] == key[b]) begin
              keys_ok = 1'b0;
            end
          end
        end
      end
    end
  end

  always_comb begin
    entry_ok = 1'b1;
    if (phase == PH_WAIT || phase == PH_TRIG) begin
      entry_ok = entry_owner_ok && entry_key == hit_key && entry_map[pix_r] && SIZE_W
          '($countones(entry_map)) == size && entry_state == (phase == PH_WAIT ? ST_WAIT : ST_TRIG);
    end
    if (phase == PH_TRIG) begin
      entry_ok &= READS_W'(entry_nm1) + 1'b1 == owed && entry_served == served;
    end
  end

  always_comb begin
    logic [DC_PER_CORE-1:0][5:0] accepted_sum;
    logic [DC_PER_CORE-1:0][5:0] full_sum;
    logic [DC_PER_CORE-1:0][6:0] alias_sum;
    logic [DC_PER_CORE-1:0][6:0] purge_sum;
    logic [DC_PER_CORE-1:0][8:0] flush_sum;
    logic [5:0] counted;
    logic [SLICE_W-1:0] count_1_slice;

    sums_ok = 1'b1;
    for (int s = 0; s < DC_PER_CORE; s++) begin
      accepted_sum[s] = '0;
      full_sum[s]     = '0;
      alias_sum[s]    = 7'(u_dut.u_core.pool_cnt_alias[s]);
      purge_sum[s]    = 7'(u_dut.u_core.pool_cnt_purge[s]);
      flush_sum[s]    = 9'(u_dut.u_core.pool_cnt_flush[s]);
      accepted_sum[s] += 6'(u_dut.u_core.region_sum_r[s].accepted);
      full_sum[s] += 6'(u_dut.u_core.region_sum_r[s].drop_full);
      alias_sum[s] += 7'(u_dut.u_core.region_sum_r[s].drop_alias);
      purge_sum[s] += 7'(u_dut.u_core.region_sum_r[s].drop_purge);
      flush_sum[s] += 9'(u_dut.u_core.region_sum_r[s].drop_flush);
      if (ALL_GROUPS || SLICE_W'(s) == i_region[RIDX_W-1:SLICE_W]) begin
        sums_ok &= accepted_sum[s] + full_sum[s] <= 6'(NPIX * ROWS_PER_CORE);
        sums_ok &= alias_sum[s] <= 7'(NPIX * ROWS_PER_CORE);
        sums_ok &= purge_sum[s] <= 7'(NPIX * ROWS_PER_CORE);
        sums_ok &= flush_sum[s] <= 9'(GROUP * NPIX * ROWS_PER_CORE);
      end
    end

    count_1_slice = count_region_1_r[RIDX_W-1:SLICE_W];
    case (count_1.kind)
      CNT_ACCEPTED: counted = 6'(u_dut.u_core.region_sum_r[count_1_slice].accepted);
      CNT_FULL: counted = 6'(u_dut.u_core.region_sum_r[count_1_slice].drop_full);
      CNT_ALIAS:
      counted = count_1.in_pool ? 6'(u_dut.u_core.pool_cnt_alias[count_1_slice])
                                  : 6'(u_dut.u_core.region_sum_r[count_1_slice].drop_alias);
      CNT_PURGE:
      counted = count_1.in_pool ? 6'(u_dut.u_core.pool_cnt_purge[count_1_slice])
                                  : 6'(u_dut.u_core.region_sum_r[count_1_slice].drop_purge);
      CNT_FLUSH:
      counted = count_1.in_pool ? 6'(u_dut.u_core.pool_cnt_flush[count_1_slice])
                                  : 6'(u_dut.u_core.region_sum_r[count_1_slice].drop_flush);
      default: counted = '1;
    endcase
    counted_ok = counted >= 6'(count_1.size);
  end

`ifdef FORMAL
  always_comb begin
    assume (choice_ok);
  end

  // Combinational, so that each check holds in every step of the induction
  always_comb begin
    if (!init_r && i_rst_n) begin
      assert (count_ok);
      assert (req_ok);
      assert (word_ok);
      assert (bus_ok);
      assert (gone_ok);
      assert (owed_ok);
      assert (outcome_ok);
      assert (freed_ok);
      assert (states_ok);
      assert (keys_ok);
      assert (entry_ok);
      assert (done_ok);
      assert (sums_ok);
      assert (counted_ok);
    end
  end
`else
  a_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_ok);
  a_req :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) req_ok);
  a_word :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) word_ok);
  a_bus :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) bus_ok);
  a_gone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) gone_ok);
  a_owed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) owed_ok);
  a_outcome :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) outcome_ok);
  a_freed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) freed_ok);
  a_states :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) states_ok);
  a_keys :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) keys_ok);
  a_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) entry_ok);
  a_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) done_ok);
  a_sums :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) sums_ok);
  a_counted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) counted_ok);
`endif

endmodule
