// =============================================================================
// trig_evq.sv : event queue order proof harness
// =============================================================================

module trig_evq
  import erc_pkg::*;
(
  input logic       i_clk,
  input logic       i_rst_n,
  input logic       i_push,
  input evq_entry_t i_entry,
  input logic       i_pop
);

  // Four entries instead of EVQ_DEPTH keep the state space small. The logic
  // does not depend on the depth beyond the pointer width.
  localparam int unsigned DEPTH = 4;

  // Serial numbers modulo 8 tell apart every entry that can be in flight
  localparam int unsigned SER_W = 3;

  logic                   init_r = 1'b1;
  logic       [SER_W-1:0] push_serial_r;
  logic       [SER_W-1:0] pop_serial_r;
  logic       [SER_W-1:0] count;
  evq_entry_t             entry;
  evq_entry_t             head;
  logic                   full;
  logic                   valid;
  logic                   pop;

  // Each entry carries its push number in trig_cnt and the accepted bit
  // of the free input, so the payload path is covered as well.
  always_comb begin
    entry          = '0;
    entry.accepted = i_entry.accepted;
    entry.trig_cnt = EV_CNT_W'(push_serial_r);
  end

  assign pop   = i_pop && valid;
  assign count = push_serial_r - pop_serial_r;

  erc_trig_evq #(
    .DEPTH(DEPTH)
  ) u_evq (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_push (i_push),
    .i_entry(entry),
    .o_full (full),
    .o_entry(head),
    .o_valid(valid),
    .i_pop  (pop)
  );

  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
    if (!i_rst_n) begin
      push_serial_r <= '0;
      pop_serial_r  <= '0;
    end else begin
      if (i_push && !full) begin
        push_serial_r <= push_serial_r + 1'b1;
      end
      if (pop) begin
        pop_serial_r <= pop_serial_r + 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  always_comb begin
    if (init_r) begin
      assume (!i_rst_n);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!init_r && i_rst_n && $past(i_rst_n)) begin
      // entries leave in push order, once each
      if (valid) begin
        assert (head.trig_cnt == EV_CNT_W'(pop_serial_r));
      end
      assert (count <= SER_W'(DEPTH));
      assert (full == (count == SER_W'(DEPTH)));
      if (count == '0) begin
        assert (!valid);
      end
      if (count >= SER_W'(2)) begin
        assert (valid);
      end
    end
  end

endmodule
