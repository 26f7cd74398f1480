// =============================================================================
// dcol_bus.sv : grant bound proof harness, two-core DC
// =============================================================================

module dcol_bus
  import erc_pkg::*;
#(
  parameter  bit          STREAM = 1'b0,
  localparam int unsigned CORES  = 2,
  localparam int unsigned ROWS   = CORES * ROWS_PER_CORE,
  localparam int unsigned WORD_W = CORE_WORD_W
) (
  input logic                        i_clk,
  input logic                        i_rst_n,
  input logic                        i_sw_start,
  input logic                        i_en,
  input logic [ROWS-1:0]             i_new_req,
  input logic [ROWS-1:0]             i_drop,
  input logic [ROWS-1:0][WORD_W-1:0] i_word
);

  localparam int unsigned CNT_W = 4;
  localparam int unsigned BOUND = ROWS_PER_CORE * CORES;

  // ---------------------------------------------------------------------------
  // Requests
  // ---------------------------------------------------------------------------
  // In a TRIG sweep the requests of the start stay until granted. In
  // continuous mode a region may raise a request at any time and drop it
  // before its grant, as an entry freed by age does.
  logic [ROWS-1:0] pending_r;
  logic [ROWS-1:0] req;
  logic [ROWS-1:0] gnt;

  if (STREAM) begin : g_req_stream
    assign req = (pending_r | i_new_req) & ~i_drop;
  end else begin : g_req_trig
    assign req = i_sw_start ? i_new_req : pending_r;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pending_r <= '0;
    end else begin
      pending_r <= req & ~gnt;
    end
  end

  // ---------------------------------------------------------------------------
  // Two slices of one DC
  // ---------------------------------------------------------------------------
  logic      [CORES:0] req_chain;
  logic      [CORES:0] ahead_chain;
  bus_word_t [CORES:0] bus_chain;

  assign req_chain[0]     = 1'b0;
  assign ahead_chain[0]   = 1'b0;
  assign bus_chain[CORES] = '0;

  for (genvar crow = 0; crow < CORES; crow++) begin : g_core
    erc_core_bus #(
      .STREAM(STREAM)
    ) u_bus (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_crow       (CROW_W'(crow)),
      .i_en         (i_en),
      .i_req_below  (req_chain[crow]),
      .o_req_below  (req_chain[crow+1]),
      .i_req_any    (req_chain[CORES]),
      .i_ahead_below(ahead_chain[crow]),
      .o_ahead_below(ahead_chain[crow+1]),
      .i_ahead_any  (ahead_chain[CORES]),
      .i_req        (req[ROWS_PER_CORE*crow+:ROWS_PER_CORE]),
      .i_word       (i_word[ROWS_PER_CORE*crow+:ROWS_PER_CORE]),
      .o_gnt        (gnt[ROWS_PER_CORE*crow+:ROWS_PER_CORE]),
      .i_bus        (bus_chain[crow+1]),
      .o_bus        (bus_chain[crow])
    );
  end

  // ---------------------------------------------------------------------------
  // Grant bound
  // ---------------------------------------------------------------------------
  logic [CNT_W-1:0]            start_reqs_r;
  logic [ ROWS-1:0][CNT_W-1:0] wait_r;
  logic [CNT_W-1:0]            start_reqs;
  logic [ ROWS-1:0][CNT_W-1:0] wait_cnt;
  logic                        init_r = 1'b1;

  always_comb begin
    start_reqs = start_reqs_r;
    wait_cnt   = wait_r;
    if (!STREAM && i_sw_start) begin
      start_reqs = CNT_W'($countones(i_new_req));
      wait_cnt   = '0;
    end
  end

  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
    if (!i_rst_n) begin
      start_reqs_r <= '0;
      wait_r       <= '0;
    end else begin
      start_reqs_r <= start_reqs;
      for (int row = 0; row < ROWS; row++) begin
        if (gnt[row] || !req[row]) begin
          wait_r[row] <= '0;
        end else if (i_en) begin
          wait_r[row] <= wait_cnt[row] + 1'b1;
        end else begin
          wait_r[row] <= wait_cnt[row];
        end
      end
    end
  end

`ifdef FORMAL
  always_comb begin
    if (init_r) begin
      assume (!i_rst_n);
    end
  end

  always_comb begin
    if (!init_r && i_rst_n) begin
      for (int row = 0; row < ROWS; row++) begin
        if (STREAM) begin
          // Granted within ROWS_PER_CORE turns of its core, each after at
          // most one turn of every other core
          if (req[row] && i_en) begin
            assert (wait_cnt[row] < CNT_W'(BOUND));
          end
        end else begin
          // Granted within the number of requests of the sweep start
          if (req[row] && i_en) begin
            assert (wait_cnt[row] < start_reqs);
          end
          // Every grant so far went to another request of the same sweep
          if (req[row]) begin
            assert (CNT_W'(wait_cnt[row] + CNT_W'($countones(req))) <= start_reqs);
          end
        end
      end

      // One grant per cycle while enabled
      assert ((gnt & (gnt - 1'b1)) == '0);
      assert ((gnt != '0) == (i_en && req != '0));

      // A sweep is read in ascending core row
      if (!STREAM && gnt[ROWS-1:ROWS_PER_CORE] != '0) begin
        assert (req[ROWS_PER_CORE-1:0] == '0);
      end

      // The foot carries the granted region
      assert (bus_chain[0].valid == (gnt != '0));
      for (int row = 0; row < ROWS; row++) begin
        if (gnt[row]) begin
          assert (bus_chain[0].row == ROW_W'(row));
          assert ({bus_chain[0].ts, bus_chain[0].hitmap, bus_chain[0].tot, bus_chain[0].ft} == i_word[row]);
        end
      end
    end
  end
`endif

endmodule
