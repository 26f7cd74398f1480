// =============================================================================
// erc_sort_frame.sv : output buffer and frame items of erc_sort
// =============================================================================

module erc_sort_frame
  import erc_pkg::*;
  import erc_sort_pkg::*;
#(
  parameter int unsigned GROUP   = SORT_GROUP,
  parameter int unsigned TABLE   = BCID_TABLE,
  parameter int unsigned BACK    = STR_AGE_MAX,
  parameter int unsigned FT_BITS = FT_MAX,
  localparam int unsigned CW     = $clog2(GROUP + 1)
) (
  input  logic                    i_clk,
  input  logic                    i_rst_n,
  input  logic                    i_bx_stb,
  input  logic        [ BX_W-1:0] i_bx_count,
  input  xflags_t                 i_xflags,
  input  logic                    i_mat_rst,
  // sorted groups
  input  logic                    i_grp_valid,
  input  sort_entry_t [GROUP-1:0] i_grp_entry,
  input  logic        [   CW-1:0] i_grp_cnt,
  input  sort_xing_t              i_grp_xing,
  input  logic                    i_grp_first,
  input  logic                    i_grp_last,
  output logic                    o_grp_take,
  // late entries
  input  logic                    i_late_valid,
  input  sort_entry_t             i_late_entry,
  input  sort_xing_t              i_late_xing,
  output logic                    o_late_ready,
  output logic                    o_late_load,
  // items
  output evb_item_t               o_item,
  output logic                    o_valid,
  input  logic                    i_ready,
  output logic        [     CW:0] o_held,
  output logic        [     CW:0] o_dropped
);

  localparam logic [FT_FIELD_W-1:0] FT_KEEP = {PIX_PER_REGION{FT_MAX'((1 << FT_BITS) - 1)}};

  // ---------------------------------------------------------------------------
  // Fine time kept
  // ---------------------------------------------------------------------------
  sort_entry_t             late_in;
  sort_entry_t [GROUP-1:0] grp_in;

  always_comb begin
    late_in    = i_late_entry;
    late_in.ft = i_late_entry.ft & FT_KEEP;
    grp_in     = i_grp_entry;
    for (int i = 0; i < GROUP; i++) begin
      grp_in[i].ft = i_grp_entry[i].ft & FT_KEEP;
    end
  end

  // ---------------------------------------------------------------------------
  // Late buffer
  // ---------------------------------------------------------------------------
  // Late entries of one crossing collect here until loaded as one frame.
  sort_entry_t [GROUP-1:0] late_entry_r;
  logic        [   CW-1:0] late_cnt_r;
  sort_xing_t              late_xing_r;
  logic                    late_valid;
  logic                    late_same;
  logic                    late_join;
  logic                    late_flush;
  logic                    late_load;

  assign late_valid   = (late_cnt_r != '0);
  assign late_same    = (late_xing_r.bx == i_late_xing.bx) && (late_cnt_r != CW'(GROUP));
  assign o_late_ready = !late_valid || (late_same && !late_flush);
  assign late_join    = i_late_valid && o_late_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      late_cnt_r <= '0;
    end else if (late_join) begin
      late_cnt_r <= late_cnt_r + 1'b1;
    end else if (late_flush) begin
      late_cnt_r <= '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (late_join) begin
      late_entry_r[late_cnt_r] <= late_in;
      late_xing_r              <= i_late_xing;
    end
  end

  // ---------------------------------------------------------------------------
  // Output buffer
  // ---------------------------------------------------------------------------
  sort_entry_t [GROUP-1:0] buf_entry_r;
  logic        [   CW-1:0] buf_cnt_r;
  logic                    buf_start_r;
  logic                    buf_end_r;
  logic                    buf_late_r;
  sort_xing_t              buf_xing_r;
  logic                    buf_hits_lost_r;
  logic                    buf_hist_lost_r;
  logic                    open_r;
  logic                    drop_open_r;
  logic                    after_late_r;
  logic                    buf_valid;
  logic                    take;
  logic                    last_item;
  logic                    load_ok;
  logic                    grp_flush;
  logic                    grp_drop;
  logic                    grp_load;
  logic                    late_drop;
  logic        [ BX_W-1:0] late_age;
  logic        [ BX_W-1:0] grp_age;
  logic                    late_stale;
  logic                    grp_stale;
  logic        [ BX_W-1:0] load_bx;
  logic                    hits_lost;
  logic                    hist_lost;

  assign buf_valid = buf_start_r || (buf_cnt_r != '0) || buf_end_r;
  assign take      = buf_valid && i_ready;
  assign last_item = (32'(buf_start_r) + 32'(buf_cnt_r) + 32'(buf_end_r)) == 32'd1;
  assign load_ok   = !buf_valid || (take && last_item);

  // A late frame goes only between frames, never between the groups of one.
  // After a late frame a waiting group goes first, so a stream of late
  // entries cannot hold back the released slots.
  assign late_flush = load_ok && late_valid && !open_r && !drop_open_r
                   && !(after_late_r && i_grp_valid);
  assign grp_flush  = load_ok && !late_flush && i_grp_valid;

  // The flag arrays hold TABLE crossings, so a frame that would load at an
  // age of TABLE or more is dropped instead. The choice is made on the first
  // group and holds for the rest of the frame.
  assign late_age   = i_bx_count - late_xing_r.bx;
  assign grp_age    = i_bx_count - i_grp_xing.bx;
  assign late_stale = (late_age >= BX_W'(TABLE));
  assign grp_stale  = (grp_age >= BX_W'(TABLE));

  assign late_drop = late_flush && late_stale;
  assign late_load = late_flush && !late_stale;
  assign grp_drop  = grp_flush && (i_grp_first ? grp_stale : drop_open_r);
  assign grp_load  = grp_flush && !grp_drop;
  assign load_bx   = late_load ? late_xing_r.bx : i_grp_xing.bx;

  assign o_grp_take  = grp_flush;
  assign o_late_load = late_load;
  assign o_dropped   = late_drop ? (CW + 1)'(late_cnt_r)
                     : grp_drop  ? (CW + 1)'(i_grp_cnt) : '0;

  erc_sort_flags #(
    .TABLE(TABLE),
    .BACK (BACK)
  ) u_flags (
    .i_clk      (i_clk),
    .i_rst_n    (i_rst_n),
    .i_bx_stb   (i_bx_stb),
    .i_bx_count (i_bx_count),
    .i_xflags   (i_xflags),
    .i_mat_rst  (i_mat_rst),
    .i_bx       (load_bx),
    .o_hits_lost(hits_lost),
    .o_hist_lost(hist_lost)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      drop_open_r  <= 1'b0;
      after_late_r <= 1'b0;
    end else begin
      if (grp_drop) begin
        drop_open_r <= !i_grp_last;
      end
      if (late_flush) begin
        after_late_r <= 1'b1;
      end else if (grp_flush) begin
        after_late_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      buf_cnt_r   <= '0;
      buf_start_r <= 1'b0;
      buf_end_r   <= 1'b0;
      open_r      <= 1'b0;
    end else if (late_load) begin
      buf_cnt_r   <= late_cnt_r;
      buf_start_r <= 1'b1;
      buf_end_r   <= 1'b1;
    end else if (grp_load) begin
      buf_cnt_r   <= i_grp_cnt;
      buf_start_r <= i_grp_first;
      buf_end_r   <= i_grp_last;
      open_r      <= !i_grp_last;
    end else if (take) begin
      if (buf_start_r) begin
        buf_start_r <= 1'b0;
      end else if (buf_cnt_r != '0) begin
        buf_cnt_r <= buf_cnt_r - 1'b1;
      end else begin
        buf_end_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (late_load) begin
      buf_entry_r     <= late_entry_r;
      buf_xing_r      <= late_xing_r;
      buf_late_r      <= 1'b1;
      buf_hits_lost_r <= hits_lost;
      buf_hist_lost_r <= hist_lost;
    end else if (grp_load) begin
      buf_entry_r     <= grp_in;
      buf_xing_r      <= i_grp_xing;
      buf_late_r      <= 1'b0;
      buf_hits_lost_r <= hits_lost;
      buf_hist_lost_r <= hist_lost;
    end else if (take && !buf_start_r && (buf_cnt_r != '0)) begin
      for (int i = 0; i < GROUP - 1; i++) begin
        buf_entry_r[i] <= buf_entry_r[i+1];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Items
  // ---------------------------------------------------------------------------
  always_comb begin
    o_item = '0;
    if (buf_start_r) begin
      o_item.kind            = ITEM_START;
      o_item.bx              = buf_xing_r.bx;
      o_item.bcid            = buf_xing_r.bcid;
      o_item.late            = buf_late_r;
      o_item.flags.bcid_err  = buf_xing_r.bcid_err;
      o_item.flags.hist_lost = buf_hist_lost_r;
      o_item.flags.hits_lost = buf_hits_lost_r;
    end else if (buf_cnt_r != '0) begin
      o_item.kind        = ITEM_HIT;
      o_item.ccol        = buf_entry_r[0].dc[DC_W-1:2];
      o_item.crow        = buf_entry_r[0].row[ROW_W-1:2];
      o_item.dc_in_core  = buf_entry_r[0].dc[1:0];
      o_item.row_in_core = buf_entry_r[0].row[1:0];
      o_item.hitmap      = buf_entry_r[0].hitmap;
      o_item.tot         = buf_entry_r[0].tot;
      o_item.ft          = buf_entry_r[0].ft;
    end else begin
      o_item.kind = ITEM_END;
    end
  end

  assign o_valid = buf_valid;
  assign o_held  = (CW + 1)'(buf_cnt_r) + (CW + 1)'(late_cnt_r);

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_group_continues :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    grp_flush |-> (i_grp_first == !(open_r || drop_open_r)));

  a_one_open_frame :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(open_r && drop_open_r));

  // Flags and BCID are read for exactly the frame's own crossing.
  a_load_age :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    late_load || (grp_load && i_grp_first) |-> (i_bx_count - load_bx) < BX_W'(TABLE));

  a_group_not_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) grp_load |-> i_grp_cnt != '0);

  // Only the crossing is compared, because a line with more than one bad bit
  // can give entries of one crossing different BCIDs.
  a_late_one_crossing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    late_join && late_valid |-> (i_late_xing.bx == late_xing_r.bx));

  a_late_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) late_cnt_r <= CW'(GROUP));

  a_item_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_valid && !i_ready |=> o_valid && $stable(o_item));

  a_late_one_load :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) buf_valid && buf_late_r |-> buf_end_r);

  a_open_until_end :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) buf_valid |-> (open_r == !buf_end_r));

  a_start_has_hits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) buf_start_r |-> buf_cnt_r != '0);
`endif

endmodule
