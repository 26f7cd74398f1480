// =============================================================================
// erc_cmd_sym.sv : command symbol decoder
// =============================================================================

module erc_cmd_sym
  import erc_cmd_pkg::*;
(
    input  logic      [    SYM_W-1:0] i_sym,
    output sym_kind_e                 o_kind,
    output logic      [PAYLOAD_W-1:0] o_payload
);

  logic [DATA_W-1:0] data;
  logic              codeword;
  logic [       4:0] opcode;
  logic [       3:0] argument;

  assign data     = i_sym[SYM_W-1-:DATA_W];
  assign codeword = (check_bits(data) == i_sym[CHECK_W:1]) && !(^i_sym);
  assign opcode   = data[8:4];
  assign argument = data[3:0];

  // ---------------------------------------------------------------------------
  // Kind and payload
  // ---------------------------------------------------------------------------
  always_comb begin
    o_kind    = SYM_INVALID;
    o_payload = '0;

    if (codeword) begin
      if (data[10]) begin
        if (data[9:6] != 4'h0) begin
          o_kind    = SYM_TRIG;
          o_payload = data[9:0];
        end
      end else if (data[9]) begin
        if (!data[8]) begin
          o_kind    = SYM_DATA;
          o_payload = {2'b00, data[7:0]};
        end
      end else begin
        unique case (opcode)
          OP_IDLE:  if (argument == 4'h0) o_kind = SYM_IDLE;
          OP_SYNC:  if (argument == SYNC_ARG) o_kind = SYM_SYNC;
          OP_CAL: begin
            o_kind    = SYM_CAL;
            o_payload = {6'h00, argument};
          end
          OP_BCR:   if (argument == 4'h0) o_kind = SYM_BCR;
          OP_ECR:   if (argument == 4'h0) o_kind = SYM_ECR;
          OP_WRITE: if (argument == 4'h0) o_kind = SYM_WRITE;
          OP_READ:  if (argument == 4'h0) o_kind = SYM_READ;
          default:  o_kind = SYM_INVALID;
        endcase
      end
    end
  end

endmodule
