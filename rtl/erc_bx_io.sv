// =============================================================================
// erc_bx_io.sv : clk_bx registers of the command and lane ports
// =============================================================================

module erc_bx_io
  import erc_pkg::*;
(
  input  logic                         i_clk_bx,
  input  logic                         i_rst_per_bx_n,
  input  logic [3:0]                   i_cmd,
  output logic [3:0]                   o_nibble,
  input  logic                         i_cal,
  output logic                         o_cal,
  input  logic [LANES-1:0][LANE_W-1:0] i_lane,
  output logic [LANES-1:0][LANE_W-1:0] o_lane
);

  // These flops take the periphery reset, not the matrix reset, so a matrix
  // reset alone never cuts the command input or words already on the lanes.
  logic [3:0]                   nibble_r;
  logic                         cal_r;
  logic [LANES-1:0][LANE_W-1:0] lane_r;

  always_ff @(posedge i_clk_bx) begin
    if (!i_rst_per_bx_n) begin
      nibble_r <= '0;
      cal_r    <= 1'b0;
      lane_r   <= '0;
    end else begin
      nibble_r <= i_cmd;
      cal_r    <= i_cal;
      lane_r   <= i_lane;
    end
  end

  assign o_nibble = nibble_r;
  assign o_cal    = cal_r;
  assign o_lane   = lane_r;

endmodule
