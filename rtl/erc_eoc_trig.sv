// =============================================================================
// erc_eoc_trig.sv : TRIG end-of-column buffer with sweep markers
// =============================================================================

module erc_eoc_trig
  import erc_pkg::*;
#(
  parameter int unsigned DEPTH   = EOC_DEPTH,
  parameter int unsigned FT_BITS = FT_MAX
) (
  input  logic                       i_clk,
  input  logic                       i_rst_n,
  input  logic                       i_bx_stb,
  // The status and readback fields of the foot go to the guard and the
  // configuration unit. The sweep tag is not needed because the sweeps of a
  // tag are consecutive and the first one is marked. The EOC keeps no
  // register-visible counter, so the counter clear is not used.
  /* verilator lint_off UNUSEDSIGNAL */
  input  dc_foot_t                   i_foot,
  input  sweep_desc_t                i_sweep,
  input  logic                       i_cnt_clear,
  /* verilator lint_on UNUSEDSIGNAL */
  input  logic        [DC_CNT_W-1:0] i_col_limit,
  output logic        [EOC_FREE_W-1:0] o_free,
  output logic        [   SEQ_W-1:0] o_done_seq,
  output eoc_item_t                  o_item,
  output logic                       o_valid,
  input  logic                       i_ready
);

  localparam int unsigned OCC_W = $clog2(DEPTH) + 2;
  localparam int unsigned ITEM_W = $bits(eoc_item_t);
  localparam logic [FT_FIELD_W-1:0] FT_KEEP = {PIX_PER_REGION{FT_MAX'((1 << FT_BITS) - 1)}};

  // ---------------------------------------------------------------------------
  // Sweep state
  // ---------------------------------------------------------------------------
  logic [               SEQ_W-1:0] cur_seq_r;
  logic                            drain_r;
  logic                            open_r;
  logic [            DC_CNT_W-1:0] tag_hits_r;
  logic                            tag_ovf_r;
  logic [            DC_CNT_W-1:0] dropped_r;

  // ---------------------------------------------------------------------------
  // Foot sample
  // ---------------------------------------------------------------------------
  logic                            sample_stb_r;
  logic                            sample_valid_r;
  logic [               ROW_W-1:0] sample_row_r;
  logic [      PIX_PER_REGION-1:0] sample_hitmap_r;
  logic [PIX_PER_REGION*TOT_W-1:0] sample_tot_r;
  logic [          FT_FIELD_W-1:0] sample_ft_r;
  logic [               SEQ_W-1:0] sample_done_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sample_stb_r   <= 1'b0;
      sample_valid_r <= 1'b0;
    end else begin
      sample_stb_r   <= i_bx_stb;
      sample_valid_r <= i_bx_stb && i_foot.word.valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_bx_stb) begin
      sample_row_r    <= i_foot.word.row;
      sample_hitmap_r <= i_foot.word.hitmap;
      sample_tot_r    <= i_foot.word.tot;
      sample_ft_r     <= i_foot.word.ft & FT_KEEP;
      sample_done_r <= i_foot.done_seq;
    end
  end

  // ---------------------------------------------------------------------------
  // Tag count
  // ---------------------------------------------------------------------------
  logic                            count_valid_r;
  logic                            count_done_r;
  logic [               ROW_W-1:0] count_row_r;
  logic [      PIX_PER_REGION-1:0] count_hitmap_r;
  logic [PIX_PER_REGION*TOT_W-1:0] count_tot_r;
  logic [          FT_FIELD_W-1:0] count_ft_r;
  logic [                     2:0] count_hits_r;
  logic [            DC_CNT_W-1:0] count_sum_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_valid_r <= 1'b0;
      count_done_r  <= 1'b0;
    end else begin
      count_valid_r <= sample_valid_r;
      count_done_r  <= sample_stb_r && open_r && (sample_done_r == cur_seq_r);
    end
  end

  always_ff @(posedge i_clk) begin
    count_row_r    <= sample_row_r;
    count_hitmap_r <= sample_hitmap_r;
    count_tot_r    <= sample_tot_r;
    count_ft_r     <= sample_ft_r;
    count_hits_r <= popcount4(sample_hitmap_r);
    count_sum_r  <= tag_hits_r + DC_CNT_W'(popcount4(sample_hitmap_r));
  end

  // ---------------------------------------------------------------------------
  // Store or drop
  // ---------------------------------------------------------------------------
  logic [   OCC_W-1:0] occ;
  logic                full;
  logic                over_limit;
  logic                store;
  logic                drop;
  logic [DC_CNT_W-1:0] dropped_nxt;
  logic                tag_ovf_nxt;

  logic                marker_pend_r;
  logic [   SEQ_W-1:0] marker_seq_r;
  logic [DC_CNT_W-1:0] marker_dropped_r;
  logic                marker_ovf_r;
  logic                marker_we;

  assign full        = (occ == OCC_W'(DEPTH));
  assign over_limit  = (count_sum_r > i_col_limit);
  assign store       = count_valid_r && !drain_r && !tag_ovf_r && !over_limit && !full;
  assign drop        = count_valid_r && !store;
  assign dropped_nxt = dropped_r + (drop ? DC_CNT_W'(count_hits_r) : '0);
  assign tag_ovf_nxt = tag_ovf_r || (count_valid_r && !drain_r && over_limit);
  assign marker_we   = marker_pend_r && !store && !full;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cur_seq_r     <= '0;
      drain_r       <= 1'b0;
      open_r        <= 1'b0;
      tag_hits_r    <= '0;
      tag_ovf_r     <= 1'b0;
      dropped_r     <= '0;
      marker_pend_r <= 1'b0;
    end else begin
      if (store) begin
        tag_hits_r <= count_sum_r;
      end
      tag_ovf_r <= tag_ovf_nxt;
      dropped_r <= dropped_nxt;

      if (marker_we) begin
        marker_pend_r <= 1'b0;
      end

      if (count_done_r) begin
        open_r        <= 1'b0;
        dropped_r     <= '0;
        marker_pend_r <= 1'b1;
      end

      if (i_sweep.start) begin
        cur_seq_r <= i_sweep.seq;
        drain_r   <= i_sweep.drain;
        open_r    <= 1'b1;
        dropped_r <= '0;
        if (i_sweep.first) begin
          tag_hits_r <= '0;
          tag_ovf_r  <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (count_done_r) begin
      marker_seq_r     <= cur_seq_r;
      marker_dropped_r <= dropped_nxt;
      marker_ovf_r     <= tag_ovf_nxt;
    end
  end

  // ---------------------------------------------------------------------------
  // Buffer
  // ---------------------------------------------------------------------------
  eoc_item_t             wr_item;
  logic      [ITEM_W-1:0] rd_item;

  always_comb begin
    wr_item = '0;
    if (store) begin
      wr_item.seq    = cur_seq_r;
      wr_item.row    = count_row_r;
      wr_item.hitmap = count_hitmap_r;
      wr_item.tot    = count_tot_r;
      wr_item.ft     = count_ft_r;
    end else begin
      wr_item.marker  = 1'b1;
      wr_item.seq     = marker_seq_r;
      wr_item.dropped = marker_dropped_r;
      wr_item.col_ovf = marker_ovf_r;
    end
  end

  erc_eoc_buf #(
    .DEPTH  (DEPTH),
    .WIDTH  (ITEM_W),
    .FT_BITS(FT_BITS)
  ) u_buf (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_we   (store || marker_we),
    .i_wdata(wr_item),
    .o_rdata(rd_item),
    .o_valid(o_valid),
    .i_ready(i_ready),
    .o_occ  (occ)
  );

  assign o_item = eoc_item_t'(rd_item);

  // ---------------------------------------------------------------------------
  // Free places and done
  // ---------------------------------------------------------------------------
  // The free count counts every word the buffer has sampled as stored and a
  // waiting marker as written. The foot subtracts the words it sent since.
  logic [EOC_FREE_W-1:0] free_r;
  logic [     SEQ_W-1:0] done_seq_r;
  logic [     OCC_W-1:0] reserved;

  assign reserved = occ + OCC_W'(marker_pend_r) + OCC_W'(sample_valid_r) + OCC_W'(count_valid_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      free_r     <= '0;
      done_seq_r <= '0;
    end else begin
      if (i_bx_stb) begin
        free_r <= (reserved >= OCC_W'(DEPTH)) ? '0 : EOC_FREE_W'(OCC_W'(DEPTH) - reserved);
      end
      if (marker_we) begin
        done_seq_r <= marker_seq_r;
      end
    end
  end

  assign o_free     = free_r;
  assign o_done_seq = done_seq_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifdef FORMAL
  always_comb begin
    if (i_rst_n && count_valid_r) begin
      assert (!full);
    end
  end
`endif

`ifndef SYNTHESIS
  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_valid_r |-> !full);

  a_word_in_sweep :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_valid_r |-> open_r);

  a_start_closed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_sweep.start |-> (!open_r && !marker_pend_r));

  a_marker_single :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_done_r |-> !marker_pend_r);

  a_free_at_strobe :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$past(
      i_bx_stb
  ) && $past(
      i_rst_n
  ) |-> $stable(
      free_r
  ));
`endif

endmodule
