// =============================================================================
// erc_cmd_frame.sv : register frame assembler with CRC check
// =============================================================================

module erc_cmd_frame
  import erc_pkg::*;
  import erc_cmd_pkg::*;
(
    input  logic            i_clk,
    input  logic            i_rst_n,
    input  logic            i_step,
    input  sym_kind_e       i_kind,
    input  logic      [7:0] i_byte,
    input  logic            i_cut,
    output reg_req_t        o_reg,
    output logic            o_crc_err,
    output logic            o_malformed
);

  localparam int unsigned COUNT_W = 4;
  localparam int unsigned SHIFT_W = 8 * WRITE_PAYLOAD;

  // ---------------------------------------------------------------------------
  // Frame state
  // ---------------------------------------------------------------------------
  logic                   open_r;
  logic                   open_nxt;
  logic                   write_r;
  logic                   write_nxt;
  logic     [COUNT_W-1:0] count_r;
  logic     [COUNT_W-1:0] count_nxt;
  logic     [SHIFT_W-1:0] shift_r;
  logic     [SHIFT_W-1:0] shift_nxt;
  logic     [       15:0] crc_r;
  logic     [       15:0] crc_nxt;

  reg_req_t               reg_nxt;
  reg_req_t               reg_r;
  logic                   crc_err_nxt;
  logic                   crc_err_r;
  logic                   malformed_nxt;
  logic                   malformed_r;

  logic     [       15:0] crc_byte;
  logic     [COUNT_W-1:0] frame_bytes;
  logic     [COUNT_W-1:0] payload_bytes;
  logic                   last_byte;

  assign crc_byte      = crc16_byte(crc_r, i_byte);
  assign frame_bytes   = write_r ? COUNT_W'(WRITE_BYTES) : COUNT_W'(READ_BYTES);
  assign payload_bytes = write_r ? COUNT_W'(WRITE_PAYLOAD) : COUNT_W'(READ_PAYLOAD);
  assign last_byte     = (count_r == frame_bytes - 1'b1);

  // ---------------------------------------------------------------------------
  // Next state
  // ---------------------------------------------------------------------------
  always_comb begin
    open_nxt      = open_r;
    write_nxt     = write_r;
    count_nxt     = count_r;
    shift_nxt     = shift_r;
    crc_nxt       = crc_r;
    reg_nxt       = '0;
    crc_err_nxt   = 1'b0;
    malformed_nxt = 1'b0;

    if (i_cut) begin
      // A lock event takes priority over the symbol of the same step.
      open_nxt      = 1'b0;
      malformed_nxt = open_r;
    end else if (i_step) begin
      unique case (i_kind)
        SYM_WRITE, SYM_READ: begin
          malformed_nxt = open_r;
          open_nxt      = 1'b1;
          write_nxt     = (i_kind == SYM_WRITE);
          count_nxt     = '0;
          crc_nxt       = CRC_INIT;
        end

        SYM_DATA: begin
          if (!open_r) begin
            malformed_nxt = 1'b1;
          end else begin
            count_nxt = count_r + 1'b1;
            crc_nxt   = crc_byte;
            if (count_r < payload_bytes) shift_nxt = {shift_r[SHIFT_W-9:0], i_byte};
            if (last_byte) begin
              open_nxt      = 1'b0;
              crc_err_nxt   = (crc_byte != '0);
              reg_nxt.valid = (crc_byte == '0);
              reg_nxt.write = write_r;
              reg_nxt.addr  = write_r ? shift_r[SHIFT_W-1-:16] : shift_r[15:0];
              reg_nxt.data  = write_r ? shift_r[31:0] : '0;
            end
          end
        end

        SYM_INVALID: begin
          open_nxt      = 1'b0;
          malformed_nxt = open_r;
        end

        default: ;
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      open_r      <= 1'b0;
      write_r     <= 1'b0;
      count_r     <= '0;
      crc_r       <= CRC_INIT;
      reg_r       <= '0;
      crc_err_r   <= 1'b0;
      malformed_r <= 1'b0;
    end else begin
      open_r      <= open_nxt;
      write_r     <= write_nxt;
      count_r     <= count_nxt;
      crc_r       <= crc_nxt;
      reg_r       <= reg_nxt;
      crc_err_r   <= crc_err_nxt;
      malformed_r <= malformed_nxt;
    end
  end

  // Payload bytes are data only and need no reset.
  always_ff @(posedge i_clk) begin
    shift_r <= shift_nxt;
  end

  assign o_reg       = reg_r;
  assign o_crc_err   = crc_err_r;
  assign o_malformed = malformed_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  a_count_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) open_r |-> count_r < frame_bytes);

  a_reg_or_crc :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(reg_r.valid && crc_err_r));

  a_reg_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) reg_r.valid |=> !reg_r.valid);

endmodule
