// =============================================================================
// erc_enc_pack.sv : record words to 64-bit chunks
// =============================================================================

module erc_enc_pack
  import erc_pkg::*;
  import erc_enc_pkg::*;
#(
    parameter int unsigned REC_W = 512
) (
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    input  logic       [      REC_W-1:0] i_rec,
    input  logic       [$clog2(REC_W):0] i_len,
    input  logic                         i_event_end,
    input  logic                         i_valid,
    output logic                         o_done,
    output enc_chunk_t                   o_chunk,
    output logic                         o_valid,
    input  logic                         i_ready
);

  localparam int unsigned WORDS = REC_W / CHUNK_W;
  localparam int unsigned WIDX_W = $clog2(WORDS);
  localparam int unsigned LEN_W = $clog2(REC_W) + 1;

  // ---------------------------------------------------------------------------
  // Record words, top word first
  // ---------------------------------------------------------------------------
  // The record is right aligned, so its word boundaries are fixed and only the
  // first word sent is partial.
  logic [ WIDX_W-1:0] sent_r;
  logic [ WIDX_W-1:0] top_idx;
  logic [ WIDX_W-1:0] cur_idx;
  logic [        6:0] top_len;
  logic [        6:0] piece_len;
  logic [CHUNK_W-1:0] piece;
  logic               last_piece;
  logic [  LEN_W-2:0] len_m1;

  assign len_m1     = (LEN_W - 1)'(i_len - LEN_W'(1));
  assign top_idx    = len_m1[LEN_W-2:6];
  assign top_len    = 7'(len_m1[5:0]) + 7'd1;
  assign cur_idx    = top_idx - sent_r;
  assign piece      = i_rec[cur_idx*CHUNK_W+:CHUNK_W];
  assign piece_len  = (sent_r == '0) ? top_len : 7'd64;
  assign last_piece = (cur_idx == '0);

  // ---------------------------------------------------------------------------
  // Bit accumulator
  // ---------------------------------------------------------------------------
  logic       [  CHUNK_W-1:0] acc_r;
  logic       [  CHUNK_W-1:0] acc_nxt;
  logic       [          5:0] acc_len_r;
  logic       [          5:0] acc_len_nxt;
  logic                       flush_r;
  logic                       flush_nxt;
  logic                       room;
  logic                       take;
  logic       [  CHUNK_W-1:0] piece_left;
  logic       [2*CHUNK_W-1:0] joined;
  logic       [          7:0] total;
  enc_chunk_t                 chunk;
  logic                       chunk_valid;

  assign take       = i_valid && !flush_r && room;
  assign o_done     = take && last_piece;
  assign piece_left = piece << (7'd64 - piece_len);
  assign joined     = {acc_r, {CHUNK_W{1'b0}}} | ({piece_left, {CHUNK_W{1'b0}}} >> acc_len_r);
  assign total      = 8'(acc_len_r) + 8'(piece_len);

  always_comb begin
    acc_nxt     = acc_r;
    acc_len_nxt = acc_len_r;
    flush_nxt   = flush_r;
    chunk       = '0;
    chunk_valid = 1'b0;

    // Every event ends with a chunk shorter than 64 bits, a 0-bit chunk when
    // the event fills its last one, because the link takes that as the end.
    if (flush_r) begin
      if (room) begin
        chunk.data  = acc_r;
        chunk.nbits = 7'(acc_len_r);
        chunk_valid = 1'b1;
        acc_nxt     = '0;
        acc_len_nxt = '0;
        flush_nxt   = 1'b0;
      end
    end else if (take) begin
      if (total >= 8'd64) begin
        chunk.data  = joined[2*CHUNK_W-1:CHUNK_W];
        chunk.nbits = 7'd64;
        chunk_valid = 1'b1;
        acc_nxt     = joined[CHUNK_W-1:0];
        acc_len_nxt = 6'(total - 8'd64);
        flush_nxt   = last_piece && i_event_end;
      end else if (last_piece && i_event_end) begin
        chunk.data  = joined[2*CHUNK_W-1:CHUNK_W];
        chunk.nbits = 7'(total);
        chunk_valid = 1'b1;
        acc_nxt     = '0;
        acc_len_nxt = '0;
      end else begin
        acc_nxt     = joined[2*CHUNK_W-1:CHUNK_W];
        acc_len_nxt = 6'(total);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sent_r    <= '0;
      acc_r     <= '0;
      acc_len_r <= '0;
      flush_r   <= 1'b0;
    end else begin
      if (take) begin
        sent_r <= last_piece ? '0 : sent_r + WIDX_W'(1);
      end
      acc_r     <= acc_nxt;
      acc_len_r <= acc_len_nxt;
      flush_r   <= flush_nxt;
    end
  end

  // ---------------------------------------------------------------------------
  // Output register
  // ---------------------------------------------------------------------------
  erc_evb_skid #(
      .T(enc_chunk_t)
  ) u_out (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_data (chunk),
      .i_valid(chunk_valid),
      .o_ready(room),
      .o_data (o_chunk),
      .o_valid(o_valid),
      .i_ready(i_ready)
  );

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_len_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_valid |-> i_len != '0 && i_len <= LEN_W'(REC_W));
  a_nbits_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_valid |-> o_chunk.nbits <= 7'd64);
  a_rec_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_valid && !o_done |=> i_valid && $stable(
      i_rec
  ) && $stable(
      i_len
  ));
`endif

endmodule
