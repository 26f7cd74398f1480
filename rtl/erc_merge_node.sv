// =============================================================================
// erc_merge_node.sv : two-way merge of end-of-column streams
// =============================================================================

module erc_merge_node
  import erc_pkg::*;
  import erc_evb_pkg::*;
#(
    parameter int unsigned FT_BITS = FT_MAX
) (
    input  logic      i_clk,
    input  logic      i_rst_n,
    input  mrg_item_t i_a,
    input  logic      i_a_valid,
    output logic      o_a_ready,
    input  mrg_item_t i_b,
    input  logic      i_b_valid,
    output logic      o_b_ready,
    output mrg_item_t o_item,
    output logic      o_valid,
    input  logic      i_ready
);

  // ---------------------------------------------------------------------------
  // Selection
  // ---------------------------------------------------------------------------
  mrg_item_t pick;
  logic      take_a;
  logic      take_b;
  logic      both;
  logic      fire;
  logic      room;

  assign both = i_a_valid && i_b_valid;
  assign fire = both && room;

  // A marker sorts after every entry of its sweep. Two markers leave as one.
  always_comb begin
    pick   = i_a;
    take_a = 1'b0;
    take_b = 1'b0;
    if (i_a.marker && i_b.marker) begin
      pick.dropped = sat_add(i_a.dropped, i_b.dropped);
      pick.col_ovf = i_a.col_ovf || i_b.col_ovf;
      take_a       = 1'b1;
      take_b       = 1'b1;
    end else if (i_a.marker) begin
      pick   = i_b;
      take_b = 1'b1;
    end else if (i_b.marker) begin
      take_a = 1'b1;
    end else if (mrg_key(i_a.dc, i_a.row[ROW_W-1:2]) <= mrg_key(i_b.dc, i_b.row[ROW_W-1:2])) begin
      take_a = 1'b1;
    end else begin
      pick   = i_b;
      take_b = 1'b1;
    end
  end

  assign o_a_ready = fire && take_a;
  assign o_b_ready = fire && take_b;

  // ---------------------------------------------------------------------------
  // Output register
  // ---------------------------------------------------------------------------
  erc_evb_skid #(
      .T   (mrg_item_t),
      .KEEP(mrg_keep(FT_BITS))
  ) u_out (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_data (pick),
      .i_valid(fire),
      .o_ready(room),
      .o_data (o_item),
      .o_valid(o_valid),
      .i_ready(i_ready)
  );

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  logic                 sweep_open_r;
  logic [MRG_KEY_W-1:0] last_key_r;

  logic [          3:0] items_in_r;
  logic [          3:0] items_out_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      items_in_r  <= '0;
      items_out_r <= '0;
    end else begin
      // A joined pair of markers counts as one item
      items_in_r  <= items_in_r + 4'(o_a_ready && !i_a.marker) + 4'(o_b_ready && !i_b.marker)
                     + 4'(o_a_ready && i_a.marker);
      items_out_r <= items_out_r + 4'(o_valid && i_ready);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sweep_open_r <= 1'b0;
      last_key_r   <= '0;
    end else if (o_valid && i_ready) begin
      sweep_open_r <= !o_item.marker;
      last_key_r   <= mrg_key(o_item.dc, o_item.row[ROW_W-1:2]);
    end
  end

  a_nothing_lost :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (items_in_r - items_out_r) <= 4'd2 && (o_valid || items_in_r == items_out_r));
  a_marker_seq :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   both && i_a.marker && i_b.marker |-> i_a.seq == i_b.seq);
  a_out_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_valid && !o_item.marker && sweep_open_r |-> mrg_key(
      o_item.dc, o_item.row[ROW_W-1:2]
  ) >= last_key_r);
  a_a_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_a_valid && !o_a_ready |=> i_a_valid && $stable(
      i_a
  ));
  a_b_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_b_valid && !o_b_ready |=> i_b_valid && $stable(
      i_b
  ));
`endif

endmodule
