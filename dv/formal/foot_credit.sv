// =============================================================================
// foot_credit.sv : foot registers and bus enable of one DC
// =============================================================================

module foot_credit
  import erc_pkg::*;
(
  input  logic                  i_clk,
  input  logic                  i_clear,
  input  logic                  i_edge,
  input  logic                  i_rst_n,
  input  logic                  i_req,
  input  logic [EOC_FREE_W-1:0] i_free,
  output logic [EOC_FREE_W-1:0] o_free_edge,
  output logic                  o_sent,
  output logic                  o_valid
);

  // The foot registers and the bus enable of erc_matrix, in clk_bx. The foot
  // takes the FIFO's free count at every edge and grants at most one word
  // per crossing, only while the count exceeds the word on the foot and the
  // word before it. i_clear empties the foot at once.
  logic [1:0] in_flight;
  logic       bus_en;

  assign in_flight = 2'(o_valid) + 2'(o_sent);
  assign bus_en    = (o_free_edge > EOC_FREE_W'(in_flight));

  always_ff @(posedge i_clk) begin
    if (i_clear || (i_edge && !i_rst_n)) begin
      o_free_edge <= '0;
      o_sent      <= 1'b0;
      o_valid     <= 1'b0;
    end else if (i_edge) begin
      o_free_edge <= i_free;
      o_sent      <= o_valid;
      o_valid     <= bus_en && i_req;
    end
  end

endmodule
