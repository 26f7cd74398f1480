// =============================================================================
// dcol_eoc.sv : end-of-column buffer proof harness
// =============================================================================

module dcol_eoc
  import erc_pkg::*;
#(
  parameter int unsigned BUFFER = 4
) (

  input logic                            i_clk,
  input logic                            i_rst_n,
  input logic                            i_start,
  input logic                            i_first,
  input logic                            i_drain,
  input logic                            i_word,
  input logic [               ROW_W-1:0] i_row,
  input logic [      PIX_PER_REGION-1:0] i_hitmap,
  input logic [PIX_PER_REGION*TOT_W-1:0] i_tot,
  input logic                            i_done,
  input logic [            DC_CNT_W-1:0] i_col_limit,
  input logic                            i_ready,
  input logic [               SEQ_W-1:0] i_watch
);

  // Four periphery cycles per crossing is the shortest the buffer pipeline
  // allows. With a buffer of four entries or fewer this keeps the proof small.
  localparam int unsigned PERIOD = 4;
  localparam int unsigned CNT_W = 10;

  logic             init_r = 1'b1;
  logic [SEQ_W-1:0] watch_r;

  always_ff @(posedge i_clk) begin
    init_r  <= 1'b0;
    watch_r <= i_watch;
  end

  // ---------------------------------------------------------------------------
  // Crossing strobe
  // ---------------------------------------------------------------------------
  logic [1:0] phase_r;
  logic       bx_edge;
  logic       bx_stb;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      phase_r <= '0;
    end else begin
      phase_r <= phase_r + 1'b1;
    end
  end

  assign bx_edge = (phase_r == 2'(PERIOD - 1));
  assign bx_stb  = (phase_r == 2'd1);

  // ---------------------------------------------------------------------------
  // Sweep sequencer and matrix side
  // ---------------------------------------------------------------------------
  logic [EOC_FREE_W-1:0]   free;
  logic        [SEQ_W-1:0] done_seq;
  eoc_item_t               item;
  logic                    valid;
  sweep_desc_t             sweep;
  dc_foot_t                foot_r;
  logic        [SEQ_W-1:0] seq_r;
  logic                    open_r;
  logic                    start;
  logic                    place_word;
  logic                    place_done;
  logic [EOC_FREE_W-1:0]   free_edge_r;
  logic                    sent_edge_r;
  logic                    stb_seen_r;
  logic                    armed_r;
  logic                    credit;

  // The foot takes o_free at every edge and subtracts the word on the foot
  // and the word before it. A sweep's first grant uses a count taken after
  // its start, as the broadcast path of the matrix guarantees.
  assign credit     = free_edge_r > EOC_FREE_W'(2'(foot_r.word.valid) + 2'(sent_edge_r));
  assign start      = i_start && !open_r && (done_seq == seq_r) && i_rst_n;
  assign place_word = bx_edge && open_r && armed_r && i_word && credit;
  assign place_done = bx_edge && open_r && armed_r && i_done && !i_word;

  always_comb begin
    sweep       = '0;
    sweep.start = start;
    sweep.seq   = seq_r + 1'b1;
    sweep.first = i_first;
    sweep.drain = i_drain;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      free_edge_r <= '0;
      sent_edge_r <= 1'b0;
      stb_seen_r  <= 1'b0;
      armed_r     <= 1'b0;
    end else begin
      if (bx_stb) begin
        stb_seen_r <= 1'b1;
      end
      if (bx_edge) begin
        free_edge_r <= free;
        sent_edge_r <= foot_r.word.valid;
        armed_r     <= stb_seen_r;
      end
      if (start) begin
        stb_seen_r <= 1'b0;
        armed_r    <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      seq_r  <= '0;
      open_r <= 1'b0;
      foot_r <= '0;
    end else begin
      if (start) begin
        seq_r  <= seq_r + 1'b1;
        open_r <= 1'b1;
      end
      if (bx_edge) begin
        foot_r.word.valid  <= place_word;
        foot_r.word.row    <= i_row;
        foot_r.word.hitmap <= i_hitmap;
        foot_r.word.tot    <= i_tot;
        if (place_done) begin
          foot_r.done_seq <= seq_r;
          open_r          <= 1'b0;
        end
      end
    end
  end

  erc_eoc_trig #(
    .DEPTH(BUFFER)
  ) u_eoc (
    .i_clk      (i_clk),
    .i_rst_n    (i_rst_n),
    .i_bx_stb   (bx_stb),
    .i_foot     (foot_r),
    .i_sweep    (sweep),
    .i_col_limit(i_col_limit),
    .i_cnt_clear(1'b0),
    .o_free     (free),
    .o_done_seq (done_seq),
    .o_item     (item),
    .o_valid    (valid),
    .i_ready    (i_ready)
  );

  // ---------------------------------------------------------------------------
  // Watched sweep: hits in, hits out, marker last
  // ---------------------------------------------------------------------------
  logic [CNT_W-1:0] in_hits_r;
  logic [CNT_W-1:0] in_words_r;
  logic [CNT_W-1:0] out_hits_r;
  logic [CNT_W-1:0] out_words_r;
  logic             marker_seen_r;
  logic             pop;

  assign pop = valid && i_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || (start && sweep.seq == i_watch)) begin
      in_hits_r     <= '0;
      in_words_r    <= '0;
      out_hits_r    <= '0;
      out_words_r   <= '0;
      marker_seen_r <= 1'b0;
    end else begin
      if (place_word && seq_r == i_watch) begin
        in_hits_r  <= in_hits_r + CNT_W'(popcount4(i_hitmap));
        in_words_r <= in_words_r + 1'b1;
      end
      if (pop && item.seq == i_watch) begin
        if (item.marker) begin
          marker_seen_r <= 1'b1;
        end else begin
          out_hits_r  <= out_hits_r + CNT_W'(popcount4(item.hitmap));
          out_words_r <= out_words_r + 1'b1;
        end
      end
    end
  end

`ifdef FORMAL
  always_comb begin
    if (init_r) begin
      assume (!i_rst_n);
    end else begin
      assume (i_rst_n);
    end
    if (!init_r) begin
      assume (i_watch == watch_r);
    end
    // A bus word carries at least one hit. Row and ToT are passed through
    // untouched, so they are held at zero to keep the proof small.
    assume (i_hitmap != '0);
    assume (i_row == '0);
    assume (i_tot == '0);
  end

  always_comb begin
    if (!init_r && i_rst_n && pop && item.seq == i_watch) begin
      // One marker, after every word of its sweep
      assert (!marker_seen_r);
      // The hit and word counts are left to the bounded tasks, because the
      // induction step does not finish with them.
`ifndef ORDER_PROOF
      if (item.marker) begin
        assert (CNT_W'(out_hits_r + CNT_W'(item.dropped)) == in_hits_r);
        if (item.dropped == '0) begin
          assert (out_words_r == in_words_r);
        end
      end
`endif
    end
  end
`endif

  // ---------------------------------------------------------------------------
  // Induction invariants
  // ---------------------------------------------------------------------------
`ifdef ORDER_PROOF
  // Defined by the k-induction tasks only. The items held by the buffer, oldest first: output slots, the read in
  // flight, then the RAM from its read pointer.
  localparam int unsigned ADDR_W = $clog2(BUFFER);
  localparam int unsigned SUM_W = EOC_FREE_W + 2;

  eoc_item_t [BUFFER-1:0] held;
  logic      [BUFFER-1:0] held_valid;
  logic      [BUFFER-1:0] held_watched;
  logic      [ SEQ_W-1:0] held_seq     [BUFFER];
  logic                   closed;
  logic                   foot_waiting;
  logic                   watch_open;
  logic      [ SUM_W-1:0] reserved;

  always_comb begin
    int unsigned ram_index;
    int unsigned markers;

    for (int p = 0; p < BUFFER; p++) begin
      ram_index = p - u_eoc.u_buf.out_cnt_r - u_eoc.u_buf.rd_pend_r;
      if (p < u_eoc.u_buf.out_cnt_r) begin
        held[p] = u_eoc.u_buf.out_q_r[p];
      end else if (p == u_eoc.u_buf.out_cnt_r && u_eoc.u_buf.rd_pend_r) begin
        held[p] = u_eoc.u_buf.u_ram.g_flops.rdata_r;
      end else begin
        held[p] = u_eoc.u_buf.u_ram.g_flops.mem_r[ADDR_W'(u_eoc.u_buf.rd_ptr_r+ram_index)];
      end
      held_valid[p] = (p < u_eoc.u_buf.occ_r);
    end

    // An item's sweep is the current one less the markers from it to the
    // tail. A sweep whose marker has been written counts as one sweep back.
    closed  = !u_eoc.open_r && !u_eoc.marker_pend_r;
    markers = 0;
    for (int p = BUFFER - 1; p >= 0; p--) begin
      if (held_valid[p] && held[p].marker) begin
        markers++;
      end
      held_seq[p]     = seq_r - SEQ_W'(markers) + SEQ_W'(closed);
      held_watched[p] = held_valid[p] && (held[p].seq == i_watch);
    end
  end

  assign foot_waiting = foot_r.word.valid && (phase_r < 2'd2);
  assign watch_open = u_eoc.open_r && (u_eoc.cur_seq_r == i_watch);
  assign reserved     = SUM_W'(u_eoc.u_buf.occ_r) + SUM_W'(u_eoc.sample_valid_r) +
                        SUM_W'(u_eoc.count_valid_r) + SUM_W'(foot_waiting);

  always_comb begin
    if (!init_r && i_rst_n) begin
      // Buffer pointers and counts
      assert (u_eoc.u_buf.occ_r ==
              u_eoc.u_buf.ram_cnt_r + u_eoc.u_buf.rd_pend_r + u_eoc.u_buf.out_cnt_r);
      assert (u_eoc.u_buf.out_cnt_r + u_eoc.u_buf.rd_pend_r <= 2);
      assert (u_eoc.u_buf.ram_cnt_r <= BUFFER);
      assert (ADDR_W'(u_eoc.u_buf.wr_ptr_r - u_eoc.u_buf.rd_ptr_r) ==
              ADDR_W'(u_eoc.u_buf.ram_cnt_r));

      // Foot sample and count stages in step with the crossing
      assert (u_eoc.sample_stb_r == (phase_r == 2'd2));
      assert (u_eoc.sample_valid_r == (phase_r == 2'd2 && foot_r.word.valid));
      assert (u_eoc.count_valid_r == (phase_r == 2'd3 && foot_r.word.valid));
      if (phase_r >= 2'd2) begin
        assert (u_eoc.sample_done_r == foot_r.done_seq);
      end
      if (u_eoc.count_done_r) begin
        assert (phase_r == 2'd3 && !open_r && u_eoc.open_r);
      end
      if (phase_r < 2'd2) begin
        assert (u_eoc.free_r == free_edge_r);
      end else if (u_eoc.free_r != '0) begin
        assert (SUM_W'(u_eoc.free_r) + SUM_W'(u_eoc.u_buf.occ_r) + SUM_W'(u_eoc.marker_pend_r) <=
                SUM_W'(BUFFER));
      end

      // Sweep state of the buffer against the sequencer
      assert (u_eoc.cur_seq_r == seq_r);
      assert (u_eoc.done_seq_r == seq_r - SEQ_W'(!closed));
      assert (foot_r.done_seq == seq_r - SEQ_W'(open_r));
      assert (!open_r || u_eoc.open_r);
      assert (!u_eoc.open_r || !u_eoc.marker_pend_r);
      assert (!u_eoc.marker_pend_r || u_eoc.marker_seq_r == seq_r);
      assert (!foot_r.word.valid || open_r);
      assert (!(u_eoc.sample_valid_r || u_eoc.count_valid_r) || u_eoc.open_r);

      // Held items in sweep order, with every marker after its own words
      for (int p = 0; p < BUFFER; p++) begin
        if (held_valid[p]) begin
          assert (held[p].seq == held_seq[p]);
        end
      end
      if (closed && u_eoc.u_buf.occ_r != '0) begin
        assert (held[u_eoc.u_buf.occ_r-1].marker);
      end

      // Credit: the items held and the words on their way never exceed the
      // buffer. A marker may wait on a full buffer.
      assert (reserved <= SUM_W'(BUFFER));
      if (open_r && armed_r) begin
        assert (reserved + SUM_W'(free_edge_r) <=
                SUM_W'(BUFFER) + SUM_W'(sent_edge_r) + SUM_W'(foot_r.word.valid));
      end

      // Watched sweep: nothing of it is left once its marker is out
      if (marker_seen_r) begin
        assert (held_watched == '0);
        assert (!watch_open);
        assert (!(u_eoc.marker_pend_r && u_eoc.marker_seq_r == i_watch));
      end
    end
  end
`endif

endmodule
