// =============================================================================
// erc_region.sv : 2x2 pixel region with latency buffer
// =============================================================================

module erc_region
  import erc_pkg::*;
#(
    parameter bit STREAM = 1'b0,
    localparam int unsigned NPIX = PIX_PER_REGION,
    localparam int unsigned NENT = REGION_ENTRIES,
    localparam int unsigned ENT_W = $clog2(REGION_ENTRIES),
    localparam int unsigned PIDX_W = $clog2(POOL_ENTRIES),
    localparam int unsigned WORD_W = NPIX + NPIX * TOT_W
) (
    input  logic                              i_clk,
    input  logic                              i_rst_n,
    input  logic     [  NPIX-1:0]             i_disc,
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
    output logic                              o_full,
    input  logic                              i_pool_ok,
    input  logic     [PIDX_W-1:0]             i_pool_idx,
    output logic     [  NPIX-1:0]             o_pool_tot_wr,
    output logic     [  NPIX-1:0][PIDX_W-1:0] o_pool_tot_idx,
    output logic     [  NPIX-1:0][ TOT_W-1:0] o_pool_tot,
    output logic                              o_alias,
    input  logic                              i_pool_alias,
    input  logic     [  NPIX-1:0]             i_pool_dec_map,
    output logic                              o_req,
    input  logic                              i_gnt,
    output logic     [WORD_W-1:0]             o_word,
    output logic     [       2:0]             o_cnt_accepted,
    output logic     [       2:0]             o_cnt_full,
    output logic     [       2:0]             o_cnt_alias,
    output logic     [       2:0]             o_cnt_purge,
    output logic     [       5:0]             o_cnt_flush
);

  typedef enum logic [1:0] {
    ENT_FREE = 2'd0,
    ENT_WAIT = 2'd1,
    ENT_TRIG = 2'd2
  } ent_state_e;

  if (STREAM) begin : g_stream
    $error("erc_region: the STREAM variant is not built");
  end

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

  logic has_lead;
  logic full;
  logic dropped;
  logic [ENT_W-1:0] alloc_idx;

  assign level    = disc_r & ~cfg_r.mask & ~automask_r;
  assign lead     = level & ~level_r;
  assign has_lead = |lead;
  assign dropped  = has_lead & full & ~i_pool_ok;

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

  // Stuck check between guard window strobes
  assign stuck_set = guard.win_stb ? (arm_r & level) : '0;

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

  // ToT writes owed to pool entries
  always_comb begin
    for (int p = 0; p < NPIX; p++) begin
      o_pool_tot_wr[p]  = tot_done[p] & ptr_pool_r[p];
      o_pool_tot_idx[p] = PIDX_W'(ptr_idx_r[p]);
      o_pool_tot[p]     = tot_value[p];
    end
  end

  // ---------------------------------------------------------------------------
  // Latency buffer
  // ---------------------------------------------------------------------------
  ent_state_e [NENT-1:0] state_r;
  ent_state_e [NENT-1:0] state_nxt;
  logic [NENT-1:0][NREAD_W-1:0] nm1_r;
  logic [NENT-1:0][NREAD_W-1:0] nm1_nxt;
  logic [NENT-1:0] served_r;
  logic [NENT-1:0] served_nxt;
  logic [NENT-1:0][TS_W-1:0] key_q;
  logic [NENT-1:0][NPIX-1:0] map_q;
  logic [NENT-1:0][NPIX-1:0][TOT_W-1:0] tot_q;

  logic [NENT-1:0] is_free;
  logic [NENT-1:0] is_wait;
  logic [NENT-1:0] is_trig;
  logic [NENT-1:0] alloc;
  logic [NENT-1:0] dec_eq;
  logic [NENT-1:0] sw_eq;
  logic [NENT-1:0] decided;
  logic [NENT-1:0] keep;
  logic [NENT-1:0] aliased;
  logic [NENT-1:0] flushed;
  logic [NENT-1:0] unserved;
  logic [NENT-1:0] req;
  logic [NENT-1:0] purged;
  logic [NENT-1:0] read;
  logic [NENT-1:0] key_en;
  logic [NENT-1:0][NPIX-1:0] tot_en;
  logic alias_any;
  logic sweep_ok;

  // Entry status
  always_comb begin
    for (int i = 0; i < NENT; i++) begin
      is_free[i] = state_r[i] == ENT_FREE;
      is_wait[i] = state_r[i] == ENT_WAIT;
      is_trig[i] = state_r[i] == ENT_TRIG;
      // One comparator per entry: waiting entries match the decided
      // timestamp, triggered entries the new key for the alias check.
      dec_eq[i]  = key_q[i] == (is_wait[i] ? trig.dec_ts : trig.dec_key);
      sw_eq[i]   = key_q[i] == trig.sw_key;
    end
  end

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

  // Decision, sweep, purge and flush
  assign o_alias   = |(is_trig & dec_eq);
  assign alias_any = o_alias | i_pool_alias;
  assign sweep_ok  = trig.sw_en & ~trig.sw_abort & ~trig.flush_all;

  always_comb begin
    for (int i = 0; i < NENT; i++) begin
      flushed[i]  = (trig.flush_all & ~is_free[i]) | (trig.flush_wait & is_wait[i]);
      decided[i]  = trig.dec_valid & is_wait[i] & dec_eq[i] & ~trig.flush_wait & ~trig.flush_all;
      keep[i]     = decided[i] & trig.dec_keep & ~alias_any;
      aliased[i]  = decided[i] & trig.dec_keep & alias_any;
      unserved[i] = ~served_r[i] | trig.sw_start;
      req[i]      = is_trig[i] & sw_eq[i] & unserved[i] & sweep_ok;
      purged[i]   = is_trig[i] & sw_eq[i] & unserved[i] & trig.purge & ~trig.flush_all;
      read[i]     = (req[i] & i_gnt) | purged[i];
    end
  end

  always_comb begin
    for (int i = 0; i < NENT; i++) begin
      state_nxt[i]  = state_r[i];
      nm1_nxt[i]    = nm1_r[i];
      served_nxt[i] = (served_r[i] & ~trig.sw_start) | (req[i] & i_gnt);
      if (alloc[i]) begin
        state_nxt[i] = ENT_WAIT;
      end else if (flushed[i]) begin
        state_nxt[i] = ENT_FREE;
      end else if (decided[i]) begin
        state_nxt[i]  = keep[i] ? ENT_TRIG : ENT_FREE;
        nm1_nxt[i]    = trig.dec_nm1;
        served_nxt[i] = 1'b0;
      end else if (read[i]) begin
        if (nm1_r[i] == '0) begin
          state_nxt[i] = ENT_FREE;
        end else begin
          nm1_nxt[i] = nm1_r[i] - 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r  <= {NENT{ENT_FREE}};
      nm1_r    <= '0;
      served_r <= '0;
    end else begin
      state_r  <= state_nxt;
      nm1_r    <= nm1_nxt;
      served_r <= served_nxt;
    end
  end

  // Entry storage
  always_comb begin
    for (int i = 0; i < NENT; i++) begin
      key_en[i] = alloc[i] | keep[i];
      for (int p = 0; p < NPIX; p++) begin
        tot_en[i][p] = tot_done[p] && !ptr_pool_r[p] && ptr_idx_r[p] == ENT_W'(i);
      end
    end
  end

  // A ToT bank is written only by its own pixel. A late write into an entry
  // that was freed and allocated again lands in a field outside the new hit
  // map, and the bus word masks such fields.
  for (genvar i = 0; i < NENT; i++) begin : g_entry
    erc_cg_reg #(
        .WIDTH(TS_W)
    ) u_key (
        .i_clk(i_clk),
        .i_en (key_en[i]),
        .i_d  (alloc[i] ? i_ts : trig.dec_key),
        .o_q  (key_q[i])
    );

    erc_cg_reg #(
        .WIDTH(NPIX)
    ) u_map (
        .i_clk(i_clk),
        .i_en (alloc[i]),
        .i_d  (lead),
        .o_q  (map_q[i])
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
  logic [NPIX-1:0] word_map;
  logic [NPIX-1:0][TOT_W-1:0] word_tot;

  always_comb begin
    word_map = '0;
    word_tot = '0;
    for (int i = 0; i < NENT; i++) begin
      if (req[i]) begin
        word_map |= map_q[i];
        word_tot |= tot_q[i];
      end
    end
    for (int p = 0; p < NPIX; p++) begin
      if (!word_map[p]) begin
        word_tot[p] = '0;
      end
    end
  end

  assign o_word = {word_map, word_tot};
  assign o_req  = |req;

  // ---------------------------------------------------------------------------
  // Rate counter and hot flag
  // ---------------------------------------------------------------------------
  logic [RATE_W-1:0] rate_r;
  logic [RATE_W-1:0] rate_base;
  logic [  RATE_W:0] rate_sum;
  logic [RATE_W-1:0] rate_nxt;
  logic [       2:0] rate_add;

  always_comb begin
    dec_map = i_pool_dec_map;
    for (int i = 0; i < NENT; i++) begin
      if (decided[i]) begin
        dec_map |= map_q[i];
      end
    end
  end

  // The window strobe restarts the count from this cycle's addition.
  assign rate_add = trig.dec_storm ? 3'd0 : popcount4(dec_map);
  assign rate_base = guard.win_stb ? '0 : rate_r;
  assign rate_sum = {1'b0, rate_base} + (RATE_W + 1)'(rate_add);
  assign rate_nxt = rate_sum[RATE_W] ? '1 : rate_sum[RATE_W-1:0];
  assign hot_set   = (guard.rate_thr != '0) && (rate_base < guard.rate_thr)
                     && (rate_nxt >= guard.rate_thr);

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
  logic [NPIX-1:0] alias_map;
  logic [NPIX-1:0] purge_map;
  logic [     5:0] flush_cnt;

  always_comb begin
    alias_map = '0;
    purge_map = '0;
    flush_cnt = '0;
    for (int i = 0; i < NENT; i++) begin
      if (aliased[i]) begin
        alias_map |= map_q[i];
      end
      if (purged[i]) begin
        purge_map |= map_q[i];
      end
      if (flushed[i]) begin
        flush_cnt += 6'(popcount4(map_q[i]));
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_cnt_accepted <= '0;
      o_cnt_full     <= '0;
      o_cnt_alias    <= '0;
      o_cnt_purge    <= '0;
      o_cnt_flush    <= '0;
    end else begin
      o_cnt_accepted <= dropped ? 3'd0 : popcount4(lead);
      o_cnt_full     <= dropped ? popcount4(lead) : 3'd0;
      o_cnt_alias    <= popcount4(alias_map);
      o_cnt_purge    <= popcount4(purge_map);
      o_cnt_flush    <= flush_cnt;
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  function automatic bit keys_unique(input ent_state_e [NENT-1:0] states,
                                     input logic [NENT-1:0][TS_W-1:0] keys);
    for (int a = 0; a < NENT; a++) begin
      for (int b = a + 1; b < NENT; b++) begin
        if (states[a] == ENT_TRIG && states[b] == ENT_TRIG && keys[a] == keys[b]) begin
          return 1'b0;
        end
      end
    end
    return 1'b1;
  endfunction

  function automatic bit states_legal(input ent_state_e [NENT-1:0] states);
    for (int a = 0; a < NENT; a++) begin
      if (!(states[a] inside {ENT_FREE, ENT_WAIT, ENT_TRIG})) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  a_trig_key_unique :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) keys_unique(state_r, key_q));

  a_one_request :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(req));

  a_one_decided :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(decided));

  a_grant_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_gnt |-> o_req);

  a_purge_no_grant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) trig.purge |-> !(i_gnt && o_req));

  a_state_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) states_legal(state_r));
`endif

endmodule
