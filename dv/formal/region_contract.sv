// =============================================================================
// region_contract.sv : one region with free neighbours, rules held
// =============================================================================

module region_contract
  import erc_pkg::*;
(
    input logic                          i_clk,
    input logic                          i_rst_n,
    input logic     [PIX_PER_REGION-1:0] i_disc,
    input logic     [PIX_PER_REGION-1:0][FT_MAX-1:0] i_ft,
    input bcast_t                        i_bcast,
    input logic                          i_cfg_wr,
    input logic                          i_cfg_clr_auto,
    input pix_cfg_t                      i_cfg_data,
    input logic                          i_flag_clr,
    input logic                          i_pool_ok,
    input logic     [               1:0] i_pool_idx,
    input logic                          i_pool_alias,
    input logic     [PIX_PER_REGION-1:0] i_pool_dec_map,
    input logic                          i_gnt,
    input logic     [          TS_W-1:0] i_latency
);

  localparam int unsigned NPIX = PIX_PER_REGION;
  localparam int unsigned NENT = REGION_ENTRIES;
  localparam logic [1:0] ST_FREE = 2'd0;
  localparam logic [1:0] ST_WAIT = 2'd1;

  // ---------------------------------------------------------------------------
  // Design
  // ---------------------------------------------------------------------------
  logic [TS_W-1:0] ts_r;
  logic [NPIX-1:0] lead;
  logic [NPIX-1:0][FT_MAX-1:0] lead_ft;
  logic full;
  logic req;
  logic [CORE_WORD_W-1:0] word;
  logic [2:0] cnt_accepted;
  logic [2:0] cnt_full;
  logic [2:0] cnt_alias;
  logic [2:0] cnt_purge;
  logic [5:0] cnt_flush;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ts_r <= '0;
    end else begin
      ts_r <= ts_r + 1'b1;
    end
  end

  // The core passes a grant on only while the region requests.
  erc_region u_region (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_disc        (i_disc),
      .i_ft          (i_ft),
      .o_inj         (),
      .i_ts          (ts_r),
      .i_bcast       (i_bcast),
      .i_cfg_wr      (i_cfg_wr),
      .i_cfg_clr_auto(i_cfg_clr_auto),
      .i_cfg_data    (i_cfg_data),
      .i_flag_clr    (i_flag_clr),
      .o_cfg         (),
      .o_automask    (),
      .o_hot         (),
      .o_stuck       (),
      .o_lead        (lead),
      .o_lead_ft     (lead_ft),
      .o_full        (full),
      .i_pool_ok     (i_pool_ok),
      .i_pool_idx    (i_pool_idx),
      .o_pool_tot_wr (),
      .o_pool_tot_idx(),
      .o_pool_tot    (),
      .o_alias       (),
      .i_pool_alias  (i_pool_alias),
      .i_pool_dec_map(i_pool_dec_map),
      .o_req         (req),
      .i_gnt         (i_gnt & req),
      .o_word        (word),
      .o_cnt_accepted(cnt_accepted),
      .o_cnt_full    (cnt_full),
      .o_cnt_alias   (cnt_alias),
      .o_cnt_purge   (cnt_purge),
      .o_cnt_flush   (cnt_flush)
  );

  logic req_ok;
  logic word_ok;
  logic count_ok;

  region_rules u_rules (
      .i_trig        (i_bcast.trig),
      .i_lead        (lead),
      .i_lead_ft     (lead_ft),
      .i_full        (full),
      .i_pool_ok     (i_pool_ok),
      .i_req         (req),
      .i_word        (word),
      .i_cnt_accepted(cnt_accepted),
      .i_cnt_full    (cnt_full),
      .i_cnt_alias   (cnt_alias),
      .i_cnt_purge   (cnt_purge),
      .i_cnt_flush   (cnt_flush),
      .o_req_ok      (req_ok),
      .o_word_ok     (word_ok),
      .o_count_ok    (count_ok)
  );

  // ---------------------------------------------------------------------------
  // Environment
  // ---------------------------------------------------------------------------
  // The pool ports and the grant are free.
  logic init_r = 1'b1;
  logic [TS_W-1:0] latency_r;
  logic env_ok;

  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
  end

  bcast_rules u_bcast (
      .i_clk    (i_clk),
      .i_init   (init_r),
      .i_trig   (i_bcast.trig),
      .i_ts     (ts_r),
      .i_latency(i_latency),
      .o_latency(latency_r),
      .o_ok     (env_ok)
  );

  // ---------------------------------------------------------------------------
  // One entry offered
  // ---------------------------------------------------------------------------
  logic one_req;

  assign one_req = $countones(u_region.req) <= 1;

  // ---------------------------------------------------------------------------
  // Lemmas
  // ---------------------------------------------------------------------------
  // Live entries hold a hit map and a legal state, waiting ones are 1 to L
  // crossings old, and no two waiting or two triggered entries share a key.
  // Every live entry holds codes only inside its hit map.
  logic states_ok;
  logic keys_ok;
  logic codes_ok;

  always_comb begin
    states_ok = 1'b1;
    keys_ok   = 1'b1;
    codes_ok  = 1'b1;
    for (int a = 0; a < NENT; a++) begin
      for (int p = 0; p < NPIX; p++) begin
        if (u_region.state_r[a] != ST_FREE && !u_region.map_q[a][p] && u_region.ft_q[a][p] != '0) begin
          codes_ok = 1'b0;
        end
      end
      if (u_region.state_r[a] == 2'd3) begin
        states_ok = 1'b0;
      end
      if (u_region.state_r[a] != ST_FREE && u_region.map_q[a] == '0) begin
        states_ok = 1'b0;
      end
      if (u_region.state_r[a] == ST_WAIT
          && (ts_r - u_region.key_q[a] == '0 || ts_r - u_region.key_q[a] > latency_r)) begin
        states_ok = 1'b0;
      end
      for (int b = a + 1; b < NENT; b++) begin
        if (u_region.state_r[a] != ST_FREE && u_region.state_r[a] == u_region.state_r[b]
            && u_region.key_q[a] == u_region.key_q[b]) begin
          keys_ok = 1'b0;
        end
      end
    end
  end

`ifdef FORMAL
  always_comb begin
    if (init_r) begin
      assume (!i_rst_n);
    end
    assume (env_ok);
  end

  // Combinational, so that each check holds in every step of the induction
  always_comb begin
    if (!init_r && i_rst_n) begin
      assert (req_ok);
      assert (word_ok);
      assert (count_ok);
      assert (one_req);
      assert (states_ok);
      assert (keys_ok);
      assert (codes_ok);
    end
  end
`endif

endmodule
