// =============================================================================
// erc_sort_free.sv : free list of calendar entries
// =============================================================================

module erc_sort_free #(
  parameter int unsigned DEPTH = 512,
  localparam int unsigned AW   = $clog2(DEPTH)
) (
  input  logic          i_clk,
  input  logic          i_rst_n,
  input  logic          i_push,
  input  logic [AW-1:0] i_push_ptr,
  input  logic          i_pop,
  output logic          o_avail,
  output logic [AW-1:0] o_ptr,
  output logic [  AW:0] o_used
);

  localparam int unsigned OUT_W = 2;

  // ---------------------------------------------------------------------------
  // Entries never used since reset
  // ---------------------------------------------------------------------------
  // Pointers are handed out from a counter until every entry has been used
  // once, so the list needs no fill after reset.
  logic [AW:0] fresh_r;
  logic        fresh_avail;

  assign fresh_avail = (fresh_r < (AW + 1)'(DEPTH));

  // ---------------------------------------------------------------------------
  // Returned pointers: RAM ring and a two-entry head queue
  // ---------------------------------------------------------------------------
  logic [        AW-1:0] wr_addr_r;
  logic [        AW-1:0] rd_addr_r;
  logic [          AW:0] ram_cnt_r;
  logic                  rd_pend_r;
  logic [        AW-1:0] rd_data;
  logic [ OUT_W-1:0][AW-1:0] head_r;
  logic [   OUT_W-1:0]   head_cnt_r;
  logic [   OUT_W-1:0]   head_left;
  logic                  head_pop;
  logic                  fresh_pop;
  logic                  rd_issue;

  assign head_pop  = i_pop && (head_cnt_r != '0);
  assign fresh_pop = i_pop && (head_cnt_r == '0);
  assign head_left = head_cnt_r - OUT_W'(head_pop);

  // A read is issued only for words written in an earlier cycle, and only if
  // its data will find room in the head queue.
  assign rd_issue = (ram_cnt_r != '0) && ((head_left + OUT_W'(rd_pend_r)) < OUT_W'(2));

  erc_ram_1r1w #(
    .DEPTH(DEPTH),
    .WIDTH(AW)
  ) u_ram (
    .i_clk  (i_clk),
    .i_we   (i_push),
    .i_waddr(wr_addr_r),
    .i_wdata(i_push_ptr),
    .i_re   (rd_issue),
    .i_raddr(rd_addr_r),
    .o_rdata(rd_data)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fresh_r    <= '0;
      wr_addr_r  <= '0;
      rd_addr_r  <= '0;
      ram_cnt_r  <= '0;
      rd_pend_r  <= 1'b0;
      head_cnt_r <= '0;
    end else begin
      if (fresh_pop) begin
        fresh_r <= fresh_r + 1'b1;
      end
      if (i_push) begin
        wr_addr_r <= wr_addr_r + 1'b1;
      end
      if (rd_issue) begin
        rd_addr_r <= rd_addr_r + 1'b1;
      end
      ram_cnt_r <= ram_cnt_r + (AW + 1)'(i_push) - (AW + 1)'(rd_issue);
      rd_pend_r <= rd_issue;

      // head queue: pop from the front, read data joins at the back
      if (head_pop) begin
        head_r[0] <= head_r[1];
      end
      if (rd_pend_r) begin
        head_r[head_left[0]] <= rd_data;
      end
      head_cnt_r <= head_left + OUT_W'(rd_pend_r);
    end
  end

  assign o_avail = (head_cnt_r != '0) || fresh_avail;
  assign o_ptr   = (head_cnt_r != '0) ? head_r[0] : fresh_r[AW-1:0];
  assign o_used  = fresh_r - ram_cnt_r - (AW + 1)'(rd_pend_r) - (AW + 1)'(head_cnt_r);

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_pop_avail :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pop |-> o_avail);

  a_push_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_push |-> o_used != '0);

  a_head_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) head_cnt_r <= OUT_W'(2));

  a_count_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (fresh_r <= (AW + 1)'(DEPTH)) && (ram_cnt_r <= (AW + 1)'(DEPTH))
      && ((OUT_W + 1)'(head_cnt_r) + (OUT_W + 1)'(rd_pend_r) <= (OUT_W + 1)'(2)));

  a_ring_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) wr_addr_r == rd_addr_r + AW'(ram_cnt_r));
`endif

endmodule
