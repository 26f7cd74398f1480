// =============================================================================
// erc_rst_stretch.sv : periphery reset held for a minimum of crossings
// =============================================================================

module erc_rst_stretch #(
  parameter int unsigned EDGES = 8
) (
  input  logic i_clk,
  input  logic i_rst_n,
  output logic o_rst_n
);

  localparam int unsigned COUNT_W = $clog2(EDGES);

  // The flops have no reset, because they must count while the pin is low.
  // Any state they wake up in ends its hold within EDGES edges.
  logic               high_r;
  logic               hold_r;
  logic [COUNT_W-1:0] count_r;
  logic [  EDGES-1:0] pin_r;

  // Pin samples of the last EDGES edges
  always_ff @(posedge i_clk) begin
    pin_r <= {pin_r[EDGES-2:0], i_rst_n};
  end

  // Edges from the first one sampled low. A pin low for EDGES edges has
  // ended any hold, and clearing it then also gives the flops a known value
  // when they power up unknown under a long reset.
  always_ff @(posedge i_clk) begin
    high_r <= i_rst_n;
    if (pin_r == '0) begin
      hold_r  <= 1'b0;
      count_r <= '0;
    end else if (!i_rst_n && high_r) begin
      hold_r  <= 1'b1;
      count_r <= COUNT_W'(1);
    end else if (hold_r) begin
      hold_r  <= (count_r != COUNT_W'(EDGES - 1));
      count_r <= count_r + 1'b1;
    end
  end

  // The pin asserts at once, and the hold flop alone releases a short reset
  // just after a clk_bx edge, so the output never glitches high.
  assign o_rst_n = i_rst_n && !hold_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // The output stays low at every edge up to the last of the minimum
  a_hold_length :
  assert property (@(posedge i_clk) (!i_rst_n && high_r) |=> (!o_rst_n) [* (EDGES - 1)]);
`endif

  // Parameter checks
  // A count that powers up at EDGES or above would wrap before it ends the
  // hold, so EDGES fills the count exactly.
  if (EDGES < 2 || (EDGES & (EDGES - 1)) != 0) begin : g_edges
    $error("EDGES must be a power of two of at least 2");
  end

endmodule
