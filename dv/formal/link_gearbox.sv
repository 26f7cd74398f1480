// =============================================================================
// link_gearbox.sv : lane gearbox continuity proof harness
// =============================================================================

module link_gearbox
  import erc_pkg::*;
(
    input logic              i_clk,
    input logic              i_rst_n,
    input enc_chunk_t        i_chunk,
    input logic              i_chunk_valid,
    input rdbk_t             i_rdbk,
    input logic              i_rdbk_valid,
    input ctrl_blk_t         i_ctrl,
    input logic              i_ctrl_valid,
    input logic       [ 7:0] i_flush_timeout,
    input logic       [ 3:0] i_ctrl_cap,
    input logic       [15:0] i_align_period
);

  localparam int unsigned BX_DIV = 10;

  // ---------------------------------------------------------------------------
  // Crossing strobe at any phase
  // ---------------------------------------------------------------------------
  // The divider has no reset, so the strobe may fall anywhere relative to the
  // end of the link reset, as it does in the chip.
  logic [3:0] phase_r;
  logic       bx_stb;

  always_ff @(posedge i_clk) begin
    phase_r <= (phase_r >= 4'(BX_DIV - 1)) ? '0 : phase_r + 4'd1;
  end

  assign bx_stb = (phase_r == 4'(BX_DIV - 1));

  // ---------------------------------------------------------------------------
  // Design
  // ---------------------------------------------------------------------------
  logic                         chunk_ready;
  logic                         rdbk_ready;
  logic                         ctrl_ready;
  logic [LANES-1:0][LANE_W-1:0] lane;

  erc_link u_link (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_bx_stb       (bx_stb),
      .i_chunk        (i_chunk),
      .i_chunk_valid  (i_chunk_valid),
      .o_chunk_ready  (chunk_ready),
      .i_rdbk         (i_rdbk),
      .i_rdbk_valid   (i_rdbk_valid),
      .o_rdbk_ready   (rdbk_ready),
      .i_ctrl         (i_ctrl),
      .i_ctrl_valid   (i_ctrl_valid),
      .o_ctrl_ready   (ctrl_ready),
      .i_flush_timeout(i_flush_timeout),
      .i_ctrl_cap     (i_ctrl_cap),
      .i_align_period (i_align_period),
      .o_lane         (lane)
  );

  // ---------------------------------------------------------------------------
  // Reset in the first cycle, strobes counted after it
  // ---------------------------------------------------------------------------
  logic       init_r = 1'b1;
  logic [1:0] strobes_r;

  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
    if (!i_rst_n) begin
      strobes_r <= '0;
    end else if (bx_stb && strobes_r != 2'd3) begin
      strobes_r <= strobes_r + 2'd1;
    end
  end

  always_comb begin
    if (init_r) begin
      assume (!i_rst_n);
    end
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  // Lane 0 stands for all four, which the lockstep check ties together.
  always_comb begin
    if (!init_r && i_rst_n) begin
      // Every word after the first block is a full one
      if (u_link.g_lane[0].u_lane.started_r && bx_stb) begin
        assert (u_link.g_lane[0].u_lane.cnt_r >= 7'(LANE_W));
      end

      // A new block always fits
      if (u_link.g_lane[0].u_lane.blk_valid_r) begin
        assert (u_link.g_lane[0].u_lane.cnt_shift < 7'(LANE_W));
      end

      // The lanes start by the second strobe after reset
      if (strobes_r >= 2'd2) begin
        assert (u_link.g_lane[0].u_lane.started_r);
      end

    end
  end

  // Lanes in lockstep
  for (genvar l = 1; l < LANES; l++) begin : g_lockstep
    always_comb begin
      if (!init_r && i_rst_n) begin
        assert (u_link.g_lane[l].u_lane.cnt_r == u_link.g_lane[0].u_lane.cnt_r);
        assert (u_link.g_lane[l].u_lane.started_r == u_link.g_lane[0].u_lane.started_r);
      end
    end
  end

endmodule
