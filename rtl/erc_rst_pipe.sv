// =============================================================================
// erc_rst_pipe.sv : row of reset tree flops, one per copy
// =============================================================================

module erc_rst_pipe #(
  parameter int unsigned COPIES = 1
) (
  input  logic              i_clk,
  input  logic              i_rst_pin_n,
  input  logic [COPIES-1:0] i_rst_n,
  output logic [COPIES-1:0] o_rst_n
);

  for (genvar copy = 0; copy < COPIES; copy++) begin : g_copy
    logic rst_r;

    // The reset pin clears every copy at once, as it does the synchronizer,
    // so the logic is in reset before the first clock edge and release
    // alone goes through the rows. Keep goes on the process, because
    // synthesis merges copies with the same input when it sits on the
    // variable alone.
    (* keep *)
    always_ff @(posedge i_clk or negedge i_rst_pin_n) begin
      if (!i_rst_pin_n) begin
        rst_r <= 1'b0;
      end else begin
        rst_r <= i_rst_n[copy];
      end
    end

    assign o_rst_n[copy] = rst_r;
  end

endmodule
