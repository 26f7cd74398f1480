// =============================================================================
// erc_core_bus.sv : DC bus slice of one core
// =============================================================================

module erc_core_bus
  import erc_pkg::*;
#(
  parameter  bit          STREAM  = 1'b0,
  parameter  int unsigned FT_BITS = FT_MAX,
  localparam int unsigned WORD_W  = CORE_WORD_W
) (
  input  logic                                      i_clk,
  input  logic                                      i_rst_n,
  input  logic      [       CROW_W-1:0]             i_crow,
  input  logic                                      i_en,
  input  logic                                      i_req_below,
  output logic                                      o_req_below,
  input  logic                                      i_req_any,
  input  logic                                      i_ahead_below,
  output logic                                      o_ahead_below,
  input  logic                                      i_ahead_any,
  input  logic      [ROWS_PER_CORE-1:0]             i_req,
  input  logic      [ROWS_PER_CORE-1:0][WORD_W-1:0] i_word,
  output logic      [ROWS_PER_CORE-1:0]             o_gnt,
  input  bus_word_t                                 i_bus,
  output bus_word_t                                 o_bus
);

  localparam int unsigned PTR_W = $clog2(ROWS_PER_CORE);

  // ---------------------------------------------------------------------------
  // Token chain
  // ---------------------------------------------------------------------------
  logic any_req;
  logic take;

  assign any_req     = |i_req;
  assign o_req_below = i_req_below || any_req;

  if (STREAM) begin : g_wrap
    // Slices above the last served core row are ahead of the token. The
    // lowest requesting slice ahead takes the bus, and if none is ahead the
    // lowest requesting slice of the DC takes it, so the token wraps.
    logic ahead_r;
    logic ahead_req;

    assign ahead_req     = ahead_r && any_req;
    assign o_ahead_below = i_ahead_below || ahead_req;
    assign take          = i_en && any_req
                           && (ahead_r ? !i_ahead_below : (!i_ahead_any && !i_req_below));

    // After a grant the slices above the taker are ahead. The taker is the
    // lowest slice ahead when one requests, else the lowest of the DC.
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        ahead_r <= 1'b0;
      end else if (i_en && i_req_any) begin
        ahead_r <= i_ahead_any ? i_ahead_below : i_req_below;
      end
    end
  end else begin : g_chain
    // A request line and the bus enable are all a TRIG slice needs.
    /* verilator lint_off UNUSEDSIGNAL */
    logic unused;
    /* verilator lint_on UNUSEDSIGNAL */

    assign unused        = i_req_any ^ i_ahead_any ^ i_ahead_below;
    assign o_ahead_below = 1'b0;
    assign take          = i_en && !i_req_below && any_req;
  end

  // ---------------------------------------------------------------------------
  // Round-robin pick
  // ---------------------------------------------------------------------------
  logic [PTR_W-1:0] ptr_r;
  logic [PTR_W-1:0] pick;

  always_comb begin
    pick = ptr_r;
    for (int unsigned step = ROWS_PER_CORE; step > 0; step--) begin
      if (i_req[PTR_W'(ptr_r+PTR_W'(step-1))]) begin
        pick = PTR_W'(ptr_r + PTR_W'(step - 1));
      end
    end
  end

  always_comb begin
    o_gnt = '0;
    if (take) begin
      o_gnt[pick] = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ptr_r <= '0;
    end else if (take) begin
      ptr_r <= PTR_W'(pick + 1'b1);
    end
  end

  // ---------------------------------------------------------------------------
  // Data towards the foot
  // ---------------------------------------------------------------------------
  // Code bits above FT_BITS are cleared, so that no stage of the chain keeps
  // logic for them.
  localparam logic [FT_MAX-1:0] FT_KEEP = FT_MAX'((1 << FT_BITS) - 1);

  always_comb begin
    o_bus = i_bus;
    if (take) begin
      o_bus.valid = 1'b1;
      o_bus.row = {i_crow, pick};
      {o_bus.ts, o_bus.hitmap, o_bus.tot, o_bus.ft} = i_word[pick];
    end
    o_bus.ft &= {PIX_PER_REGION{FT_KEEP}};
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_gnt_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_gnt));

  a_gnt_req :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_gnt & ~i_req) == '0);

  a_no_collision :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) take |-> !i_bus.valid);
`endif

endmodule
