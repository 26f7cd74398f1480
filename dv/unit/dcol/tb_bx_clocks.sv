// =============================================================================
// tb_bx_clocks.sv : aligned clk_per and clk_bx with crossing strobe
// =============================================================================

module tb_bx_clocks #(
  parameter time PER_HALF = 1250ps,
  parameter time BX_HALF  = 12500ps
) (
  output logic        o_clk_per,
  output logic        o_clk_bx,
  output int unsigned o_phase,
  output logic        o_bx_stb
);

  // Rising edges of the two clocks coincide, as from one PLL
  initial begin
    o_clk_per = 1'b0;
    forever #(PER_HALF) o_clk_per = ~o_clk_per;
  end

  initial begin
    o_clk_bx = 1'b0;
    #(PER_HALF);
    forever begin
      o_clk_bx = 1'b1;
      #(BX_HALF);
      o_clk_bx = 1'b0;
      #(BX_HALF);
    end
  end

  initial o_phase = 9;

  always @(posedge o_clk_per) o_phase <= (o_phase == 9) ? 0 : o_phase + 1;

  assign o_bx_stb = (o_phase == 1);

endmodule
