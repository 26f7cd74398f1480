// =============================================================================
// erc_trig_slip.sv : command slip marks of the tags
// =============================================================================

module erc_trig_slip #(
    parameter  int unsigned TAG_BITS = 6,
    localparam int unsigned TAGS     = 1 << TAG_BITS
) (
    input  logic                i_clk,
    input  logic                i_rst_n,
    input  logic                i_anchor,
    input  logic                i_slip,
    input  logic                i_held,
    input  logic                i_sym_start,
    input  logic                i_sym_busy,
    input  logic                i_accept,
    input  logic [TAG_BITS-1:0] i_tag,
    input  logic [TAG_BITS-1:0] i_flag_tag,
    output logic                o_flag
);

  // ---------------------------------------------------------------------------
  // Tags since the last good sync
  // ---------------------------------------------------------------------------
  logic [TAGS-1:0] since_r;
  logic [TAGS-1:0] closed_r;
  logic [TAGS-1:0] mark_r;
  logic            sym_slip_r;
  logic            mark_now;

  // A symbol still being taken at the slip was decoded before it, so its
  // remaining tags are marked as they are allocated.
  assign mark_now = i_slip || sym_slip_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sym_slip_r <= 1'b0;
    end else if (i_sym_start) begin
      sym_slip_r <= 1'b0;
    end else if (i_slip && i_sym_busy) begin
      sym_slip_r <= 1'b1;
    end
  end

  // A held lock is reported one crossing after the sync that closed its
  // interval, so the tags of that interval are kept until the next report.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      since_r  <= '0;
      closed_r <= '0;
      mark_r   <= '0;
    end else begin
      if (i_slip) begin
        mark_r <= mark_r | since_r | (i_held ? closed_r : '0);
      end
      if (i_slip || i_anchor) begin
        since_r <= '0;
      end
      if (i_slip) begin
        closed_r <= '0;
      end else if (i_anchor) begin
        closed_r <= since_r;
      end

      if (i_accept) begin
        mark_r[i_tag]   <= mark_now;
        since_r[i_tag]  <= !mark_now;
        closed_r[i_tag] <= 1'b0;
      end
    end
  end

  assign o_flag = mark_r[i_flag_tag];

  // ---------------------------------------------------------------------------
  // Proof state
  // ---------------------------------------------------------------------------
`ifdef FORMAL
  always_ff @(posedge i_clk) begin
    if (i_rst_n && $past(i_rst_n)) begin
      assert ((since_r & mark_r) == '0);
      assert ((closed_r & (mark_r | since_r)) == '0);
    end
  end
`endif

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_anchor_between_symbols :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_anchor |-> !i_sym_busy && !i_sym_start);

  a_slip_not_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_slip |-> !i_sym_start);

  a_held_with_slip :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_held |-> i_slip);

  // The decoder reports a held lock one crossing after the sync at its slot.
  a_held_between_symbols :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_held |-> !i_sym_busy);

  a_accept_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_accept |-> i_sym_busy);

  // A tag is either waiting in the current interval or already marked.
  a_since_unmarked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (since_r & mark_r) == '0);

  a_closed_unmarked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (closed_r & (mark_r | since_r)) == '0);
`endif

endmodule
