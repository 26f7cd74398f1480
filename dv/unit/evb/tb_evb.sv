// =============================================================================
// tb_evb.sv : event builder test on 8 and 24 double columns
// =============================================================================

module tb_evb;

  localparam int unsigned WATCHDOG = 3_000_000;

  logic clk = 1'b0;
  int   cycle = 0;
  logic done_small;
  logic done_large;
  int   checks_small;
  int   checks_large;
  int   seed = 1;

  always #1 clk = !clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) begin
      $fatal(1, "FAIL watchdog at cycle %0d", cycle);
    end
  end

  initial begin
    void'($value$plusargs("seed=%d", seed));
  end

  tb_evb_env #(
      .N_DC(8),
      .ENV (0)
  ) u_small (
      .clk   (clk),
      .o_done(done_small),
      .o_checks(checks_small)
  );

  // The larger builder keeps one fine-time bit per pixel of the three sent.
  tb_evb_env #(
      .N_DC   (24),
      .ENV    (1),
      .FT_BITS(1)
  ) u_large (
      .clk   (clk),
      .o_done(done_large),
      .o_checks(checks_large)
  );

  initial begin
    wait (done_small === 1'b1 && done_large === 1'b1);
    if (checks_small == 0 || checks_large == 0) $fatal(1, "FAIL no checks");
    $display("PASS tb_evb seed %0d: %0d checks (N_DC 8), %0d checks (N_DC 24)", seed, checks_small,
             checks_large);
    $finish;
  end

endmodule
