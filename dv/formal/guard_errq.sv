// =============================================================================
// guard_errq.sv : error queue accounting proof harness
// =============================================================================

module guard_errq
  import erc_pkg::*;
(
    input logic                   i_clk,
    input logic                   i_rst_n,
    input logic       [ BX_W-1:0] i_bx_count,
    input logic                   i_storm,
    input logic       [     15:0] i_storm_sum,
    input logic       [ TS_W-1:0] i_storm_ts,
    input logic                   i_flag,
    input logic       [ DC_W-1:0] i_flag_dc,
    input logic       [ROW_W-1:0] i_flag_row,
    input flag_kind_e             i_flag_kind,
    input logic                   i_budget,
    input logic       [      7:0] i_budget_value,
    input logic                   i_bcid,
    input logic       [      6:0] i_bcid_expected,
    input logic       [      6:0] i_bcid_seen,
    input logic                   i_evq_ovf,
    input cmd_slip_t              i_slip,
    input logic                   i_status,
    input logic       [     39:0] i_status_data,
    input logic                   i_ctrl_ready
);

  localparam int unsigned SOURCES = 6;
  localparam int unsigned SPACING = 10;

  logic      drop;
  ctrl_blk_t ctrl;
  logic      ctrl_valid;

  erc_guard_err u_err (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_bx_count     (i_bx_count),
      .i_storm        (i_storm),
      .i_storm_sum    (i_storm_sum),
      .i_storm_ts     (i_storm_ts),
      .i_flag         (i_flag),
      .i_flag_dc      (i_flag_dc),
      .i_flag_row     (i_flag_row),
      .i_flag_kind    (i_flag_kind),
      .i_budget       (i_budget),
      .i_budget_value (i_budget_value),
      .i_bcid         (i_bcid),
      .i_bcid_expected(i_bcid_expected),
      .i_bcid_seen    (i_bcid_seen),
      .i_evq_ovf      (i_evq_ovf),
      .i_slip         (i_slip),
      .i_status       (i_status),
      .i_status_data  (i_status_data),
      .o_drop         (drop),
      .o_ctrl         (ctrl),
      .o_ctrl_valid   (ctrl_valid),
      .i_ctrl_ready   (i_ctrl_ready)
  );

  // ---------------------------------------------------------------------------
  // Environment
  // ---------------------------------------------------------------------------
  // Storm, flag, budget, BCID, slip and status fire at most once per
  // crossing. The event queue overflow pulse is free.
  logic                    init_r = 1'b1;
  logic [SOURCES-1:0]      fire;
  logic [SOURCES-1:0][3:0] gap_r;

  assign fire = {i_status, i_slip.valid, i_bcid, i_budget, i_flag, i_storm};

  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
    for (int s = 0; s < SOURCES; s++) begin
      if (!i_rst_n) begin
        gap_r[s] <= 4'(SPACING);
      end else if (fire[s]) begin
        gap_r[s] <= 4'd1;
      end else if (gap_r[s] != 4'(SPACING)) begin
        gap_r[s] <= gap_r[s] + 4'd1;
      end
    end
  end

  always_comb begin
    if (init_r) begin
      assume (!i_rst_n);
    end
    for (int s = 0; s < SOURCES; s++) begin
      if (fire[s]) begin
        assume (gap_r[s] == 4'(SPACING));
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Accounting
  // ---------------------------------------------------------------------------
  // Every event is pending, queued or counted as lost, and the ERRQ_OVF blocks
  // report exactly the lost ones. Counts are kept modulo 2^8.
  logic [SOURCES-1:0][7:0] events_r;
  logic [SOURCES-1:0][7:0] served_r;
  logic [SOURCES-1:0]      taken;
  logic [SOURCES-1:0]      pending;
  logic [        7:0]      drops_r;
  logic [        7:0]      reported_r;
  logic                    saturated_r;

  assign taken = {
    u_err.taken_status,
    u_err.taken_slip,
    u_err.taken_bcid,
    u_err.taken_budget,
    u_err.taken_flag,
    u_err.taken_storm
  };
  assign pending = {
    u_err.status_pend_r,
    u_err.slip_pend_r,
    u_err.bcid_pend_r,
    u_err.budget_pend_r,
    u_err.flag_pend_r,
    u_err.storm_pend_r
  };

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      events_r    <= '0;
      served_r    <= '0;
      drops_r     <= '0;
      reported_r  <= '0;
      saturated_r <= 1'b0;
    end else begin
      for (int s = 0; s < SOURCES; s++) begin
        events_r[s] <= events_r[s] + 8'(fire[s]);
        served_r[s] <= served_r[s] + 8'(taken[s]);
      end
      drops_r <= drops_r + 8'(drop);
      if (u_err.push && u_err.src == 4'd1) begin
        reported_r <= reported_r + u_err.lost_r[7:0];
      end
      if (u_err.lost_r == '1) begin
        saturated_r <= 1'b1;
      end
    end
  end

  always_comb begin
    if (!init_r && i_rst_n) begin
      for (int s = 0; s < SOURCES; s++) begin
        assert (events_r[s] - served_r[s] == 8'(pending[s]));
        // Source s waits behind at most s others
        if (pending[s]) begin
          assert (gap_r[s] <= 4'(s + 1));
        end
      end
      if (!saturated_r) begin
        assert (drops_r == reported_r + u_err.lost_r[7:0]);
      end
      assert (u_err.count_r <= 4'd8);
      assert (!(u_err.push && drop));
    end
  end

endmodule
