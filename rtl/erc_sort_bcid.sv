// =============================================================================
// erc_sort_bcid.sv : BCID table of erc_sort, one entry per crossing
// =============================================================================

module erc_sort_bcid
  import erc_pkg::*;
#(
  parameter int unsigned TABLE = BCID_TABLE,
  parameter int unsigned LAG   = 8,
  parameter int unsigned QUEUE = 4,
  localparam int unsigned AW   = $clog2(TABLE)
) (
  input  logic              i_clk,
  input  logic              i_rst_n,
  input  logic              i_bx_stb,
  input  logic [  BX_W-1:0] i_bx_count,
  input  bx_cmd_t           i_bcr,
  input  logic              i_re,
  input  logic [    AW-1:0] i_raddr,
  output logic [BCID_W-1:0] o_bcid
);

  localparam int unsigned QCNT_W = $clog2(QUEUE + 1);

  // ---------------------------------------------------------------------------
  // Pending BCRs
  // ---------------------------------------------------------------------------
  // A BCR waits here until the crossing it acts on is written.
  logic [ QUEUE-1:0][BX_W-1:0] queue_r;
  logic [QCNT_W-1:0]           queue_cnt_r;
  logic                        queue_pop;
  logic [  BX_W-1:0]           head_dist;

  // ---------------------------------------------------------------------------
  // Write pipeline
  // ---------------------------------------------------------------------------
  logic                        stage1_r;
  logic                        stage2_r;
  logic [  BX_W-1:0]           write_bx1_r;
  logic [  BX_W-1:0]           write_bx2_r;
  logic [  BX_W-1:0]           base_r;
  logic [BCID_W-1:0]           bcid_full;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stage1_r <= 1'b0;
      stage2_r <= 1'b0;
    end else begin
      stage1_r <= i_bx_stb;
      stage2_r <= stage1_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_bx_stb) begin
      write_bx1_r <= i_bx_count - BX_W'(LAG);
    end
    if (stage1_r) begin
      write_bx2_r <= write_bx1_r;
    end
  end

  // The head acts on the written crossing once that crossing has reached it.
  assign head_dist = write_bx1_r - queue_r[0];
  assign queue_pop = stage1_r && (queue_cnt_r != '0) && !head_dist[BX_W-1];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      queue_cnt_r <= '0;
      base_r      <= '0;
    end else begin
      if (queue_pop) begin
        base_r <= queue_r[0];
        for (int i = 0; i < QUEUE - 1; i++) begin
          queue_r[i] <= queue_r[i+1];
        end
      end
      if (i_bcr.valid) begin
        queue_r[QCNT_W'(queue_cnt_r - QCNT_W'(queue_pop))] <= i_bcr.bx;
      end
      queue_cnt_r <= queue_cnt_r + QCNT_W'(i_bcr.valid) - QCNT_W'(queue_pop);
    end
  end

  assign bcid_full = BCID_W'(write_bx2_r - base_r);

  // ---------------------------------------------------------------------------
  // Table
  // ---------------------------------------------------------------------------
  erc_ram_1r1w #(
    .DEPTH(TABLE),
    .WIDTH(BCID_W)
  ) u_table (
    .i_clk  (i_clk),
    .i_we   (stage2_r),
    .i_waddr(write_bx2_r[AW-1:0]),
    .i_wdata(bcid_full),
    .i_re   (i_re),
    .i_raddr(i_raddr),
    .o_rdata(o_bcid)
  );

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  logic [BX_W-1:0] bcr_lateness;
  assign bcr_lateness = i_bx_count - i_bcr.bx;

  a_queue_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_bcr.valid |-> (queue_cnt_r < QCNT_W'(QUEUE)) || queue_pop);

  a_bcr_in_time :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_bcr.valid |-> bcr_lateness <= BX_W'(LAG));

  // The write lands three cycles after the strobe, ahead of the next strobe.
  a_strobe_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_bx_stb |=> !i_bx_stb ##1 !i_bx_stb ##1 !i_bx_stb);
`endif

endmodule
