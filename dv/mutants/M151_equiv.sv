// =============================================================================
// M151_equiv.sv : erc_link against its M151 copy
// =============================================================================
`define SAME(r) (u_orig.r == u_mut.r)
module M151_equiv
  import erc_pkg::*;
(
  input logic       i_clk,
  input logic       i_rst_n,
  input logic       i_bx_stb,
  input enc_chunk_t i_chunk,
  input logic       i_chunk_valid,
  input rdbk_t      i_rdbk,
  input logic       i_rdbk_valid,
  input ctrl_blk_t  i_ctrl,
  input logic       i_ctrl_valid,
  input logic [7:0] i_flush_timeout,
  input logic [3:0] i_ctrl_cap,
  input logic [15:0] i_align_period
);

  // ===========================================================================
  // Original and mutant
  // ===========================================================================
  logic                         orig_chunk_ready;
  logic                         mut_chunk_ready;
  logic                         orig_rdbk_ready;
  logic                         mut_rdbk_ready;
  logic                         orig_ctrl_ready;
  logic                         mut_ctrl_ready;
  logic [LANES-1:0][LANE_W-1:0] orig_lane;
  logic [LANES-1:0][LANE_W-1:0] mut_lane;

  erc_link u_orig (
    .i_clk           (i_clk),
    .i_rst_n         (i_rst_n),
    .i_bx_stb        (i_bx_stb),
    .i_chunk         (i_chunk),
    .i_chunk_valid   (i_chunk_valid),
    .o_chunk_ready   (orig_chunk_ready),
    .i_rdbk          (i_rdbk),
    .i_rdbk_valid    (i_rdbk_valid),
    .o_rdbk_ready    (orig_rdbk_ready),
    .i_ctrl          (i_ctrl),
    .i_ctrl_valid    (i_ctrl_valid),
    .o_ctrl_ready    (orig_ctrl_ready),
    .i_flush_timeout (i_flush_timeout),
    .i_ctrl_cap      (i_ctrl_cap),
    .i_align_period  (i_align_period),
    .o_lane          (orig_lane)
  );

  erc_link_m151 u_mut (
    .i_clk           (i_clk),
    .i_rst_n         (i_rst_n),
    .i_bx_stb        (i_bx_stb),
    .i_chunk         (i_chunk),
    .i_chunk_valid   (i_chunk_valid),
    .o_chunk_ready   (mut_chunk_ready),
    .i_rdbk          (i_rdbk),
    .i_rdbk_valid    (i_rdbk_valid),
    .o_rdbk_ready    (mut_rdbk_ready),
    .i_ctrl          (i_ctrl),
    .i_ctrl_valid    (i_ctrl_valid),
    .o_ctrl_ready    (mut_ctrl_ready),
    .i_flush_timeout (i_flush_timeout),
    .i_ctrl_cap      (i_ctrl_cap),
    .i_align_period  (i_align_period),
    .o_lane          (mut_lane)
  );

  // ===========================================================================
  // Auxiliary state
  // ===========================================================================
  // The mutation is the reset value of the lane index. The index is read only
  // while a slot is busy, and the start of every slot loads it.
  logic init_r = 1'b1;
  logic same_state;

  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
  end

  // The formatter puts each macro call and operator on its own line, so the
  // list below is left as written.
  // verilog_format: off
  assign same_state = `SAME(run_r) && `SAME(rdbk_r) && `SAME(rdbk_valid_r) && `SAME(ctrl_r) &&
                    `SAME(ctrl_valid_r) && `SAME(slot_busy_r) && `SAME(marker_r) &&
                    `SAME(align_cnt_r) && `SAME(marker_cnt_r) && `SAME(load_r) &&
                    `SAME(turn_rdbk_r) && `SAME(since_r) && `SAME(hdr_r) && `SAME(pay_r) &&
                    `SAME(u_pack.acc_r) && `SAME(u_pack.fill_r) && `SAME(u_pack.idle_r) &&
                    `SAME(u_pack.ended_r) && `SAME(u_pack.wr_ptr_r) && `SAME(u_pack.rd_ptr_r) &&
                    `SAME(u_pack.count_r) && `SAME(u_pack.ready_r) && `SAME(u_pack.mem_r[0]) &&
                    `SAME(u_pack.mem_r[1]) && `SAME(u_pack.mem_r[2]) && `SAME(u_pack.mem_r[3]) &&
                    `SAME(g_lane[0].u_lane.scr_r) && `SAME(g_lane[0].u_lane.blk_r) &&
                    `SAME(g_lane[0].u_lane.blk_valid_r) && `SAME(g_lane[0].u_lane.buf_r) &&
                    `SAME(g_lane[0].u_lane.cnt_r) && `SAME(g_lane[0].u_lane.started_r) &&
                    `SAME(g_lane[0].u_lane.word_r) && `SAME(g_lane[1].u_lane.scr_r) &&
                    `SAME(g_lane[1].u_lane.blk_r) && `SAME(g_lane[1].u_lane.blk_valid_r) &&
                    `SAME(g_lane[1].u_lane.buf_r) && `SAME(g_lane[1].u_lane.cnt_r) &&
                    `SAME(g_lane[1].u_lane.started_r) && `SAME(g_lane[1].u_lane.word_r) &&
                    `SAME(g_lane[2].u_lane.scr_r) && `SAME(g_lane[2].u_lane.blk_r) &&
                    `SAME(g_lane[2].u_lane.blk_valid_r) && `SAME(g_lane[2].u_lane.buf_r) &&
                    `SAME(g_lane[2].u_lane.cnt_r) && `SAME(g_lane[2].u_lane.started_r) &&
                    `SAME(g_lane[2].u_lane.word_r) && `SAME(g_lane[3].u_lane.scr_r) &&
                    `SAME(g_lane[3].u_lane.blk_r) && `SAME(g_lane[3].u_lane.blk_valid_r) &&
                    `SAME(g_lane[3].u_lane.buf_r) && `SAME(g_lane[3].u_lane.cnt_r) &&
                    `SAME(g_lane[3].u_lane.started_r) && `SAME(g_lane[3].u_lane.word_r);
  // verilog_format: on

  // ===========================================================================
  // Environment
  // ===========================================================================
  // Reset comes first, and both copies power up alike, because only a reset
  // value differs.
  always_comb begin
    if (init_r) begin
      assume (!i_rst_n);
      assume (same_state && `SAME(lane_idx_r));
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================
  always_comb begin
    if (!init_r) begin
      assert (mut_chunk_ready == orig_chunk_ready);
      assert (mut_rdbk_ready == orig_rdbk_ready);
      assert (mut_ctrl_ready == orig_ctrl_ready);
      assert (mut_lane == orig_lane);
      assert (same_state);
      assert (!u_orig.slot_busy_r || `SAME(lane_idx_r));
    end
  end

endmodule
