// =============================================================================
// erc_pool.sv : spill pool shared by the regions of a core
// =============================================================================

module erc_pool
  import erc_pkg::*;
#(
    localparam int unsigned REGIONS = REGIONS_PER_CORE,
    localparam int unsigned NPIX = PIX_PER_REGION,
    localparam int unsigned NENT = POOL_ENTRIES,
    localparam int unsigned PIDX_W = $clog2(POOL_ENTRIES),
    localparam int unsigned SLICES = DC_PER_CORE,
    localparam int unsigned RROW_W = $clog2(ROWS_PER_CORE),
    localparam int unsigned WORD_W = NPIX + NPIX * TOT_W
) (
    input  logic                                         i_clk,
    input  logic                                         i_rst_n,
    input  logic   [   TS_W-1:0]                         i_ts,
    input  bcast_t                                       i_bcast,
    input  logic   [REGIONS-1:0][  NPIX-1:0]             i_lead,
    input  logic   [REGIONS-1:0]                         i_full,
    output logic   [REGIONS-1:0]                         o_ok,
    output logic   [REGIONS-1:0][PIDX_W-1:0]             o_idx,
    input  logic   [REGIONS-1:0][  NPIX-1:0]             i_tot_wr,
    input  logic   [REGIONS-1:0][  NPIX-1:0][PIDX_W-1:0] i_tot_idx,
    input  logic   [REGIONS-1:0][  NPIX-1:0][ TOT_W-1:0] i_tot,
    input  logic   [REGIONS-1:0]                         i_region_alias,
    output logic   [REGIONS-1:0]                         o_alias,
    output logic   [REGIONS-1:0][  NPIX-1:0]             o_dec_map,
    output logic   [REGIONS-1:0]                         o_req,
    input  logic   [REGIONS-1:0]                         i_gnt,
    output logic   [REGIONS-1:0][WORD_W-1:0]             o_word,
    output logic   [ SLICES-1:0][       4:0]             o_cnt_alias,
    output logic   [ SLICES-1:0][       4:0]             o_cnt_purge,
    output logic   [ SLICES-1:0][       4:0]             o_cnt_flush
);

  typedef enum logic [1:0] {
    ENT_FREE = 2'd0,
    ENT_WAIT = 2'd1,
    ENT_TRIG = 2'd2
  } ent_state_e;

  // The guard fields, the storm bit and the sweep sequence number act in the
  // regions and the DC bus, not here.
  /* verilator lint_off UNUSEDSIGNAL */
  bcast_t   bcast;
  bc_trig_t trig;
  /* verilator lint_on UNUSEDSIGNAL */

  assign bcast = i_bcast;
  assign trig  = bcast.trig;

  ent_state_e [NENT-1:0] state_r;
  ent_state_e [NENT-1:0] state_nxt;
  logic [NENT-1:0][NREAD_W-1:0] nm1_r;
  logic [NENT-1:0][NREAD_W-1:0] nm1_nxt;
  logic [NENT-1:0] served_r;
  logic [NENT-1:0] served_nxt;
  logic [NENT-1:0][TS_W-1:0] key_q;
  logic [NENT-1:0][RIDX_W-1:0] ridx_q;
  logic [NENT-1:0][NPIX-1:0] map_q;
  logic [NENT-1:0][NPIX*TOT_W-1:0] tot_q;

  logic [NENT-1:0] is_free;
  logic [NENT-1:0] is_wait;
  logic [NENT-1:0] is_trig;

  // One-hot owner region of each entry
  logic [NENT-1:0][REGIONS-1:0] owner;

  always_comb begin
    for (int e = 0; e < NENT; e++) begin
      is_free[e] = state_r[e] == ENT_FREE;
      is_wait[e] = state_r[e] == ENT_WAIT;
      is_trig[e] = state_r[e] == ENT_TRIG;
      for (int r = 0; r < REGIONS; r++) begin
        owner[e][r] = ridx_q[e] == RIDX_W'(r);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Allocation
  // ---------------------------------------------------------------------------
  // The k-th wanting region, in region order, takes the k-th free entry.
  logic [REGIONS-1:0] want;
  logic [REGIONS-1:0][RIDX_W:0] want_rank;
  logic [NENT-1:0][PIDX_W:0] free_rank;
  logic [RIDX_W:0] want_total;
  logic [PIDX_W:0] free_total;
  logic [NENT-1:0][PIDX_W-1:0] free_at_rank;
  logic [NENT-1:0][RIDX_W-1:0] region_at_rank;
  logic [NENT-1:0] alloc;
  logic [NENT-1:0][RIDX_W-1:0] alloc_ridx;
  logic [NENT-1:0][NPIX-1:0] alloc_map;

  always_comb begin
    want_total = '0;
    for (int r = 0; r < REGIONS; r++) begin
      want[r]      = (|i_lead[r]) & i_full[r];
      want_rank[r] = want_total;
      want_total   = want_total + (RIDX_W + 1)'(want[r]);
    end

    free_total = '0;
    for (int e = 0; e < NENT; e++) begin
      free_rank[e] = free_total;
      free_total   = free_total + (PIDX_W + 1)'(is_free[e]);
    end

    free_at_rank = '0;
    for (int e = 0; e < NENT; e++) begin
      if (is_free[e]) begin
        free_at_rank[free_rank[e][PIDX_W-1:0]] = PIDX_W'(e);
      end
    end

    region_at_rank = '0;
    for (int r = 0; r < REGIONS; r++) begin
      if (want[r] && want_rank[r] < (RIDX_W + 1)'(NENT)) begin
        region_at_rank[want_rank[r][PIDX_W-1:0]] = RIDX_W'(r);
      end
    end

    for (int r = 0; r < REGIONS; r++) begin
      o_ok[r]  = want[r] && (want_rank[r] < (RIDX_W + 1)'(free_total));
      o_idx[r] = free_at_rank[want_rank[r][PIDX_W-1:0]];
    end

    for (int e = 0; e < NENT; e++) begin
      alloc[e]      = is_free[e] && ((RIDX_W + 1)'(free_rank[e]) < want_total);
      alloc_ridx[e] = region_at_rank[free_rank[e][PIDX_W-1:0]];
      alloc_map[e]  = i_lead[alloc_ridx[e]];
    end
  end

  // ---------------------------------------------------------------------------
  // Decision, sweep, purge and flush
  // ---------------------------------------------------------------------------
  logic [NENT-1:0] dec_eq;
  logic [NENT-1:0] sw_eq;
  logic [NENT-1:0] trig_alias;
  logic [NENT-1:0] alias_any;
  logic [NENT-1:0] flushed;
  logic [NENT-1:0] decided;
  logic [NENT-1:0] keep;
  logic [NENT-1:0] aliased;
  logic [NENT-1:0] unserved;
  logic [NENT-1:0] req;
  logic [NENT-1:0] gnt;
  logic [NENT-1:0] purged;
  logic [NENT-1:0] read;
  logic sweep_ok;

  assign sweep_ok = trig.sw_en & ~trig.sw_abort & ~trig.flush_all;

  always_comb begin
    for (int e = 0; e < NENT; e++) begin
      dec_eq[e]     = key_q[e] == (is_wait[e] ? trig.dec_ts : trig.dec_key);
      sw_eq[e]      = key_q[e] == trig.sw_key;
      trig_alias[e] = is_trig[e] & dec_eq[e];
    end

    o_alias = '0;
    for (int e = 0; e < NENT; e++) begin
      o_alias |= trig_alias[e] ? owner[e] : '0;
    end

    for (int e = 0; e < NENT; e++) begin
      alias_any[e] = |(owner[e] & (o_alias | i_region_alias));
      flushed[e]   = (trig.flush_all & ~is_free[e]) | (trig.flush_wait & is_wait[e]);
      decided[e]   = trig.dec_valid & is_wait[e] & dec_eq[e] & ~trig.flush_wait & ~trig.flush_all;
      keep[e]      = decided[e] & trig.dec_keep & ~alias_any[e];
      aliased[e]   = decided[e] & trig.dec_keep & alias_any[e];
      unserved[e]  = ~served_r[e] | trig.sw_start;
      req[e]       = is_trig[e] & sw_eq[e] & unserved[e] & sweep_ok;
      gnt[e]       = req[e] & (|(owner[e] & i_gnt));
      purged[e]    = is_trig[e] & sw_eq[e] & unserved[e] & trig.purge & ~trig.flush_all;
      read[e]      = gnt[e] | purged[e];
    end
  end

  always_comb begin
    for (int e = 0; e < NENT; e++) begin
      state_nxt[e]  = state_r[e];
      nm1_nxt[e]    = nm1_r[e];
      served_nxt[e] = (served_r[e] & ~trig.sw_start) | gnt[e];
      if (alloc[e]) begin
        state_nxt[e] = ENT_WAIT;
      end else if (flushed[e]) begin
        state_nxt[e] = ENT_FREE;
      end else if (decided[e]) begin
        state_nxt[e]  = keep[e] ? ENT_TRIG : ENT_FREE;
        nm1_nxt[e]    = trig.dec_nm1;
        served_nxt[e] = 1'b0;
      end else if (read[e]) begin
        if (nm1_r[e] == '0) begin
          state_nxt[e] = ENT_FREE;
        end else begin
          nm1_nxt[e] = nm1_r[e] - 1'b1;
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

  // ---------------------------------------------------------------------------
  // Entry storage
  // ---------------------------------------------------------------------------
  logic [NENT-1:0] tot_en;
  logic [NENT-1:0][NPIX*TOT_W-1:0] tot_d;

  // ToT writes come from the pixels of the entry's own region. The hit map
  // check keeps a late write of a flushed entry out of its next owner.
  always_comb begin
    for (int e = 0; e < NENT; e++) begin
      tot_en[e] = alloc[e];
      tot_d[e]  = '0;
      if (!alloc[e]) begin
        tot_d[e] = tot_q[e];
        for (int p = 0; p < NPIX; p++) begin
          if (i_tot_wr[ridx_q[e]][p] && i_tot_idx[ridx_q[e]][p] == PIDX_W'(e) && !is_free[e]
              && map_q[e][p]) begin
            tot_d[e][p*TOT_W+:TOT_W] = i_tot[ridx_q[e]][p];
            tot_en[e] = 1'b1;
          end
        end
      end
    end
  end

  for (genvar e = 0; e < NENT; e++) begin : g_entry
    erc_cg_reg #(
        .WIDTH(TS_W)
    ) u_key (
        .i_clk(i_clk),
        .i_en (alloc[e] | keep[e]),
        .i_d  (alloc[e] ? i_ts : trig.dec_key),
        .o_q  (key_q[e])
    );

    erc_cg_reg #(
        .WIDTH(RIDX_W + NPIX)
    ) u_map (
        .i_clk(i_clk),
        .i_en (alloc[e]),
        .i_d  ({alloc_ridx[e], alloc_map[e]}),
        .o_q  ({ridx_q[e], map_q[e]})
    );

    erc_cg_reg #(
        .WIDTH(NPIX * TOT_W)
    ) u_tot (
        .i_clk(i_clk),
        .i_en (tot_en[e]),
        .i_d  (tot_d[e]),
        .o_q  (tot_q[e])
    );
  end

  // ---------------------------------------------------------------------------
  // Per-region outputs
  // ---------------------------------------------------------------------------
  always_comb begin
    o_req     = '0;
    o_word    = '0;
    o_dec_map = '0;
    for (int e = 0; e < NENT; e++) begin
      for (int r = 0; r < REGIONS; r++) begin
        if (req[e] && owner[e][r]) begin
          o_req[r] = 1'b1;
          o_word[r] |= {map_q[e], tot_q[e]};
        end
        if (decided[e] && owner[e][r]) begin
          o_dec_map[r] |= map_q[e];
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Counts per DC slice
  // ---------------------------------------------------------------------------
  logic [SLICES-1:0][4:0] alias_sum;
  logic [SLICES-1:0][4:0] purge_sum;
  logic [SLICES-1:0][4:0] flush_sum;

  always_comb begin
    alias_sum = '0;
    purge_sum = '0;
    flush_sum = '0;
    for (int e = 0; e < NENT; e++) begin
      for (int s = 0; s < SLICES; s++) begin
        if (ridx_q[e][RIDX_W-1:RROW_W] == (RIDX_W - RROW_W)'(s)) begin
          alias_sum[s] += aliased[e] ? 5'(popcount4(map_q[e])) : 5'd0;
          purge_sum[s] += purged[e] ? 5'(popcount4(map_q[e])) : 5'd0;
          flush_sum[s] += flushed[e] ? 5'(popcount4(map_q[e])) : 5'd0;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_cnt_alias <= '0;
      o_cnt_purge <= '0;
      o_cnt_flush <= '0;
    end else begin
      o_cnt_alias <= alias_sum;
      o_cnt_purge <= purge_sum;
      o_cnt_flush <= flush_sum;
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  function automatic bit ridx_in_range(input ent_state_e [NENT-1:0] states,
                                       input logic [NENT-1:0][RIDX_W-1:0] ridx);
    for (int e = 0; e < NENT; e++) begin
      if (states[e] != ENT_FREE && 32'(ridx[e]) >= REGIONS) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  function automatic bit keys_unique(input ent_state_e [NENT-1:0] states,
                                     input logic [NENT-1:0][RIDX_W-1:0] ridx,
                                     input logic [NENT-1:0][TS_W-1:0] keys);
    for (int a = 0; a < NENT; a++) begin
      for (int b = a + 1; b < NENT; b++) begin
        if (states[a] == ENT_TRIG && states[b] == ENT_TRIG && ridx[a] == ridx[b]
            && keys[a] == keys[b]) begin
          return 1'b0;
        end
      end
    end
    return 1'b1;
  endfunction

  function automatic bit one_per_region(input logic [NENT-1:0] hits,
                                        input logic [NENT-1:0][RIDX_W-1:0] ridx);
    for (int a = 0; a < NENT; a++) begin
      for (int b = a + 1; b < NENT; b++) begin
        if (hits[a] && hits[b] && ridx[a] == ridx[b]) begin
          return 1'b0;
        end
      end
    end
    return 1'b1;
  endfunction

  a_ridx_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ridx_in_range(state_r, ridx_q));

  a_trig_key_unique :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) keys_unique(state_r, ridx_q, key_q));

  a_one_request :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) one_per_region(req, ridx_q));

  a_one_decided :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) one_per_region(decided, ridx_q));

  a_alloc_one_each :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) one_per_region(alloc, alloc_ridx));
`endif

endmodule
