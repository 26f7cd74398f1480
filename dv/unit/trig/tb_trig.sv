// =============================================================================
// tb_trig.sv : erc_trig testbench top
// =============================================================================

module tb_trig;

  logic        clk;
  int unsigned tags;

  initial clk = 1'b0;
  always #1 clk = ~clk;

  initial begin
    if (!$value$plusargs("tags=%d", tags)) begin
      tags = 64;
    end
    if ((tags != 64) && (tags != 4)) begin
      $display("FAIL +tags=%0d is not 64 or 4", tags);
      $fatal(1);
    end
  end

  // One environment per tag count, only the selected one runs
  tb_trig_env #(
    .TAG_BITS(6),
    .N_DC    (6)
  ) u_env64 (
    .i_clk   (clk),
    .i_enable(tags == 64)
  );

  tb_trig_env #(
    .TAG_BITS(2),
    .N_DC    (3)
  ) u_env4 (
    .i_clk   (clk),
    .i_enable(tags == 4)
  );

endmodule
