// =============================================================================
// tb_cg_reg.sv : clock-gated bank against an enable flop
// =============================================================================

`timescale 1ps / 1ps

module tb_cg_reg;

  localparam int unsigned WIDTH = 8;
  localparam int unsigned RUN_CYCLES = 2000;
  localparam int unsigned MIN_CHECKS = 3000;
  localparam int unsigned N_BANKS = 3;

  // ---------------------------------------------------------------------------
  // Clocks with coincident rising edges
  // ---------------------------------------------------------------------------
  logic        clk_per;
  logic        clk_bx;
  int unsigned phase;
  logic        bx_stb;

  // Icarus reads the time literals of the clock defaults as zero, so the half
  // periods are given as counts of the 1 ps unit.
  tb_bx_clocks #(
      .PER_HALF(1250),
      .BX_HALF (12500)
  ) u_clocks (
      .o_clk_per(clk_per),
      .o_clk_bx (clk_bx),
      .o_phase  (phase),
      .o_bx_stb (bx_stb)
  );

  // ---------------------------------------------------------------------------
  // Banks with enables and data from flops
  // ---------------------------------------------------------------------------
  // Bank 0 is clocked by clk_per and fed from clk_per, bank 1 by clk_bx from
  // clk_bx, and bank 2 by clk_bx from clk_per, as the matrix is fed from the
  // periphery.
  logic [N_BANKS-1:0]            bank_clk;
  logic [N_BANKS-1:0]            source_clk;
  logic [N_BANKS-1:0][WIDTH-1:0] q;
  logic [N_BANKS-1:0][WIDTH-1:0] expected;
  logic [N_BANKS-1:0]            loaded;

  assign bank_clk   = {clk_bx, clk_bx, clk_per};
  assign source_clk = {clk_per, clk_bx, clk_per};

  for (genvar b = 0; b < N_BANKS; b++) begin : g_bank
    logic             en;
    logic [WIDTH-1:0] d;
    logic [WIDTH-1:0] model_q;
    logic             model_loaded = 1'b0;

    always @(posedge source_clk[b]) begin
      en <= 1'($urandom);
      d  <= WIDTH'($urandom);
    end

    erc_cg_reg #(
        .WIDTH(WIDTH)
    ) u_bank (
        .i_clk(bank_clk[b]),
        .i_en (en),
        .i_d  (d),
        .o_q  (q[b])
    );

    always @(posedge bank_clk[b]) begin
      if (en === 1'b1) begin
        model_q      <= d;
        model_loaded <= 1'b1;
      end
    end

    assign expected[b] = model_q;
    assign loaded[b]   = model_loaded;
  end

  // ---------------------------------------------------------------------------
  // Compare on the falling edge of clk_per
  // ---------------------------------------------------------------------------
  int unsigned cycle;
  int unsigned checks;
  int unsigned failures;

  initial begin
    cycle    = 0;
    checks   = 0;
    failures = 0;
  end

  always @(negedge clk_per) begin
    cycle++;
    for (int b = 0; b < N_BANKS; b++) begin
      // Each bank is compared from its first load, since neither side is
      // defined before it.
      if (loaded[b]) begin
        checks++;
        if (q[b] !== expected[b]) begin
          failures++;
          if (failures <= 10) begin
            $display("FAIL cycle %0d bank %0d: q %h, enable flop %h", cycle, b, q[b], expected[b]);
          end
        end
      end
    end

    if (cycle == RUN_CYCLES) begin
      if (failures == 0 && checks >= MIN_CHECKS) begin
        $display("PASS tb_cg_reg (%0d checks)", checks);
      end else begin
        $display("FAIL tb_cg_reg (%0d checks, %0d failures)", checks, failures);
      end
      $finish;
    end
  end

endmodule
