// =============================================================================
// evb_order_fv.sv : event order and marker count proof
// =============================================================================

module evb_order_fv
  import erc_pkg::*;
(
    input logic                      i_clk,
    input logic                      i_rst_n,
    input logic                      i_bx_stb,
    input eoc_item_t  [         1:0] i_eoc_item,
    input logic       [         1:0] i_eoc_valid,
    input evq_entry_t                i_evq,
    input logic                      i_evq_valid,
    input tag_flags_t                i_tag_flags,
    input logic       [EV_CNT_W-1:0] i_hit_limit,
    input logic       [        15:0] i_timeout,
    input logic                      i_ready
);

  logic      [      1:0] eoc_ready;
  logic                  evq_pop;
  logic      [TAG_W-1:0] flag_tag;
  logic                  tag_free;
  logic                  abort;
  logic      [SEQ_W-1:0] abort_seq;
  evb_item_t             out;
  logic                  out_valid;
  evb_stat_t             stat;

  erc_evb #(
      .N_DC(2)
  ) u_dut (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_bx_stb   (i_bx_stb),
      .i_eoc_item (i_eoc_item),
      .i_eoc_valid(i_eoc_valid),
      .o_eoc_ready(eoc_ready),
      .i_evq      (i_evq),
      .i_evq_valid(i_evq_valid),
      .o_evq_pop  (evq_pop),
      .o_flag_tag (flag_tag),
      .i_tag_flags(i_tag_flags),
      .o_tag_free (tag_free),
      .o_abort    (abort),
      .o_abort_seq(abort_seq),
      .i_hit_limit(i_hit_limit),
      .i_timeout  (i_timeout),
      .i_cnt_clear(1'b0),
      .o_item     (out),
      .o_valid    (out_valid),
      .i_ready    (i_ready)
  );

  // ===========================================================================
  // Auxiliary state
  // ===========================================================================
  // The event queue numbers its entries in the label, so order is visible.
  logic                             init_r = 1'b1;
  logic      [TAG_W+1:0]            popped_r;
  logic      [TAG_W+1:0]            started_r;
  logic                             in_event_r;
  logic                             accepted_r;
  logic      [      1:0][WIN_W-1:0] win_tbl_r;
  logic      [WIN_W-1:0]            window_r;
  logic      [  WIN_W:0]            frames_r;
  logic      [      1:0][SEQ_W-1:0] dc_sweep_r;
  logic      [      1:0]            eoc_wait_r;
  eoc_item_t [      1:0]            eoc_q;
  logic                             evq_wait_r;
  logic                             out_take;

  assign out_take = out_valid && i_ready;

  always_ff @(posedge i_clk) begin
    init_r     <= 1'b0;
    eoc_q      <= i_eoc_item;
    eoc_wait_r <= {2{i_rst_n}} & i_eoc_valid & ~eoc_ready;
    if (!i_rst_n) begin
      popped_r   <= '0;
      started_r  <= '0;
      in_event_r <= 1'b0;
      accepted_r <= 1'b0;
      window_r   <= '0;
      win_tbl_r  <= '0;
      frames_r   <= '0;
      dc_sweep_r <= {2{SEQ_W'(1)}};
    end else begin
      if (evq_pop) begin
        popped_r <= popped_r + 1'b1;
      end
      for (int d = 0; d < 2; d++) begin
        if (i_eoc_valid[d] && eoc_ready[d] && i_eoc_item[d].marker) begin
          dc_sweep_r[d] <= dc_sweep_r[d] + 1'b1;
        end
      end
      if (out_take) begin
        unique case (out.kind)
          ITEM_START: begin
            started_r  <= started_r + 1'b1;
            in_event_r <= 1'b1;
            accepted_r <= !(out.flags.rej_spacing || out.flags.rej_capacity);
            window_r   <= win_tbl_r[out.label[0]];
            frames_r   <= '0;
          end
          ITEM_FRAME: frames_r <= frames_r + 1'b1;
          ITEM_END:   in_event_r <= 1'b0;
          default:    ;
        endcase
      end
      // At most two events are between the queue and the end item
      if (evq_pop) begin
        win_tbl_r[popped_r[0]] <= i_evq.window;
      end
    end
  end

  // ===========================================================================
  // Environment
  // ===========================================================================
  always_comb begin
    assume (init_r == !i_rst_n);
    // Payload that only rides along is held at zero to keep the solver fast.
    assume (i_timeout <= 16'd3 && i_hit_limit <= EV_CNT_W'(7));
    for (int d = 0; d < 2; d++) begin
      assume (i_eoc_item[d].tot == '0 && i_eoc_item[d].ft == '0 && i_eoc_item[d].row[ROW_W-1:3] == '0);
      assume (i_eoc_item[d].dropped == '0 && !i_eoc_item[d].col_ovf);
      if (eoc_wait_r[d]) begin
        assume (i_eoc_valid[d] && (i_eoc_item[d] == eoc_q[d]));
      end
      if (i_eoc_valid[d]) begin
        assume (i_eoc_item[d].seq == dc_sweep_r[d]);
      end
    end
    if (i_evq_valid) begin
      assume (i_evq.label == popped_r);
      assume (i_evq.bcid == '0 && i_evq.trig_cnt == '0 && i_evq.evq_lost == '0);
      assume (i_evq.accepted != (i_evq.rej_spacing || i_evq.rej_capacity));
      assume (!i_evq.accepted || ((i_evq.window >= WIN_W'(1)) && (i_evq.window <= WIN_W'(2))));
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================
  always_comb begin
    if (i_rst_n && !init_r && out_valid) begin
      unique case (out.kind)
        ITEM_START: begin
          assert (!in_event_r);
          assert (out.label == started_r);
        end
        ITEM_END: begin
          assert (in_event_r);
          assert (frames_r == (accepted_r ? {1'b0, window_r} : '0));
        end
        default: begin
          assert (in_event_r && accepted_r);
        end
      endcase
    end
    if (i_rst_n && !init_r) begin
      // A rejected start item can wait in the output buffer while the next
      // entry is taken, so the queue may lead by two.
      assert ((popped_r - started_r) <= (TAG_W + 2)'(2));
    end
  end

endmodule
