// =============================================================================
// erc_link.sv : four-lane 64b/66b link with control blocks
// =============================================================================

module erc_link
  import erc_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_bx_stb,

    input  enc_chunk_t i_chunk,
    input  logic       i_chunk_valid,
    output logic       o_chunk_ready,

    input  rdbk_t i_rdbk,
    input  logic  i_rdbk_valid,
    output logic  o_rdbk_ready,

    input  ctrl_blk_t i_ctrl,
    input  logic      i_ctrl_valid,
    output logic      o_ctrl_ready,

    input logic [ 7:0] i_flush_timeout,
    input logic [ 3:0] i_ctrl_cap,
    input logic [15:0] i_align_period,

    output logic [LANES-1:0][LANE_W-1:0] o_lane
);

  localparam int unsigned LANE_IDX_W = $clog2(LANES);
  localparam logic [1:0] HDR_DATA = 2'b01;
  localparam logic [1:0] HDR_CTRL = 2'b10;

  logic run_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      run_r <= 1'b0;
    end else begin
      run_r <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Data blocks
  // ---------------------------------------------------------------------------
  logic [63:0] data_blk;
  logic        data_valid;
  logic        data_pop;

  erc_link_pack u_pack (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_chunk        (i_chunk),
      .i_chunk_valid  (i_chunk_valid),
      .o_chunk_ready  (o_chunk_ready),
      .i_flush_timeout(i_flush_timeout),
      .o_block        (data_blk),
      .o_block_valid  (data_valid),
      .i_pop          (data_pop)
  );

  // ---------------------------------------------------------------------------
  // Readback and guard block holding registers
  // ---------------------------------------------------------------------------
  rdbk_t     rdbk_r;
  logic      rdbk_valid_r;
  logic      rdbk_pop;
  ctrl_blk_t ctrl_r;
  logic      ctrl_valid_r;
  logic      ctrl_pop;

  assign o_rdbk_ready = run_r && !rdbk_valid_r;
  assign o_ctrl_ready = run_r && !ctrl_valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rdbk_valid_r <= 1'b0;
      ctrl_valid_r <= 1'b0;
    end else begin
      if (i_rdbk_valid && o_rdbk_ready) begin
        rdbk_valid_r <= 1'b1;
      end else if (rdbk_pop) begin
        rdbk_valid_r <= 1'b0;
      end
      if (i_ctrl_valid && o_ctrl_ready) begin
        ctrl_valid_r <= 1'b1;
      end else if (ctrl_pop) begin
        ctrl_valid_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_rdbk_valid && o_rdbk_ready) begin
      rdbk_r <= i_rdbk;
    end
    if (i_ctrl_valid && o_ctrl_ready) begin
      ctrl_r <= i_ctrl;
    end
  end

  // ---------------------------------------------------------------------------
  // Block index sequencer
  // ---------------------------------------------------------------------------
  // One lane is chosen per cycle, lane 0 first, and the four blocks are loaded
  // together. The slot takes six cycles, well inside the ten of a crossing.
  logic [     LANES-1:0]       lane_need;
  logic                        slot_busy_r;
  logic [LANE_IDX_W-1:0]       lane_idx_r;
  logic                        slot_start;
  logic                        marker_r;
  logic [          15:0]       align_cnt_r;
  logic [          15:0]       marker_cnt_r;
  logic                        load_r;
  logic                        turn_rdbk_r;
  logic [     LANES-1:0][ 3:0] since_r;
  logic [     LANES-1:0][ 1:0] hdr_r;
  logic [     LANES-1:0][63:0] pay_r;

  assign slot_start = !slot_busy_r && !load_r && lane_need[0];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slot_busy_r  <= 1'b0;
      lane_idx_r   <= '0;
      marker_r     <= 1'b0;
      align_cnt_r  <= '0;
      marker_cnt_r <= '0;
      load_r       <= 1'b0;
    end else begin
      load_r <= slot_busy_r && (lane_idx_r == LANE_IDX_W'(LANES - 1));

      if (slot_start) begin
        slot_busy_r <= 1'b1;
        lane_idx_r  <= '0;
        marker_r    <= (i_align_period != '0) && (align_cnt_r == '0);
        align_cnt_r <= (align_cnt_r + 16'd1 >= i_align_period) ? '0 : align_cnt_r + 16'd1;
      end else if (slot_busy_r) begin
        lane_idx_r <= lane_idx_r + LANE_IDX_W'(1);
        if (lane_idx_r == LANE_IDX_W'(LANES - 1)) begin
          slot_busy_r <= 1'b0;
          if (marker_r) begin
            marker_cnt_r <= marker_cnt_r + 16'd1;
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Block choice for one lane
  // ---------------------------------------------------------------------------
  logic        cap_ok;
  logic        take_ctrl;
  logic        pick_rdbk;
  logic [ 1:0] hdr_sel;
  logic [63:0] pay_sel;

  assign cap_ok    = since_r[lane_idx_r] >= i_ctrl_cap;
  assign take_ctrl = slot_busy_r && !marker_r && cap_ok && (rdbk_valid_r || ctrl_valid_r);
  assign pick_rdbk = rdbk_valid_r && (turn_rdbk_r || !ctrl_valid_r);
  assign rdbk_pop  = take_ctrl && pick_rdbk;
  assign ctrl_pop  = take_ctrl && !pick_rdbk;
  assign data_pop  = slot_busy_r && !marker_r && !take_ctrl && data_valid;

  always_comb begin
    hdr_sel = HDR_CTRL;
    pay_sel = {BLK_IDLE, {CTRL_PAYLOAD_W{1'b0}}};
    if (marker_r) begin
      pay_sel = {BLK_ALIGN, 4'(lane_idx_r), marker_cnt_r, 36'd0};
    end else if (rdbk_pop) begin
      pay_sel = {BLK_RDBK, rdbk_r.addr, rdbk_r.data, 8'd0};
    end else if (ctrl_pop) begin
      pay_sel = ctrl_r;
    end else if (data_pop) begin
      hdr_sel = HDR_DATA;
      pay_sel = data_blk;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      turn_rdbk_r <= 1'b1;
      since_r     <= '1;
    end else if (slot_busy_r) begin
      if (take_ctrl) begin
        turn_rdbk_r         <= !pick_rdbk;
        since_r[lane_idx_r] <= 4'd1;
      end else if (since_r[lane_idx_r] != 4'hF) begin
        since_r[lane_idx_r] <= since_r[lane_idx_r] + 4'd1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (slot_busy_r) begin
      hdr_r[lane_idx_r] <= hdr_sel;
      pay_r[lane_idx_r] <= pay_sel;
    end
  end

  // ---------------------------------------------------------------------------
  // Lanes
  // ---------------------------------------------------------------------------
  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    erc_link_lane u_lane (
        .i_clk    (i_clk),
        .i_rst_n  (i_rst_n),
        .i_bx_stb (i_bx_stb),
        .i_load   (load_r),
        .i_header (hdr_r[lane]),
        .i_payload(pay_r[lane]),
        .o_need   (lane_need[lane]),
        .o_word   (o_lane[lane])
    );
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_lanes_lockstep :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (lane_need == '0) || (lane_need == '1));

  a_rdbk_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_rdbk_valid && !o_rdbk_ready) |=> i_rdbk_valid && $stable(
      i_rdbk
  ));

  a_ctrl_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_ctrl_valid && !o_ctrl_ready) |=> i_ctrl_valid && $stable(
      i_ctrl
  ));

  a_ctrl_type :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_ctrl_valid |-> (i_ctrl.btype == BLK_STAT) || (i_ctrl.btype == BLK_ERR));

  a_no_ready_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |=> !o_rdbk_ready && !o_ctrl_ready && !o_chunk_ready);

  a_lane_at_strobe :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_bx_stb |=> $stable(o_lane));
`endif

endmodule
