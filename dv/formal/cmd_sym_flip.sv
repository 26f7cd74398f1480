// =============================================================================
// cmd_sym_flip.sv : proof wrapper for symbol decoder flips
// =============================================================================

module cmd_sym_flip
  import erc_cmd_pkg::*;
(
    input logic             i_clk,
    input logic [SYM_W-1:0] i_sym,
    input logic [      3:0] i_bit_a,
    input logic [      3:0] i_bit_b
);

  sym_kind_e                 base_kind;
  sym_kind_e                 flip_kind;
  logic      [PAYLOAD_W-1:0] base_payload;
  logic      [PAYLOAD_W-1:0] flip_payload;
  logic      [    SYM_W-1:0] flip_sym;

  // One flip when the two positions agree, two flips otherwise.
  assign flip_sym = i_sym ^ (SYM_W'(1) << i_bit_a) ^ ((i_bit_a == i_bit_b) ? '0 : (SYM_W'(1) << i_bit_b));

  erc_cmd_sym u_base (
      .i_sym    (i_sym),
      .o_kind   (base_kind),
      .o_payload(base_payload)
  );

  erc_cmd_sym u_flip (
      .i_sym    (flip_sym),
      .o_kind   (flip_kind),
      .o_payload(flip_payload)
  );

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (base_kind != SYM_INVALID) begin
      assert (flip_kind == SYM_INVALID);
      assert (flip_payload == '0);
    end
  end

endmodule
