// =============================================================================
// tb_reset_x.sv : block netlist leaves reset from X, Icarus
// =============================================================================

`timescale 1ns / 1ps

// Every port is joined to a vector wider than any port of the block. The
// simulator pads the unused high bits of an output with zeros, so any X seen
// comes from the netlist. ERC_GATE_CORE selects erc_core, ERC_GATE_TOP
// erc_top, ERC_GATE_STREAM erc_stream_top, else erc_trig.

// The STREAM top has the ports and clocks of erc_top.
`ifdef ERC_GATE_STREAM
`define ERC_GATE_TOP
`define ERC_GATE_TOP_MODULE erc_stream_top
`else
`define ERC_GATE_TOP_MODULE erc_top
`endif

module tb_reset_x;

  localparam int WIDE = 4096;
  localparam int RUN_CYCLES = 2000;

  logic            clk;
  logic            rst_n;
  logic [WIDE-1:0] zero;
  int              cycle;
  int              failures;

`ifndef ERC_GATE_TOP
  initial clk = 1'b0;
  always #1 clk = ~clk;
`endif

  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  function automatic int unknown_bits(input logic [WIDE-1:0] value);
    int count;
    count = 0;
    for (int i = 0; i < WIDE; i++) begin
      if ((value[i] !== 1'b0) && (value[i] !== 1'b1)) begin
        count++;
      end
    end
    return count;
  endfunction

  task automatic check(input string name, input logic [WIDE-1:0] value);
    if ((^value) === 1'bx) begin
      failures++;
      if (failures <= 20) begin
        $display("FAIL cycle %0d: %s has %0d unknown bits", cycle, name, unknown_bits(value));
      end
    end
  endtask

`ifdef ERC_GATE_CORE

  // ---------------------------------------------------------------------------
  // erc_core, one crossing a cycle
  // ---------------------------------------------------------------------------
  localparam string BLOCK = "erc_core";
  localparam int RESET_CYCLES = 4;

  wire [WIDE-1:0] inj;
  wire [WIDE-1:0] pcfg_rsp;
  wire [WIDE-1:0] req;
  wire [WIDE-1:0] word;
  wire [WIDE-1:0] st;
  wire [WIDE-1:0] hot;
  wire [WIDE-1:0] stuck;

  erc_core u_dut (
    .i_clk     (clk),
    .i_rst_n   (rst_n),
    .i_ccol    (zero),
    .i_crow    (zero),
    .i_disc    (zero),
    .o_inj     (inj),
    .i_ts      (zero),
    .i_bcast   (zero),
    .i_pcfg    (zero),
    .o_pcfg_rsp(pcfg_rsp),
    .o_req     (req),
    .i_gnt     (zero),
    .o_word    (word),
    .o_st      (st),
    .o_hot     (hot),
    .o_stuck   (stuck)
  );

  task automatic check_outputs();
    check("o_inj", inj);
    check("o_pcfg_rsp", pcfg_rsp);
    check("o_req", req);
    check("o_st", st);
    check("o_hot", hot);
    check("o_stuck", stuck);
  endtask

  // The region word is hit data and is only defined with its request.
  task automatic report_data();
    $display("o_word has %0d unknown bits with o_req low (data, not checked)", unknown_bits(word));
  endtask

`elsif ERC_GATE_TOP

  // ---------------------------------------------------------------------------
  // erc_top or erc_stream_top, clk_bx at a tenth of clk_per with rising edges
  // aligned
  // ---------------------------------------------------------------------------
`ifdef ERC_GATE_STREAM
  localparam string BLOCK = "erc_stream_top";
