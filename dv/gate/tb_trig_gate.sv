// =============================================================================
// tb_trig_gate.sv : unit-trig testbench around the erc_trig netlist
// =============================================================================

`timescale 1ns / 1ps

module tb_trig_gate #(
  parameter int unsigned TAG_BITS = 6,
  parameter int unsigned N_DC     = 6
);

  logic clk;

  initial clk = 1'b0;
  always #1 clk = ~clk;

  tb_trig_env #(
    .TAG_BITS(TAG_BITS),
    .N_DC    (N_DC)
  ) u_env (
    .i_clk   (clk),
    .i_enable(1'b1)
  );

endmodule
