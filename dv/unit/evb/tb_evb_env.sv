// =============================================================================
// tb_evb_env.sv : stimulus, model and checks for one erc_evb
// =============================================================================

module tb_evb_env #(
    parameter int unsigned N_DC    = 8,
    parameter int unsigned ENV     = 0,
    parameter int unsigned FT_BITS = 3
) (
    input  logic clk,
    output logic o_done,
    output int   o_checks
);

  import erc_pkg::*;

  // ===========================================================================
  // Types and settings
  // ===========================================================================
  typedef struct {
    eoc_item_t item;
    int        sweep;
    bit        wait_abort;
  } dc_item_t;

  typedef struct {
    evq_entry_t entry;
    tag_flags_t tflags;
    bit         burst;
  } event_t;

  localparam int unsigned TIMEOUT = 30;

  int seed = 1;
  int gap = 20;
  int limit = 0;
  int n_events = 150;
  int checks = 0;

  int unsigned rng;

  function automatic int rnd(int n);
    rng ^= rng << 13;
    rng ^= rng >> 17;
    rng ^= rng << 5;
    return int'(rng % n);
  endfunction

  // ===========================================================================
  // DUT
  // ===========================================================================
  logic                      rst_n;
  logic                      bx_stb;
  eoc_item_t  [    N_DC-1:0] eoc_item;
  logic       [    N_DC-1:0] eoc_valid;
  logic       [    N_DC-1:0] eoc_ready;
  evq_entry_t                evq;
  logic                      evq_valid;
  logic                      evq_pop;
  logic       [   TAG_W-1:0] flag_tag;
  tag_flags_t                tag_flags;
  logic                      tag_free;
  logic                      abort;
  logic       [   SEQ_W-1:0] abort_seq;
  logic       [EV_CNT_W-1:0] hit_limit;
  evb_item_t                 out_item;
  logic                      out_valid;
  logic                      out_ready;
  evb_stat_t                 stat;

  erc_evb #(
      .N_DC   (N_DC),
      .FT_BITS(FT_BITS)
  ) u_dut (
      .i_clk      (clk),
      .i_rst_n    (rst_n),
      .i_bx_stb   (bx_stb),
      .i_eoc_item (eoc_item),
      .i_eoc_valid(eoc_valid),
      .o_eoc_ready(eoc_ready),
      .i_evq      (evq),
      .i_evq_valid(evq_valid),
      .o_evq_pop  (evq_pop),
      .o_flag_tag (flag_tag),
      .i_tag_flags(tag_flags),
      .o_tag_free (tag_free),
      .o_abort    (abort),
      .o_abort_seq(abort_seq),
      .i_hit_limit(hit_limit),
      .i_timeout  (16'(TIMEOUT)),
      .i_cnt_clear(1'b0),
      .o_item     (out_item),
      .o_valid    (out_valid),
      .i_ready    (out_ready),
      .o_stat     (stat)
  );

  // ===========================================================================
  // Stimulus and expected items
  // ===========================================================================
  event_t    events           [   $];
  dc_item_t  dcq              [N_DC] [$];
  evb_item_t exp_q            [   $];
  int        sweep_seq        [   $];
  int        stuck_sweeps     [   $];
  int        n_sweeps = 0;
  int        n_accepted = 0;
  int        n_trunc = 0;
  int        n_timeouts = 0;
  int        n_ft = 0;
  int        burst_first = -1;
  int        burst_last = -1;
  int        burst_hits = 0;

  function automatic void add_event(input bit burst);
    event_t     ev;
    evb_item_t  it;
    evt_flags_t fl;
    int         hits = 0;
    int         dropped = 0;
    bit         timed_out = 0;
    bit         tag_aborted = 0;
    int         stuck_at = -1;

    ev.entry          = '0;
    ev.burst          = burst;
    ev.entry.accepted = burst || (rnd(10) != 0);
    if (!ev.entry.accepted) begin
      if (rnd(2) == 0) ev.entry.rej_spacing = 1'b1;
      else ev.entry.rej_capacity = 1'b1;
    end
    ev.entry.tag      = TAG_W'(n_accepted);
    ev.entry.label    = 8'(rnd(256));
    ev.entry.bcid     = 12'(rnd(4096));
    ev.entry.bcid_err = (rnd(12) == 0);
    ev.entry.trig_cnt = 16'(rnd(65536));
    ev.entry.window   = burst ? 4'd1 : 4'(1 + ((rnd(3) == 0) ? rnd(8) : rnd(2)));
    ev.entry.evq_lost = (rnd(10) == 0) ? 16'(1 + rnd(100)) : 16'd0;
    ev.tflags         = tag_flags_t'(rnd(1 << $bits(tag_flags_t)));
    if (rnd(2) == 0) ev.tflags = '0;

    fl              = '0;
    fl.bcid_err     = ev.entry.bcid_err;
    fl.rej_spacing  = ev.entry.rej_spacing;
    fl.rej_capacity = ev.entry.rej_capacity;
    fl.evq_ovf      = (ev.entry.evq_lost != 0);
    if (ev.entry.accepted) begin
      fl.cmd_slip  = ev.tflags.cmd_slip;
      fl.hist_lost = ev.tflags.hist_lost;
      fl.hits_lost = ev.tflags.hits_lost;
      fl.storm     = ev.tflags.storm;
    end

    it          = '0;
    it.kind     = ITEM_START;
    it.label    = ev.entry.label;
    it.bcid     = ev.entry.bcid;
    it.trig_cnt = ev.entry.trig_cnt;
    it.flags    = fl;
    exp_q.push_back(it);

    // One sweep per window crossing, one DC possibly stuck
    if (ev.entry.accepted) begin
      n_accepted++;
      if (!burst && rnd(8) == 0) stuck_at = rnd(int'(ev.entry.window));
      for (int w = 0; w < int'(ev.entry.window); w++) begin
        dc_item_t sw                                          [$];
        int       s = n_sweeps;
        int       stuck_dc = (w == stuck_at) ? rnd(N_DC) : -1;
        int       keep = rnd(3);
        dc_item_t merged                                      [$];
        int       fwd = 0;
        n_sweeps++;
        if (w == stuck_at) begin
          timed_out = 1;
          stuck_sweeps.push_back(s);
        end
        it       = '0;
        it.kind  = ITEM_FRAME;
        it.frame = 3'(w);
        exp_q.push_back(it);
        for (int d = 0; d < N_DC; d++) begin
          int       n = burst ? 8 : ((rnd(2) == 0) ? 0 : rnd(5));
          int       rows                                         [$];
          int       mdrop = (rnd(5) == 0) ? 1 + rnd(50) : 0;
          dc_item_t di;
          bit       col_ovf = (rnd(20) == 0);
          for (int i = 0; i < n; i++) rows.push_back(rnd(4 * 48));
          // core row order, random order inside a core
          for (int i = 1; i < rows.size(); i++) begin
            for (int j = i; j > 0 && (rows[j] >> 2) < (rows[j-1] >> 2); j--) begin
              int t = rows[j];
              rows[j]   = rows[j-1];
              rows[j-1] = t;
            end
          end
          for (int i = 0; i < rows.size(); i++) begin
            di.item        = '0;
            di.item.seq    = SEQ_W'(s + 1);
            di.item.row    = ROW_W'(rows[i]);
            di.item.hitmap = 4'(1 + rnd(15));
            di.item.tot    = 16'(rnd(65536));
            for (int p = 0; p < PIX_PER_REGION; p++) begin
              if (di.item.hitmap[p]) di.item.ft[p*FT_MAX+:FT_MAX] = FT_MAX'(rnd(1 << FT_MAX));
            end
            di.sweep       = s;
            di.wait_abort  = 0;
            // purged after an abort: counted in the marker, never sent
            if (tag_aborted || (d == stuck_dc && i >= keep)) begin
              mdrop += int'(popcount4(di.item.hitmap));
            end else begin
              dcq[d].push_back(di);
              di.item.dropped = DC_CNT_W'(d);
              merged.push_back(di);
            end
          end
          di.item         = '0;
          di.item.marker  = 1'b1;
          di.item.seq     = SEQ_W'(s + 1);
          di.item.dropped = DC_CNT_W'(mdrop);
          di.item.col_ovf = col_ovf;
          di.sweep        = s;
          di.wait_abort   = (d == stuck_dc);
          dcq[d].push_back(di);
          dropped += mdrop;
          fl.col_ovf |= col_ovf;
        end
        if (w == stuck_at) tag_aborted = 1;

        // Expected order: core column, core row, DC, stable inside a DC
        for (int i = 1; i < merged.size(); i++) begin
          for (int j = i; j > 0; j--) begin
            int dj = int'(merged[j].item.dropped);
            int dk = int'(merged[j-1].item.dropped);
            int kj = ((dj / 4) * 64 + (merged[j].item.row / 4)) * 4 + dj % 4;
            int kk = ((dk / 4) * 64 + (merged[j-1].item.row / 4)) * 4 + dk % 4;
            if (kj < kk) begin
              dc_item_t t = merged[j];
              merged[j]   = merged[j-1];
              merged[j-1] = t;
            end else begin
              break;
            end
          end
        end
        foreach (merged[i]) begin
          int d = int'(merged[i].item.dropped);
          int pc = int'(popcount4(merged[i].item.hitmap));
          if (hits + pc <= limit) begin
            it             = '0;
            it.kind        = ITEM_HIT;
            it.ccol        = CCOL_W'(d / 4);
            it.crow        = CROW_W'(merged[i].item.row / 4);
            it.dc_in_core  = 2'(d % 4);
            it.row_in_core = merged[i].item.row[1:0];
            it.hitmap      = merged[i].item.hitmap;
            it.tot         = merged[i].item.tot;
            for (int p = 0; p < PIX_PER_REGION; p++) begin
              it.ft[p*FT_MAX+:FT_MAX] = merged[i].item.ft[p*FT_MAX+:FT_MAX] & FT_MAX'((1 << FT_BITS) - 1);
            end
            if (it.ft != '0) n_ft++;
            exp_q.push_back(it);
            hits += pc;
            fwd++;
          end else begin
            dropped += pc;
            fl.trunc = 1'b1;
          end
        end
        if (burst) burst_hits = merged.size();
      end
    end
    fl.timeout  = timed_out;

    it          = '0;
    it.kind     = ITEM_END;
    it.hits     = 16'(hits);
    it.dropped  = 16'(dropped);
    it.evq_lost = ev.entry.evq_lost;
    it.flags    = fl;
    exp_q.push_back(it);
    n_trunc += int'(fl.trunc);
    n_timeouts += int'(fl.timeout);
    events.push_back(ev);
  endfunction

  function automatic string item_str(input evb_item_t it);
    unique case (it.kind)
      ITEM_START:
      return $sformatf(
          "START label %0d bcid %0d trig %0d flags %03x", it.label, it.bcid, it.trig_cnt, it.flags
      );
      ITEM_FRAME: return $sformatf("FRAME %0d", it.frame);
      ITEM_HIT:
      return $sformatf(
          "HIT ccol %0d crow %0d dc %0d row %0d map %x tot %x ft %x",
          it.ccol,
          it.crow,
          it.dc_in_core,
          it.row_in_core,
          it.hitmap,
          it.tot,
          it.ft
      );
      default:
      return $sformatf(
          "END hits %0d dropped %0d evq_lost %0d flags %03x",
          it.hits,
          it.dropped,
          it.evq_lost,
          it.flags
      );
    endcase
  endfunction

  // ===========================================================================
  // Event queue, tag flags and crossing strobe
  // ===========================================================================
  int         ev_idx = 0;
  tag_flags_t flag_tbl     [TAGS_MAX];
  bit         in_burst = 0;

  always @(posedge clk) begin
    tag_flags <= flag_tbl[flag_tag];
    if (rst_n && evq_pop) begin
      if (!evq_valid) $fatal(1, "FAIL env %0d pop of an empty event queue", ENV);
      flag_tbl[events[ev_idx].entry.tag] = events[ev_idx].tflags;
      in_burst = events[ev_idx].burst;
      ev_idx++;
    end
  end

  always @(negedge clk) begin
    bx_stb    <= (cycle_cnt % 10 == 0);
    evq_valid <= (ev_idx < events.size()) && (rnd(100) >= gap / 2);
    evq       <= (ev_idx < events.size()) ? events[ev_idx].entry : '0;
  end

  // ===========================================================================
  // Column drivers
  // ===========================================================================
  int ptr[N_DC];
  int markers_sent[int];
  bit aborted[int];
  bit taken[N_DC];
  int slow[N_DC];
  int cycle_cnt = 0;

  always @(posedge clk) begin
    cycle_cnt <= cycle_cnt + 1;
    for (int d = 0; d < N_DC; d++) begin
      taken[d] = rst_n && eoc_valid[d] && eoc_ready[d];
      if (taken[d]) begin
        if (dcq[d][ptr[d]].item.marker) begin
          markers_sent[dcq[d][ptr[d]].sweep] = markers_sent[dcq[d][ptr[d]].sweep] + 1;
        end
        ptr[d] = ptr[d] + 1;
      end
    end
  end

  always @(negedge clk) begin
    for (int d = 0; d < N_DC; d++) begin
      if (!eoc_valid[d] || taken[d]) begin
        bit       go;
        dc_item_t di;
        int       s;
        go = 0;
        if (rst_n && ptr[d] < dcq[d].size()) begin
          di = dcq[d][ptr[d]];
          s = di.sweep;
          go = (s == 0 || (markers_sent.exists(s - 1) && markers_sent[s-1] == N_DC)) &&
              (!di.wait_abort || aborted.exists(s)) && (in_burst || rnd(100) >= slow[d]);
        end
        eoc_valid[d] <= go;
        eoc_item[d]  <= go ? dcq[d][ptr[d]].item : '0;
      end
    end
  end

  // ===========================================================================
  // Aborts
  // ===========================================================================
  int n_aborts = 0;

  always @(posedge clk) begin
    if (rst_n && abort) begin
      bit found;
      found = 0;
      foreach (stuck_sweeps[i]) begin
        if (SEQ_W'(stuck_sweeps[i] + 1) == abort_seq && !aborted.exists(stuck_sweeps[i])) begin
          aborted[stuck_sweeps[i]] = 1;
          found = 1;
          break;
        end
      end
      if (!found) $fatal(1, "FAIL env %0d abort of sweep %0d, which is not stuck", ENV, abort_seq);
      n_aborts++;
      checks++;
    end
  end

  // ===========================================================================
  // Output monitor
  // ===========================================================================
  int out_idx = 0;
  int ends_accepted = 0;
  int tag_frees = 0;
  bit free_due = 0;
  int ev_out = 0;

  always @(negedge clk) begin
    out_ready <= in_burst || (rnd(100) >= gap);
  end

  // Root entries of the burst sweep, taken from the tree
  always @(posedge clk) begin
    if (rst_n && in_burst && u_dut.root_pop && !u_dut.root.marker) begin
      if (burst_first < 0) burst_first = cycle_cnt;
      burst_last = cycle_cnt;
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      if (tag_free !== free_due) begin
        $fatal(1, "FAIL env %0d tag_free %0b, expected %0b at cycle %0d", ENV, tag_free, free_due,
               cycle_cnt);
      end
      free_due = 0;
      if (tag_free) begin
        tag_frees++;
        checks++;
      end
    end
    if (rst_n && out_valid && out_ready) begin
      evb_item_t e;
      evb_item_t g;
      bit        ok;
      g = out_item;
      if (out_idx >= exp_q.size()) $fatal(1, "FAIL env %0d extra item %s", ENV, item_str(g));
      e  = exp_q[out_idx];
      ok = (g.kind == e.kind);
      if (ok) begin
        unique case (e.kind)
          ITEM_START:
          ok = g.label == e.label && g.bcid == e.bcid && g.trig_cnt == e.trig_cnt
                           && g.flags == e.flags;
          ITEM_FRAME: ok = g.frame == e.frame;
          ITEM_HIT:
          ok = g.ccol == e.ccol && g.crow == e.crow && g.dc_in_core == e.dc_in_core
                           && g.row_in_core == e.row_in_core && g.hitmap == e.hitmap
                           && g.tot == e.tot && g.ft == e.ft;
          default:
          ok = g.hits == e.hits && g.dropped == e.dropped
                           && g.evq_lost == e.evq_lost && g.flags == e.flags;
        endcase
      end
      if (!ok) begin
        $fatal(1, "FAIL env %0d item %0d (event %0d): expected %s, got %s", ENV, out_idx, ev_out,
               item_str(e), item_str(g));
      end
      if (g.kind == ITEM_END) begin
        if (events[ev_out].entry.accepted) free_due = 1;
        ev_out++;
      end
      out_idx++;
      checks++;
    end
  end

  // ===========================================================================
  // Sequence
  // ===========================================================================
  initial begin
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("gap=%d", gap));
    void'($value$plusargs("events=%d", n_events));
    rng = 32'h9E37_79B9 ^ (32'(seed) * 32'd2654435761) ^ (32'(ENV) << 16);
    if (rng == 0) rng = 1;
    limit = (ENV == 0) ? 4 + rnd(40) : 150;
    if (ENV == 0) void'($value$plusargs("limit=%d", limit));
    o_done    = 1'b0;
    o_checks  = 0;
    rst_n     = 1'b0;
    hit_limit = 16'(limit);
    out_ready = 1'b0;
    eoc_valid = '0;
    eoc_item  = '0;
    for (int d = 0; d < N_DC; d++) begin
      ptr[d]   = 0;
      taken[d] = 0;
      slow[d]  = (d % 5 == 2) ? 80 : rnd(40);
    end

    for (int e = 0; e < n_events; e++) begin
      add_event(e == n_events / 2);
    end

    repeat (10) @(posedge clk);
    rst_n = 1'b1;

    wait (out_idx == exp_q.size());
    repeat (20) @(posedge clk);

    if (n_aborts != stuck_sweeps.size()) begin
      $fatal(1, "FAIL env %0d %0d aborts for %0d stuck sweeps", ENV, n_aborts, stuck_sweeps.size());
    end
    if (tag_frees != n_accepted) begin
      $fatal(1, "FAIL env %0d %0d tag frees for %0d accepted events", ENV, tag_frees, n_accepted);
    end
    if (stat.events != 32'(n_events)) begin
      $fatal(1, "FAIL env %0d event counter %0d, expected %0d", ENV, stat.events, n_events);
    end
    if (stat.truncated != 16'(n_trunc) || stat.timeouts != 16'(n_timeouts)) begin
      $fatal(1, "FAIL env %0d %0d truncated and %0d timed out events counted, expected %0d and %0d",
             ENV, stat.truncated, stat.timeouts, n_trunc, n_timeouts);
    end
    checks += 4;

    if (n_ft == 0) $fatal(1, "FAIL env %0d no hit item with fine time", ENV);

    // The burst sweep must leave at one entry per cycle
    if (burst_last - burst_first + 1 > burst_hits + burst_hits / 20 + 4) begin
      $fatal(1, "FAIL env %0d burst of %0d root entries took %0d cycles", ENV, burst_hits,
             burst_last - burst_first + 1);
    end
    checks++;
    $display(
        "env %0d N_DC %0d: %0d events, %0d sweeps, %0d aborts, %0d truncated, %0d hits with fine time of %0d bits, burst %0d entries in %0d cycles",
        ENV, N_DC, n_events, n_sweeps, n_aborts, stat.truncated, n_ft, FT_BITS, burst_hits,
        burst_last - burst_first + 1);
    o_checks = checks;
    o_done   = 1'b1;
  end

endmodule
