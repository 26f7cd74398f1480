// =============================================================================
// erc_link_pack.sv : chunk packer and data block FIFO
// =============================================================================

module erc_link_pack
  import erc_pkg::*;
#(
    parameter int unsigned DEPTH = 4
) (
    input logic i_clk,
    input logic i_rst_n,

    input  enc_chunk_t       i_chunk,
    input  logic             i_chunk_valid,
    output logic             o_chunk_ready,
    input  logic       [7:0] i_flush_timeout,

    output logic [63:0] o_block,
    output logic        o_block_valid,
    input  logic        i_pop
);

  localparam int unsigned BLK_W = 64;
  localparam int unsigned PTR_W = $clog2(DEPTH);
  localparam int unsigned CNT_W = $clog2(DEPTH + 1);

  // ---------------------------------------------------------------------------
  // Packer
  // ---------------------------------------------------------------------------
  logic [  BLK_W-1:0] acc_r;
  logic [  BLK_W-1:0] acc_nxt;
  logic [        5:0] fill_r;
  logic [        5:0] fill_nxt;
  logic [        7:0] idle_r;
  logic [        7:0] idle_nxt;
  logic               ready_r;
  logic               ended_r;

  logic               take;
  logic               flush;
  logic [  BLK_W-1:0] chunk_bits;
  logic [2*BLK_W-1:0] merged;
  logic [        6:0] total;
  logic               push;
  logic [  BLK_W-1:0] push_data;

  assign take = i_chunk_valid && ready_r;
  // Only the last chunk of an event is short, so fill is placed only after a
  // short chunk and never inside an event that pauses.
  assign flush = !i_chunk_valid && ready_r && ended_r && (fill_r != '0)
      && (idle_r >= i_flush_timeout);

  // Bits past nbits are not guaranteed zero at the encoder output.
  assign chunk_bits = i_chunk.data & ~({BLK_W{1'b1}} >> i_chunk.nbits);
  assign merged = {acc_r, {BLK_W{1'b0}}} | ({chunk_bits, {BLK_W{1'b0}}} >> fill_r);
  assign total = 7'(fill_r) + i_chunk.nbits;

  always_comb begin
    acc_nxt   = acc_r;
    fill_nxt  = fill_r;
    push      = 1'b0;
    push_data = merged[2*BLK_W-1:BLK_W];

    if (take) begin
      if (total >= 7'(BLK_W)) begin
        push     = 1'b1;
        acc_nxt  = merged[BLK_W-1:0];
        fill_nxt = 6'(total - 7'(BLK_W));
      end else begin
        acc_nxt  = merged[2*BLK_W-1:BLK_W];
        fill_nxt = 6'(total);
      end
    end else if (flush) begin
      push      = 1'b1;
      push_data = acc_r | ({BLK_W{1'b1}} >> fill_r);
      acc_nxt   = '0;
      fill_nxt  = '0;
    end
  end

  // Idle timer
  always_comb begin
    if (i_chunk_valid || flush || (fill_r == '0)) begin
      idle_nxt = '0;
    end else if (idle_r != 8'hFF) begin
      idle_nxt = idle_r + 8'd1;
    end else begin
      idle_nxt = idle_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      acc_r   <= '0;
      fill_r  <= '0;
      idle_r  <= '0;
      ended_r <= 1'b0;
    end else begin
      acc_r  <= acc_nxt;
      fill_r <= fill_nxt;
      idle_r <= idle_nxt;
      if (take) begin
        ended_r <= (i_chunk.nbits < 7'(BLK_W));
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Block FIFO
  // ---------------------------------------------------------------------------
  logic [BLK_W-1:0] mem_r     [DEPTH];
  logic [PTR_W-1:0] wr_ptr_r;
  logic [PTR_W-1:0] rd_ptr_r;
  logic [CNT_W-1:0] count_r;
  logic [CNT_W-1:0] count_nxt;
  logic             pop;

  assign pop = i_pop && (count_r != '0);

  always_comb begin
    count_nxt = count_r;
    if (push && !pop) begin
      count_nxt = count_r + CNT_W'(1);
    end else if (pop && !push) begin
      count_nxt = count_r - CNT_W'(1);
    end
  end

  always_ff @(posedge i_clk) begin
    if (push) begin
      mem_r[wr_ptr_r] <= push_data;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_ptr_r <= '0;
      rd_ptr_r <= '0;
      count_r  <= '0;
      ready_r  <= 1'b0;
    end else begin
      if (push) begin
        wr_ptr_r <= (wr_ptr_r == PTR_W'(DEPTH - 1)) ? '0 : wr_ptr_r + PTR_W'(1);
      end
      if (pop) begin
        rd_ptr_r <= (rd_ptr_r == PTR_W'(DEPTH - 1)) ? '0 : rd_ptr_r + PTR_W'(1);
      end
      count_r <= count_nxt;
      ready_r <= (count_nxt < CNT_W'(DEPTH));
    end
  end

  assign o_chunk_ready = ready_r;
  assign o_block       = mem_r[rd_ptr_r];
  assign o_block_valid = (count_r != '0);

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) push |-> (count_r < CNT_W'(DEPTH)));

  a_pop_nonempty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pop |-> (count_r != '0));

  a_nbits_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_chunk_valid |-> (i_chunk.nbits <= 7'(BLK_W)));

  a_chunk_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_chunk_valid && !o_chunk_ready) |=> i_chunk_valid && $stable(
      i_chunk
  ));
`endif

endmodule
