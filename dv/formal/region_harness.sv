// =============================================================================
// region_harness.sv : one region and the pool under a free broadcast
// =============================================================================

module region_harness
  import erc_pkg::*;
(
    input logic                        i_clk,
    input logic                        i_rst_n,
    input logic   [PIX_PER_REGION-1:0] i_disc,
    input logic   [PIX_PER_REGION-1:0][FT_MAX-1:0] i_ft,
    input bcast_t                      i_bcast,
    input logic                        i_gnt,
    input logic                        i_pick,
    input logic   [               1:0] i_pix,
    input logic   [          TS_W-1:0] i_latency
);

  localparam int unsigned NPIX = PIX_PER_REGION;
  localparam int unsigned NREG = REGIONS_PER_CORE;
  localparam int unsigned PIDX_W = $clog2(POOL_ENTRIES);
  localparam int unsigned WORD_W = NPIX + NPIX * TOT_W + FT_FIELD_W;
  localparam logic [1:0] ST_FREE = 2'd0;
  localparam logic [1:0] ST_TRIG = 2'd2;

  // ---------------------------------------------------------------------------
  // Design
  // ---------------------------------------------------------------------------
  logic [TS_W-1:0] ts_r;
  logic [NPIX-1:0] lead;
  logic [NPIX-1:0][FT_MAX-1:0] lead_ft;
  logic full;
  logic alias_region;
  logic region_req;
  logic [TS_W+WORD_W-1:0] region_word;
  logic [2:0] cnt_accepted;
  logic [2:0] cnt_full;
  logic [2:0] cnt_alias;
  logic [2:0] cnt_purge;
  logic [5:0] cnt_flush;
  logic [17:0] cnt_now;
  logic [NPIX-1:0] tot_wr;
  logic [NPIX-1:0][PIDX_W-1:0] tot_idx;
  logic [NPIX-1:0][TOT_W-1:0] tot;

  logic [NREG-1:0] pool_ok;
  logic [NREG-1:0][PIDX_W-1:0] pool_idx;
  logic [NREG-1:0] pool_alias;
  logic [NREG-1:0][NPIX-1:0] pool_dec_map;
  logic [NREG-1:0] pool_req;
  logic [NREG-1:0][WORD_W-1:0] pool_word;
  logic [DC_PER_CORE-1:0][4:0] pool_cnt_alias;
  logic [DC_PER_CORE-1:0][4:0] pool_cnt_purge;
  logic [DC_PER_CORE-1:0][4:0] pool_cnt_flush;

  logic req;
  logic gnt;

  assign req = region_req | pool_req[0];
  assign gnt = i_gnt & req;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ts_r <= '0;
    end else begin
      ts_r <= ts_r + 1'b1;
    end
  end

  // The region's counts are registered as in the core.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      {cnt_accepted, cnt_full, cnt_alias, cnt_purge, cnt_flush} <= '0;
    end else begin
      {cnt_accepted, cnt_full, cnt_alias, cnt_purge, cnt_flush} <= cnt_now;
    end
  end

  erc_region u_region (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_disc        (i_disc),
      .i_ft          (i_ft),
      .o_inj         (),
      .i_ts          (ts_r),
      .i_bcast       (i_bcast),
      .i_cfg_wr      (1'b0),
      .i_cfg_clr_auto(1'b0),
      .i_cfg_data    ('0),
      .i_flag_clr    (1'b0),
      .o_cfg         (),
      .o_automask    (),
      .o_hot         (),
      .o_stuck       (),
      .o_lead        (lead),
      .o_lead_ft     (lead_ft),
      .o_full        (full),
      .i_pool_ok     (pool_ok[0]),
      .i_pool_idx    (pool_idx[0]),
      .o_pool_tot_wr (tot_wr),
      .o_pool_tot_idx(tot_idx),
      .o_pool_tot    (tot),
      .o_alias       (alias_region),
      .i_pool_alias  (pool_alias[0]),
      .i_pool_dec_map(pool_dec_map[0]),
      .o_req         (region_req),
      .i_gnt         (gnt & region_req),
      .o_word        (region_word),
      .o_cnt_accepted(cnt_now[17:15]),
      .o_cnt_full    (cnt_now[14:12]),
      .o_cnt_alias   (cnt_now[11:9]),
      .o_cnt_purge   (cnt_now[8:6]),
      .o_cnt_flush   (cnt_now[5:0])
  );

  // The other regions of the core are idle, so the pool serves region 0.
  erc_pool u_pool (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_ts          (ts_r),
      .i_bcast       (i_bcast),
      .i_lead        ({{(NREG - 1) * NPIX{1'b0}}, lead}),
      .i_lead_ft     ({{(NREG - 1) * NPIX * FT_MAX{1'b0}}, lead_ft}),
      .i_full        ({{(NREG - 1) {1'b0}}, full}),
      .o_ok          (pool_ok),
      .o_idx         (pool_idx),
      .i_tot_wr      ({{(NREG - 1) * NPIX{1'b0}}, tot_wr}),
      .i_tot_idx     ({{(NREG - 1) * NPIX * PIDX_W{1'b0}}, tot_idx}),
      .i_tot         ({{(NREG - 1) * NPIX * TOT_W{1'b0}}, tot}),
      .i_region_alias({{(NREG - 1) {1'b0}}, alias_region}),
      .o_alias       (pool_alias),
      .o_dec_map     (pool_dec_map),
      .o_req         (pool_req),
      .i_gnt         ({{(NREG - 1) {1'b0}}, gnt & pool_req[0]}),
      .o_word        (pool_word),
      .o_cnt_alias   (pool_cnt_alias),
      .o_cnt_purge   (pool_cnt_purge),
      .o_cnt_flush   (pool_cnt_flush)
  );

  // ---------------------------------------------------------------------------
  // Environment
  // ---------------------------------------------------------------------------
  logic init_r = 1'b1;

  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
  end

  always_comb begin
    if (init_r) begin
      assume (!i_rst_n);
    end
    assume (!i_gnt || req);
  end

`ifdef REGION_KEYS
  // The trigger unit decides every crossing at the latency L in force, or
  // flushes. L changes only with a flush of the waiting entries. Without this
  // schedule a waiting entry could outlive 512 crossings and meet a new entry
  // with its timestamp, and both would be kept under one key.
  logic [TS_W-1:0] latency_r;

  always_ff @(posedge i_clk) begin
    if (init_r || i_bcast.trig.flush_wait || i_bcast.trig.flush_all) begin
      latency_r <= i_latency;
    end
  end

  always_comb begin
    assume (latency_r != '0);
    if (!i_bcast.trig.flush_wait && !i_bcast.trig.flush_all) begin
      assume (i_bcast.trig.dec_valid);
      assume (i_bcast.trig.dec_ts == ts_r - latency_r);
    end
  end
`endif

  // ---------------------------------------------------------------------------
  // Triggered keys are unique in the region and its pool entries
  // ---------------------------------------------------------------------------
  logic key_clash;

  always_comb begin
    key_clash = 1'b0;
    for (int a = 0; a < REGION_ENTRIES; a++) begin
      for (int b = a + 1; b < REGION_ENTRIES; b++) begin
        if (u_region.state_r[a] == ST_TRIG && u_region.state_r[b] == ST_TRIG
            && u_region.key_q[a] == u_region.key_q[b]) begin
          key_clash = 1'b1;
        end
      end
      for (int e = 0; e < POOL_ENTRIES; e++) begin
        if (u_region.state_r[a] == ST_TRIG && u_pool.state_r[e] == ST_TRIG
            && u_pool.key_q[e] == u_region.key_q[a]) begin
          key_clash = 1'b1;
        end
      end
    end
    for (int e = 0; e < POOL_ENTRIES; e++) begin
      for (int f = e + 1; f < POOL_ENTRIES; f++) begin
        if (u_pool.state_r[e] == ST_TRIG && u_pool.state_r[f] == ST_TRIG
            && u_pool.key_q[e] == u_pool.key_q[f]) begin
          key_clash = 1'b1;
        end
      end
    end
  end

`ifdef REGION_KEYS
  // Lemmas that make the key property inductive: a waiting entry is between
  // 1 and L crossings old, so no two waiting entries share a timestamp.
  localparam logic [1:0] ST_WAIT = 2'd1;

  logic wait_age_ok;
  logic wait_unique;
  logic states_ok;

  always_comb begin
    wait_age_ok = 1'b1;
    wait_unique = 1'b1;
    states_ok   = 1'b1;
    for (int a = 0; a < REGION_ENTRIES + POOL_ENTRIES; a++) begin
      logic [1:0] state_a;
      logic [TS_W-1:0] key_a;
      logic [TS_W-1:0] age_a;
      state_a = a < REGION_ENTRIES ? u_region.state_r[a] : u_pool.state_r[a-REGION_ENTRIES];
      key_a   = a < REGION_ENTRIES ? u_region.key_q[a] : u_pool.key_q[a-REGION_ENTRIES];
      age_a   = ts_r - key_a;
      if (state_a == 2'd3) begin
        states_ok = 1'b0;
      end
      if (a >= REGION_ENTRIES && state_a != ST_FREE && u_pool.ridx_q[a-REGION_ENTRIES] != '0) begin
        states_ok = 1'b0;
      end
      if (state_a == ST_WAIT && (age_a == '0 || age_a > latency_r)) begin
        wait_age_ok = 1'b0;
      end
      for (int b = a + 1; b < REGION_ENTRIES + POOL_ENTRIES; b++) begin
        logic [1:0] state_b;
        logic [TS_W-1:0] key_b;
        state_b = b < REGION_ENTRIES ? u_region.state_r[b] : u_pool.state_r[b-REGION_ENTRIES];
        key_b   = b < REGION_ENTRIES ? u_region.key_q[b] : u_pool.key_q[b-REGION_ENTRIES];
        if (state_a == ST_WAIT && state_b == ST_WAIT && key_a == key_b) begin
          wait_unique = 1'b0;
        end
      end
    end
  end

  // Combinational, so that each lemma holds in every step of the induction
  always_comb begin
    if (!init_r && i_rst_n) begin
      assert (!key_clash);
      assert (states_ok);
      assert (wait_age_ok);
      assert (wait_unique);
    end
  end
`endif

  // ---------------------------------------------------------------------------
  // One pixel hit, followed from its leading edge
  // ---------------------------------------------------------------------------
  // Phase IDLE until a pick at a leading edge of pixel i_pix. A dropped hit
  // must show in the drop count of the next cycle. An accepted one is
  // followed in its entry: a keep sets the reads owed, a grant or a purge
  // takes one, and the entry may leave only when none is owed or through a
  // counted flush or alias.
  typedef enum logic [1:0] {
    PH_IDLE = 2'd0,
    PH_DROP = 2'd1,
    PH_HELD = 2'd2
  } phase_e;

  phase_e phase_r;
  logic [1:0] pix_r;
  logic [FT_MAX-1:0] code_r;
  logic in_pool_r;
  logic [2:0] idx_r;
  logic kept_r;
  logic [TS_W-1:0] key_r;
  logic [3:0] owed_r;
  logic served_r;
  logic counted_r;
  logic cnt_check_r;
  logic acc_check_r;
  logic drop_check_r;
  logic cnt_pool_r;
  logic [1:0] cnt_kind_r;

  logic [1:0] ent_state;
  logic [NPIX-1:0] ent_map;
  logic [FT_MAX-1:0] ent_code;
  logic ent_req;
  logic ent_purged;
  logic ent_flushed;
  logic ent_aliased;
  logic ent_keep;
  logic ent_decided;
  logic ent_read;
  logic ent_grant;
  logic [2:0] alloc_idx;

  assign alloc_idx = u_region.alloc_idx;

  always_comb begin
    if (in_pool_r) begin
      ent_state   = u_pool.state_r[idx_r[1:0]];
      ent_map     = u_pool.map_q[idx_r[1:0]];
      ent_code    = u_pool.ft_q[idx_r[1:0]][pix_r];
      ent_req     = u_pool.req[idx_r[1:0]];
      ent_purged  = u_pool.purged[idx_r[1:0]];
      ent_flushed = u_pool.flushed[idx_r[1:0]];
      ent_aliased = u_pool.aliased[idx_r[1:0]];
      ent_keep    = u_pool.keep[idx_r[1:0]];
      ent_decided = u_pool.decided[idx_r[1:0]];
    end else begin
      ent_state   = u_region.state_r[idx_r];
      ent_map     = u_region.map_q[idx_r];
      ent_code    = u_region.ft_q[idx_r][pix_r];
      ent_req     = u_region.req[idx_r];
      ent_purged  = u_region.purged[idx_r];
      ent_flushed = u_region.flushed[idx_r];
      ent_aliased = u_region.aliased[idx_r];
      ent_keep    = u_region.keep[idx_r];
      ent_decided = u_region.decided[idx_r];
    end
    ent_grant = ent_req & gnt;
    ent_read  = ent_grant | ent_purged;
  end

  // Reads owed and sweep membership, from the broadcast
  logic sweep_match;

  assign sweep_match = kept_r && key_r == i_bcast.trig.sw_key && i_bcast.trig.sw_en
                       && !i_bcast.trig.sw_abort && !i_bcast.trig.flush_all
                       && (!served_r || i_bcast.trig.sw_start);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      phase_r      <= PH_IDLE;
      pix_r        <= '0;
      code_r       <= '0;
      in_pool_r    <= 1'b0;
      idx_r        <= '0;
      kept_r       <= 1'b0;
      key_r        <= '0;
      owed_r       <= '0;
      served_r     <= 1'b0;
      counted_r    <= 1'b0;
      cnt_check_r  <= 1'b0;
      acc_check_r  <= 1'b0;
      drop_check_r <= 1'b0;
      cnt_pool_r   <= 1'b0;
      cnt_kind_r   <= '0;
    end else begin
      cnt_check_r  <= 1'b0;
      acc_check_r  <= 1'b0;
      drop_check_r <= 1'b0;
      case (phase_r)
        PH_IDLE: begin
          if (i_pick && lead[i_pix]) begin
            pix_r        <= i_pix;
            code_r       <= lead_ft[i_pix];
            kept_r       <= 1'b0;
            owed_r       <= '0;
            served_r     <= 1'b0;
            counted_r    <= 1'b0;
            acc_check_r  <= full && !pool_ok[0] ? 1'b0 : 1'b1;
            drop_check_r <= full && !pool_ok[0];
            if (!full) begin
              phase_r   <= PH_HELD;
              in_pool_r <= 1'b0;
              idx_r     <= alloc_idx;
            end else if (pool_ok[0]) begin
              phase_r   <= PH_HELD;
              in_pool_r <= 1'b1;
              idx_r     <= {1'b0, pool_idx[0]};
            end else begin
              phase_r <= PH_DROP;
            end
          end
        end
        PH_DROP: begin
          phase_r <= PH_IDLE;
        end
        default: begin
          if (i_bcast.trig.sw_start) begin
            served_r <= 1'b0;
          end
          if (ent_flushed || ent_aliased || ent_purged) begin
            cnt_check_r <= 1'b1;
            cnt_pool_r  <= in_pool_r;
            cnt_kind_r  <= ent_flushed ? 2'd0 : (ent_aliased ? 2'd1 : 2'd2);
          end
          if (ent_flushed || ent_aliased) begin
            counted_r <= 1'b1;
            phase_r   <= PH_IDLE;
          end else if (ent_decided) begin
            if (ent_keep) begin
              kept_r <= 1'b1;
              key_r  <= i_bcast.trig.dec_key;
              owed_r <= 4'(i_bcast.trig.dec_nm1) + 4'd1;
            end else begin
              phase_r <= PH_IDLE;
            end
          end else if (ent_read) begin
            owed_r <= owed_r - 1'b1;
            if (ent_grant) begin
              served_r <= 1'b1;
            end
            if (owed_r == 4'd1) begin
              phase_r <= PH_IDLE;
            end
          end
        end
      endcase
    end
  end

`ifdef REGION_READS
  always_ff @(posedge i_clk) begin
    if (!init_r && i_rst_n) begin
      // A dropped hit is in the drop count of the following cycle
      if (drop_check_r) begin
        assert (cnt_full != '0 && cnt_accepted == '0);
      end
      // An accepted hit is counted as accepted
      if (acc_check_r) begin
        assert (cnt_accepted != '0 && cnt_full == '0);
      end

      if (phase_r == PH_HELD) begin
        // The entry still holds the pixel and the code of its leading edge
        assert (ent_state != ST_FREE);
        assert (ent_map[pix_r]);
        assert (ent_code == code_r);
        // Reads only after a keep, never more than owed, once per sweep
        assert (!ent_read || (kept_r && owed_r != '0));
        assert (!ent_grant || !served_r || i_bcast.trig.sw_start);
        // The entry requests in every sweep of its key until granted
        assert (sweep_match == ent_req);
        if (sweep_match) begin
          assert (req);
          assert (region_word[WORD_W-NPIX+pix_r] | pool_word[0][WORD_W-NPIX+pix_r]);
          if ($countones(in_pool_r ? u_pool.req : u_region.req) == 1) begin
            assert ((in_pool_r ? pool_word[0][pix_r*FT_MAX+:FT_MAX]
                               : region_word[pix_r*FT_MAX+:FT_MAX]) == code_r);
          end
        end
        // A kept entry stays triggered until its last read
        if (kept_r) begin
          assert (ent_state == ST_TRIG);
        end
      end

      // Flushes, aliases and purges show in the counts of the next cycle
      if (cnt_check_r) begin
        case ({
          cnt_pool_r, cnt_kind_r
        })
          3'b000:  assert (cnt_flush != '0);
          3'b001:  assert (cnt_alias != '0);
          3'b010:  assert (cnt_purge != '0);
          3'b100:  assert (pool_cnt_flush[0] != '0);
          3'b101:  assert (pool_cnt_alias[0] != '0);
          3'b110:  assert (pool_cnt_purge[0] != '0);
          default: assert (1'b0);
        endcase
      end
    end
  end
`endif

endmodule
