// =============================================================================
// erc_rst_tree.sv : two-row reset tree of buffers and units
// =============================================================================

module erc_rst_tree #(
  parameter int unsigned N_BUF = 8,
  parameter int unsigned GROUP = 8,
  parameter int unsigned UNITS = 1
) (
  input  logic             i_clk,
  input  logic             i_rst_pin_n,
  input  logic             i_rst_n,
  output logic [N_BUF-1:0] o_rst_buf_n,
  output logic [UNITS-1:0] o_rst_unit_n
);

  localparam int unsigned N_GROUP = (N_BUF + GROUP - 1) / GROUP;

  logic [N_GROUP-1:0] rst_group_n;
  logic [  UNITS-1:0] rst_unit_root_n;
  logic [  N_BUF-1:0] rst_buf_root_n;

  // Root row, one per group and unit
  erc_rst_pipe #(
    .COPIES (N_GROUP + UNITS)
  ) u_root (
    .i_clk       (i_clk),
    .i_rst_pin_n (i_rst_pin_n),
    .i_rst_n     ({(N_GROUP + UNITS) {i_rst_n}}),
    .o_rst_n     ({rst_group_n, rst_unit_root_n})
  );

  for (genvar buffer = 0; buffer < N_BUF; buffer++) begin : g_buf
    assign rst_buf_root_n[buffer] = rst_group_n[buffer/GROUP];
  end

  // Leaf row, one per buffer and unit
  erc_rst_pipe #(
    .COPIES (N_BUF + UNITS)
  ) u_leaf (
    .i_clk       (i_clk),
    .i_rst_pin_n (i_rst_pin_n),
    .i_rst_n     ({rst_buf_root_n, rst_unit_root_n}),
    .o_rst_n     ({o_rst_buf_n, o_rst_unit_n})
  );

  // Parameter checks
  if (GROUP == 0) begin : g_group
    $error("GROUP must be at least 1");
  end

endmodule
