// =============================================================================
// tb_pll.sv : aligned periphery and crossing clocks
// =============================================================================

module tb_pll #(
    parameter int unsigned PER_HALF_PS = 1250,
    parameter int unsigned BX_RATIO    = 10,
    parameter int unsigned START_PS    = 10000
) (
    output logic o_clk_per,
    output logic o_clk_bx
);

  int unsigned phase;

  initial begin
    o_clk_per = 1'b0;
    o_clk_bx  = 1'b0;
    phase     = 0;
    #(START_PS * 1ps);
    forever begin
      o_clk_per = 1'b1;
      if (phase == 0) begin
        o_clk_bx = 1'b1;
      end else if (phase == BX_RATIO / 2) begin
        o_clk_bx = 1'b0;
      end
      #(PER_HALF_PS * 1ps);
      o_clk_per = 1'b0;
      #(PER_HALF_PS * 1ps);
      phase = (phase + 1) % BX_RATIO;
    end
  end

endmodule
