// =============================================================================
// cells_dff.v : ASAP7 flip-flops for the Verilator gate builds
// =============================================================================

// The platform models build these cells from UDPs, which Verilator runs as
// blocking writes, and in the double-column build the core netlist took the
// testbench's inputs of a clk_bx edge at that same edge. These models write
// with a nonblocking assignment, as an RTL flop does. Latches and ICG cells
// keep the platform models.

`define ERC_GATE_DFF(NAME, OUT, EDGE, VALUE) \
  module NAME (OUT, D, CLK); \
    output reg OUT; \
    input      D, CLK; \
    always @(EDGE CLK) OUT <= VALUE; \
  endmodule

// Rising edge
`ERC_GATE_DFF(DFFHQNx1_ASAP7_75t_R, QN, posedge, ~D)
`ERC_GATE_DFF(DFFHQNx2_ASAP7_75t_R, QN, posedge, ~D)
`ERC_GATE_DFF(DFFHQNx3_ASAP7_75t_R, QN, posedge, ~D)
`ERC_GATE_DFF(DFFHQx4_ASAP7_75t_R,  Q,  posedge, D)

// Falling edge
`ERC_GATE_DFF(DFFLQNx1_ASAP7_75t_R, QN, negedge, ~D)
`ERC_GATE_DFF(DFFLQNx2_ASAP7_75t_R, QN, negedge, ~D)
`ERC_GATE_DFF(DFFLQNx3_ASAP7_75t_R, QN, negedge, ~D)
`ERC_GATE_DFF(DFFLQx4_ASAP7_75t_R,  Q,  negedge, D)

// Asynchronous set and reset, used by the reset synchronizers and the reset
// tree. In Verilator the platform's model lets a chain of these cells leave
// reset at one edge. SETN wins over RESETN as in the platform's UDP. The
// netlists tie SETN high, and a rise of SETN during a reset is not modelled.
`define ERC_GATE_DFF_ASR(NAME) \
  module NAME (QN, D, RESETN, SETN, CLK); \
    output reg QN; \
    input      D, RESETN, SETN, CLK; \
    always @(posedge CLK or negedge RESETN or negedge SETN) \
      if (!SETN) QN <= 1'b0; \
      else if (!RESETN) QN <= 1'b1; \
      else QN <= ~D; \
  endmodule

`ERC_GATE_DFF_ASR(DFFASRHQNx1_ASAP7_75t_R)

`undef ERC_GATE_DFF
`undef ERC_GATE_DFF_ASR
