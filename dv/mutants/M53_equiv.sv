// =============================================================================
// M53_equiv.sv : regions and spill pool against M53 broadcasts
// =============================================================================
`define REGION_SAME(b, r) (u_orig_``b.r == u_mut_``b.r)
module M53_equiv
  import erc_pkg::*;
#(
    localparam int unsigned NPIX = PIX_PER_REGION,
    localparam int unsigned PIDX_W = $clog2(POOL_ENTRIES),
    localparam int unsigned WORD_W = TS_W + NPIX + NPIX * TOT_W + FT_FIELD_W,
    localparam int unsigned POOL_REGIONS = REGIONS_PER_CORE,
    localparam int unsigned POOL_WORD_W = NPIX + NPIX * TOT_W + FT_FIELD_W
) (
    input logic                                               i_clk,
    input logic                                               i_rst_bc_n,
    input logic                                               i_rst_n,
    input logic                                               i_bx_stb,
    input bc_trig_t                                           i_bc_nxt,
    input xflags_t                                            i_xflags,
    input bc_guard_t                                          i_guard,
    input logic      [        NPIX-1:0]                       i_disc,
    input logic      [        NPIX-1:0][FT_MAX-1:0]           i_ft,
    input logic      [        TS_W-1:0]                       i_ts,
    input logic                                               i_cfg_wr,
    input logic                                               i_cfg_clr_auto,
    input pix_cfg_t                                           i_cfg_data,
    input logic                                               i_flag_clr,
    input logic                                               i_pool_ok,
    input logic      [      PIDX_W-1:0]                       i_pool_idx,
    input logic                                               i_pool_alias,
    input logic      [        NPIX-1:0]                       i_pool_dec_map,
    input logic                                               i_gnt,
    input logic      [POOL_REGIONS-1:0][NPIX-1:0]             i_lead,
    input logic      [POOL_REGIONS-1:0][NPIX-1:0][FT_MAX-1:0] i_lead_ft,
    input logic      [POOL_REGIONS-1:0]                       i_full,
    input logic      [POOL_REGIONS-1:0][NPIX-1:0]             i_tot_wr,
    input logic      [POOL_REGIONS-1:0][NPIX-1:0][PIDX_W-1:0] i_tot_idx,
    input logic      [POOL_REGIONS-1:0][NPIX-1:0][ TOT_W-1:0] i_tot,
    input logic      [POOL_REGIONS-1:0]                       i_region_alias,
    input logic      [POOL_REGIONS-1:0]                       i_pool_gnt
);

  // ===========================================================================
  // Broadcast registers
  // ===========================================================================
  // The TRIG register is written here as erc_trig writes o_bc, with a free
  // next value. The STREAM register is erc_guard_dec and its M53 copy.
  bc_trig_t orig_trig_bc_r;
  bc_trig_t mut_trig_bc_r;
  bc_trig_t orig_stream_bc;
  bc_trig_t mut_stream_bc;

  always_ff @(posedge i_clk) begin
    if (!i_rst_bc_n) begin
      orig_trig_bc_r <= erc_pkg::BC_TRIG_RESET;
      mut_trig_bc_r  <= erc_pkg_m53::BC_TRIG_RESET;
    end else if (i_bx_stb) begin
      orig_trig_bc_r <= i_bc_nxt;
      mut_trig_bc_r  <= i_bc_nxt;
    end
  end

  erc_guard_dec u_orig_dec (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_bc_n),
      .i_bx_stb(i_bx_stb),
      .i_xflags(i_xflags),
      .o_bc    (orig_stream_bc)
  );

  erc_guard_dec_m53 u_mut_dec (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_bc_n),
      .i_bx_stb(i_bx_stb),
      .i_xflags(i_xflags),
      .o_bc    (mut_stream_bc)
  );

  // ===========================================================================
  // Matrix edge registers
  // ===========================================================================
  bcast_t orig_trig_edge_r;
  bcast_t mut_trig_edge_r;
  bcast_t orig_stream_edge_r;
  bcast_t mut_stream_edge_r;

  always_ff @(posedge i_clk) begin
    orig_trig_edge_r   <= '{trig: orig_trig_bc_r, guard: i_guard};
    mut_trig_edge_r    <= '{trig: mut_trig_bc_r, guard: i_guard};
    orig_stream_edge_r <= '{trig: orig_stream_bc, guard: i_guard};
    mut_stream_edge_r  <= '{trig: mut_stream_bc, guard: i_guard};
  end

  // ===========================================================================
  // Regions
  // ===========================================================================
  typedef struct packed {
    logic [NPIX-1:0]             inj;
    pix_cfg_t                    cfg;
    logic [NPIX-1:0]             automask;
    logic                        hot;
    logic                        stuck;
    logic [NPIX-1:0]             lead;
    logic [NPIX-1:0][FT_MAX-1:0] lead_ft;
    logic                        full;
    logic [NPIX-1:0]             pool_tot_wr;
    logic [NPIX-1:0][PIDX_W-1:0] pool_tot_idx;
    logic [NPIX-1:0][TOT_W-1:0]  pool_tot;
    logic                        alias_hit;
    logic                        req;
    logic [WORD_W-1:0]           word;
    logic [2:0]                  cnt_accepted;
    logic [2:0]                  cnt_full;
    logic [2:0]                  cnt_alias;
    logic [2:0]                  cnt_purge;
    logic [5:0]                  cnt_flush;
  } region_out_t;

  region_out_t orig_trig_out;
  region_out_t mut_trig_out;
  region_out_t orig_stream_out;
  region_out_t mut_stream_out;

  `define REGION(name, stream, bcast, out) \
  erc_region #( \
    .STREAM(stream) \
  ) name ( \
    .i_clk         (i_clk), \
    .i_rst_n       (i_rst_n), \
    .i_disc        (i_disc), \
    .i_ft          (i_ft), \
    .o_inj         (out.inj), \
    .i_ts          (i_ts), \
    .i_bcast       (bcast), \
    .i_cfg_wr      (i_cfg_wr), \
    .i_cfg_clr_auto(i_cfg_clr_auto), \
    .i_cfg_data    (i_cfg_data), \
    .i_flag_clr    (i_flag_clr), \
    .o_cfg         (out.cfg), \
    .o_automask    (out.automask), \
    .o_hot         (out.hot), \
    .o_stuck       (out.stuck), \
    .o_lead        (out.lead), \
    .o_lead_ft     (out.lead_ft), \
    .o_full        (out.full), \
    .i_pool_ok     (i_pool_ok), \
    .i_pool_idx    (i_pool_idx), \
    .o_pool_tot_wr (out.pool_tot_wr), \
    .o_pool_tot_idx(out.pool_tot_idx), \
    .o_pool_tot    (out.pool_tot), \
    .o_alias       (out.alias_hit), \
    .i_pool_alias  (i_pool_alias), \
    .i_pool_dec_map(i_pool_dec_map), \
    .o_req         (out.req), \
    .i_gnt         (i_gnt), \
    .o_word        (out.word), \
    .o_cnt_accepted(out.cnt_accepted), \
    .o_cnt_full    (out.cnt_full), \
    .o_cnt_alias   (out.cnt_alias), \
    .o_cnt_purge   (out.cnt_purge), \
    .o_cnt_flush   (out.cnt_flush) \
  );

  `REGION(u_orig_trig, 1'b0, orig_trig_edge_r, orig_trig_out)
  `REGION(u_mut_trig, 1'b0, mut_trig_edge_r, mut_trig_out)
  `REGION(u_orig_stream, 1'b1, orig_stream_edge_r, orig_stream_out)
  `REGION(u_mut_stream, 1'b1, mut_stream_edge_r, mut_stream_out)

  // ===========================================================================
  // TRIG spill pools
  // ===========================================================================
  typedef struct packed {
    logic [POOL_REGIONS-1:0]                  ok;
    logic [POOL_REGIONS-1:0][PIDX_W-1:0]      idx;
    logic [POOL_REGIONS-1:0]                  alias_hit;
    logic [POOL_REGIONS-1:0][NPIX-1:0]        dec_map;
    logic [POOL_REGIONS-1:0]                  req;
    logic [POOL_REGIONS-1:0][POOL_WORD_W-1:0] word;
    logic [DC_PER_CORE-1:0][4:0]              cnt_alias;
    logic [DC_PER_CORE-1:0][4:0]              cnt_purge;
    logic [DC_PER_CORE-1:0][4:0]              cnt_flush;
  } pool_out_t;

  pool_out_t orig_pool_out;
  pool_out_t mut_pool_out;

  `define POOL(name, bcast, out) \
  erc_pool name ( \
    .i_clk         (i_clk), \
    .i_rst_n       (i_rst_n), \
    .i_ts          (i_ts), \
    .i_bcast       (bcast), \
    .i_lead        (i_lead), \
    .i_lead_ft     (i_lead_ft), \
    .i_full        (i_full), \
    .o_ok          (out.ok), \
    .o_idx         (out.idx), \
    .i_tot_wr      (i_tot_wr), \
    .i_tot_idx     (i_tot_idx), \
    .i_tot         (i_tot), \
    .i_region_alias(i_region_alias), \
    .o_alias       (out.alias_hit), \
    .o_dec_map     (out.dec_map), \
    .o_req         (out.req), \
    .i_gnt         (i_pool_gnt), \
    .o_word        (out.word), \
    .o_cnt_alias   (out.cnt_alias), \
    .o_cnt_purge   (out.cnt_purge), \
    .o_cnt_flush   (out.cnt_flush) \
  );

  `POOL(u_orig_pool, orig_trig_edge_r, orig_pool_out)
  `POOL(u_mut_pool, mut_trig_edge_r, mut_pool_out)

  // ===========================================================================
  // State of both copies
  // ===========================================================================
  // Two broadcasts are alike when they differ at most in flush_wait, and only
  // while flush_all is set in both.
  function automatic logic alike(bc_trig_t a, bc_trig_t b);
    bc_trig_t masked;
    masked            = a;
    masked.flush_wait = b.flush_wait;
    return (masked == b) && ((a.flush_wait == b.flush_wait) || (a.flush_all && b.flush_all));
  endfunction

  logic init_r = 1'b1;
  logic trig_same;
  logic pool_same;
  logic stream_same;
  logic dec_same;
  logic [5:0] bcast_each;
  logic bcast_alike;

  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
  end

  assign dec_same =
      `REGION_SAME(dec, pend_r)
      &&
      `REGION_SAME(dec, pend_ts_r)
      &&
      `REGION_SAME(dec, pend_storm_r);

  assign bcast_each[0] = alike(orig_trig_bc_r, mut_trig_bc_r);
  assign bcast_each[1] = alike(orig_stream_bc, mut_stream_bc);
  assign bcast_each[2] = alike(orig_trig_edge_r.trig, mut_trig_edge_r.trig);
  assign bcast_each[3] = alike(orig_stream_edge_r.trig, mut_stream_edge_r.trig);
  assign bcast_each[4] = orig_trig_edge_r.guard == mut_trig_edge_r.guard;
  assign bcast_each[5] = orig_stream_edge_r.guard == mut_stream_edge_r.guard;
  assign bcast_alike = &bcast_each;

  logic [REGION_ENTRIES-1:0] trig_entry_same;
  logic [STR_ENTRIES-1:0]    stream_entry_same;

  // Entry state, for the entry i of a region or the pool
  `define ENTRY_SAME(b) \
  (`REGION_SAME(b, g_entry[i].u_entry.state_r) && \
   `REGION_SAME(b, g_entry[i].u_entry.u_key.q_r) && \
   `REGION_SAME(b, g_entry[i].u_entry.u_info.q_r) && \
   `REGION_SAME(b, g_entry[i].g_tot[0].u_tot.q_r) && \
   `REGION_SAME(b, g_entry[i].g_tot[1].u_tot.q_r) && \
   `REGION_SAME(b, g_entry[i].g_tot[2].u_tot.q_r) && \
   `REGION_SAME(b, g_entry[i].g_tot[3].u_tot.q_r))
  `define TRIG_ENTRY_SAME(b) \
  (`ENTRY_SAME(b) && `REGION_SAME(b, g_entry[i].u_entry.g_trig.nm1_r) && \
   `REGION_SAME(b, g_entry[i].u_entry.g_trig.served_r))

  logic [POOL_ENTRIES-1:0] pool_entry_same;

  for (genvar i = 0; i < REGION_ENTRIES; i++) begin : g_trig_entry
    assign trig_entry_same[i] = `TRIG_ENTRY_SAME(trig);
  end

  for (genvar i = 0; i < POOL_ENTRIES; i++) begin : g_pool_entry
    assign pool_entry_same[i] = `TRIG_ENTRY_SAME(pool);
  end

  for (genvar i = 0; i < STR_ENTRIES; i++) begin : g_stream_entry
    assign stream_entry_same[i] = `ENTRY_SAME(stream);
  end

  `define PIXEL_SAME(b) \
  (`REGION_SAME(b, cfg_r) && `REGION_SAME(b, automask_r) && `REGION_SAME(b, hot_r) && \
   `REGION_SAME(b, stuck_r) && `REGION_SAME(b, disc_r) && `REGION_SAME(b, level_r) && \
   `REGION_SAME(b, arm_r) && `REGION_SAME(b, count_r) && `REGION_SAME(b, ptr_pool_r) && \
   `REGION_SAME(b, ptr_idx_r) && `REGION_SAME(b, rate_r) && `REGION_SAME(b, g_ft.live_r) && \
   `REGION_SAME(b, g_ft.ft_r))

  assign trig_same = `PIXEL_SAME(trig) && (&trig_entry_same);
  assign pool_same = (&pool_entry_same) && (orig_pool_out.cnt_alias == mut_pool_out.cnt_alias) &&
                     (orig_pool_out.cnt_purge == mut_pool_out.cnt_purge) &&
                     (orig_pool_out.cnt_flush == mut_pool_out.cnt_flush);
  assign stream_same =
      `PIXEL_SAME(stream)
      &&
      `REGION_SAME(stream, g_oldest.older_r)
      && (&stream_entry_same);

  // ===========================================================================
  // Environment
  // ===========================================================================
  // Both resets come first, and both copies power up alike, because only a
  // reset value differs.
  always_comb begin
    if (init_r) begin
      assume (!i_rst_bc_n && !i_rst_n);
      assume (trig_same && pool_same && stream_same && dec_same && bcast_alike);
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================
  always_comb begin
    if (!init_r) begin
      assert (bcast_alike);
      assert (dec_same);
      assert (trig_same);
      assert (pool_same);
      assert (stream_same);
      assert (orig_trig_out == mut_trig_out);
      assert (orig_pool_out == mut_pool_out);
      assert (orig_stream_out == mut_stream_out);
    end
  end

endmodule
