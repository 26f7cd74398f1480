// =============================================================================
// erc_evb_skid.sv : two-entry valid/ready buffer
// =============================================================================

module erc_evb_skid #(
    parameter type T = logic,
    // Bits of T that are stored, the others are given as 0
    parameter logic [$bits(T)-1:0] KEEP = '1
) (
    input  logic i_clk,
    input  logic i_rst_n,
    input  T     i_data,
    input  logic i_valid,
    output logic o_ready,
    output T     o_data,
    output logic o_valid,
    input  logic i_ready
);

  // ---------------------------------------------------------------------------
  // Storage
  // ---------------------------------------------------------------------------
  T           data;
  T           head_r;
  T           tail_r;
  logic [1:0] count_r;
  logic [1:0] count_nxt;
  logic       push;
  logic       pop;

  // Ready depends on the registered count and the reset only, so no path
  // runs from i_ready to o_ready.
  assign o_ready = (count_r != 2'd2) && i_rst_n;
  assign o_valid = (count_r != 2'd0);
  assign o_data  = head_r;
  assign push    = i_valid && o_ready;
  assign data    = T'(i_data & KEEP);
  assign pop     = o_valid && i_ready;

  always_comb begin
    count_nxt = count_r;
    if (push && !pop) begin
      count_nxt = count_r + 2'd1;
    end else if (pop && !push) begin
      count_nxt = count_r - 2'd1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r <= 2'd0;
    end else begin
      count_r <= count_nxt;
    end
  end

  // ---------------------------------------------------------------------------
  // Data
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (pop) begin
      head_r <= (count_r == 2'd2) ? tail_r : data;
    end else if (push && (count_r == 2'd0)) begin
      head_r <= data;
    end
    if (push && !pop && (count_r == 2'd1)) begin
      tail_r <= data;
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_count_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r != 2'd3);
  a_hold_data :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_valid && !i_ready |=> o_valid && $stable(
      o_data
  ));
`endif

endmodule
