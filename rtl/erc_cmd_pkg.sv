// =============================================================================
// erc_cmd_pkg.sv : command code constants and symbol kinds
// =============================================================================

package erc_cmd_pkg;

  // ---------------------------------------------------------------------------
  // Symbol kinds after decoding
  // ---------------------------------------------------------------------------
  typedef enum logic [3:0] {
    SYM_INVALID = 4'd0,
    SYM_IDLE    = 4'd1,
    SYM_SYNC    = 4'd2,
    SYM_CAL     = 4'd3,
    SYM_BCR     = 4'd4,
    SYM_ECR     = 4'd5,
    SYM_WRITE   = 4'd6,
    SYM_READ    = 4'd7,
    SYM_DATA    = 4'd8,
    SYM_TRIG    = 4'd9
  } sym_kind_e;

  // ---------------------------------------------------------------------------
  // Code
  // ---------------------------------------------------------------------------
  localparam int unsigned SYM_W = 16;
  localparam int unsigned DATA_W = 11;
  localparam int unsigned CHECK_W = 4;
  localparam int unsigned PAYLOAD_W = 10;

  localparam logic [SYM_W-1:0] SYNC_CODE = 16'h04BF;

  // Control symbols: d[10:9] = 00, opcode in d[8:4], argument in d[3:0]
  localparam logic [4:0] OP_IDLE = 5'h01;
  localparam logic [4:0] OP_SYNC = 5'h02;
  localparam logic [4:0] OP_CAL = 5'h03;
  localparam logic [4:0] OP_BCR = 5'h04;
  localparam logic [4:0] OP_ECR = 5'h05;
  localparam logic [4:0] OP_WRITE = 5'h06;
  localparam logic [4:0] OP_READ = 5'h07;
  localparam logic [3:0] SYNC_ARG = 4'h5;

  // ---------------------------------------------------------------------------
  // Alignment and frames
  // ---------------------------------------------------------------------------
  localparam int unsigned SYNC_PERIOD = 32;
  localparam int unsigned SLOT_W = 5;
  localparam int unsigned ANCHOR_INTERVALS = 4;
  localparam int unsigned AGE_W = 3;
  localparam logic [AGE_W-1:0] AGE_NONE = 3'(ANCHOR_INTERVALS);

  localparam int unsigned WRITE_BYTES = 8;
  localparam int unsigned READ_BYTES = 4;
  localparam int unsigned WRITE_PAYLOAD = 6;
  localparam int unsigned READ_PAYLOAD = 2;

  localparam logic [15:0] CRC_POLY = 16'h1021;
  localparam logic [15:0] CRC_INIT = 16'hFFFF;

  localparam int unsigned CAL_SLOTS = 16;

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------
  // Column of data bit i: the i-th 4-bit value of weight two or more.
  function automatic logic [CHECK_W-1:0] check_bits(input logic [DATA_W-1:0] data);
    localparam logic [CHECK_W-1:0] COLUMN[DATA_W] = '{
        4'b0011,
        4'b0101,
        4'b0110,
        4'b0111,
        4'b1001,
        4'b1010,
        4'b1011,
        4'b1100,
        4'b1101,
        4'b1110,
        4'b1111
    };
    logic [CHECK_W-1:0] check;
    check = '0;
    for (int i = 0; i < DATA_W; i++) begin
      if (data[i]) check ^= COLUMN[i];
    end
    return check;
  endfunction

  function automatic logic [15:0] crc16_byte(input logic [15:0] crc, input logic [7:0] byte_in);
    logic [15:0] value;
    value = crc ^ {byte_in, 8'h00};
    for (int i = 0; i < 8; i++) begin
      value = value[15] ? ((value << 1) ^ CRC_POLY) : (value << 1);
    end
    return value;
  endfunction

endpackage
