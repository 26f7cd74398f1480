// =============================================================================
// erc_evb.sv : merge tree and event builder
// =============================================================================

module erc_evb
  import erc_pkg::*;
  import erc_evb_pkg::*;
#(
    parameter int unsigned N_DC    = 8,
    parameter int unsigned FT_BITS = FT_MAX
) (
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  logic                      i_bx_stb,
    // end-of-column buffers
    input  eoc_item_t  [    N_DC-1:0] i_eoc_item,
    input  logic       [    N_DC-1:0] i_eoc_valid,
    output logic       [    N_DC-1:0] o_eoc_ready,
    // event queue and tag flags
    input  evq_entry_t                i_evq,
    input  logic                      i_evq_valid,
    output logic                      o_evq_pop,
    output logic       [   TAG_W-1:0] o_flag_tag,
    input  tag_flags_t                i_tag_flags,
    output logic                      o_tag_free,
    output logic                      o_abort,
    output logic       [   SEQ_W-1:0] o_abort_seq,
    // configuration
    input  logic       [EV_CNT_W-1:0] i_hit_limit,
    input  logic       [        15:0] i_timeout,
    input  logic                      i_cnt_clear,
    // encoder
    output evb_item_t                 o_item,
    output logic                      o_valid,
    input  logic                      i_ready,
    output evb_stat_t                 o_stat
);

  typedef enum logic [2:0] {
    S_IDLE       = 3'd0,
    S_REJ_START  = 3'd1,
    S_REJ_END    = 3'd2,
    S_WAIT_FIRST = 3'd3,
    S_START      = 3'd4,
    S_FRAME      = 3'd5,
    S_SWEEP      = 3'd6
  } state_e;

  typedef struct packed {
    logic      accepted;
    evb_item_t item;
  } out_t;

  function automatic out_t out_keep();
    out_t keep;
    keep         = out_t'({$bits(out_t){1'b1}});
    keep.item.ft = {PIX_PER_REGION{FT_MAX'((1 << FT_BITS) - 1)}};
    return keep;
  endfunction

  // ---------------------------------------------------------------------------
  // Leaf items
  // ---------------------------------------------------------------------------
  mrg_item_t [N_DC-1:0] leaf_in;

  for (genvar d = 0; d < N_DC; d++) begin : g_leaf
    assign leaf_in[d] = '{
            marker: i_eoc_item[d].marker,
            seq: i_eoc_item[d].seq,
            dc: DC_W'(d),
            row: i_eoc_item[d].row,
            hitmap: i_eoc_item[d].hitmap,
            tot: i_eoc_item[d].tot,
            ft: i_eoc_item[d].ft,
            dropped: EV_CNT_W'(i_eoc_item[d].dropped),
            col_ovf: i_eoc_item[d].col_ovf
        };
  end

  // ---------------------------------------------------------------------------
  // Merge tree
  // ---------------------------------------------------------------------------
  mrg_item_t root;
  logic      root_valid;
  logic      root_pop;

  erc_evb_tree #(
      .N_IN   (N_DC),
      .FT_BITS(FT_BITS)
  ) u_tree (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_item (leaf_in),
      .i_valid(i_eoc_valid),
      .o_ready(o_eoc_ready),
      .o_item (root),
      .o_valid(root_valid),
      .i_ready(root_pop)
  );

  // ---------------------------------------------------------------------------
  // Builder state
  // ---------------------------------------------------------------------------
  state_e                    state_r;
  state_e                    state_nxt;
  evq_entry_t                ev_r;
  evq_entry_t                ev_nxt;
  logic       [   WIN_W-1:0] frame_r;
  logic       [   WIN_W-1:0] frame_nxt;
  logic       [EV_CNT_W-1:0] room_r;
  logic       [EV_CNT_W-1:0] room_nxt;
  logic       [EV_CNT_W-1:0] hits_r;
  logic       [EV_CNT_W-1:0] hits_nxt;
  logic       [EV_CNT_W-1:0] dropped_r;
  logic       [EV_CNT_W-1:0] dropped_nxt;
  evt_flags_t                flags_r;
  evt_flags_t                flags_nxt;
  logic       [   SEQ_W-1:0] exp_seq_r;
  logic       [   SEQ_W-1:0] exp_seq_nxt;
  logic       [        15:0] wait_cnt_r;
  logic       [        15:0] wait_cnt_nxt;

  out_t                      out;
  logic                      emit;
  logic                      out_room;
  out_t                      out_head;
  logic                      load;
  logic                      waiting;
  logic                      abort_fire;
  logic       [         2:0] pix;

  assign pix = popcount4(root.hitmap);

  // Crossings count only while the builder starves on the root and the
  // encoder could take an item.
  assign waiting    = ((state_r == S_WAIT_FIRST) || (state_r == S_SWEEP)) && !root_valid
                      && (i_ready || !o_valid);
  assign abort_fire = waiting && (i_timeout != 16'd0) && (wait_cnt_r >= i_timeout);

  always_comb begin
    state_nxt         = state_r;
    ev_nxt            = ev_r;
    frame_nxt         = frame_r;
    room_nxt          = room_r;
    hits_nxt          = hits_r;
    dropped_nxt       = dropped_r;
    flags_nxt         = flags_r;
    exp_seq_nxt       = exp_seq_r;
    emit              = 1'b0;
    load              = 1'b0;
    root_pop          = 1'b0;
    out               = '0;
    out.accepted      = ev_r.accepted;
    out.item.label    = ev_r.label;
    out.item.bcid     = ev_r.bcid;
    out.item.trig_cnt = ev_r.trig_cnt;
    out.item.evq_lost = ev_r.evq_lost;

    // Event sequence
    unique case (state_r)
      S_IDLE: begin
        load = i_evq_valid;
      end

      S_REJ_START: begin
        if (out_room) begin
          emit           = 1'b1;
          out.item.kind  = ITEM_START;
          out.item.flags = flags_r;
          state_nxt      = S_REJ_END;
        end
      end

      S_REJ_END: begin
        if (out_room) begin
          emit           = 1'b1;
          out.item.kind  = ITEM_END;
          out.item.flags = flags_r;
          state_nxt      = S_IDLE;
          load           = i_evq_valid;
        end
      end

      S_WAIT_FIRST: begin
        if (root_valid) begin
          state_nxt = S_START;
        end
      end

      S_START: begin
        if (out_room) begin
          flags_nxt.cmd_slip     = i_tag_flags.cmd_slip;
          flags_nxt.hist_lost    = i_tag_flags.hist_lost;
          flags_nxt.hits_lost    = i_tag_flags.hits_lost;
          flags_nxt.storm        = i_tag_flags.storm;
          emit                   = 1'b1;
          out.item.kind          = ITEM_START;
          out.item.flags         = flags_nxt;
          out.item.flags.timeout = 1'b0;
          state_nxt              = S_FRAME;
        end
      end

      S_FRAME: begin
        if (out_room) begin
          emit           = 1'b1;
          out.item.kind  = ITEM_FRAME;
          out.item.frame = frame_r[WIN_W-2:0];
          state_nxt      = S_SWEEP;
        end
      end

      S_SWEEP: begin
        if (root_valid && out_room) begin
          root_pop = 1'b1;
          if (!root.marker) begin
            if (EV_CNT_W'(pix) <= room_r) begin
              emit                 = 1'b1;
              out.item.kind        = ITEM_HIT;
              out.item.ccol        = root.dc[DC_W-1:2];
              out.item.crow        = root.row[ROW_W-1:2];
              out.item.dc_in_core  = root.dc[1:0];
              out.item.row_in_core = root.row[1:0];
              out.item.hitmap      = root.hitmap;
              out.item.tot         = root.tot;
              out.item.ft          = root.ft;
              room_nxt             = room_r - EV_CNT_W'(pix);
              hits_nxt             = hits_r + EV_CNT_W'(pix);
            end else begin
              dropped_nxt = sat_add(dropped_r, EV_CNT_W'(pix));
              flags_nxt.trunc = 1'b1;
            end
          end else begin
            dropped_nxt       = sat_add(dropped_r, root.dropped);
            flags_nxt.col_ovf = flags_r.col_ovf || root.col_ovf;
            exp_seq_nxt       = exp_seq_r + SEQ_W'(1);
            emit              = 1'b1;
            if ((frame_r + WIN_W'(1)) < ev_r.window) begin
              frame_nxt      = frame_r + WIN_W'(1);
              out.item.kind  = ITEM_FRAME;
              out.item.frame = frame_nxt[WIN_W-2:0];
            end else begin
              // A flush or a command slip while the event is read out still
              // flags it
              flags_nxt.hist_lost = flags_r.hist_lost || i_tag_flags.hist_lost;
              flags_nxt.cmd_slip  = flags_r.cmd_slip || i_tag_flags.cmd_slip;
              out.item.kind    = ITEM_END;
              out.item.hits    = hits_r;
              out.item.dropped = dropped_nxt;
              out.item.flags   = flags_nxt;
              state_nxt        = S_IDLE;
              load             = i_evq_valid;
            end
          end
        end
      end

      default: begin
        state_nxt = S_IDLE;
      end
    endcase

    if (abort_fire) begin
      flags_nxt.timeout = 1'b1;
    end

    // Next event from the queue
    if (load) begin
      ev_nxt                 = i_evq;
      frame_nxt              = '0;
      room_nxt               = i_hit_limit;
      hits_nxt               = '0;
      dropped_nxt            = '0;
      flags_nxt              = '0;
      flags_nxt.bcid_err     = i_evq.bcid_err;
      flags_nxt.rej_spacing  = i_evq.rej_spacing;
      flags_nxt.rej_capacity = i_evq.rej_capacity;
      flags_nxt.evq_ovf      = (i_evq.evq_lost != '0);
      state_nxt              = i_evq.accepted ? S_WAIT_FIRST : S_REJ_START;
    end
  end

  assign o_evq_pop  = load && i_rst_n;
  assign o_flag_tag = ev_r.tag;

  always_comb begin
    wait_cnt_nxt = wait_cnt_r;
    if (root_pop || abort_fire) begin
      wait_cnt_nxt = '0;
    end else if (waiting && i_bx_stb && (wait_cnt_r != '1)) begin
      wait_cnt_nxt = wait_cnt_r + 16'd1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r    <= S_IDLE;
      ev_r       <= '0;
      frame_r    <= '0;
      room_r     <= '0;
      hits_r     <= '0;
      dropped_r  <= '0;
      flags_r    <= '0;
      exp_seq_r  <= SEQ_W'(1);
      wait_cnt_r <= '0;
    end else begin
      state_r    <= state_nxt;
      ev_r       <= ev_nxt;
      frame_r    <= frame_nxt;
      room_r     <= room_nxt;
      hits_r     <= hits_nxt;
      dropped_r  <= dropped_nxt;
      flags_r    <= flags_nxt;
      exp_seq_r  <= exp_seq_nxt;
      wait_cnt_r <= wait_cnt_nxt;
    end
  end

  // ---------------------------------------------------------------------------
  // Output buffer
  // ---------------------------------------------------------------------------
  erc_evb_skid #(
      .T   (out_t),
      .KEEP(out_keep())
  ) u_out (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_data (out),
      .i_valid(emit),
      .o_ready(out_room),
      .o_data (out_head),
      .o_valid(o_valid),
      .i_ready(i_ready)
  );

  assign o_item = out_head.item;

  // ---------------------------------------------------------------------------
  // Abort, tag release and counters
  // ---------------------------------------------------------------------------
  logic                  abort_r;
  logic      [SEQ_W-1:0] abort_seq_r;
  logic                  tag_free_r;
  evb_stat_t             stat_r;
  logic                  end_out;

  assign end_out = emit && (out.item.kind == ITEM_END);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      abort_r     <= 1'b0;
      abort_seq_r <= '0;
      tag_free_r  <= 1'b0;
      stat_r      <= '0;
    end else begin
      abort_r <= abort_fire;
      abort_seq_r <= abort_fire ? exp_seq_r : abort_seq_r;
      tag_free_r <= o_valid && i_ready && (out_head.item.kind == ITEM_END) && out_head.accepted;
      stat_r.events <= (i_cnt_clear ? '0 : stat_r.events) + 32'(end_out);
      stat_r.truncated <= (i_cnt_clear ? '0 : stat_r.truncated)
                          + 16'(end_out && out.item.flags.trunc);
      stat_r.timeouts  <= (i_cnt_clear ? '0 : stat_r.timeouts)
                          + 16'(end_out && out.item.flags.timeout);
    end
  end

  assign o_abort     = abort_r;
  assign o_abort_seq = abort_seq_r;
  assign o_tag_free  = tag_free_r;
  assign o_stat      = stat_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  `define ERC_EVB_AUX
`elsif FORMAL
  `define ERC_EVB_AUX
`endif

`ifdef ERC_EVB_AUX
  logic [WIN_W:0] markers_r;
  logic [WIN_W:0] markers_at_end;
  logic [WIN_W:0] markers_owed;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || load) begin
      markers_r <= '0;
    end else if (root_pop && root.marker) begin
      markers_r <= markers_r + 1'b1;
    end
  end

  assign markers_at_end = markers_r + (WIN_W + 1)'(root_pop && root.marker);
  assign markers_owed   = ev_r.accepted ? {1'b0, ev_r.window} : '0;
`endif

`ifdef FORMAL
  always_comb begin
    if (i_rst_n && end_out) begin
      assert (markers_at_end == markers_owed);
    end
    if (i_rst_n && root_pop && root.marker) begin
      assert (root.seq == exp_seq_r);
    end
  end
`endif

`ifndef SYNTHESIS
  a_marker_seq :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   root_pop && root.marker |-> root.seq == exp_seq_r);
  a_window :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   load && i_evq.accepted |-> i_evq.window >= WIN_W'(1) && i_evq.window <= WIN_W'(WIN_MAX));
  a_pop_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_evq_pop |-> i_evq_valid);
  a_markers_per_event :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) end_out |-> markers_at_end == markers_owed);
  a_abort_pulse_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   abort_fire |-> state_r inside {S_WAIT_FIRST, S_SWEEP});
  for (genvar p = 0; p < PIX_PER_REGION; p++) begin : g_ft_check
    a_ft_in_hitmap :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     emit && (out.item.kind == ITEM_HIT) && !out.item.hitmap[p]
                     |-> out.item.ft[p*FT_MAX+:FT_MAX] == '0);
  end
  for (genvar d = 0; d < N_DC; d++) begin : g_in_hold
    a_eoc_hold :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     i_eoc_valid[d] && !o_eoc_ready[d] |=> i_eoc_valid[d] && $stable(
        i_eoc_item[d]
    ));
  end
`endif

endmodule
