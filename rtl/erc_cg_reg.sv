// =============================================================================
// erc_cg_reg.sv : register bank behind a clock-gate cell
// =============================================================================

module erc_cg_reg #(
  parameter int unsigned WIDTH = 8
) (
  input  logic             i_clk,
  input  logic             i_en,
  input  logic [WIDTH-1:0] i_d,
  output logic [WIDTH-1:0] o_q
);

  logic [WIDTH-1:0] q_r;

`ifdef ERC_ASAP7_CG
  logic gclk;

  ICGx1_ASAP7_75t_R u_icg (
    .CLK (i_clk),
    .ENA (i_en),
    .SE  (1'b0),
    .GCLK(gclk)
  );

  always_ff @(posedge gclk) begin
    q_r <= i_d;
  end
`else
  // Simulation and proof model: an enable flop behaves as the gated bank.
  always_ff @(posedge i_clk) begin
    if (i_en) begin
      q_r <= i_d;
    end
  end
`endif

  assign o_q = q_r;

endmodule
