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
      if (item.marker) begin
        assert (CNT_W'(out_hits_r + CNT_W'(item.dropped)) == in_hits_r);
        if (item.dropped == '0) begin
          assert (out_words_r == in_words_r);
        end
      end
    end
  end
`endif

endmodule
