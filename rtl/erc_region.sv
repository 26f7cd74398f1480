// =============================================================================
// erc_region.sv : 2x2 pixel region with its entry buffer
// =============================================================================

module erc_region
  import erc_pkg::*;
#(
    parameter bit STREAM = 1'b0,
    parameter int unsigned FT_BITS = FT_MAX,
    localparam int unsigned NPIX = PIX_PER_REGION,
    localparam int unsigned NENT = STREAM ? STR_ENTRIES : REGION_ENTRIES,
    localparam int unsigned ENT_W = $clog2(NENT),
    localparam int unsigned PIDX_W = $clog2(POOL_ENTRIES),
    localparam int unsigned WORD_W = TS_W + NPIX + NPIX * TOT_W + FT_FIELD_W
) (
    input  logic                              i_clk,
    input  logic                              i_rst_n,
    input  logic     [  NPIX-1:0]             i_disc,
    input  logic     [  NPIX-1:0][FT_MAX-1:0] i_ft,
    output logic     [  NPIX-1:0]             o_inj,
    input  logic     [  TS_W-1:0]             i_ts,
    input  bcast_t                            i_bcast,
    input  logic                              i_cfg_wr,
    input  logic                              i_cfg_clr_auto,
    input  pix_cfg_t                          i_cfg_data,
    input  logic                              i_flag_clr,
    output pix_cfg_t                          o_cfg,
    output logic     [  NPIX-1:0]             o_automask,
    output logic                              o_hot,
    output logic                              o_stuck,
    output logic     [  NPIX-1:0]             o_lead,
    output logic     [  NPIX-1:0][FT_MAX-1:0] o_lead_ft,
    output logic                              o_full,
    // Spill pool, TRIG only
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                              i_pool_ok,
    input  logic     [PIDX_W-1:0]             i_pool_idx,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic     [  NPIX-1:0]             o_pool_tot_wr,
    output logic     [  NPIX-1:0][PIDX_W-1:0] o_pool_tot_idx,
    output logic     [  NPIX-1:0][ TOT_W-1:0] o_pool_tot,
    output logic                              o_alias,
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                              i_pool_alias,
    input  logic     [  NPIX-1:0]             i_pool_dec_map,
    /* verilator lint_on UNUSEDSIGNAL */
    // DC bus, word {ts, hitmap, tot, ft} with ts 0 in TRIG
    output logic                              o_req,
    input  logic                              i_gnt,
    output logic     [WORD_W-1:0]             o_word,
    output logic     [       2:0]             o_cnt_accepted,
    output logic     [       2:0]             o_cnt_full,
    output logic     [       2:0]             o_cnt_alias,
    output logic     [       2:0]             o_cnt_purge,
    output logic     [       5:0]             o_cnt_flush
);

  localparam logic [1:0] ST_FREE = 2'd0;
  localparam logic [1:0] ST_TRIG = 2'd2;

  // The sweep sequence number and the flag-clear address are used by the
  // DC bus and the core, not here.
  /* verilator lint_off UNUSEDSIGNAL */
  bc_trig_t  trig;
  bc_guard_t guard;
  /* verilator lint_on UNUSEDSIGNAL */

  assign trig  = i_bcast.trig;
  assign guard = i_bcast.guard;

  // ---------------------------------------------------------------------------
  // Pixel configuration and flags
  // ---------------------------------------------------------------------------
  pix_cfg_t cfg_r;
  logic [NPIX-1:0] automask_r;
  logic [NPIX-1:0] automask_nxt;
  logic hot_r;
  logic hot_nxt;
  logic stuck_r;
  logic stuck_nxt;
  logic hot_set;
  logic [NPIX-1:0] stuck_set;
  logic [NPIX-1:0] dec_map;

  always_comb begin
    automask_nxt = automask_r;
    if (i_cfg_clr_auto) begin
      automask_nxt = '0;
    end
    if (guard.automask_en) begin
      automask_nxt |= stuck_set;
      if (hot_set) begin
        automask_nxt |= dec_map;
      end
    end
  end

  assign hot_nxt   = (hot_r & ~i_flag_clr) | hot_set;
  assign stuck_nxt = (stuck_r & ~i_flag_clr) | (|stuck_set);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cfg_r      <= '0;
      automask_r <= '0;
      hot_r      <= 1'b0;
      stuck_r    <= 1'b0;
    end else begin
      if (i_cfg_wr) begin
        cfg_r <= i_cfg_data;
      end
      automask_r <= automask_nxt;
      hot_r      <= hot_nxt;
      stuck_r    <= stuck_nxt;
    end
  end

  assign o_cfg      = cfg_r;
  assign o_automask = automask_r;
  assign o_hot      = hot_r;
  assign o_stuck    = stuck_r;
  assign o_inj      = cfg_r.inj;

  // ---------------------------------------------------------------------------
  // Sampling, edges and ToT
  // ---------------------------------------------------------------------------
  logic [NPIX-1:0] disc_r;
  logic [NPIX-1:0] level_r;
  logic [NPIX-1:0] level;
  logic [NPIX-1:0] lead;
  logic [NPIX-1:0] arm_r;
  logic [NPIX-1:0][TOT_W-1:0] count_r;
  logic [NPIX-1:0][TOT_W-1:0] count_nxt;
  logic [NPIX-1:0] ptr_pool_r;
  logic [NPIX-1:0][ENT_W-1:0] ptr_idx_r;
  logic [NPIX-1:0] tot_done;
  logic [NPIX-1:0][TOT_W-1:0] tot_value;

  logic pool_ok;
  logic has_lead;
  logic full;
  logic dropped;
  logic [ENT_W-1:0] alloc_idx;

  assign pool_ok  = !STREAM && i_pool_ok;
  assign level    = disc_r & ~cfg_r.mask & ~automask_r;
  assign lead     = level & ~level_r;
  assign has_lead = |lead;
  assign dropped  = has_lead & full & ~pool_ok;

  // A count of zero means no ToT is running. The write happens at the first
  // low sample or at the fifteenth high one.
  always_comb begin
    for (int p = 0; p < NPIX; p++) begin
      tot_done[p]  = (count_r[p] != '0) && (!level[p] || count_r[p] == TOT_SAT - 1'b1);
      tot_value[p] = level[p] ? TOT_SAT : count_r[p];
      if (lead[p]) begin
        count_nxt[p] = dropped ? '0 : TOT_W'(1);
      end else if (tot_done[p]) begin
        count_nxt[p] = '0;
      end else if (count_r[p] != '0) begin
        count_nxt[p] = count_r[p] + 1'b1;
      end else begin
        count_nxt[p] = '0;
      end
    end
  end

  // Stuck check between guard window strobes. A restart strobe arms the
  // check but ends no window, so it flags nothing.
  assign stuck_set = (guard.win_stb && !guard.win_restart) ? (arm_r & level) : '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      disc_r     <= '0;
      level_r    <= '0;
      arm_r      <= '0;
      count_r    <= '0;
      ptr_pool_r <= '0;
      ptr_idx_r  <= '0;
    end else begin
      disc_r  <= i_disc;
      level_r <= level;
      arm_r   <= guard.win_stb ? level : (arm_r & level);
      count_r <= count_nxt;
      for (int p = 0; p < NPIX; p++) begin
        if (lead[p]) begin
          ptr_pool_r[p] <= full;
          ptr_idx_r[p]  <= full ? ENT_W'(i_pool_idx) : alloc_idx;
        end
      end
    end
  end

  assign o_lead = lead;
  assign o_full = full;

  // ---------------------------------------------------------------------------
  // Fine time
  // ---------------------------------------------------------------------------
  // A code is taken only in the sample in which the input rises, so a pixel
  // unmasked while high carries 0. disc_r is cleared by the reset and cannot
  // tell a rise from a held input in the first sample after it, so live_r
  // holds that sample's code at 0 as well.
  logic [NPIX-1:0][FT_MAX-1:0] lead_ft;

  if (FT_BITS > 0) begin : g_ft
    logic live_r;
    logic [NPIX-1:0][FT_BITS-1:0] ft_r;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        live_r <= 1'b0;
      end else begin
        live_r <= 1'b1;
      end
    end

    // No reset of its own: live_r is low in reset, so the samples clear.
    always_ff @(posedge i_clk) begin
      for (int p = 0; p < NPIX; p++) begin
        ft_r[p] <= (i_disc[p] && !disc_r[p] && live_r) ? i_ft[p][FT_BITS-1:0] : '0;
      end
    end

    always_comb begin
      for (int p = 0; p < NPIX; p++) begin
        lead_ft[p] = lead[p] ? FT_MAX'(ft_r[p]) : '0;
      end
    end
  end else begin : g_no_ft
    /* verilator lint_off UNUSEDSIGNAL */
    logic unused;
    /* verilator lint_on UNUSEDSIGNAL */

    assign unused  = ^i_ft;
    assign lead_ft = '0;
  end

  assign o_lead_ft = lead_ft;

  // ToT writes owed to pool entries
  always_comb begin
    for (int p = 0; p < NPIX; p++) begin
      o_pool_tot_wr[p]  = !STREAM && tot_done[p] && ptr_pool_r[p];
      o_pool_tot_idx[p] = PIDX_W'(ptr_idx_r[p]);
      o_pool_tot[p]     = tot_value[p];
    end
  end

  // ---------------------------------------------------------------------------
  // Entries
  // ---------------------------------------------------------------------------
  logic [NENT-1:0][1:0] state_r;
  logic [NENT-1:0][TS_W-1:0] key_q;
  logic [NENT-1:0][NPIX-1:0] map_q;
  logic [NENT-1:0][NPIX-1:0][TOT_W-1:0] tot_q;
  logic [NENT-1:0][NPIX-1:0][FT_MAX-1:0] ft_q;

  logic [NENT-1:0] is_free;
  logic [NENT-1:0] alloc;
  logic [NENT-1:0] trig_alias;
  logic [NENT-1:0] decided;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [NENT-1:0] keep;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [NENT-1:0] aliased;
  logic [NENT-1:0] purged;
  logic [NENT-1:0] flushed;
  logic [NENT-1:0] req;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [NENT-1:0] read;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [NENT-1:0] entry_gnt;
  logic [NENT-1:0] tot_busy;
  logic [NENT-1:0][NPIX-1:0] tot_en;
  logic [TS_W-1:0] aged_ts;
  logic alias_any;

  // Lowest free entry
  always_comb begin
    full      = 1'b1;
    alloc_idx = '0;
    for (int i = NENT - 1; i >= 0; i--) begin
      if (is_free[i]) begin
        full      = 1'b0;
        alloc_idx = ENT_W'(i);
      end
    end
    alloc = '0;
    if (has_lead && !full) begin
      alloc[alloc_idx] = 1'b1;
    end
  end

  // ToT writes from the pixels, and ToT still running per entry
  always_comb begin
    for (int i = 0; i < NENT; i++) begin
      tot_busy[i] = 1'b0;
      for (int p = 0; p < NPIX; p++) begin
        tot_en[i][p] = tot_done[p] && !ptr_pool_r[p] && ptr_idx_r[p] == ENT_W'(i);
        if (map_q[i][p] && count_r[p] != '0 && ptr_idx_r[p] == ENT_W'(i)) begin
          tot_busy[i] = 1'b1;
        end
      end
    end
  end

  // The age limit is reached by the timestamp STR_AGE_MAX crossings back.
  assign aged_ts   = i_ts - TS_W'(STR_AGE_MAX);
  assign o_alias   = !STREAM && (|trig_alias);
  assign alias_any = o_alias | (!STREAM && i_pool_alias);

  // The hit map and the codes of its pixels share the info bank of the
  // entry, written at allocation. Codes are zero outside the map.
  localparam int unsigned INFO_W = NPIX * (1 + FT_BITS);

  logic [INFO_W-1:0] info_d;
  logic [NENT-1:0][INFO_W-1:0] info_q;

  if (FT_BITS > 0) begin : g_info_ft
    logic [NPIX-1:0][FT_BITS-1:0] lead_code;

    always_comb begin
      for (int p = 0; p < NPIX; p++) begin
        lead_code[p] = lead_ft[p][FT_BITS-1:0];
      end
      info_d = {lead_code, lead};
      for (int i = 0; i < NENT; i++) begin
        map_q[i] = info_q[i][NPIX-1:0];
        for (int p = 0; p < NPIX; p++) begin
          ft_q[i][p] = FT_MAX'(info_q[i][NPIX+p*FT_BITS+:FT_BITS]);
        end
      end
    end
  end else begin : g_info_map
    assign info_d = lead;
    assign map_q  = info_q;
    assign ft_q   = '0;
  end

  // A ToT bank is written only by its own pixel. A late write into an entry
  // that was freed and allocated again lands in a field outside the new hit
  // map, and the bus word masks such fields.
  for (genvar i = 0; i < NENT; i++) begin : g_entry
    erc_entry #(
        .STREAM(STREAM),
        .INFO_W(INFO_W)
    ) u_entry (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_trig      (trig),
        .i_alloc     (alloc[i]),
        .i_ts        (i_ts),
        .i_info      (info_d),
        .i_aged_ts   (aged_ts),
        .i_tot_busy  (tot_busy[i]),
        .i_alias     (alias_any),
        .i_gnt       (entry_gnt[i]),
        .o_state     (state_r[i]),
        .o_key       (key_q[i]),
        .o_info      (info_q[i]),
        .o_free      (is_free[i]),
        .o_trig_alias(trig_alias[i]),
        .o_decided   (decided[i]),
        .o_keep      (keep[i]),
        .o_aliased   (aliased[i]),
        .o_purged    (purged[i]),
        .o_flushed   (flushed[i]),
        .o_req       (req[i]),
        .o_read      (read[i])
    );

    for (genvar p = 0; p < NPIX; p++) begin : g_tot
      erc_cg_reg #(
          .WIDTH(TOT_W)
      ) u_tot (
          .i_clk(i_clk),
          .i_en (tot_en[i][p]),
          .i_d  (tot_value[p]),
          .o_q  (tot_q[i][p])
      );
    end
  end

  // ---------------------------------------------------------------------------
  // Bus word
  // ---------------------------------------------------------------------------
  logic [NENT-1:0] word_sel;
  logic [TS_W-1:0] word_ts;
  logic [NPIX-1:0] word_map;
  logic [NPIX-1:0][TOT_W-1:0] word_tot;
  logic [NPIX-1:0][FT_MAX-1:0] word_ft;

  // In TRIG at most one entry matches the sweep. In STREAM every ready entry
  // requests and the oldest one is shown and granted.
  if (STREAM) begin : g_oldest
    logic [NENT-1:0][NENT-1:0] older_r;
    logic [NENT-1:0][NENT-1:0] older;

    // older_r[i][j], i < j, is set when entry j was allocated after entry i.
    always_comb begin
      for (int i = 0; i < NENT; i++) begin
        for (int j = 0; j < NENT; j++) begin
          if (i < j) begin
            older[i][j] = older_r[i][j];
          end else if (i > j) begin
            older[i][j] = ~older_r[j][i];
          end else begin
            older[i][j] = 1'b1;
          end
        end
      end
      for (int i = 0; i < NENT; i++) begin
        word_sel[i] = req[i];
        for (int j = 0; j < NENT; j++) begin
          if (req[j] && !older[i][j]) begin
            word_sel[i] = 1'b0;
          end
        end
      end
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        older_r <= '0;
      end else begin
        for (int i = 0; i < NENT; i++) begin
          for (int j = i + 1; j < NENT; j++) begin
            if (alloc[j]) begin
              older_r[i][j] <= 1'b1;
            end else if (alloc[i]) begin
              older_r[i][j] <= 1'b0;
            end
          end
        end
      end
    end

    assign entry_gnt = i_gnt ? word_sel : '0;
  end else begin : g_match
    assign word_sel  = req;
    assign entry_gnt = {NENT{i_gnt}};
  end

  always_comb begin
    word_ts  = '0;
    word_map = '0;
    word_tot = '0;
    word_ft  = '0;
    for (int i = 0; i < NENT; i++) begin
      if (word_sel[i]) begin
        word_ts  |= STREAM ? key_q[i] : '0;
        word_map |= map_q[i];
        word_tot |= tot_q[i];
        word_ft  |= ft_q[i];
      end
    end
    for (int p = 0; p < NPIX; p++) begin
      if (!word_map[p]) begin
        word_tot[p] = '0;
      end
    end
  end

  assign o_word = {word_ts, word_map, word_tot, word_ft};
  assign o_req  = |req;

  // ---------------------------------------------------------------------------
  // Rate counter and hot flag
  // ---------------------------------------------------------------------------
  logic [RATE_W-1:0] rate_r;
  logic [RATE_W-1:0] rate_base;
  logic [  RATE_W:0] rate_sum;
  logic [  RATE_W:0] rate_gap;
  logic [RATE_W-1:0] rate_nxt;
  logic [       2:0] rate_add;

  logic [NPIX-1:0] own_dec_map;

  always_comb begin
    own_dec_map = '0;
    for (int i = 0; i < NENT; i++) begin
      if (decided[i]) begin
        own_dec_map |= map_q[i];
      end
    end
  end

  assign dec_map = STREAM ? own_dec_map : (own_dec_map | i_pool_dec_map);

  // The window strobe restarts the count from this cycle's addition.
  assign rate_add = trig.dec_storm ? 3'd0 : popcount4(dec_map);
  assign rate_base = guard.win_stb ? '0 : rate_r;
  assign rate_sum = {1'b0, rate_base} + (RATE_W + 1)'(rate_add);
  assign rate_nxt = rate_sum[RATE_W] ? '1 : rate_sum[RATE_W-1:0];

  // The threshold is crossed when the count lies below it by 1 to 4 and the
  // addition covers the gap. Saturation cannot hide a crossing, because the
  // threshold is at most the saturated value.
  assign rate_gap = {1'b0, guard.rate_thr} - {1'b0, rate_base};
  assign hot_set  = (rate_gap[RATE_W:3] == '0) && (rate_gap[2:0] != '0) && (rate_add >= rate_gap[2:0]);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rate_r <= '0;
    end else begin
      rate_r <= rate_nxt;
    end
  end

  // ---------------------------------------------------------------------------
  // Counts of this cycle
  // ---------------------------------------------------------------------------
  // In STREAM the alias count carries age drops and the purge count storm
  // drops. At most one entry is decided in a cycle, so the decided map
  // serves the count that comes from a decision.
  logic [NPIX-1:0] alias_map;
  logic [NPIX-1:0] purge_map;
  logic [NPIX-1:0] other_map;
  logic [NENT-1:0][NPIX-1:0] flush_hits;
  logic [5:0] flush_cnt;

  always_comb begin
    other_map = '0;
    for (int i = 0; i < NENT; i++) begin
      if (STREAM ? aliased[i] : purged[i]) begin
        other_map |= map_q[i];
      end
      flush_hits[i] = flushed[i] ? map_q[i] : '0;
    end
    flush_cnt = 6'($countones(flush_hits));
    if (STREAM) begin
      alias_map = other_map;
      purge_map = trig.dec_storm ? own_dec_map : '0;
    end else begin
      alias_map = (trig.dec_keep && alias_any) ? own_dec_map : '0;
      purge_map = other_map;
    end
  end

  // The core registers the counts once per DC slice after summing them.
  assign o_cnt_accepted = dropped ? 3'd0 : popcount4(lead);
  assign o_cnt_full     = dropped ? popcount4(lead) : 3'd0;
  assign o_cnt_alias    = popcount4(alias_map);
  assign o_cnt_purge    = popcount4(purge_map);
  assign o_cnt_flush    = flush_cnt;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  function automatic bit keys_unique(input logic [NENT-1:0][1:0] states,
                                     input logic [NENT-1:0][TS_W-1:0] keys,
                                     input logic [1:0] kind);
    for (int a = 0; a < NENT; a++) begin
      for (int b = a + 1; b < NENT; b++) begin
        if (states[a] == kind && states[b] == kind && keys[a] == keys[b]) begin
          return 1'b0;
        end
      end
    end
    return 1'b1;
  endfunction

  function automatic bit live_unique(input logic [NENT-1:0][1:0] states,
                                     input logic [NENT-1:0][TS_W-1:0] keys);
    for (int a = 0; a < NENT; a++) begin
      for (int b = a + 1; b < NENT; b++) begin
        if (states[a] != ST_FREE && states[b] != ST_FREE && keys[a] == keys[b]) begin
          return 1'b0;
        end
      end
    end
    return 1'b1;
  endfunction

  a_trig_key_unique :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) keys_unique(state_r, key_q, ST_TRIG));

  a_one_decided :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(decided));

  a_one_alloc :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(alloc));

  // Occupancy rises by one entry at most, and a group is dropped or sent to
  // the pool only with every entry live.
  a_occupancy_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    $countones(~is_free) <= $past($countones(~is_free)) + 1);

  a_full_occupancy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    has_lead && alloc == '0 |-> $countones(~is_free) == NENT);

  a_grant_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_gnt |-> o_req);

  // Fine time: an entry keeps the codes of its allocation, a word shows no
  // code outside its hit map, and no code uses bits above FT_BITS.
  for (genvar i = 0; i < NENT; i++) begin : g_ft_entry
    a_ft_alloc :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) alloc[i] |=> ft_q[i] == $past(lead_ft));
  end

  for (genvar p = 0; p < NPIX; p++) begin : g_ft_pixel
    a_ft_in_map :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !word_map[p] |-> word_ft[p] == '0);

    a_ft_width :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (32'(word_ft[p]) >> FT_BITS) == 0 && (32'(lead_ft[p]) >> FT_BITS) == 0);
  end

  if (!STREAM) begin : g_trig_check
    a_one_request :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(req));

    a_purge_no_grant :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) trig.purge |-> !(i_gnt && o_req));
  end else begin : g_stream_check
    logic [NENT-1:0][TS_W-1:0] age;
    logic [TS_W-1:0] dec_age;

    always_comb begin
      for (int i = 0; i < NENT; i++) begin
        age[i] = i_ts - key_q[i];
      end
    end

    // The storm decision of a crossing must come while an entry of that
    // crossing can still become ready and request.
    assign dec_age = i_ts - trig.dec_ts;

    a_decision_lag :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      trig.dec_valid |-> dec_age != '0 && dec_age <= TS_W'(STR_AGE_MAX - 2));

    // Timestamps of live entries are unique because the age limit stays
    // below 512 and one entry at most is allocated per crossing.
    a_ready_ts_unique :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) keys_unique(state_r, key_q, ST_TRIG));

    a_live_ts_unique :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) live_unique(state_r, key_q));

    a_one_shown :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(word_sel) && (o_req == (|word_sel)));

    a_grant_one_entry :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(entry_gnt) && ((|entry_gnt) == i_gnt));

    for (genvar i = 0; i < NENT; i++) begin : g_age
      a_age_bound :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        state_r[i] != ST_FREE |-> age[i] != '0 && age[i] <= TS_W'(STR_AGE_MAX));

      a_word_age :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        req[i] |-> age[i] < TS_W'(STR_AGE_MAX));

      a_ready_tot_done :
      assert property (@(posedge i_clk) disable iff (!i_rst_n) req[i] |-> !tot_busy[i]);
    end
  end
`endif

endmodule