`else
  localparam string BLOCK = "erc_top";
`endif
  localparam int BX_RATIO = 10;
  localparam int RESET_CYCLES = 20 * BX_RATIO;

  logic           clk_bx;

  wire [WIDE-1:0] inj;
  wire [WIDE-1:0] cal;
  wire [WIDE-1:0] lane;

  // The top-level test's clock source, at the 2 ns period of the other checks
  tb_pll #(
    .PER_HALF_PS(1000),
    .BX_RATIO   (BX_RATIO),
    .START_PS   (1000)
  ) u_pll (
    .o_clk_per(clk),
    .o_clk_bx (clk_bx)
  );

  // Both resets are held together.
  `ERC_GATE_TOP_MODULE u_dut (
    .i_clk_per  (clk),
    .i_clk_bx   (clk_bx),
    .i_rst_per_n(rst_n),
    .i_rst_bx_n (rst_n),
    .i_disc     (zero),
    .o_inj      (inj),
    .o_cal      (cal),
    .i_cmd      (zero),
    .o_lane     (lane)
  );

  task automatic check_outputs();
    check("o_inj", inj);
    check("o_cal", cal);
    check("o_lane", lane);
  endtask

  // The lane words are sent on every crossing and are checked with the rest.
  task automatic report_data();
    $display("o_lane has %0d unknown bits", unknown_bits(lane));
  endtask

`else

  // ---------------------------------------------------------------------------
  // erc_trig, one crossing strobe every ten cycles
  // ---------------------------------------------------------------------------
  localparam string BLOCK = "erc_trig";
  localparam int BX_DIV = 10;
  localparam int RESET_CYCLES = 4 * BX_DIV;

  logic           bx_stb;
  logic [   15:0] bx_count;

  wire [WIDE-1:0] bc;
  wire [WIDE-1:0] sweep;
  wire [WIDE-1:0] evq;
  wire [WIDE-1:0] evq_valid;
  wire [WIDE-1:0] tag_flags;
  wire [WIDE-1:0] evq_ovf_err;
  wire [WIDE-1:0] stat;

  erc_trig u_dut (
    .i_clk        (clk),
    .i_rst_n      (rst_n),
    .i_bx_stb     (bx_stb),
    .i_bx_count   (bx_count),
    .i_trig       (zero),
    .i_bcr        (zero),
    .i_ecr        (zero),
    .i_cfg        (zero),
    .i_mat_rst    (zero),
    .i_xflags     (zero),
    .i_dc_done_seq(zero),
    .i_evq_pop    (zero),
    .i_flag_tag   (zero),
    .i_tag_free   (zero),
    .i_abort      (zero),
    .i_abort_seq  (zero),
    .i_cnt_clear  (zero),
    .i_cmd_anchor (zero),
    .i_cmd_slip   (zero),
    .o_bc         (bc),
    .o_sweep      (sweep),
    .o_evq        (evq),
    .o_evq_valid  (evq_valid),
    .o_tag_flags  (tag_flags),
    .o_evq_ovf_err(evq_ovf_err),
    .o_stat       (stat)
  );

  initial begin
    bx_stb   = 1'b0;
    bx_count = 16'd1000;
  end

  always @(posedge clk) begin
    bx_stb   <= ((cycle + 1) % BX_DIV) == 0;
    bx_count <= bx_count + 16'(bx_stb);
  end

  task automatic check_outputs();
    check("o_bc", bc);
    check("o_sweep", sweep);
    check("o_evq_valid", evq_valid);
    check("o_tag_flags", tag_flags);
    check("o_evq_ovf_err", evq_ovf_err);
    check("o_stat", stat);
  endtask

  // The event queue entry is RAM data and is only defined with o_evq_valid.
  task automatic report_data();
    $display("o_evq has %0d unknown bits with o_evq_valid low (data, not checked)", unknown_bits(evq));
  endtask

`endif

  // ---------------------------------------------------------------------------
  // Reset and checks
  // ---------------------------------------------------------------------------
  initial begin
    zero     = '0;
    cycle    = 0;
    rst_n    = 1'b0;
    failures = 0;

    repeat (RESET_CYCLES) @(posedge clk);
    rst_n <= 1'b1;
    @(negedge clk);

    repeat (RUN_CYCLES) begin
      check_outputs();
      @(negedge clk);
    end

    report_data();
    if (failures == 0) begin
      $display("PASS %s reset from X, %0d cycles after reset checked", BLOCK, RUN_CYCLES);
    end else begin
      $display("FAIL %s reset from X, %0d failures", BLOCK, failures);
    end
    $finish;
  end

endmodule

`undef ERC_GATE_TOP_MODULE
