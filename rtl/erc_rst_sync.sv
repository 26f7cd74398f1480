// =============================================================================
// erc_rst_sync.sv : reset synchronizer, asynchronous assert
// =============================================================================

module erc_rst_sync #(
  parameter int unsigned STAGES = 2
) (
  input  logic i_clk,
  input  logic i_rst_n,
  output logic o_rst_n,
  output logic o_rst_flop_n
);

  logic [STAGES-1:0] sync_r;

  // Assertion is asynchronous so that the domain resets without its clock,
  // release is synchronous. Downstream logic uses o_rst_n synchronously.
  always_ff @(posedge i_clk or negedge i_rst_n) begin
    if (!i_rst_n) begin
      sync_r <= '0;
    end else begin
      sync_r <= {sync_r[STAGES-2:0], 1'b1};
    end
  end

  // The input also gates the output, so reset reaches the domain at once,
  // also before the first clock edge.
  assign o_rst_n = sync_r[STAGES-1] & i_rst_n;

  // The last stage alone, for a branch that must be timed from one flop.
  // It also asserts at once through the asynchronous clear, but stays
  // unknown until the first clock edge when the input is low from the start.
  assign o_rst_flop_n = sync_r[STAGES-1];

endmodule
