// =============================================================================
// core_harness.sv : one core, its bus slices and input rules
// =============================================================================

module core_harness
  import erc_pkg::*;
(
    input  logic                                                 i_clk,
    input  logic                                                 i_rst_n,
    input  logic      [        CORE_PIX-1:0][      CORE_PIX-1:0] i_disc,
    input  logic      [        CORE_PIX-1:0][      CORE_PIX-1:0][FT_MAX-1:0] i_ft,
    input  bcast_t                                               i_bcast,
    input  pcfg_req_t                                            i_pcfg,
    input  logic      [     DC_PER_CORE-1:0]                     i_en,
    input  logic      [     DC_PER_CORE-1:0]                     i_req_below,
    input  logic      [          RIDX_W-1:0]                     i_region,
    input  logic      [                 1:0]                     i_pix,
    input  logic      [            TS_W-1:0]                     i_latency,
    output logic                                                 o_init,
    output logic      [            TS_W-1:0]                     o_ts,
    output logic      [            TS_W-1:0]                     o_latency,
    output logic      [          RIDX_W-1:0]                     o_region,
    output logic      [                 1:0]                     o_pix,
    output logic      [REGIONS_PER_CORE-1:0]                     o_req,
    output logic      [REGIONS_PER_CORE-1:0]                     o_gnt,
    output logic      [REGIONS_PER_CORE-1:0][   CORE_WORD_W-1:0] o_word,
    output core_st_t  [     DC_PER_CORE-1:0]                     o_st,
    output bus_word_t [     DC_PER_CORE-1:0]                     o_bus,
    output logic      [    POOL_ENTRIES-1:0][               1:0] o_pool_state,
    output logic      [    POOL_ENTRIES-1:0][          TS_W-1:0] o_pool_key,
    output logic      [    POOL_ENTRIES-1:0][PIX_PER_REGION-1:0] o_pool_map,
    output logic      [    POOL_ENTRIES-1:0][        RIDX_W-1:0] o_pool_region,
    output logic      [    POOL_ENTRIES-1:0][       NREAD_W-1:0] o_pool_nm1,
    output logic      [    POOL_ENTRIES-1:0]                     o_pool_served
);

  // ---------------------------------------------------------------------------
  // Design
  // ---------------------------------------------------------------------------
  logic [TS_W-1:0] ts_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ts_r <= '0;
    end else begin
      ts_r <= ts_r + 1'b1;
    end
  end

  assign o_ts = ts_r;

  erc_core #(
      .STREAM(1'b0)
  ) u_core (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_ccol    (CCOL_W'(0)),
      .i_crow    (CROW_W'(0)),
      .i_disc    (i_disc),
      .i_ft      (i_ft),
      .o_inj     (),
      .i_ts      (ts_r),
      .i_bcast   (i_bcast),
      .i_pcfg    (i_pcfg),
      .o_pcfg_rsp(),
      .o_req     (o_req),
      .i_gnt     (o_gnt),
      .o_word    (o_word),
      .o_st      (o_st),
      .o_hot     (),
      .o_stuck   ()
  );

  // Core row 0 of a DC whose lower rows request at will
  for (genvar s = 0; s < DC_PER_CORE; s++) begin : g_bus
    erc_core_bus #(
        .STREAM(1'b0)
    ) u_bus (
        .i_clk        (i_clk),
        .i_rst_n      (i_rst_n),
        .i_crow       (CROW_W'(0)),
        .i_en         (i_en[s]),
        .i_req_below  (i_req_below[s]),
        .o_req_below  (),
        .i_req_any    (1'b0),
        .i_ahead_below(1'b0),
        .o_ahead_below(),
        .i_ahead_any  (1'b0),
        .i_req        (o_req[ROWS_PER_CORE*s+:ROWS_PER_CORE]),
        .i_word       (o_word[ROWS_PER_CORE*s+:ROWS_PER_CORE]),
        .o_gnt        (o_gnt[ROWS_PER_CORE*s+:ROWS_PER_CORE]),
        .i_bus        ('0),
        .o_bus        (o_bus[s])
    );
  end

  // ---------------------------------------------------------------------------
  // Chosen region and pixel
  // ---------------------------------------------------------------------------
  // Both are taken at the first cycle and held for the whole trace.
  logic init_r = 1'b1;
  logic [RIDX_W-1:0] region_r;
  logic [1:0] pix_r;

  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
    if (init_r) begin
      region_r <= i_region;
      pix_r    <= i_pix;
    end
  end

  assign o_init   = init_r;
  assign o_region = region_r;
  assign o_pix    = pix_r;

  // ---------------------------------------------------------------------------
  // Input rules
  // ---------------------------------------------------------------------------
  logic rules_ok;

  bcast_rules u_bcast (
      .i_clk    (i_clk),
      .i_init   (init_r),
      .i_trig   (i_bcast.trig),
      .i_ts     (ts_r),
      .i_latency(i_latency),
      .o_latency(o_latency),
      .o_ok     (rules_ok)
  );

  // ---------------------------------------------------------------------------
  // Pool view
  // ---------------------------------------------------------------------------
  assign o_pool_state  = u_core.g_pool.u_pool.state_r;
  assign o_pool_key    = u_core.g_pool.u_pool.key_q;
  assign o_pool_map    = u_core.g_pool.u_pool.map_q;
  assign o_pool_region = u_core.g_pool.u_pool.ridx_q;

  for (genvar e = 0; e < POOL_ENTRIES; e++) begin : g_pool_view
    assign o_pool_nm1[e]    = u_core.g_pool.u_pool.g_entry[e].u_entry.g_trig.nm1_r;
    assign o_pool_served[e] = u_core.g_pool.u_pool.g_entry[e].u_entry.g_trig.served_r;
  end

  // ---------------------------------------------------------------------------
  // Assumptions
  // ---------------------------------------------------------------------------
`ifdef FORMAL
  always_comb begin
    if (init_r) begin
      assume (!i_rst_n);
    end
    assume (rules_ok);
  end
`else
  a_rules :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rules_ok);
`endif

endmodule
