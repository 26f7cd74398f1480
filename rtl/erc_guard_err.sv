// =============================================================================
// erc_guard_err.sv : error and status block queue
// =============================================================================

module erc_guard_err
  import erc_pkg::*;
#(
    parameter  int unsigned DEPTH = 8,
    localparam int unsigned PTR_W = $clog2(DEPTH),
    localparam int unsigned CNT_W = $clog2(DEPTH + 1)
) (
    input logic            i_clk,
    input logic            i_rst_n,
    input logic [BX_W-1:0] i_bx_count,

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

    output logic      o_drop,
    output ctrl_blk_t o_ctrl,
    output logic      o_ctrl_valid,
    input  logic      i_ctrl_ready
);

  localparam int unsigned SPEC_W = 36;

  typedef enum logic [3:0] {
    SRC_NONE   = 4'd0,
    SRC_OVF    = 4'd1,
    SRC_STORM  = 4'd2,
    SRC_FLAG   = 4'd3,
    SRC_BUDGET = 4'd4,
    SRC_BCID   = 4'd5,
    SRC_EVQ    = 4'd6,
    SRC_STATUS = 4'd7,
    SRC_SLIP   = 4'd8
  } src_e;

  // ---------------------------------------------------------------------------
  // Pending blocks, one per source
  // ---------------------------------------------------------------------------
  logic                   storm_pend_r;
  logic      [SPEC_W-1:0] storm_spec_r;
  logic                   flag_pend_r;
  logic      [SPEC_W-1:0] flag_spec_r;
  err_kind_e              flag_err_r;
  logic                   budget_pend_r;
  logic      [SPEC_W-1:0] budget_spec_r;
  logic                   bcid_pend_r;
  logic      [SPEC_W-1:0] bcid_spec_r;
  logic                   slip_pend_r;
  logic      [SPEC_W-1:0] slip_spec_r;
  logic      [      15:0] evq_cnt_r;
  logic                   status_pend_r;
  logic      [      15:0] lost_r;

  // ---------------------------------------------------------------------------
  // Arbiter
  // ---------------------------------------------------------------------------
  logic                   full;
  src_e                   src;
  logic                   push;
  ctrl_blk_t              push_blk;

  // A source is served, queued or dropped, in the cycle it is chosen. The two
  // merging sources go last, so the others wait at most five cycles even
  // when overflow pulses come every cycle.
  always_comb begin
    if (storm_pend_r) begin
      src = SRC_STORM;
    end else if (flag_pend_r) begin
      src = SRC_FLAG;
    end else if (budget_pend_r) begin
      src = SRC_BUDGET;
    end else if (bcid_pend_r) begin
      src = SRC_BCID;
    end else if (slip_pend_r) begin
      src = SRC_SLIP;
    end else if (status_pend_r) begin
      src = SRC_STATUS;
    end else if (evq_cnt_r != '0) begin
      src = SRC_EVQ;
    end else if (lost_r != '0 && !full) begin
      src = SRC_OVF;
    end else begin
      src = SRC_NONE;
    end
  end

  assign push   = (src != SRC_NONE) && !full;
  assign o_drop = (src != SRC_NONE) && full;

  always_comb begin
    push_blk.btype = BLK_ERR;
    case (src)
      SRC_OVF:    push_blk.payload = {ERR_ERRQ_OVF, i_bx_count, lost_r, 20'd0};
      SRC_STORM:  push_blk.payload = {ERR_STORM, i_bx_count, storm_spec_r};
      SRC_FLAG:   push_blk.payload = {flag_err_r, i_bx_count, flag_spec_r};
      SRC_BUDGET: push_blk.payload = {ERR_BUDGET, i_bx_count, budget_spec_r};
      SRC_BCID:   push_blk.payload = {ERR_BCID, i_bx_count, bcid_spec_r};
      SRC_SLIP:   push_blk.payload = {ERR_CMD_SLIP, i_bx_count, slip_spec_r};
      SRC_EVQ:    push_blk.payload = {ERR_EVQ_OVF, i_bx_count, evq_cnt_r, 20'd0};
      default: begin
        push_blk.btype   = BLK_STAT;
        push_blk.payload = {i_bx_count, i_status_data};
      end
    endcase
  end

  // ---------------------------------------------------------------------------
  // Source registers
  // ---------------------------------------------------------------------------
  logic taken_storm;
  logic taken_flag;
  logic taken_budget;
  logic taken_bcid;
  logic taken_slip;
  logic taken_evq;
  logic taken_status;

  // A source leaves its pending state whether its block was queued or dropped.
  assign taken_storm  = (src == SRC_STORM);
  assign taken_flag   = (src == SRC_FLAG);
  assign taken_budget = (src == SRC_BUDGET);
  assign taken_bcid   = (src == SRC_BCID);
  assign taken_slip   = (src == SRC_SLIP);
  assign taken_evq    = (src == SRC_EVQ);
  assign taken_status = (src == SRC_STATUS);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      storm_pend_r  <= 1'b0;
      flag_pend_r   <= 1'b0;
      budget_pend_r <= 1'b0;
      bcid_pend_r   <= 1'b0;
      slip_pend_r   <= 1'b0;
      evq_cnt_r     <= '0;
      status_pend_r <= 1'b0;
      lost_r        <= '0;
    end else begin
      storm_pend_r  <= i_storm || (storm_pend_r && !taken_storm);
      flag_pend_r   <= i_flag || (flag_pend_r && !taken_flag);
      budget_pend_r <= i_budget || (budget_pend_r && !taken_budget);
      bcid_pend_r   <= i_bcid || (bcid_pend_r && !taken_bcid);
      slip_pend_r   <= i_slip.valid || (slip_pend_r && !taken_slip);
      status_pend_r <= i_status || (status_pend_r && !taken_status);

      if (taken_evq) begin
        evq_cnt_r <= 16'(i_evq_ovf);
      end else if (i_evq_ovf && evq_cnt_r != '1) begin
        evq_cnt_r <= evq_cnt_r + 16'd1;
      end

      if (src == SRC_OVF) begin
        lost_r <= '0;
      end else if (o_drop && lost_r != '1) begin
        lost_r <= lost_r + 16'd1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_storm) begin
      storm_spec_r <= {i_storm_sum, i_storm_ts, 11'd0};
    end
    if (i_flag) begin
      flag_spec_r <= {i_flag_dc, i_flag_row, i_flag_kind, 18'd0};
      flag_err_r  <= (i_flag_kind == FLAG_STUCK) ? ERR_STUCK : ERR_HOT;
    end
    if (i_budget) begin
      budget_spec_r <= {i_budget_value, 28'd0};
    end
    if (i_bcid) begin
      bcid_spec_r <= {i_bcid_expected, i_bcid_seen, 22'd0};
    end
    if (i_slip.valid) begin
      slip_spec_r <= {i_slip.first, i_slip.span, i_slip.loss, i_slip.acted, i_slip.held, 4'd0};
    end
  end

  // ---------------------------------------------------------------------------
  // Queue
  // ---------------------------------------------------------------------------
  ctrl_blk_t             mem_r    [DEPTH];
  logic      [PTR_W-1:0] wr_ptr_r;
  logic      [PTR_W-1:0] rd_ptr_r;
  logic      [CNT_W-1:0] count_r;
  logic                  pop;

  assign full = (count_r == CNT_W'(DEPTH));
  assign pop  = o_ctrl_valid && i_ctrl_ready;

  always_ff @(posedge i_clk) begin
    if (push) begin
      mem_r[wr_ptr_r] <= push_blk;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_ptr_r <= '0;
      rd_ptr_r <= '0;
      count_r  <= '0;
    end else begin
      if (push) begin
        wr_ptr_r <= (wr_ptr_r == PTR_W'(DEPTH - 1)) ? '0 : wr_ptr_r + PTR_W'(1);
      end
      if (pop) begin
        rd_ptr_r <= (rd_ptr_r == PTR_W'(DEPTH - 1)) ? '0 : rd_ptr_r + PTR_W'(1);
      end
      if (push && !pop) begin
        count_r <= count_r + CNT_W'(1);
      end else if (pop && !push) begin
        count_r <= count_r - CNT_W'(1);
      end
    end
  end

  assign o_ctrl       = mem_r[rd_ptr_r];
  assign o_ctrl_valid = (count_r != '0);

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) push |-> (count_r < CNT_W'(DEPTH)));

  a_ctrl_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_ctrl_valid && !i_ctrl_ready) |=> o_ctrl_valid && $stable(
      o_ctrl
  ));

  // Every source fires at most once per crossing, so it never finds its own
  // block still pending.
  a_storm_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_storm |-> !storm_pend_r || taken_storm);

  a_flag_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_flag |-> !flag_pend_r || taken_flag);

  a_budget_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_budget |-> !budget_pend_r || taken_budget);

  a_bcid_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_bcid |-> !bcid_pend_r || taken_bcid);

  a_slip_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_slip.valid |-> !slip_pend_r || taken_slip);

  a_status_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_status |-> !status_pend_r || taken_status);
`endif

endmodule
