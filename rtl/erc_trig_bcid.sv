// =============================================================================
// erc_trig_bcid.sv : BCID table of the last 512 crossings
// =============================================================================

module erc_trig_bcid
  import erc_pkg::*;
(
  input  logic              i_clk,
  input  logic              i_rst_n,
  input  logic              i_bx_stb,
  input  logic [  BX_W-1:0] i_bx_count,
  input  bx_cmd_t           i_bcr,
  input  logic              i_rd,
  input  logic [  BX_W-1:0] i_x,
  output logic [BCID_W-1:0] o_bcid
);

  // A BCR symbol reaches this unit three crossings after its first nibble,
  // so entries are written BCID_LAG crossings behind the count. A trigger
  // crossing is always at least 13 crossings behind the first nibble of its
  // symbol and at most 503.
  localparam int unsigned BCID_LAG = 8;
  localparam int unsigned PER_LINE = 4;
  localparam int unsigned SLOT_W = 2;
  localparam int unsigned TABLE = 1 << TS_W;
  localparam int unsigned LINES = TABLE / PER_LINE;
  localparam int unsigned SPAN_W = TS_W + 1;
  localparam int unsigned PEND = 4;
  localparam int unsigned PEND_W = 2;

  localparam logic [SPAN_W-1:0] SPAN_FULL = SPAN_W'(TABLE);

  // ---------------------------------------------------------------------------
  // Crossing to write
  // ---------------------------------------------------------------------------
  // w_nxt_r is the crossing the next step writes, kept as a register so
  // that the BCID subtraction starts from a flop.
  logic            started_r;
  logic [BX_W-1:0] target_r;
  logic [BX_W-1:0] w_nxt_r;
  logic [BX_W-1:0] w_nxt;
  logic [BX_W-1:0] ahead;
  logic            step;
  logic            restart;

  assign w_nxt   = w_nxt_r;
  assign ahead   = target_r - w_nxt_r;
  assign step    = started_r && !ahead[BX_W-1];
  assign restart = started_r && ahead[BX_W-1] && (ahead != '1);

  // ---------------------------------------------------------------------------
  // Pending BCRs
  // ---------------------------------------------------------------------------
  logic [  PEND-1:0][BX_W-1:0] pend_bx_r;
  logic [PEND_W-1:0]           pend_wr_r;
  logic [PEND_W-1:0]           pend_rd_r;
  logic [  PEND_W:0]           pend_cnt_r;
  logic [  BX_W-1:0]           head_bx;
  logic [  BX_W-1:0]           head_from;
  logic                        apply;
  logic [  BX_W-1:0]           b_r;
  logic [  BX_W-1:0]           bcr_ahead;

  assign head_bx   = pend_bx_r[pend_rd_r];
  assign head_from = w_nxt - head_bx;
  assign apply     = step && (pend_cnt_r != '0) && !head_from[BX_W-1];
  assign bcr_ahead = i_bcr.bx - w_nxt_r;

  always_ff @(posedge i_clk) begin
    if (i_bcr.valid) begin
      pend_bx_r[pend_wr_r] <= i_bcr.bx;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pend_wr_r  <= '0;
      pend_rd_r  <= '0;
      pend_cnt_r <= '0;
      b_r        <= '0;
    end else begin
      pend_wr_r  <= pend_wr_r + PEND_W'(i_bcr.valid);
      pend_rd_r  <= pend_rd_r + PEND_W'(apply);
      pend_cnt_r <= pend_cnt_r + (PEND_W + 1)'(i_bcr.valid) - (PEND_W + 1)'(apply);
      if (apply) begin
        b_r <= head_bx;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Write pointer and span
  // ---------------------------------------------------------------------------
  // span_r counts the crossings written since the start, up to the table
  // size. end_r and valid_r describe what the RAM holds after the last line
  // write.
  logic [SPAN_W-1:0] span_r;
  logic [SPAN_W-1:0] span_nxt;
  logic [  BX_W-1:0] end_r;
  logic [SPAN_W-1:0] valid_r;
  logic              line_done;

  assign span_nxt  = (span_r == SPAN_FULL) ? span_r : span_r + 1'b1;
  assign line_done = step && (w_nxt[SLOT_W-1:0] == SLOT_W'(PER_LINE - 1));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      started_r <= 1'b0;
      target_r  <= '0;
      w_nxt_r   <= '0;
      span_r    <= '0;
      end_r     <= '0;
      valid_r   <= '0;
    end else begin
      if (i_bx_stb) begin
        target_r <= i_bx_count - BX_W'(BCID_LAG);
      end
      if (i_bx_stb && !started_r) begin
        started_r <= 1'b1;
        w_nxt_r   <= i_bx_count - BX_W'(BCID_LAG);
      end else if (restart) begin
        // The count only moves forward, so only an upset of w_nxt_r or
        // target_r gets here. The table is rebuilt from the target.
        w_nxt_r <= target_r;
        span_r  <= '0;
        valid_r <= '0;
      end else if (step) begin
        w_nxt_r <= w_nxt_r + 1'b1;
        span_r  <= span_nxt;
        if (line_done) begin
          end_r   <= w_nxt;
          valid_r <= span_nxt;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Line buffer and table
  // ---------------------------------------------------------------------------
  logic [PER_LINE-2:0][BCID_W-1:0] slot_r;
  logic [ BCID_W-1:0]           bcid_w;
  logic [ BCID_W-1:0]           bcid_new;
  logic [ BCID_W-1:0]           bcid_old;
  logic [PER_LINE*BCID_W-1:0]      line_rd;
  logic [  SLOT_W-1:0]          rd_slot_r;
  logic                         rd_hit_r;
  logic [ BCID_W-1:0]           rd_plain_r;
  logic [  BX_W-1:0]            rd_back;

  // Both candidates are formed in parallel with the BCR compare
  assign bcid_new = BCID_W'(w_nxt - head_bx);
  assign bcid_old = BCID_W'(w_nxt - b_r);
  assign bcid_w   = apply ? bcid_new : bcid_old;

  always_ff @(posedge i_clk) begin
    if (step && !line_done) begin
      slot_r[w_nxt[SLOT_W-1:0]] <= bcid_w;
    end
  end

  erc_ram_1r1w #(
    .DEPTH(LINES),
    .WIDTH(PER_LINE * BCID_W)
  ) u_table (
    .i_clk  (i_clk),
    .i_we   (line_done),
    .i_waddr(w_nxt[TS_W-1:SLOT_W]),
    .i_wdata({bcid_w, slot_r}),
    .i_re   (i_rd),
    .i_raddr(i_x[TS_W-1:SLOT_W]),
    .o_rdata(line_rd)
  );

  // ---------------------------------------------------------------------------
  // Lookup
  // ---------------------------------------------------------------------------
  // A crossing the table does not hold lies before the start after a reset,
  // where no BCR has been seen, so its BCID is the crossing itself.
  assign rd_back = end_r - i_x;

  always_ff @(posedge i_clk) begin
    if (i_rd) begin
      rd_slot_r  <= i_x[SLOT_W-1:0];
      rd_hit_r   <= (rd_back < BX_W'(valid_r));
      rd_plain_r <= i_x[BCID_W-1:0];
    end
  end

  assign o_bcid = rd_hit_r ? line_rd[rd_slot_r*BCID_W+:BCID_W] : rd_plain_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // BCR symbols are at least four crossings apart.
  a_pend_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_bcr.valid |-> (pend_cnt_r < (PEND_W + 1)'(PEND)));

  // Every BCR arrives before its crossing is written.
  a_bcr_in_time :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_bcr.valid && started_r) |-> !bcr_ahead[BX_W-1]);

  // A trigger never reads a crossing that is written but not yet in the RAM.
  a_read_written :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_rd && (valid_r != '0)) |-> !rd_back[BX_W-1]);

  // Writes at most one crossing past the target. A testbench that upsets
  // the walk sets upset_window for the cycle of the upset, because Verilator
  // turns off every assertion on $assertoff of one.
  bit upset_window = 1'b0;

  a_target_ahead :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || upset_window) started_r |->
    (!ahead[BX_W-1] || ahead == '1));

  a_no_line_clash :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_rd && line_done) |->
    (i_x[TS_W-1:SLOT_W] != w_nxt[TS_W-1:SLOT_W]));
`endif

endmodule
