// =============================================================================
// erc_tmr_reg.sv : triplicated register with majority vote
// =============================================================================

module erc_tmr_reg #(
  parameter int unsigned             WIDTH = 8,
  parameter logic        [WIDTH-1:0] RESET = '0
) (
  input  logic             i_clk,
  input  logic             i_rst_n,
  input  logic [WIDTH-1:0] i_d,
  output logic [WIDTH-1:0] o_q,
  output logic             o_corr
);

  localparam int unsigned COPIES = 3;

  // ---------------------------------------------------------------------------
  // Copies
  // ---------------------------------------------------------------------------
  logic [COPIES-1:0][WIDTH-1:0] copy_r;

  // Every copy loads the same value, so synthesis would merge the three
  // registers into one and drop the vote. Keep holds them apart.
  for (genvar copy = 0; copy < COPIES; copy++) begin : g_copy
    (* keep *)
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        copy_r[copy] <= RESET;
      end else begin
        copy_r[copy] <= i_d;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Vote
  // ---------------------------------------------------------------------------
  logic [WIDTH-1:0] majority;

  assign majority = (copy_r[0] & copy_r[1]) | (copy_r[0] & copy_r[2]) | (copy_r[1] & copy_r[2]);
  assign o_q      = majority;
  assign o_corr   = (copy_r[0] != majority) || (copy_r[1] != majority) || (copy_r[2] != majority);

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  // Wherever two copies agree, the output takes their value.
  a_vote :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (((copy_r[0] ~^ copy_r[1]) & (copy_r[0] ^ o_q)) == '0)
    && (((copy_r[0] ~^ copy_r[2]) & (copy_r[0] ^ o_q)) == '0)
    && (((copy_r[1] ~^ copy_r[2]) & (copy_r[1] ^ o_q)) == '0));

  a_corr :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_corr == ((copy_r[0] != copy_r[1]) || (copy_r[1] != copy_r[2])));

endmodule
