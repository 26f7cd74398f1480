// =============================================================================
// erc_pool.sv : spill pool shared by the regions of a core
// =============================================================================

module erc_pool
  import erc_pkg::*;
#(
    parameter int unsigned FT_BITS = FT_MAX,
    localparam int unsigned REGIONS = REGIONS_PER_CORE,
    localparam int unsigned NPIX = PIX_PER_REGION,
    localparam int unsigned NENT = POOL_ENTRIES,
    localparam int unsigned PIDX_W = $clog2(POOL_ENTRIES),
    localparam int unsigned SLICES = DC_PER_CORE,
    localparam int unsigned RROW_W = $clog2(ROWS_PER_CORE),
    localparam int unsigned WORD_W = NPIX + NPIX * TOT_W + FT_FIELD_W
) (
    input  logic                                         i_clk,
    input  logic                                         i_rst_n,
    input  logic   [   TS_W-1:0]                         i_ts,
    input  bcast_t                                       i_bcast,
    input  logic   [REGIONS-1:0][  NPIX-1:0]             i_lead,
    input  logic   [REGIONS-1:0][  NPIX-1:0][FT_MAX-1:0] i_lead_ft,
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

  localparam logic [1:0] ST_FREE = 2'd0;
  localparam logic [1:0] ST_TRIG = 2'd2;

  // The guard fields, the storm bit and the sweep sequence number act in the
  // regions and the DC bus, not here.
  /* verilator lint_off UNUSEDSIGNAL */
  bcast_t   bcast;
  bc_trig_t trig;
  /* verilator lint_on UNUSEDSIGNAL */

  assign bcast = i_bcast;
  assign trig  = bcast.trig;

  logic [NENT-1:0][1:0] state_r;
  logic [NENT-1:0][TS_W-1:0] key_q;
  logic [NENT-1:0][RIDX_W-1:0] ridx_q;
  logic [NENT-1:0][NPIX-1:0] map_q;
  logic [NENT-1:0][NPIX-1:0][TOT_W-1:0] tot_q;
  logic [NENT-1:0][NPIX-1:0][FT_MAX-1:0] ft_q;

  logic [NENT-1:0] is_free;

  // One-hot owner region of each entry
  logic [NENT-1:0][REGIONS-1:0] owner;

  always_comb begin
    for (int e = 0; e < NENT; e++) begin
      for (int r = 0; r < REGIONS; r++) begin
        owner[e][r] = ridx_q[e] == RIDX_W'(r);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Allocation
  // ---------------------------------------------------------------------------
  // The k-th wanting region, in region order, takes the k-th free entry.
  // Ranks saturate at the pool size, because no later rank can match.
  localparam int unsigned RANK_W = $clog2(NENT + 1);

  logic [REGIONS-1:0] want;
  logic [REGIONS-1:0][RANK_W-1:0] want_rank;
  logic [NENT-1:0][RANK_W-1:0] free_rank;
  logic [NENT-1:0][REGIONS-1:0] pair;
  logic [NENT-1:0] alloc;
  logic [NENT-1:0][RIDX_W-1:0] alloc_ridx;
  logic [NENT-1:0][NPIX-1:0] alloc_map;
  logic [NENT-1:0][NPIX-1:0][FT_MAX-1:0] alloc_ft;

  always_comb begin
    logic [RANK_W-1:0] count;

    count = '0;
    for (int r = 0; r < REGIONS; r++) begin
      want[r]      = (|i_lead[r]) & i_full[r];
      want_rank[r] = count;
      if (want[r] && count != RANK_W'(NENT)) begin
        count = count + 1'b1;
      end
    end

    count = '0;
    for (int e = 0; e < NENT; e++) begin
      free_rank[e] = count;
      count        = count + RANK_W'(is_free[e]);
    end

    for (int e = 0; e < NENT; e++) begin
      for (int r = 0; r < REGIONS; r++) begin
        pair[e][r] = is_free[e] && want[r] && want_rank[r] == free_rank[e];
      end
    end

    o_ok  = '0;
    o_idx = '0;
    for (int e = 0; e < NENT; e++) begin
      alloc[e]      = |pair[e];
      alloc_ridx[e] = '0;
      alloc_map[e]  = '0;
      alloc_ft[e]   = '0;
      for (int r = 0; r < REGIONS; r++) begin
        alloc_ridx[e] |= RIDX_W'(r) & {RIDX_W{pair[e][r]}};
        alloc_map[e]  |= i_lead[r] & {NPIX{pair[e][r]}};
        alloc_ft[e]   |= i_lead_ft[r] & {(NPIX * FT_MAX){pair[e][r]}};
        o_ok[r]       |= pair[e][r];
        o_idx[r]      |= PIDX_W'(e) & {PIDX_W{pair[e][r]}};
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Entries
  // ---------------------------------------------------------------------------
  logic [NENT-1:0] trig_alias;
  logic [NENT-1:0] alias_any;
  logic [NENT-1:0] gnt;
  logic [NENT-1:0] flushed;
  logic [NENT-1:0] decided;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [NENT-1:0] keep;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [NENT-1:0] aliased;
  logic [NENT-1:0] req;
  logic [NENT-1:0] purged;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [NENT-1:0] read;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [NENT-1:0][NPIX-1:0] tot_en;
  logic [NENT-1:0][NPIX-1:0][TOT_W-1:0] tot_d;

  always_comb begin
    o_alias = '0;
    for (int e = 0; e < NENT; e++) begin
      o_alias |= trig_alias[e] ? owner[e] : '0;
    end
    for (int e = 0; e < NENT; e++) begin
      alias_any[e] = |(owner[e] & (o_alias | i_region_alias));
      gnt[e]       = |(owner[e] & i_gnt);
    end
  end

  // ToT writes come from the pixels of the entry's own region and never land
  // in the cycle of an allocation, when the owner changes. A field outside
  // the hit map may hold an old value, and the bus word masks it.
  always_comb begin
    for (int e = 0; e < NENT; e++) begin
      for (int p = 0; p < NPIX; p++) begin
        tot_en[e][p] = 1'b0;
        tot_d[e][p]  = '0;
        for (int r = 0; r < REGIONS; r++) begin
          tot_en[e][p] |= owner[e][r] & i_tot_wr[r][p] & (i_tot_idx[r][p] == PIDX_W'(e));
          tot_d[e][p]  |= i_tot[r][p] & {TOT_W{owner[e][r]}};
        end
        tot_en[e][p] &= !alloc[e];
      end
    end
  end

  // The codes of the lead pixels share the info bank with the owner and the
  // hit map, and are zero outside the map.
  localparam int unsigned INFO_W = RIDX_W + NPIX * (1 + FT_BITS);

  logic [NENT-1:0][INFO_W-1:0] info_d;
  logic [NENT-1:0][INFO_W-1:0] info_q;

  if (FT_BITS > 0) begin : g_info_ft
    logic [NENT-1:0][NPIX-1:0][FT_BITS-1:0] alloc_code;
    logic [NENT-1:0][NPIX-1:0][FT_BITS-1:0] code_q;

    always_comb begin
      for (int e = 0; e < NENT; e++) begin
        {code_q[e], ridx_q[e], map_q[e]} = info_q[e];
        for (int p = 0; p < NPIX; p++) begin
          alloc_code[e][p] = alloc_ft[e][p][FT_BITS-1:0];
          ft_q[e][p]       = FT_MAX'(code_q[e][p]);
        end
        info_d[e] = {alloc_code[e], alloc_ridx[e], alloc_map[e]};
      end
    end
  end else begin : g_info_map
    always_comb begin
      for (int e = 0; e < NENT; e++) begin
        info_d[e]             = {alloc_ridx[e], alloc_map[e]};
        {ridx_q[e], map_q[e]} = info_q[e];
      end
    end

    assign ft_q = '0;
  end

  for (genvar e = 0; e < NENT; e++) begin : g_entry
    erc_entry #(
        .STREAM(1'b0),
        .INFO_W(INFO_W)
    ) u_entry (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_trig      (trig),
        .i_alloc     (alloc[e]),
        .i_ts        (i_ts),
        .i_info      (info_d[e]),
        .i_aged_ts   ('0),
        .i_tot_busy  (1'b0),
        .i_alias     (alias_any[e]),
        .i_gnt       (gnt[e]),
        .o_state     (state_r[e]),
        .o_key       (key_q[e]),
        .o_info      (info_q[e]),
        .o_free      (is_free[e]),
        .o_trig_alias(trig_alias[e]),
        .o_decided   (decided[e]),
        .o_keep      (keep[e]),
        .o_aliased   (aliased[e]),
        .o_purged    (purged[e]),
        .o_flushed   (flushed[e]),
        .o_req       (req[e]),
        .o_read      (read[e])
    );

    for (genvar p = 0; p < NPIX; p++) begin : g_tot
      erc_cg_reg #(
          .WIDTH(TOT_W)
      ) u_tot (
          .i_clk(i_clk),
          .i_en (tot_en[e][p]),
          .i_d  (tot_d[e][p]),
          .o_q  (tot_q[e][p])
      );
    end
  end

  // ---------------------------------------------------------------------------
  // Per-region outputs
  // ---------------------------------------------------------------------------
  logic [NENT-1:0][WORD_W-1:0] word;

  always_comb begin
    for (int e = 0; e < NENT; e++) begin
      word[e] = {map_q[e], tot_q[e], ft_q[e]};
      for (int p = 0; p < NPIX; p++) begin
        if (!map_q[e][p]) begin
          word[e][FT_FIELD_W+p*TOT_W+:TOT_W] = '0;
        end
      end
    end
  end

  always_comb begin
    o_req     = '0;
    o_word    = '0;
    o_dec_map = '0;
    for (int e = 0; e < NENT; e++) begin
      for (int r = 0; r < REGIONS; r++) begin
        if (req[e] && owner[e][r]) begin
          o_req[r] = 1'b1;
          o_word[r] |= word[e];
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
  function automatic bit ridx_in_range(input logic [NENT-1:0][1:0] states,
                                       input logic [NENT-1:0][RIDX_W-1:0] ridx);
    for (int e = 0; e < NENT; e++) begin
      if (states[e] != ST_FREE && 32'(ridx[e]) >= REGIONS) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  function automatic bit keys_unique(input logic [NENT-1:0][1:0] states,
                                     input logic [NENT-1:0][RIDX_W-1:0] ridx,
                                     input logic [NENT-1:0][TS_W-1:0] keys);
    for (int a = 0; a < NENT; a++) begin
      for (int b = a + 1; b < NENT; b++) begin
        if (states[a] == ST_TRIG && states[b] == ST_TRIG && ridx[a] == ridx[b]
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

  for (genvar r = 0; r < REGIONS; r++) begin : g_ft_input
    for (genvar p = 0; p < NPIX; p++) begin : g_pixel
      a_ft_lead :
      assert property (@(posedge i_clk) disable iff (!i_rst_n) i_lead_ft[r][p] != '0 |-> i_lead[r][p]);
    end
  end

  for (genvar e = 0; e < NENT; e++) begin : g_ft_check
    a_ft_alloc :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) alloc[e] |=> ft_q[e] == $past(alloc_ft[e]));

    for (genvar p = 0; p < NPIX; p++) begin : g_pixel
      a_ft_in_map :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        state_r[e] != ST_FREE && !map_q[e][p] |-> ft_q[e][p] == '0);
    end
  end
`endif

endmodule
