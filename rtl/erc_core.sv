// =============================================================================
// erc_core.sv : 8x8 core of 16 regions and spill pool
// =============================================================================

module erc_core
  import erc_pkg::*;
#(
    parameter bit STREAM = 1'b0,
    parameter int unsigned FT_BITS = FT_MAX
) (
    input  logic                                                          i_clk,
    input  logic                                                          i_rst_n,
    input  logic      [          CCOL_W-1:0]                              i_ccol,
    input  logic      [          CROW_W-1:0]                              i_crow,
    input  logic      [        CORE_PIX-1:0][   CORE_PIX-1:0]             i_disc,
    input  logic      [        CORE_PIX-1:0][   CORE_PIX-1:0][FT_MAX-1:0] i_ft,
    output logic      [        CORE_PIX-1:0][   CORE_PIX-1:0]             o_inj,
    input  logic      [            TS_W-1:0]                              i_ts,
    input  bcast_t                                                        i_bcast,
    input  pcfg_req_t                                                     i_pcfg,
    output pcfg_rsp_t [     DC_PER_CORE-1:0]                              o_pcfg_rsp,
    output logic      [REGIONS_PER_CORE-1:0]                              o_req,
    input  logic      [REGIONS_PER_CORE-1:0]                              i_gnt,
    output logic      [REGIONS_PER_CORE-1:0][CORE_WORD_W-1:0]             o_word,
    output core_st_t  [     DC_PER_CORE-1:0]                              o_st,
    output logic      [REGIONS_PER_CORE-1:0]                              o_hot,
    output logic      [REGIONS_PER_CORE-1:0]                              o_stuck
);

  localparam int unsigned NREG = REGIONS_PER_CORE;
  localparam int unsigned NPIX = PIX_PER_REGION;
  localparam int unsigned PIDX_W = $clog2(POOL_ENTRIES);
  localparam int unsigned WORD_W = NPIX + NPIX * TOT_W + FT_FIELD_W;

  logic [DC_W-1:0] dc_base;
  logic [ROW_W-1:0] row_base;

  assign dc_base  = {i_ccol, 2'b00};
  assign row_base = {i_crow, 2'b00};

  // ---------------------------------------------------------------------------
  // Address decode
  // ---------------------------------------------------------------------------
  logic [DC_PER_CORE-1:0] dc_hit;
  logic [DC_PER_CORE-1:0] dc_sel;
  logic [ROWS_PER_CORE-1:0] row_hit;
  logic [ROWS_PER_CORE-1:0] row_sel;
  logic [DC_PER_CORE-1:0] clr_dc;
  logic [ROWS_PER_CORE-1:0] clr_row;
  logic [NREG-1:0] cfg_wr;
  logic [NREG-1:0] cfg_clr_auto;
  logic [NREG-1:0] cfg_rd;
  logic [NREG-1:0] flag_clr;

  always_comb begin
    for (int s = 0; s < DC_PER_CORE; s++) begin
      dc_sel[s] = i_pcfg.dc == dc_base + DC_W'(s);
      dc_hit[s] = i_pcfg.dc_all | dc_sel[s];
      clr_dc[s] = i_bcast.guard.flag_clr_dc == dc_base + DC_W'(s);
    end
    for (int rr = 0; rr < ROWS_PER_CORE; rr++) begin
      row_sel[rr] = i_pcfg.row == row_base + ROW_W'(rr);
      row_hit[rr] = i_pcfg.row_all | row_sel[rr];
      clr_row[rr] = i_bcast.guard.flag_clr_row == row_base + ROW_W'(rr);
    end
    // A read ignores row_all, so that at most one region of a slice answers.
    for (int r = 0; r < NREG; r++) begin
      cfg_wr[r] = i_pcfg.valid && i_pcfg.op == PCFG_WRITE
                  && dc_hit[r/ROWS_PER_CORE] && row_hit[r%ROWS_PER_CORE];
      cfg_clr_auto[r] = i_pcfg.valid && i_pcfg.op == PCFG_CLR_AUTO
                        && dc_hit[r/ROWS_PER_CORE] && row_hit[r%ROWS_PER_CORE];
      cfg_rd[r] = i_pcfg.valid && i_pcfg.op == PCFG_READ
                  && dc_hit[r/ROWS_PER_CORE] && row_sel[r%ROWS_PER_CORE];
      flag_clr[r] = i_bcast.guard.flag_clr && clr_dc[r/ROWS_PER_CORE] && clr_row[r%ROWS_PER_CORE];
    end
  end

  // ---------------------------------------------------------------------------
  // Regions
  // ---------------------------------------------------------------------------
  pix_cfg_t [NREG-1:0] cfg;
  logic [NREG-1:0][NPIX-1:0] automask;
  logic [NREG-1:0][NPIX-1:0] lead;
  logic [NREG-1:0][NPIX-1:0][FT_MAX-1:0] lead_ft;
  logic [NREG-1:0] full;
  logic [NREG-1:0] pool_ok;
  logic [NREG-1:0][PIDX_W-1:0] pool_idx;
  logic [NREG-1:0][NPIX-1:0] pool_tot_wr;
  logic [NREG-1:0][NPIX-1:0][PIDX_W-1:0] pool_tot_idx;
  logic [NREG-1:0][NPIX-1:0][TOT_W-1:0] pool_tot;
  logic [NREG-1:0] region_alias;
  logic [NREG-1:0] pool_alias;
  logic [NREG-1:0][NPIX-1:0] pool_dec_map;
  logic [NREG-1:0] region_req;
  logic [NREG-1:0] pool_req;
  logic [NREG-1:0][CORE_WORD_W-1:0] region_word;
  logic [NREG-1:0][WORD_W-1:0] pool_word;
  logic [NREG-1:0][2:0] cnt_accepted;
  logic [NREG-1:0][2:0] cnt_full;
  logic [NREG-1:0][2:0] cnt_alias;
  logic [NREG-1:0][2:0] cnt_purge;
  logic [NREG-1:0][5:0] cnt_flush;

  for (genvar r = 0; r < NREG; r++) begin : g_region
    localparam int unsigned SLICE = r / ROWS_PER_CORE;
    localparam int unsigned RROW = r % ROWS_PER_CORE;

    logic [NPIX-1:0] disc;
    logic [NPIX-1:0][FT_MAX-1:0] ft;
    logic [NPIX-1:0] inj;

    // Bit p is column 2*SLICE + p%2, row 2*RROW + p/2 of the core.
    for (genvar p = 0; p < NPIX; p++) begin : g_pix
      assign disc[p] = i_disc[2*RROW+p/2][2*SLICE+p%2];
      assign ft[p] = i_ft[2*RROW+p/2][2*SLICE+p%2];
      assign o_inj[2*RROW+p/2][2*SLICE+p%2] = inj[p];
    end

    erc_region #(
        .STREAM (STREAM),
        .FT_BITS(FT_BITS)
    ) u_region (
        .i_clk         (i_clk),
        .i_rst_n       (i_rst_n),
        .i_disc        (disc),
        .i_ft          (ft),
        .o_inj         (inj),
        .i_ts          (i_ts),
        .i_bcast       (i_bcast),
        .i_cfg_wr      (cfg_wr[r]),
        .i_cfg_clr_auto(cfg_clr_auto[r]),
        .i_cfg_data    (i_pcfg.data),
        .i_flag_clr    (flag_clr[r]),
        .o_cfg         (cfg[r]),
        .o_automask    (automask[r]),
        .o_hot         (o_hot[r]),
        .o_stuck       (o_stuck[r]),
        .o_lead        (lead[r]),
        .o_lead_ft     (lead_ft[r]),
        .o_full        (full[r]),
        .i_pool_ok     (pool_ok[r]),
        .i_pool_idx    (pool_idx[r]),
        .o_pool_tot_wr (pool_tot_wr[r]),
        .o_pool_tot_idx(pool_tot_idx[r]),
        .o_pool_tot    (pool_tot[r]),
        .o_alias       (region_alias[r]),
        .i_pool_alias  (pool_alias[r]),
        .i_pool_dec_map(pool_dec_map[r]),
        .o_req         (region_req[r]),
        .i_gnt         (i_gnt[r] & region_req[r]),
        .o_word        (region_word[r]),
        .o_cnt_accepted(cnt_accepted[r]),
        .o_cnt_full    (cnt_full[r]),
        .o_cnt_alias   (cnt_alias[r]),
        .o_cnt_purge   (cnt_purge[r]),
        .o_cnt_flush   (cnt_flush[r])
    );
  end

  // ---------------------------------------------------------------------------
  // Spill pool
  // ---------------------------------------------------------------------------
  logic [DC_PER_CORE-1:0][4:0] pool_cnt_alias;
  logic [DC_PER_CORE-1:0][4:0] pool_cnt_purge;
  logic [DC_PER_CORE-1:0][4:0] pool_cnt_flush;

  if (STREAM) begin : g_no_pool
    // The ToT writes towards the pool are left open in STREAM.
    /* verilator lint_off UNUSEDSIGNAL */
    logic unused;
    /* verilator lint_on UNUSEDSIGNAL */

    assign unused = ^{lead, lead_ft, full, pool_tot_wr, pool_tot_idx, pool_tot, region_alias};

    assign pool_ok        = '0;
    assign pool_idx       = '0;
    assign pool_alias     = '0;
    assign pool_dec_map   = '0;
    assign pool_req       = '0;
    assign pool_word      = '0;
    assign pool_cnt_alias = '0;
    assign pool_cnt_purge = '0;
    assign pool_cnt_flush = '0;
  end else begin : g_pool
    erc_pool #(
        .FT_BITS(FT_BITS)
    ) u_pool (
        .i_clk         (i_clk),
        .i_rst_n       (i_rst_n),
        .i_ts          (i_ts),
        .i_bcast       (i_bcast),
        .i_lead        (lead),
        .i_lead_ft     (lead_ft),
        .i_full        (full),
        .o_ok          (pool_ok),
        .o_idx         (pool_idx),
        .i_tot_wr      (pool_tot_wr),
        .i_tot_idx     (pool_tot_idx),
        .i_tot         (pool_tot),
        .i_region_alias(region_alias),
        .o_alias       (pool_alias),
        .o_dec_map     (pool_dec_map),
        .o_req         (pool_req),
        .i_gnt         (i_gnt & pool_req),
        .o_word        (pool_word),
        .o_cnt_alias   (pool_cnt_alias),
        .o_cnt_purge   (pool_cnt_purge),
        .o_cnt_flush   (pool_cnt_flush)
    );
  end

  // The pool word carries no timestamp, because pool entries exist only in
  // TRIG, where the word's timestamp is 0.
  always_comb begin
    for (int r = 0; r < NREG; r++) begin
      o_req[r]  = region_req[r] | pool_req[r];
      o_word[r] = region_word[r] | CORE_WORD_W'(pool_word[r]);
    end
  end

  // ---------------------------------------------------------------------------
  // Counts per DC slice
  // ---------------------------------------------------------------------------
  // The regions give the counts of the cycle unregistered, and their sum is
  // registered here, where the pool's own registered counts join it.
  core_st_t [DC_PER_CORE-1:0] region_sum;
  core_st_t [DC_PER_CORE-1:0] region_sum_r;
  core_st_t [DC_PER_CORE-1:0] st_nxt;

  always_comb begin
    for (int s = 0; s < DC_PER_CORE; s++) begin
      region_sum[s] = '0;
      for (int rr = 0; rr < ROWS_PER_CORE; rr++) begin
        region_sum[s].accepted += 5'(cnt_accepted[ROWS_PER_CORE*s+rr]);
        region_sum[s].drop_full += 5'(cnt_full[ROWS_PER_CORE*s+rr]);
        region_sum[s].drop_alias += 5'(cnt_alias[ROWS_PER_CORE*s+rr]);
        region_sum[s].drop_purge += 5'(cnt_purge[ROWS_PER_CORE*s+rr]);
        region_sum[s].drop_flush += 8'(cnt_flush[ROWS_PER_CORE*s+rr]);
      end
      st_nxt[s] = region_sum_r[s];
      st_nxt[s].drop_alias += pool_cnt_alias[s];
      st_nxt[s].drop_purge += pool_cnt_purge[s];
      st_nxt[s].drop_flush += 8'(pool_cnt_flush[s]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      region_sum_r <= '0;
      o_st         <= '0;
    end else begin
      region_sum_r <= region_sum;
      o_st         <= st_nxt;
    end
  end

  // ---------------------------------------------------------------------------
  // Pixel configuration readback
  // ---------------------------------------------------------------------------
  pcfg_rsp_t [DC_PER_CORE-1:0] rsp_nxt;

  always_comb begin
    rsp_nxt = '0;
    for (int r = 0; r < NREG; r++) begin
      if (cfg_rd[r]) begin
        rsp_nxt[r/ROWS_PER_CORE] = '{
            valid: 1'b1,
            cfg: cfg[r],
            automask: automask[r],
            hot: o_hot[r],
            stuck: o_stuck[r]
        };
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_pcfg_rsp <= '0;
    end else begin
      o_pcfg_rsp <= rsp_nxt;
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  localparam logic [1:0] TRIG_CODE = 2'd2;

  for (genvar r = 0; r < NREG; r++) begin : g_check
    a_grant_requested :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_gnt[r] |-> o_req[r]);

    a_one_match_per_key :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !(region_req[r] && pool_req[r]));

    a_one_alias_per_key :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !(region_alias[r] && pool_alias[r]));
  end

  if (!STREAM) begin : g_pool_check
    for (genvar r = 0; r < NREG; r++) begin : g_region_check
      logic key_clash;

      // Triggered pool entries against the triggered entries of their region
      always_comb begin
        key_clash = 1'b0;
        for (int e = 0; e < POOL_ENTRIES; e++) begin
          for (int i = 0; i < REGION_ENTRIES; i++) begin
            if (g_pool.u_pool.state_r[e] == TRIG_CODE && g_pool.u_pool.ridx_q[e] == RIDX_W'(r)
                && g_region[r].u_region.state_r[i] == TRIG_CODE
                && g_region[r].u_region.key_q[i] == g_pool.u_pool.key_q[e]) begin
              key_clash = 1'b1;
            end
          end
        end
      end

      a_trig_key_unique :
      assert property (@(posedge i_clk) disable iff (!i_rst_n) !key_clash);

      a_one_decided :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !((|pool_dec_map[r]) && g_region[r].u_region.decided != '0));
    end
  end

  for (genvar s = 0; s < DC_PER_CORE; s++) begin : g_slice_check
    a_one_grant_per_slice :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
        i_gnt[ROWS_PER_CORE*s+:ROWS_PER_CORE]
    ));
  end
`endif

endmodule
