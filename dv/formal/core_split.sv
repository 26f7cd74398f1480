// =============================================================================
// core_split.sv : one concrete region in a core of free regions
// =============================================================================

module core_split
  import erc_pkg::*;
  import hit_pkg::*;
(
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
  localparam int unsigned NENT = REGION_ENTRIES;
  localparam int unsigned PENT = POOL_ENTRIES;
  localparam int unsigned READS_W = NREAD_W;
  localparam int unsigned READS_MAX = 4;
  localparam int unsigned ENTRY_W = INDEX_W;
  localparam int unsigned POOL_W = $clog2(PENT);
  localparam int unsigned SLICE_W = $clog2(DC_PER_CORE);
  localparam int unsigned GROUP = NENT + PENT;

  // ---------------------------------------------------------------------------
  // Design
  // ---------------------------------------------------------------------------
  // The task file cuts the outputs of the 16 regions inside erc_core, so
  // they reach the pool, the bus and the count sums as free values. Region
  // sel_r and pixel pix_r are chosen at the first cycle.
  logic init_r;
  logic [TS_W-1:0] ts_r;
  logic [TS_W-1:0] latency_r;
  logic [RIDX_W-1:0] sel_r;
  logic [1:0] pix_r;
  logic [SLICE_W-1:0] slice;
  logic [NREG-1:0] req;
  logic [NREG-1:0] gnt;
  logic [NREG-1:0][CORE_WORD_W-1:0] word;
  core_st_t [DC_PER_CORE-1:0] st;
  bus_word_t [DC_PER_CORE-1:0] bus;
  logic [PENT-1:0][1:0] pool_state;
  logic [PENT-1:0][TS_W-1:0] pool_key;
  logic [PENT-1:0][NPIX-1:0] pool_map;
  logic [PENT-1:0][RIDX_W-1:0] pool_region;
  logic [PENT-1:0][NREAD_W-1:0] pool_nm1;
  logic [PENT-1:0] pool_served;

  core_harness u_dut (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_disc       (i_disc),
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
      .o_region     (sel_r),
      .o_pix        (pix_r),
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

  assign slice = sel_r[RIDX_W-1:SLICE_W];

  // ---------------------------------------------------------------------------
  // Concrete region
  // ---------------------------------------------------------------------------
  // It takes the inputs that erc_core gives region sel_r, and its outputs
  // are tied to the cut nets of that region below.
  logic [NPIX-1:0] own_disc;
  logic [NPIX-1:0][FT_MAX-1:0] own_ft;
  logic [NPIX-1:0] own_lead;
  logic [NPIX-1:0][FT_MAX-1:0] own_lead_ft;
  logic own_full;
  logic [NPIX-1:0] own_tot_wr;
  logic [NPIX-1:0][POOL_W-1:0] own_tot_idx;
  logic [NPIX-1:0][TOT_W-1:0] own_tot;
  logic own_alias;
  logic own_req;
  logic [CORE_WORD_W-1:0] own_word;
  logic [2:0] own_accepted;
  logic [2:0] own_full_cnt;
  logic [2:0] own_alias_cnt;
  logic [2:0] own_purge_cnt;
  logic [5:0] own_flush_cnt;

  always_comb begin
    for (int p = 0; p < NPIX; p++) begin
      own_disc[p] = i_disc[2*sel_r[1:0]+p/2][2*sel_r[3:2]+p%2];
      own_ft[p]   = i_ft[2*sel_r[1:0]+p/2][2*sel_r[3:2]+p%2];
    end
  end

  erc_region #(
      .STREAM(1'b0)
  ) u_region (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_disc        (own_disc),
      .i_ft          (own_ft),
      .o_inj         (),
      .i_ts          (ts_r),
      .i_bcast       (i_bcast),
      .i_cfg_wr      (u_dut.u_core.cfg_wr[sel_r]),
      .i_cfg_clr_auto(u_dut.u_core.cfg_clr_auto[sel_r]),
      .i_cfg_data    (i_pcfg.data),
      .i_flag_clr    (u_dut.u_core.flag_clr[sel_r]),
      .o_cfg         (),
      .o_automask    (),
      .o_hot         (),
      .o_stuck       (),
      .o_lead        (own_lead),
      .o_lead_ft     (own_lead_ft),
      .o_full        (own_full),
      .i_pool_ok     (u_dut.u_core.pool_ok[sel_r]),
      .i_pool_idx    (u_dut.u_core.pool_idx[sel_r]),
      .o_pool_tot_wr (own_tot_wr),
      .o_pool_tot_idx(own_tot_idx),
      .o_pool_tot    (own_tot),
      .o_alias       (own_alias),
      .i_pool_alias  (u_dut.u_core.pool_alias[sel_r]),
      .i_pool_dec_map(u_dut.u_core.pool_dec_map[sel_r]),
      .o_req         (own_req),
      .i_gnt         (gnt[sel_r] & own_req),
      .o_word        (own_word),
      .o_cnt_accepted(own_accepted),
      .o_cnt_full    (own_full_cnt),
      .o_cnt_alias   (own_alias_cnt),
      .o_cnt_purge   (own_purge_cnt),
      .o_cnt_flush   (own_flush_cnt)
  );

  // ---------------------------------------------------------------------------
  // Region outputs as erc_core sees them
  // ---------------------------------------------------------------------------
  logic tie_ok;
  logic [NREG-1:0] rules_ok;

  always_comb begin
    tie_ok = u_dut.u_core.lead[sel_r] == own_lead && u_dut.u_core.lead_ft[sel_r] == own_lead_ft
             && u_dut.u_core.full[sel_r] == own_full
             && u_dut.u_core.pool_tot_wr[sel_r] == own_tot_wr && u_dut.u_core.pool_tot_idx[sel_r] == own_tot_idx
             && u_dut.u_core.pool_tot[sel_r] == own_tot && u_dut.u_core.region_alias[sel_r] == own_alias
             && u_dut.u_core.region_req[sel_r] == own_req && u_dut.u_core.region_word[sel_r] == own_word
             && u_dut.u_core.cnt_accepted[sel_r] == own_accepted && u_dut.u_core.cnt_full[sel_r] == own_full_cnt
             && u_dut.u_core.cnt_alias[sel_r] == own_alias_cnt && u_dut.u_core.cnt_purge[sel_r] == own_purge_cnt
             && u_dut.u_core.cnt_flush[sel_r] == own_flush_cnt;
  end

  // The other regions keep the rules proved by region_contract.
  for (genvar r = 0; r < NREG; r++) begin : g_rules
    logic req_ok;
    logic word_ok;
    logic count_ok;

    region_rules u_rules (
        .i_trig        (i_bcast.trig),
        .i_lead        (u_dut.u_core.lead[r]),
        .i_lead_ft     (u_dut.u_core.lead_ft[r]),
        .i_full        (u_dut.u_core.full[r]),
        .i_pool_ok     (u_dut.u_core.pool_ok[r]),
        .i_req         (u_dut.u_core.region_req[r]),
        .i_word        (u_dut.u_core.region_word[r]),
        .i_cnt_accepted(u_dut.u_core.cnt_accepted[r]),
        .i_cnt_full    (u_dut.u_core.cnt_full[r]),
        .i_cnt_alias   (u_dut.u_core.cnt_alias[r]),
        .i_cnt_purge   (u_dut.u_core.cnt_purge[r]),
        .i_cnt_flush   (u_dut.u_core.cnt_flush[r]),
        .o_req_ok      (req_ok),
        .o_word_ok     (word_ok),
        .o_count_ok    (count_ok)
    );

    assign rules_ok[r] = req_ok && word_ok && count_ok;
  end

  // ---------------------------------------------------------------------------
  // Entry view
  // ---------------------------------------------------------------------------
  localparam logic [1:0] ST_FREE = 2'd0;
  localparam logic [1:0] ST_WAIT = 2'd1;
  localparam logic [1:0] ST_TRIG = 2'd2;

  logic [NENT-1:0][NREAD_W-1:0] own_nm1;
  logic [NENT-1:0] own_served;

  for (genvar i = 0; i < NENT; i++) begin : g_own_view
    assign own_nm1[i]    = u_region.g_entry[i].u_entry.g_trig.nm1_r;
    assign own_served[i] = u_region.g_entry[i].u_entry.g_trig.served_r;
  end

  // ---------------------------------------------------------------------------
  // Hit tracker
  // ---------------------------------------------------------------------------
  logic alias_hit;
  logic pick;
  logic accept;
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

  assign alias_hit = own_alias | u_dut.u_core.pool_alias[sel_r];
  assign accept    = !own_full || u_dut.u_core.pool_ok[sel_r];

  hit_tracker u_track (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_trig   (i_bcast.trig),
      .i_ts     (ts_r),
      .i_edge   (i_pick && own_lead[pix_r]),
      .i_accept (accept),
      .i_full   (own_full),
      .i_size   (SIZE_W'($countones(own_lead))),
      .i_index  (own_full ? ENTRY_W'(u_dut.u_core.pool_idx[sel_r]) : u_region.alloc_idx),
      .i_alias  (alias_hit),
      .i_gnt    (gnt[sel_r]),
      .o_pick   (pick),
      .o_request(request),
      .o_granted(granted),
      .o_purged (purged),
      .o_flushed(flushed),
      .o_aliased(aliased),
      .o_phase  (phase),
      .o_key    (hit_key),
      .o_in_pool(in_pool),
      .o_index  (index),
      .o_owed   (owed),
      .o_served (served),
      .o_size   (size),
      .o_left   (left),
      .o_count_1(count_1),
      .o_count_2(count_2)
  );

  // ---------------------------------------------------------------------------
  // Tracked entry
  // ---------------------------------------------------------------------------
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

  always_comb begin
    if (in_pool) begin
      entry_state    = pool_state[index[POOL_W-1:0]];
      entry_key      = pool_key[index[POOL_W-1:0]];
      entry_map      = pool_map[index[POOL_W-1:0]];
      entry_nm1      = pool_nm1[index[POOL_W-1:0]];
      entry_served   = pool_served[index[POOL_W-1:0]];
      entry_owner_ok = pool_region[index[POOL_W-1:0]] == sel_r;
      entry_req      = u_dut.u_core.g_pool.u_pool.req[index[POOL_W-1:0]];
      entry_flushed  = u_dut.u_core.g_pool.u_pool.flushed[index[POOL_W-1:0]];
      entry_aliased  = u_dut.u_core.g_pool.u_pool.aliased[index[POOL_W-1:0]];
      entry_purged   = u_dut.u_core.g_pool.u_pool.purged[index[POOL_W-1:0]];
    end else begin
      entry_state    = u_region.state_r[index];
      entry_key      = u_region.key_q[index];
      entry_map      = u_region.map_q[index];
      entry_nm1      = own_nm1[index];
      entry_served   = own_served[index];
      entry_owner_ok = 1'b1;
      entry_req      = u_region.req[index];
      entry_flushed  = u_region.flushed[index];
      entry_aliased  = u_region.aliased[index];
      entry_purged   = u_region.purged[index];
    end
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  logic [NPIX-1:0] word_map;
  logic [7:0] count_seen;
  logic count_ok;
  logic outcome_ok;
  logic freed_ok;
  logic req_ok;
  logic word_ok;
  logic bus_ok;
  logic gone_ok;
  logic owed_ok;

  assign word_map = word[sel_r][FT_FIELD_W+NPIX*TOT_W+:NPIX];

  always_comb begin
    case (count_2.kind)
      CNT_ACCEPTED: count_seen = 8'(st[slice].accepted);
      CNT_FULL:     count_seen = 8'(st[slice].drop_full);
      CNT_ALIAS:    count_seen = 8'(st[slice].drop_alias);
      CNT_PURGE:    count_seen = 8'(st[slice].drop_purge);
      CNT_FLUSH:    count_seen = st[slice].drop_flush;
      default:      count_seen = '0;
    endcase
  end

  // The hits of the group are in the field of their outcome, two edges later
  assign count_ok = count_2.kind == CNT_NONE || count_seen >= 8'(count_2.size);

  // The entry raises exactly the count or read that the tracker expects, and
  // it is free in the cycle after the tracker leaves it.
  assign outcome_ok = !(phase == PH_WAIT || phase == PH_TRIG)
                      || (entry_flushed == flushed && entry_aliased == aliased
                          && entry_purged == purged && (entry_req && gnt[sel_r]) == granted);
  assign freed_ok = !left || entry_state == ST_FREE;

  // A kept entry requests in exactly the sweeps it owes, and no entry of its
  // region and pool answers its key after the last read
  assign req_ok = phase != PH_TRIG || i_bcast.trig.sw_key != hit_key || req[sel_r] == request;
  assign word_ok = !request || word_map[pix_r];
  assign bus_ok = !granted || (bus[slice].valid && bus[slice].row == ROW_W'(sel_r[1:0])
                               && bus[slice].hitmap[pix_r]);
  assign gone_ok = phase != PH_DONE || i_bcast.trig.sw_key != hit_key || !req[sel_r];
  assign owed_ok = phase != PH_TRIG || (owed != '0 && 32'(owed) <= READS_MAX);

  // ---------------------------------------------------------------------------
  // Tally of the tracked slice
  // ---------------------------------------------------------------------------
  // Every count field of the slice is rebuilt from the entry flags: the
  // counts of the chosen region in the cycle, the pool's counts one edge
  // later, and the slice sum and o_st from the registers before them. An
  // entry with one flag therefore adds its hits to exactly one field, once.
  typedef struct packed {
    logic [8:0] accepted;
    logic [8:0] drop_full;
    logic [8:0] drop_alias;
    logic [8:0] drop_purge;
    logic [8:0] drop_flush;
  } tally_t;

  tally_t own_tally;
  tally_t pool_tally;
  tally_t sum_tally;
  tally_t st_tally;
  tally_t pool_tally_r;
  tally_t sum_tally_r;
  tally_t st_tally_r;
  logic   tally_ok;

  always_comb begin
    logic [8:0] lead_hits;
    logic dropped;

    lead_hits = 9'($countones(own_lead));
    dropped = own_full && !u_dut.u_core.pool_ok[sel_r];
    own_tally = '0;
    own_tally.accepted = dropped ? '0 : lead_hits;
    own_tally.drop_full = dropped ? lead_hits : '0;
    for (int i = 0; i < NENT; i++) begin
      if (u_region.aliased[i]) begin
        own_tally.drop_alias += 9'($countones(u_region.map_q[i]));
      end
      if (u_region.purged[i]) begin
        own_tally.drop_purge += 9'($countones(u_region.map_q[i]));
      end
      if (u_region.flushed[i]) begin
        own_tally.drop_flush += 9'($countones(u_region.map_q[i]));
      end
    end

    pool_tally = '0;
    for (int e = 0; e < PENT; e++) begin
      if (pool_region[e][RIDX_W-1:SLICE_W] == slice) begin
        if (u_dut.u_core.g_pool.u_pool.aliased[e]) begin
          pool_tally.drop_alias += 9'($countones(pool_map[e]));
        end
        if (u_dut.u_core.g_pool.u_pool.purged[e]) begin
          pool_tally.drop_purge += 9'($countones(pool_map[e]));
        end
        if (u_dut.u_core.g_pool.u_pool.flushed[e]) begin
          pool_tally.drop_flush += 9'($countones(pool_map[e]));
        end
      end
    end

    sum_tally = '0;
    for (int rr = 0; rr < ROWS_PER_CORE; rr++) begin
      sum_tally.accepted += 9'(u_dut.u_core.cnt_accepted[{slice, 2'(rr)}]);
      sum_tally.drop_full += 9'(u_dut.u_core.cnt_full[{slice, 2'(rr)}]);
      sum_tally.drop_alias += 9'(u_dut.u_core.cnt_alias[{slice, 2'(rr)}]);
      sum_tally.drop_purge += 9'(u_dut.u_core.cnt_purge[{slice, 2'(rr)}]);
      sum_tally.drop_flush += 9'(u_dut.u_core.cnt_flush[{slice, 2'(rr)}]);
    end

    st_tally.accepted = 9'(u_dut.u_core.region_sum_r[slice].accepted);
    st_tally.drop_full = 9'(u_dut.u_core.region_sum_r[slice].drop_full);
    st_tally.drop_alias = 9'(u_dut.u_core.region_sum_r[slice].drop_alias) + 9'(u_dut.u_core.pool_cnt_alias[slice]);
    st_tally.drop_purge = 9'(u_dut.u_core.region_sum_r[slice].drop_purge) + 9'(u_dut.u_core.pool_cnt_purge[slice]);
    st_tally.drop_flush = 9'(u_dut.u_core.region_sum_r[slice].drop_flush) + 9'(u_dut.u_core.pool_cnt_flush[slice]);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pool_tally_r <= '0;
      sum_tally_r  <= '0;
      st_tally_r   <= '0;
    end else begin
      pool_tally_r <= pool_tally;
      sum_tally_r  <= sum_tally;
      st_tally_r   <= st_tally;
    end
  end

  always_comb begin
    tally_ok = own_tally.accepted == 9'(own_accepted) && own_tally.drop_full == 9'(own_full_cnt)
               && own_tally.drop_alias == 9'(own_alias_cnt)
               && own_tally.drop_purge == 9'(own_purge_cnt)
               && own_tally.drop_flush == 9'(own_flush_cnt);
    tally_ok &= pool_tally_r.drop_alias == 9'(u_dut.u_core.pool_cnt_alias[slice])
                && pool_tally_r.drop_purge == 9'(u_dut.u_core.pool_cnt_purge[slice])
                && pool_tally_r.drop_flush == 9'(u_dut.u_core.pool_cnt_flush[slice]);
    tally_ok &= sum_tally_r.accepted == 9'(u_dut.u_core.region_sum_r[slice].accepted)
                && sum_tally_r.drop_full == 9'(u_dut.u_core.region_sum_r[slice].drop_full)
                && sum_tally_r.drop_alias == 9'(u_dut.u_core.region_sum_r[slice].drop_alias)
                && sum_tally_r.drop_purge == 9'(u_dut.u_core.region_sum_r[slice].drop_purge)
                && sum_tally_r.drop_flush == 9'(u_dut.u_core.region_sum_r[slice].drop_flush);
    tally_ok &= st_tally_r.accepted == 9'(st[slice].accepted)
                && st_tally_r.drop_full == 9'(st[slice].drop_full)
                && st_tally_r.drop_alias == 9'(st[slice].drop_alias)
                && st_tally_r.drop_purge == 9'(st[slice].drop_purge)
                && st_tally_r.drop_flush == 9'(st[slice].drop_flush);
  end

  // ---------------------------------------------------------------------------
  // Lemmas
  // ---------------------------------------------------------------------------
  // Waiting entries are 1 to L crossings old. No two waiting and no two
  // triggered entries share a key among the pool entries of one owner, nor
  // among the entries of the chosen region and its pool entries. The tracked
  // hit sits in its entry with the tracker's key, reads and served bit. The
  // slice sums never wrap, and an expected count is in its register.
  logic states_ok;
  logic keys_ok;
  logic entry_ok;
  logic done_ok;
  logic sums_ok;
  logic counted_ok;

  always_comb begin
    logic [GROUP-1:0][1:0] state;
    logic [GROUP-1:0][TS_W-1:0] key;
    logic [GROUP-1:0][RIDX_W:0] owner;

    // Entries of the chosen region carry the owner code 16.
    for (int a = 0; a < GROUP; a++) begin
      state[a] = a < NENT ? u_region.state_r[a] : pool_state[a-NENT];
      key[a]   = a < NENT ? u_region.key_q[a] : pool_key[a-NENT];
      owner[a] = a < NENT ? (RIDX_W + 1)'(NREG) : {1'b0, pool_region[a-NENT]};
    end

    states_ok = count_1.kind <= CNT_FLUSH && count_2.kind <= CNT_FLUSH;
    keys_ok   = 1'b1;
    done_ok   = 1'b1;
    for (int a = 0; a < GROUP; a++) begin
      if (state[a] == 2'd3) begin
        states_ok = 1'b0;
      end
      if (state[a] == ST_WAIT && (ts_r - key[a] == '0 || ts_r - key[a] > latency_r)) begin
        states_ok = 1'b0;
      end
      if (phase == PH_DONE && (a < NENT || pool_region[a-NENT] == sel_r)
          && state[a] == ST_TRIG && key[a] == hit_key) begin
        done_ok = 1'b0;
      end
      for (int b = a + 1; b < GROUP; b++) begin
        if (state[a] != ST_FREE && state[a] == state[b] && key[a] == key[b]
            && (owner[a] == owner[b]
                || (owner[a] == (RIDX_W + 1)'(NREG) && owner[b] == {1'b0, sel_r}))) begin
          keys_ok = 1'b0;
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
    logic [7:0] counted;

    // In other slices all four regions are free, and their sums may wrap.
    sums_ok = 6'(u_dut.u_core.region_sum_r[slice].accepted) + 6'(u_dut.u_core.region_sum_r[slice].drop_full)
              <= 6'(NPIX * ROWS_PER_CORE);
    sums_ok &= 6'(u_dut.u_core.region_sum_r[slice].drop_alias) + 6'(u_dut.u_core.pool_cnt_alias[slice]) < 6'd32;
    sums_ok &= 6'(u_dut.u_core.region_sum_r[slice].drop_purge) + 6'(u_dut.u_core.pool_cnt_purge[slice]) < 6'd32;
    sums_ok &= 9'(u_dut.u_core.region_sum_r[slice].drop_flush) + 9'(u_dut.u_core.pool_cnt_flush[slice]) < 9'd256;

    case (count_1.kind)
      CNT_ACCEPTED: counted = 8'(u_dut.u_core.region_sum_r[slice].accepted);
      CNT_FULL: counted = 8'(u_dut.u_core.region_sum_r[slice].drop_full);
      CNT_ALIAS:
      counted = count_1.in_pool ? 8'(u_dut.u_core.pool_cnt_alias[slice])
                                  : 8'(u_dut.u_core.region_sum_r[slice].drop_alias);
      CNT_PURGE:
      counted = count_1.in_pool ? 8'(u_dut.u_core.pool_cnt_purge[slice])
                                  : 8'(u_dut.u_core.region_sum_r[slice].drop_purge);
      CNT_FLUSH:
      counted = count_1.in_pool ? 8'(u_dut.u_core.pool_cnt_flush[slice])
                                  : u_dut.u_core.region_sum_r[slice].drop_flush;
      default: counted = '1;
    endcase
    counted_ok = counted >= 8'(count_1.size);
  end

`ifdef FORMAL
  always_comb begin
    assume (tie_ok);

    // The rules are proved out of reset only. In a reset cycle the region
    // outputs reach only flops that reset at the same edge, and the banks of
    // free pool entries, which no check reads.
    for (int r = 0; r < NREG; r++) begin
      if (!init_r && i_rst_n && RIDX_W'(r) != sel_r) begin
        assume (rules_ok[r]);
      end
    end
  end

  // Combinational, so that each check holds in every step of the induction
  always_comb begin
    if (!init_r && i_rst_n) begin
      assert (count_ok);
      assert (outcome_ok);
      assert (freed_ok);
      assert (tally_ok);
      assert (req_ok);
      assert (word_ok);
      assert (bus_ok);
      assert (gone_ok);
      assert (owed_ok);
      assert (states_ok);
      assert (keys_ok);
      assert (entry_ok);
      assert (done_ok);
      assert (sums_ok);
      assert (counted_ok);
    end
  end

  // Reach of the tracker, run by core_split_reach
  always_comb begin
    if (!init_r && i_rst_n) begin
      cover (pick && accept && !own_full);
      cover (pick && accept && own_full);
      cover (pick && !accept);
      cover (granted && !in_pool);
      cover (granted && in_pool);
      cover (phase == PH_DONE);
      cover (count_2.kind == CNT_FULL);
      cover (count_2.kind == CNT_ALIAS);
      cover (count_2.kind == CNT_PURGE);
      cover (count_2.kind == CNT_FLUSH);
    end
  end
`endif

endmodule
