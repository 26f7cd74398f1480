// =============================================================================
// erc_enc_pkg.sv : encoder codes and pipeline types
// =============================================================================

package erc_enc_pkg;

  import erc_pkg::*;

  // ---------------------------------------------------------------------------
  // Field widths of the bit strings
  // ---------------------------------------------------------------------------
  localparam int unsigned MCODE_W = 6;
  localparam int unsigned ADDR_W = 32;
  localparam int unsigned QUAD_W = 32;
  localparam int unsigned RTOT_W = PIX_PER_REGION * TOT_W;
  localparam int unsigned TREE_W = 160;
  localparam int unsigned CTL_W = 48;
  localparam int unsigned HDR_LEN = 38;
  localparam int unsigned OPT_W = 4;
  localparam int unsigned OPT_LEN = 2 + OPT_W;
  localparam int unsigned TRL_LEN = 1 + $bits(evt_flags_t) + 2 * EV_CNT_W;

  // STREAM frames
  localparam int unsigned FRAME_FLAGS_W = 4;
  localparam int unsigned FULL_HDR_LEN = 1 + 1 + 1 + BX_W + BCID_W + FRAME_FLAGS_W;
  localparam int unsigned OPT_ZEROS = 8;
  localparam int unsigned STR_ADDR_LEN = 1 + CCOL_W + CROW_W;
  localparam int unsigned INC_CNT_W = $clog2(FRAME_FULL_PERIOD);
  localparam int unsigned DELTA_W = $clog2(FRAME_DELTA_MAX + 1);

  // Longest core address (TRIG: two Exp-Golomb codes of 63), tree code and
  // control code that a record can carry with a core
  localparam int unsigned ADDR_MAX_LEN = 27;
  localparam int unsigned TREE_MAX_LEN = 126;
  localparam int unsigned CORE_CTL_MAX_LEN = TRL_LEN + 3;

  // ---------------------------------------------------------------------------
  // Collected core or control item
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic                            core;
    logic                            same_col;
    logic [CCOL_W-1:0]               col_step;
    logic [CROW_W-1:0]               row_step;
    logic [15:0][PIX_PER_REGION-1:0] map;
    logic [15:0][RTOT_W-1:0]         tot;
    logic                            tot_drop;
    logic                            ft_en;
    logic                            ctl;
    item_kind_e                      kind;
    logic                            frame_open;
    logic [TAG_W+1:0]                label;
    logic [BCID_W-1:0]               bcid;
    logic [EV_CNT_W-1:0]             trig_cnt;
    logic [EV_CNT_W-1:0]             dropped;
    logic [EV_CNT_W-1:0]             evq_lost;
    evt_flags_t                      flags;
    // STREAM frame header
    logic [CCOL_W-1:0]               ccol;
    logic [CROW_W-1:0]               crow;
    logic                            inc;
    logic [DELTA_W-1:0]              delta;
    logic [BX_W-1:0]                 bx;
    logic [FRAME_FLAGS_W-1:0]        frame_flags;
  } enc_tok_t;

  // ---------------------------------------------------------------------------
  // Child mask code, left column against right column first
  // ---------------------------------------------------------------------------
  function automatic logic [MCODE_W+2:0] mask_code(input logic [3:0] mask);
    logic [MCODE_W-1:0] code;
    logic [        2:0] len;
    unique case (mask)
      4'b0001: {code, len} = {6'b000000, 3'd2};
      4'b0010: {code, len} = {6'b000100, 3'd3};
      4'b0011: {code, len} = {6'b001100, 3'd4};
      4'b0100: {code, len} = {6'b000010, 3'd3};
      4'b0101: {code, len} = {6'b000011, 3'd3};
      4'b0110: {code, len} = {6'b011100, 3'd5};
      4'b0111: {code, len} = {6'b011110, 3'd5};
      4'b1000: {code, len} = {6'b001010, 3'd4};
      4'b1001: {code, len} = {6'b011010, 3'd5};
      4'b1010: {code, len} = {6'b001011, 3'd4};
      4'b1011: {code, len} = {6'b011011, 3'd5};
      4'b1100: {code, len} = {6'b111010, 3'd6};
      4'b1101: {code, len} = {6'b111110, 3'd6};
      4'b1110: {code, len} = {6'b111011, 3'd6};
      4'b1111: {code, len} = {6'b111111, 3'd6};
      default: {code, len} = {6'b000000, 3'd0};
    endcase
    return {code, len};
  endfunction

  // ---------------------------------------------------------------------------
  // Exp-Golomb code of a 6-bit value, orders 0 and 1
  // ---------------------------------------------------------------------------
  // The code is the value plus 2^k written in 2n - 1 - k bits, where n is its
  // bit length, so only the length has to be computed.
  function automatic logic [10:0] exp_golomb(input logic [5:0] value, input logic order);
    logic [6:0] word;
    logic [2:0] bits;
    word = {1'b0, value} + (order ? 7'd2 : 7'd1);
    bits = 3'd1;
    for (int i = 1; i < 7; i++) begin
      if (word[i]) begin
        bits = 3'(i + 1);
      end
    end
    return {word, 4'({bits, 1'b0}) - 4'd1 - 4'(order)};
  endfunction

  // ---------------------------------------------------------------------------
  // Increment header of a STREAM frame
  // ---------------------------------------------------------------------------
  // EG0(delta - 1) is delta itself written in 2n - 1 bits, n being its bit
  // length, so the header 0, 1, EG0 is delta with a 1 placed 2n - 1 bits up.
  function automatic logic [FULL_HDR_LEN+5:0] inc_header(input logic [DELTA_W-1:0] delta);
    logic [FULL_HDR_LEN-1:0] code;
    logic [             5:0] len;
    int unsigned             bits;
    bits = 1;
    for (int i = 1; i < DELTA_W; i++) begin
      if (delta[i]) begin
        bits = i + 1;
      end
    end
    code = FULL_HDR_LEN'(delta) | (FULL_HDR_LEN'(1) << (2 * bits - 1));
    len  = 6'(2 * bits + 1);
    return {code, len};
  endfunction

  function automatic logic [3:0] morton(input logic [1:0] x, input logic [1:0] y);
    return {y[1], x[1], y[0], x[0]};
  endfunction

endpackage
