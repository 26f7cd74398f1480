// =============================================================================
// tb_dff_chain.sv : flip-flop cell chains against testbench shift registers
// =============================================================================

`timescale 1ps / 1ps

module tb_dff_chain;

  localparam int unsigned STAGES = 3;
  localparam int unsigned CYCLES = 2000;
  localparam int unsigned HALF_PS = 1250;
  localparam int unsigned RESET_EVERY = 37;

  logic clk = 1'b0;
  logic data_rise_r = 1'b0;
  logic data_fall_r = 1'b0;
  logic rst_n_r = 1'b0;
  logic one;
  int   checks = 0;
  int   errors = 0;
  int   cycle = 0;
  localparam int unsigned CHAINS = 10;
  int chain_errors[CHAINS];
  string chain_names[CHAINS];

  assign one = 1'b1;

  // ===========================================================================
  // Chains
  // ===========================================================================
  // Each chain takes its data from a testbench flop of its own edge, and its
  // QN cells are joined through the platform inverter as in the netlists.
  `define ERC_CHAIN(NAME, CELL, OUT, INVERT, DATA) \
  logic [STAGES:0] NAME; \
  assign NAME[0] = DATA; \
  for (genvar stage = 0; stage < STAGES; stage++) begin : g_``NAME \
    wire out; \
    CELL u_cell ( \
        .OUT(out), \
        .D  (NAME[stage]), \
        .CLK(clk) \
    ); \
    if (INVERT) begin : g_inv \
      INVx1_ASAP7_75t_R u_inv ( \
          .Y(NAME[stage+1]), \
          .A(out) \
      ); \
    end else begin : g_buf \
      assign NAME[stage+1] = out; \
    end \
  end

  `ERC_CHAIN(hqn1, DFFHQNx1_ASAP7_75t_R, QN, 1, data_rise_r)
  `ERC_CHAIN(hqn2, DFFHQNx2_ASAP7_75t_R, QN, 1, data_rise_r)
  `ERC_CHAIN(hqn3, DFFHQNx3_ASAP7_75t_R, QN, 1, data_rise_r)
  `ERC_CHAIN(hq4, DFFHQx4_ASAP7_75t_R, Q, 0, data_rise_r)
  `ERC_CHAIN(lqn1, DFFLQNx1_ASAP7_75t_R, QN, 1, data_fall_r)
  `ERC_CHAIN(lqn2, DFFLQNx2_ASAP7_75t_R, QN, 1, data_fall_r)
  `ERC_CHAIN(lqn3, DFFLQNx3_ASAP7_75t_R, QN, 1, data_fall_r)
  `ERC_CHAIN(lq4, DFFLQx4_ASAP7_75t_R, Q, 0, data_fall_r)

  `undef ERC_CHAIN

  // Asynchronous reset cell, once on data and once as a reset synchronizer
  // with its release
  logic [STAGES:0] asr_data;
  logic [STAGES:0] asr_sync;

  assign asr_data[0] = data_rise_r;
  assign asr_sync[0] = one;

  for (genvar stage = 0; stage < STAGES; stage++) begin : g_asr
    wire data_out;
    wire sync_out;

    DFFASRHQNx1_ASAP7_75t_R u_data (
        .QN    (data_out),
        .D     (asr_data[stage]),
        .RESETN(one),
        .SETN  (one),
        .CLK   (clk)
    );

    DFFASRHQNx1_ASAP7_75t_R u_sync (
        .QN    (sync_out),
        .D     (asr_sync[stage]),
        .RESETN(rst_n_r),
        .SETN  (one),
        .CLK   (clk)
    );

    INVx1_ASAP7_75t_R u_data_inv (
        .Y(asr_data[stage+1]),
        .A(data_out)
    );

    INVx1_ASAP7_75t_R u_sync_inv (
        .Y(asr_sync[stage+1]),
        .A(sync_out)
    );
  end

  // ===========================================================================
  // Reference shift registers
  // ===========================================================================
  logic [STAGES:1] rise_ref_r;
  logic [STAGES:1] fall_ref_r;
  logic [STAGES:1] sync_ref_r;

  always @(posedge clk) begin
    rise_ref_r <= {rise_ref_r[STAGES-1:1], data_rise_r};
  end

  always @(negedge clk) begin
    fall_ref_r <= {fall_ref_r[STAGES-1:1], data_fall_r};
  end

  always @(posedge clk or negedge rst_n_r) begin
    if (!rst_n_r) sync_ref_r <= '0;
    else sync_ref_r <= {sync_ref_r[STAGES-1:1], 1'b1};
  end

  // ===========================================================================
  // Stimulus and checks
  // ===========================================================================
  task automatic compare(input int chain, input string name, input logic [STAGES:1] got,
                         input logic [STAGES:1] expected);
    checks++;
    if (got !== expected) begin
      errors++;
      chain_errors[chain]++;
      chain_names[chain] = name;
      if (chain_errors[chain] <= 3)
        $display(
            "FAIL tb_dff_chain cycle %0d %s: stages %b, expected %b", cycle, name, got, expected
        );
    end
  endtask

  initial begin
    forever #(HALF_PS * 1ps) clk = ~clk;
  end

  // Stimulus flops change on their own edge, as the netlists' flops do
  always @(posedge clk) begin
    data_rise_r <= 1'($urandom);
    rst_n_r     <= (cycle % RESET_EVERY) >= 2;
    cycle       <= cycle + 1;
  end

  always @(negedge clk) begin
    data_fall_r <= 1'($urandom);
  end

  // Rising-edge chains are compared at the falling edge and the other way round
  always @(negedge clk) begin
    if (cycle > STAGES + 1) begin
      compare(0, "DFFHQNx1", hqn1[STAGES:1], rise_ref_r);
      compare(1, "DFFHQNx2", hqn2[STAGES:1], rise_ref_r);
      compare(2, "DFFHQNx3", hqn3[STAGES:1], rise_ref_r);
      compare(3, "DFFHQx4", hq4[STAGES:1], rise_ref_r);
      compare(4, "DFFASRHQNx1 data", asr_data[STAGES:1], rise_ref_r);
      compare(5, "DFFASRHQNx1 reset", asr_sync[STAGES:1], sync_ref_r);
    end
  end

  always @(posedge clk) begin
    if (cycle > STAGES + 1) begin
      compare(6, "DFFLQNx1", lqn1[STAGES:1], fall_ref_r);
      compare(7, "DFFLQNx2", lqn2[STAGES:1], fall_ref_r);
      compare(8, "DFFLQNx3", lqn3[STAGES:1], fall_ref_r);
      compare(9, "DFFLQx4", lq4[STAGES:1], fall_ref_r);
    end
  end

  initial begin
    wait (cycle == CYCLES);
    foreach (chain_errors[chain]) begin
      if (chain_errors[chain] > 0)
        $display("[tb_dff_chain] %s: %0d mismatches", chain_names[chain], chain_errors[chain]);
    end
    if (errors == 0 && checks > 0) $display("PASS tb_dff_chain (%0d checks)", checks);
    else $display("FAIL tb_dff_chain (%0d of %0d checks failed)", errors, checks);
    $finish;
  end

endmodule
