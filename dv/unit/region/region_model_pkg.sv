// =============================================================================
// region_model_pkg.sv : cycle models of one core, TRIG and STREAM
// =============================================================================

package region_model_pkg;

  import erc_pkg::*;

  localparam int NREG = REGIONS_PER_CORE;
  localparam int NPIX = PIX_PER_REGION;
  localparam int NENT = REGION_ENTRIES;
  localparam int NPOOL = POOL_ENTRIES;

  localparam int FREE = 0;
  localparam int WAIT = 1;
  localparam int TRIG = 2;

  // Region word without its timestamp: {map, tot, ft}
  localparam int WORD_W = NPIX + NPIX * TOT_W + FT_FIELD_W;

  typedef logic [WORD_W-1:0] word_t;

  typedef struct {
    int       state;
    int       key;
    bit [3:0] map;
    int       tot[NPIX];
    int       ft[NPIX];
    int       nm1;
    bit       served;
    int       region;
  } entry_t;

  // ---------------------------------------------------------------------------
  // Event counters for the coverage minimums of each test
  // ---------------------------------------------------------------------------
  typedef struct {
    int alloc_region;
    int alloc_pool;
    int multi_pool;
    int drop_groups;
    int keeps;
    int keep_n[WIN_MAX];
    int grants;
    int grants_pool;
    int purge_reads;
    int purge_skipped;
    int flushed;
    int aliased;
    int tot_sat;
    int masked_read;
    int expire_hit;
    int ft_pool;
  } cover_t;

  // ---------------------------------------------------------------------------
  // Pixels, configuration, rate counter and flags, the same in both builds
  // ---------------------------------------------------------------------------
  class pixel_model;
    bit disc_s [NREG][NPIX];
    bit disc_p [NREG][NPIX];
    int ft_s   [NREG][NPIX];
    bit ft_dead[NREG][NPIX];
    bit live   [NREG];
    bit level_r[NREG][NPIX];
    bit arm    [NREG][NPIX];
    bit held   [NREG][NPIX];
    int count  [NREG][NPIX];
    bit mask   [NREG][NPIX];
    bit inj    [NREG][NPIX];
    bit amask  [NREG][NPIX];
    bit hot    [NREG];
    bit stuck  [NREG];
    int rate   [NREG];
    int hot_sets;
    int stuck_sets;
    int restart_holds;
    int restart_stucks;
    int storm_skips;
    int ft_codes;
    int ft_multi;
    int ft_held;
    int ft_reset;

    function void reset_pixels();
      for (int r = 0; r < NREG; r++) begin
        live[r] = 0;
        for (int p = 0; p < NPIX; p++) begin
          disc_s[r][p]  = 0;
          disc_p[r][p]  = 0;
          ft_s[r][p]    = 0;
          ft_dead[r][p] = 0;
          level_r[r][p] = 0;
          arm[r][p]     = 0;
          held[r][p]    = 0;
          count[r][p]   = 0;
          mask[r][p]    = 0;
          inj[r][p]     = 0;
          amask[r][p]   = 0;
        end
        hot[r]   = 0;
        stuck[r] = 0;
        rate[r]  = 0;
      end
    endfunction

    static function int popc(bit [3:0] bits);
      return int'(bits[0]) + int'(bits[1]) + int'(bits[2]) + int'(bits[3]);
    endfunction

    function bit level(int r, int p);
      return disc_s[r][p] & ~mask[r][p] & ~amask[r][p];
    endfunction

    // Fine time: the code of a pixel is taken in the sample in which its
    // input rises, and is 0 for an input already high at the sample before
    // and for the first sample after a reset. Call before guard_step.
    function void sample_ft(int r, input logic [7:0][7:0] disc,
                            input logic [7:0][7:0][FT_MAX-1:0] ft);
      for (int p = 0; p < NPIX; p++) begin
        bit now;
        now = disc[2*(r%4)+p/2][2*(r/4)+p%2];
        ft_dead[r][p] = now && !disc_s[r][p] && !live[r];
        ft_s[r][p]    = (now && !disc_s[r][p] && live[r]) ? int'(ft[2*(r%4)+p/2][2*(r/4)+p%2]) : 0;
        disc_p[r][p]  = disc_s[r][p];
      end
      live[r] = 1;
    endfunction

    // One edge with every input low, out of reset
    function void idle_edge();
      for (int r = 0; r < NREG; r++) begin
        live[r] = 1;
      end
    endfunction

    // Codes of a new entry, with the coverage of the fine-time cases
    function void lead_codes(input int r, input bit [3:0] lead, output int codes[NPIX]);
      int first;
      bit differ;
      first  = -1;
      differ = 0;
      for (int p = 0; p < NPIX; p++) begin
        codes[p] = lead[p] ? ft_s[r][p] : 0;
        if (!lead[p]) continue;
        if (codes[p] != 0) ft_codes++;
        if (disc_p[r][p]) ft_held++;
        if (ft_dead[r][p]) ft_reset++;
        if (first < 0) first = codes[p];
        else if (codes[p] != first) differ = 1;
      end
      if (differ) ft_multi++;
    endfunction

    // Word as seen from a region built with FT_BITS = bits
    static function word_t narrow(word_t w, int bits);
      for (int p = 0; p < NPIX; p++) begin
        for (int b = bits; b < FT_MAX; b++) begin
          w[p*FT_MAX+b] = 1'b0;
        end
      end
      return w;
    endfunction

    // Rate, hot, stuck, auto-mask and configuration of region r at one edge
    function void guard_step(input int r, input bit lvl[NPIX], input bit [3:0] dec_map,
                             input bit dec_storm, input bc_guard_t g, input bit cfg_wr,
                             input bit clr_auto, input pix_cfg_t data, input bit clr_flag,
                             input logic [7:0][7:0] disc);
      int base;
      int sum;
      bit hot_set;
      bit any_stuck;
      base = g.win_stb ? 0 : rate[r];
      sum  = base + (dec_storm ? 0 : popc(dec_map));
      if (dec_storm && dec_map != 0) storm_skips++;
      if (sum > 255) sum = 255;
      hot_set = g.rate_thr != 0 && base < int'(g.rate_thr) && sum >= int'(g.rate_thr);
      rate[r] = sum;
      if (hot_set) hot_sets++;
      any_stuck = 0;
      for (int p = 0; p < NPIX; p++) begin
        bit stuck_set;
        bit restart_hold;
        // A restart strobe arms the check but ends no window
        stuck_set    = g.win_stb && !g.win_restart && arm[r][p] && lvl[p];
        restart_hold = g.win_stb && g.win_restart && arm[r][p] && lvl[p];
        if (restart_hold) begin
          restart_holds++;
          held[r][p] = 1;
        end
        if (stuck_set) begin
          any_stuck = 1;
          stuck_sets++;
          if (held[r][p]) restart_stucks++;
        end
        if (clr_auto) amask[r][p] = 0;
        if (g.automask_en && (stuck_set || (hot_set && dec_map[p]))) amask[r][p] = 1;
        if (cfg_wr) begin
          mask[r][p] = data.mask[p];
          inj[r][p]  = data.inj[p];
        end
        arm[r][p]     = g.win_stb ? lvl[p] : (arm[r][p] & lvl[p]);
        if (!arm[r][p] || (g.win_stb && !g.win_restart)) held[r][p] = 0;
        level_r[r][p] = lvl[p];
        disc_s[r][p]  = disc[2*(r%4)+p/2][2*(r/4)+p%2];
      end
      hot[r]   = (hot[r] && !clr_flag) || hot_set;
      stuck[r] = (stuck[r] && !clr_flag) || any_stuck;
    endfunction
  endclass

  class core_model extends pixel_model;
    int unsigned ccol;
    int unsigned crow;

    bit          ptr_pool[       NREG] [NPIX];
    int          ptr_idx [       NREG] [NPIX];
    entry_t      ent     [       NREG] [NENT];
    entry_t      pool    [      NPOOL];
    core_st_t    st1     [DC_PER_CORE];
    core_st_t    st_out  [DC_PER_CORE];
    pcfg_rsp_t   rsp     [DC_PER_CORE];
    cover_t      cov;

    function new(int unsigned ccol_in, int unsigned crow_in);
      ccol = ccol_in;
      crow = crow_in;
      cov  = '{default: 0};
      reset();
    endfunction

    function void reset();
      reset_pixels();
      for (int r = 0; r < NREG; r++) begin
        for (int p = 0; p < NPIX; p++) begin
          ptr_pool[r][p] = 0;
          ptr_idx[r][p]  = 0;
        end
        for (int i = 0; i < NENT; i++) begin
          ent[r][i].state  = FREE;
          ent[r][i].nm1    = 0;
          ent[r][i].served = 0;
          ent[r][i].region = r;
        end
      end
      for (int e = 0; e < NPOOL; e++) begin
        pool[e].state  = FREE;
        pool[e].nm1    = 0;
        pool[e].served = 0;
      end
      for (int s = 0; s < DC_PER_CORE; s++) begin
        st1[s]    = '0;
        st_out[s] = '0;
        rsp[s]    = '0;
      end
    endfunction

    // -------------------------------------------------------------------------
    // Helpers
    // -------------------------------------------------------------------------
    function bit [3:0] lead_map(int r);
      bit [3:0] m;
      for (int p = 0; p < NPIX; p++) begin
        m[p] = level(r, p) & ~level_r[r][p];
      end
      return m;
    endfunction

    function bit region_full(int r);
      for (int i = 0; i < NENT; i++) begin
        if (ent[r][i].state == FREE) return 0;
      end
      return 1;
    endfunction

    function bit entry_req(const ref entry_t en, input bcast_t bc);
      return en.state == TRIG && en.key == int'(bc.trig.sw_key)
             && (!en.served || bc.trig.sw_start) && bc.trig.sw_en && !bc.trig.sw_abort
             && !bc.trig.flush_all;
    endfunction

    function bit entry_purge(const ref entry_t en, input bcast_t bc);
      return en.state == TRIG && en.key == int'(bc.trig.sw_key)
             && (!en.served || bc.trig.sw_start) && bc.trig.purge && !bc.trig.flush_all;
    endfunction

    static function word_t word_of(const ref entry_t en);
      word_t w;
      w[WORD_W-1-:NPIX] = en.map;
      for (int p = 0; p < NPIX; p++) begin
        w[FT_FIELD_W+TOT_W*p+:TOT_W] = en.map[p] ? TOT_W'(en.tot[p]) : '0;
        w[FT_MAX*p+:FT_MAX]          = en.map[p] ? FT_MAX'(en.ft[p]) : '0;
      end
      return w;
    endfunction

    // -------------------------------------------------------------------------
    // Bus outputs of the current cycle
    // -------------------------------------------------------------------------
    function void bus(input bcast_t bc, output logic [NREG-1:0] req,
                      output word_t [NREG-1:0] word);
      req  = '0;
      word = '0;
      for (int r = 0; r < NREG; r++) begin
        for (int i = 0; i < NENT; i++) begin
          if (entry_req(ent[r][i], bc)) begin
            req[r]  = 1'b1;
            word[r] = word_of(ent[r][i]);
          end
        end
      end
      for (int e = 0; e < NPOOL; e++) begin
        if (entry_req(pool[e], bc)) begin
          req[pool[e].region]  = 1'b1;
          word[pool[e].region] = word_of(pool[e]);
        end
      end
    endfunction

    function logic [7:0][7:0] inj_out();
      logic [7:0][7:0] v;
      for (int r = 0; r < NREG; r++) begin
        for (int p = 0; p < NPIX; p++) begin
          v[2*(r%4)+p/2][2*(r/4)+p%2] = inj[r][p];
        end
      end
      return v;
    endfunction

    // -------------------------------------------------------------------------
    // One clk_bx edge
    // -------------------------------------------------------------------------
    function void step(input logic [7:0][7:0] disc, input logic [7:0][7:0][FT_MAX-1:0] ft,
                       input logic [TS_W-1:0] ts, input bcast_t bc, input pcfg_req_t pc,
                       input logic [NREG-1:0] gnt);
      bit        [3:0] lead     [       NREG];
      bit              full     [       NREG];
      bit              want     [       NREG];
      bit              ok       [       NREG];
      int              pidx     [       NREG];
      bit              alias_hit[       NREG];
      bit        [3:0] dec_map  [       NREG];
      int              cnt_acc  [DC_PER_CORE];
      int              cnt_full [DC_PER_CORE];
      int              cnt_alias[DC_PER_CORE];
      int              cnt_purge[DC_PER_CORE];
      int              cnt_flush[DC_PER_CORE];
      bit              lvl      [       NREG] [NPIX];
      bit              done     [       NREG] [NPIX];
      int              tval     [       NREG] [NPIX];
      entry_t          ent_n    [       NREG] [NENT];
      entry_t          pool_n   [      NPOOL];
      int              nwant;
      int              free_list[          $];
      pcfg_rsp_t       rsp_n    [DC_PER_CORE];
      bc_trig_t        t;
      bc_guard_t       g;

      t = bc.trig;
      g = bc.guard;

      for (int s = 0; s < DC_PER_CORE; s++) begin
        cnt_acc[s]   = 0;
        cnt_full[s]  = 0;
        cnt_alias[s] = 0;
        cnt_purge[s] = 0;
        cnt_flush[s] = 0;
      end

      // Edges, ToT completion and fullness
      for (int r = 0; r < NREG; r++) begin
        lead[r]      = lead_map(r);
        full[r]      = region_full(r);
        want[r]      = (lead[r] != 0) && full[r];
        dec_map[r]   = 0;
        alias_hit[r] = 0;
        for (int p = 0; p < NPIX; p++) begin
          lvl[r][p]  = level(r, p);
          done[r][p] = count[r][p] != 0 && (!lvl[r][p] || count[r][p] == 14);
          tval[r][p] = lvl[r][p] ? 15 : count[r][p];
        end
      end

      // Pool places, lowest region first into the lowest free entry
      for (int e = 0; e < NPOOL; e++) begin
        if (pool[e].state == FREE) free_list.push_back(e);
      end
      nwant = 0;
      for (int r = 0; r < NREG; r++) begin
        ok[r]   = 0;
        pidx[r] = 0;
        if (want[r]) begin
          if (nwant < free_list.size()) begin
            ok[r]   = 1;
            pidx[r] = free_list[nwant];
          end
          nwant++;
        end
      end
      if (nwant > 1 && free_list.size() > 1) cov.multi_pool++;

      // Alias check against triggered entries of the region and its pool entries
      for (int r = 0; r < NREG; r++) begin
        for (int i = 0; i < NENT; i++) begin
          if (ent[r][i].state == TRIG && ent[r][i].key == int'(t.dec_key)) alias_hit[r] = 1;
        end
      end
      for (int e = 0; e < NPOOL; e++) begin
        if (pool[e].state == TRIG && pool[e].key == int'(t.dec_key)) alias_hit[pool[e].region] = 1;
      end

      // Entries of regions and pool
      ent_n  = ent;
      pool_n = pool;
      for (int r = 0; r < NREG; r++) begin
        for (int i = 0; i < NENT; i++) begin
          entry_update(ent[r][i], ent_n[r][i], r, bc, gnt[r], alias_hit[r], dec_map[r],
                       cnt_alias[r/4], cnt_purge[r/4], cnt_flush[r/4], lvl[r]);
        end
      end
      for (int e = 0; e < NPOOL; e++) begin
        if (pool[e].state != FREE) begin
          entry_update(pool[e], pool_n[e], pool[e].region, bc, gnt[pool[e].region],
                       alias_hit[pool[e].region], dec_map[pool[e].region],
                       cnt_alias[pool[e].region/4], cnt_purge[pool[e].region/4],
                       cnt_flush[pool[e].region/4], lvl[pool[e].region]);
          if (gnt[pool[e].region] && entry_req(pool[e], bc)) begin
            cov.grants_pool++;
          end
        end
      end

      // ToT writes go to the entry of the hit, while it still holds that pixel
      for (int r = 0; r < NREG; r++) begin
        for (int p = 0; p < NPIX; p++) begin
          if (done[r][p]) begin
            if (tval[r][p] == 15) cov.tot_sat++;
            if (!ptr_pool[r][p]) begin
              ent_n[r][ptr_idx[r][p]].tot[p] = tval[r][p];
            end else begin
              if (pool[ptr_idx[r][p]].state != FREE && pool[ptr_idx[r][p]].region == r
                  && pool[ptr_idx[r][p]].map[p]) begin
                pool_n[ptr_idx[r][p]].tot[p] = tval[r][p];
              end
            end
          end
        end
      end

      // New hits
      for (int r = 0; r < NREG; r++) begin
        int codes[NPIX];
        if (lead[r] != 0) lead_codes(r, lead[r], codes);
        if (lead[r] != 0) begin
          if (!full[r]) begin
            for (int i = 0; i < NENT; i++) begin
              if (ent[r][i].state == FREE) begin
                int tot_keep[NPIX];
                // Region entries keep their ToT fields, the word masks them
                tot_keep = ent_n[r][i].tot;
                ent_n[r][i] = new_entry(ts, lead[r], r, codes);
                ent_n[r][i].tot = tot_keep;
                for (int p = 0; p < NPIX; p++) begin
                  if (lead[r][p]) begin
                    ptr_pool[r][p] = 0;
                    ptr_idx[r][p]  = i;
                  end
                end
                break;
              end
            end
            cov.alloc_region++;
            cnt_acc[r/4] += popc(lead[r]);
          end else if (ok[r]) begin
            pool_n[pidx[r]] = new_entry(ts, lead[r], r, codes);
            foreach (codes[p]) begin
              if (codes[p] != 0) begin
                cov.ft_pool++;
                break;
              end
            end
            for (int p = 0; p < NPIX; p++) begin
              if (lead[r][p]) begin
                ptr_pool[r][p] = 1;
                ptr_idx[r][p]  = pidx[r];
              end
            end
            cov.alloc_pool++;
            cnt_acc[r/4] += popc(lead[r]);
          end else begin
            cov.drop_groups++;
            cnt_full[r/4] += popc(lead[r]);
          end
        end
        for (int p = 0; p < NPIX; p++) begin
          if (lead[r][p]) begin
            count[r][p] = (full[r] && !ok[r]) ? 0 : 1;
          end else if (done[r][p]) begin
            count[r][p] = 0;
          end else if (count[r][p] != 0) begin
            count[r][p]++;
          end
        end
      end

      // Readback of the state before this edge
      for (int s = 0; s < DC_PER_CORE; s++) rsp_n[s] = '0;
      if (pc.valid && pc.op == PCFG_READ) begin
        for (int r = 0; r < NREG; r++) begin
          if ((pc.dc_all || int'(pc.dc) == 4 * ccol + r / 4) && int'(pc.row) == 4 * crow + r % 4)
          begin
            rsp_n[r/4].valid = 1'b1;
            for (int p = 0; p < NPIX; p++) begin
              rsp_n[r/4].cfg.mask[p] = mask[r][p];
              rsp_n[r/4].cfg.inj[p]  = inj[r][p];
              rsp_n[r/4].automask[p] = amask[r][p];
            end
            rsp_n[r/4].hot   = hot[r];
            rsp_n[r/4].stuck = stuck[r];
          end
        end
      end

      // Guard: rate, hot, stuck, auto-mask, configuration
      for (int r = 0; r < NREG; r++) begin
        bit sel;
        bit clr_flag;
        sel = pc.valid && (pc.dc_all || int'(pc.dc) == 4 * ccol + r / 4)
              && (pc.row_all || int'(pc.row) == 4 * crow + r % 4);
        clr_flag = g.flag_clr && int'(g.flag_clr_dc) == 4 * ccol + r / 4
                   && int'(g.flag_clr_row) == 4 * crow + r % 4;
        sample_ft(r, disc, ft);
        guard_step(r, lvl[r], dec_map[r], t.dec_storm, g, sel && pc.op == PCFG_WRITE,
                   sel && pc.op == PCFG_CLR_AUTO, pc.data, clr_flag, disc);
      end
      ent = ent_n;
      pool = pool_n;
      rsp = rsp_n;

      // Count pipeline
      st_out = st1;
      for (int s = 0; s < DC_PER_CORE; s++) begin
        st1[s].accepted   = 5'(cnt_acc[s]);
        st1[s].drop_full  = 5'(cnt_full[s]);
        st1[s].drop_alias = 5'(cnt_alias[s]);
        st1[s].drop_purge = 5'(cnt_purge[s]);
        st1[s].drop_flush = 8'(cnt_flush[s]);
      end
    endfunction

    static function entry_t new_entry(logic [TS_W-1:0] ts, bit [3:0] map, int r, int codes[NPIX]);
      entry_t en;
      en.state  = WAIT;
      en.key    = int'(ts);
      en.map    = map;
      en.tot    = '{default: 0};
      en.ft     = codes;
      en.nm1    = 0;
      en.served = 0;
      en.region = r;
      return en;
    endfunction

    // One entry at one edge, from its state before the edge
    function void entry_update(const ref entry_t cur, ref entry_t nxt, input int r,
                               input bcast_t bc, input bit gnt, input bit alias_hit,
                               ref bit [3:0] dec_map, ref int cnt_alias, ref int cnt_purge,
                               ref int cnt_flush, const ref bit lvl[NPIX]);
      bc_trig_t t;
      bit flushed;
      bit decided;
      bit req;
      bit purged;
      t = bc.trig;
      if (cur.state == FREE) return;
      flushed = (t.flush_all) || (t.flush_wait && cur.state == WAIT);
      decided = t.dec_valid && cur.state == WAIT && cur.key == int'(t.dec_ts)
                && !t.flush_wait && !t.flush_all;
      req = entry_req(cur, bc);
      purged = entry_purge(cur, bc);
      if (t.sw_start) nxt.served = 0;
      if (flushed) begin
        nxt.state = FREE;
        cnt_flush += popc(cur.map);
        cov.flushed++;
        return;
      end
      if (decided) begin
        dec_map |= cur.map;
        cov.expire_hit++;
        if (t.dec_keep && !alias_hit) begin
          nxt.state  = TRIG;
          nxt.key    = int'(t.dec_key);
          nxt.nm1    = int'(t.dec_nm1);
          nxt.served = 0;
          cov.keeps++;
          cov.keep_n[t.dec_nm1]++;
        end else begin
          nxt.state = FREE;
          if (t.dec_keep) begin
            cnt_alias += popc(cur.map);
            cov.aliased++;
          end
        end
        return;
      end
      if (cur.state == TRIG && t.purge && cur.key == int'(t.sw_key) && !purged) begin
        cov.purge_skipped++;
      end
      if ((req && gnt) || purged) begin
        if (req && gnt) begin
          nxt.served = 1;
          cov.grants++;
          for (int p = 0; p < NPIX; p++) begin
            if (cur.map[p] && !lvl[p] && (mask[r][p] || amask[r][p])) cov.masked_read++;
          end
        end
        if (purged) begin
          cnt_purge += popc(cur.map);
          cov.purge_reads++;
        end
        if (cur.nm1 == 0) nxt.state = FREE;
        else nxt.nm1 = cur.nm1 - 1;
      end
    endfunction

    function bit all_free();
      for (int r = 0; r < NREG; r++) begin
        for (int i = 0; i < NENT; i++) begin
          if (ent[r][i].state != FREE) return 0;
        end
      end
      for (int e = 0; e < NPOOL; e++) begin
        if (pool[e].state != FREE) return 0;
      end
      return 1;
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // STREAM regions of one core, from the STREAM rules of the region document
  // ---------------------------------------------------------------------------
  localparam int SENT = STR_ENTRIES;
  localparam int READY = 2;
  localparam int AGE_LIMIT = STR_AGE_MAX;

  typedef struct {
    int       state;
    int       ts;
    bit [3:0] map;
    int       tot[NPIX];
    int       ft[NPIX];
    longint   order;
  } sentry_t;

  typedef struct {
    int grants;
    int ready;
    int storm_drops;
    int age_wait;
    int age_ready;
    int full_drops;
    int flushed;
    int tot_sat;
    int ready_before_tot;
    int choice;
  } scover_t;

  class stream_model extends pixel_model;
    int       ptr     [NREG][NPIX];
    sentry_t  ent     [NREG][SENT];
    longint   seq;
    int       cnt_acc  [NREG];
    int       cnt_full [NREG];
    int       cnt_age  [NREG];
    int       cnt_storm[NREG];
    int       cnt_flush[NREG];
    scover_t  cov;

    function new();
      cov = '{default: 0};
      reset();
    endfunction

    function void reset();
      seq = 0;
      reset_pixels();
      for (int r = 0; r < NREG; r++) begin
        for (int p = 0; p < NPIX; p++) begin
          ptr[r][p] = 0;
        end
        cnt_acc[r]   = 0;
        cnt_full[r]  = 0;
        cnt_age[r]   = 0;
        cnt_storm[r] = 0;
        cnt_flush[r] = 0;
        for (int i = 0; i < SENT; i++) begin
          ent[r][i].state = FREE;
          ent[r][i].ts    = 0;
          ent[r][i].map   = 0;
          ent[r][i].tot   = '{default: 0};
          ent[r][i].ft    = '{default: 0};
          ent[r][i].order = 0;
        end
      end
    endfunction

    static function int age(int now, int ts);
      return (now - ts) & ((1 << TS_W) - 1);
    endfunction

    // A pixel of the hit map whose ToT still runs for this entry
    function bit tot_running(int r, int i);
      for (int p = 0; p < NPIX; p++) begin
        if (ent[r][i].map[p] && count[r][p] != 0 && ptr[r][p] == i) return 1;
      end
      return 0;
    endfunction

    function bit requests(int r, int i, int now, bc_trig_t t);
      return ent[r][i].state == READY && !tot_running(r, i) && age(now, ent[r][i].ts) != AGE_LIMIT
             && !t.flush_all;
    endfunction

    // Oldest requesting entry of a region, or -1
    function int shown(int r, int now, bc_trig_t t);
      int pick;
      int n;
      pick = -1;
      n = 0;
      for (int i = 0; i < SENT; i++) begin
        if (requests(r, i, now, t)) begin
          n++;
          if (pick < 0 || ent[r][i].order < ent[r][pick].order) pick = i;
        end
      end
      if (n > 1) cov.choice++;
      return pick;
    endfunction

    function void bus(input int now, input bc_trig_t t, output logic [NREG-1:0] req,
                      output logic [NREG-1:0][TS_W+WORD_W-1:0] word);
      req  = '0;
      word = '0;
      for (int r = 0; r < NREG; r++) begin
        int i;
        i = shown(r, now, t);
        if (i >= 0) begin
          req[r] = 1'b1;
          word[r][TS_W+WORD_W-1:WORD_W] = TS_W'(ent[r][i].ts);
          word[r][WORD_W-1-:NPIX] = ent[r][i].map;
          for (int p = 0; p < NPIX; p++) begin
            word[r][FT_FIELD_W+TOT_W*p+:TOT_W] = ent[r][i].map[p] ? TOT_W'(ent[r][i].tot[p]) : '0;
            word[r][FT_MAX*p+:FT_MAX] = ent[r][i].map[p] ? FT_MAX'(ent[r][i].ft[p]) : '0;
          end
        end
      end
    endfunction

    function bit all_free();
      for (int r = 0; r < NREG; r++) begin
        for (int i = 0; i < SENT; i++) begin
          if (ent[r][i].state != FREE) return 0;
        end
      end
      return 1;
    endfunction

    // One clk_bx edge. Configuration acts per region: write, auto-mask clear
    // and flag clear.
    function void step(input logic [7:0][7:0] disc, input logic [7:0][7:0][FT_MAX-1:0] ft,
                       input int now, input bcast_t bc,
                       input logic [NREG-1:0] cfg_wr, input logic [NREG-1:0] clr_auto,
                       input pix_cfg_t cfg_data, input logic [NREG-1:0] flag_clr,
                       input logic [NREG-1:0] gnt);
      bc_trig_t  t;
      bc_guard_t g;
      t = bc.trig;
      g = bc.guard;
      for (int r = 0; r < NREG; r++) begin
        bit      [3:0] lead;
        bit      [3:0] dec_map;
        bit            full;
        bit            lvl      [NPIX];
        bit            done     [NPIX];
        int            tval     [NPIX];
        sentry_t       nxt      [SENT];
        int            pick;
        int            free_at;

        lead    = 0;
        dec_map = 0;
        for (int p = 0; p < NPIX; p++) begin
          lvl[p]  = level(r, p);
          lead[p] = lvl[p] & ~level_r[r][p];
          done[p] = count[r][p] != 0 && (!lvl[p] || count[r][p] == 14);
          tval[p] = lvl[p] ? 15 : count[r][p];
        end
        free_at = -1;
        for (int i = SENT - 1; i >= 0; i--) begin
          if (ent[r][i].state == FREE) free_at = i;
        end
        full = free_at < 0;
        pick = shown(r, now, t);
        cnt_acc[r]   = 0;
        cnt_full[r]  = 0;
        cnt_age[r]   = 0;
        cnt_storm[r] = 0;
        cnt_flush[r] = 0;

        // Entries, from their state before the edge
        nxt = ent[r];
        for (int i = 0; i < SENT; i++) begin
          if (ent[r][i].state == FREE) continue;
          if (ent[r][i].state == READY && tot_running(r, i)) cov.ready_before_tot++;
          if (t.flush_all) begin
            nxt[i].state = FREE;
            cnt_flush[r] += popc(ent[r][i].map);
            cov.flushed++;
          end else if (age(now, ent[r][i].ts) == AGE_LIMIT) begin
            nxt[i].state = FREE;
            cnt_age[r] += popc(ent[r][i].map);
            if (ent[r][i].state == WAIT) cov.age_wait++;
            else cov.age_ready++;
          end else if (ent[r][i].state == WAIT && t.dec_valid && ent[r][i].ts == int'(t.dec_ts)) begin
            dec_map |= ent[r][i].map;
            if (t.dec_storm) begin
              nxt[i].state = FREE;
              cnt_storm[r] += popc(ent[r][i].map);
              cov.storm_drops++;
            end else begin
              nxt[i].state = READY;
              cov.ready++;
            end
          end else if (i == pick && gnt[r]) begin
            nxt[i].state = FREE;
            cov.grants++;
          end
        end

        // ToT writes land in the entry of the hit, fields outside a new map
        // are never shown
        for (int p = 0; p < NPIX; p++) begin
          if (done[p]) begin
            nxt[ptr[r][p]].tot[p] = tval[p];
            if (tval[p] == 15) cov.tot_sat++;
          end
        end

        // New group
        if (lead != 0) begin
          int codes[NPIX];
          lead_codes(r, lead, codes);
          if (!full) begin
            nxt[free_at].state = WAIT;
            nxt[free_at].ts    = now;
            nxt[free_at].map   = lead;
            nxt[free_at].ft    = codes;
            nxt[free_at].order = seq++;
            cnt_acc[r] += popc(lead);
          end else begin
            cnt_full[r] += popc(lead);
            cov.full_drops++;
          end
        end
        for (int p = 0; p < NPIX; p++) begin
          if (lead[p]) begin
            count[r][p] = full ? 0 : 1;
            if (!full) ptr[r][p] = free_at;
          end else if (done[p]) begin
            count[r][p] = 0;
          end else if (count[r][p] != 0) begin
            count[r][p]++;
          end
        end
        ent[r] = nxt;

        sample_ft(r, disc, ft);
        guard_step(r, lvl, dec_map, t.dec_storm, g, cfg_wr[r], clr_auto[r], cfg_data, flag_clr[r], disc);
      end
    endfunction
  endclass

endpackage
