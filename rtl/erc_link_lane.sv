// =============================================================================
// erc_link_lane.sv : lane scrambler and 66-to-32 gearbox
// =============================================================================

module erc_link_lane
  import erc_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_bx_stb,

    input  logic        i_load,
    input  logic [ 1:0] i_header,
    input  logic [63:0] i_payload,
    output logic        o_need,

    output logic [LANE_W-1:0] o_word
);

  localparam int unsigned PAY_W = 64;
  localparam int unsigned BLK_W = 66;
  localparam int unsigned SCR_W = 58;
  localparam int unsigned TAP = 39;
  localparam int unsigned BUF_W = BLK_W + LANE_W - 1;

  // ---------------------------------------------------------------------------
  // Scrambler
  // ---------------------------------------------------------------------------
  // state[0] is the latest scrambled bit, payload bit 63 goes first.
  function automatic logic [PAY_W-1:0] scramble(input logic [SCR_W-1:0] state,
                                                input logic [PAY_W-1:0] data);
    logic [PAY_W-1:0] out;
    logic             early;
    logic             late;
    for (int i = 0; i < PAY_W; i++) begin
      early = (i >= TAP) ? out[PAY_W-1-(i-TAP)] : state[TAP-1-i];
      late = (i >= SCR_W) ? out[PAY_W-1-(i-SCR_W)] : state[SCR_W-1-i];
      out[PAY_W-1-i] = data[PAY_W-1-i] ^ early ^ late;
    end
    return out;
  endfunction

  logic [SCR_W-1:0] scr_r;
  logic [PAY_W-1:0] scr_out;
  logic [BLK_W-1:0] blk_r;
  logic             blk_valid_r;

  assign scr_out = scramble(scr_r, i_payload);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      scr_r       <= '1;
      blk_r       <= '0;
      blk_valid_r <= 1'b0;
    end else begin
      blk_valid_r <= i_load;
      if (i_load) begin
        scr_r <= scr_out[SCR_W-1:0];
        blk_r <= {i_header, scr_out};
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Gearbox
  // ---------------------------------------------------------------------------
  // The buffer is left aligned and every bit below cnt_r is zero, so a new
  // block is merged with an OR.
  logic [ BUF_W-1:0] buf_r;
  logic [ BUF_W-1:0] buf_shift;
  logic [ BUF_W-1:0] buf_nxt;
  logic [       6:0] cnt_r;
  logic [       6:0] cnt_shift;
  logic [       6:0] cnt_nxt;
  logic              send;
  logic              started_r;
  logic [LANE_W-1:0] word_r;

  assign send = i_bx_stb && (cnt_r >= 7'(LANE_W));

  always_comb begin
    buf_shift = buf_r;
    cnt_shift = cnt_r;
    if (send) begin
      buf_shift = buf_r << LANE_W;
      cnt_shift = cnt_r - 7'(LANE_W);
    end

    buf_nxt = buf_shift;
    cnt_nxt = cnt_shift;
    if (blk_valid_r) begin
      buf_nxt = buf_shift | ({blk_r, {(LANE_W - 1) {1'b0}}} >> cnt_shift);
      cnt_nxt = cnt_shift + 7'(BLK_W);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      buf_r     <= '0;
      cnt_r     <= '0;
      started_r <= 1'b0;
      word_r    <= '0;
    end else begin
      buf_r <= buf_nxt;
      cnt_r <= cnt_nxt;
      if (send) begin
        started_r <= 1'b1;
      end
      if (i_bx_stb) begin
        word_r <= send ? buf_r[BUF_W-1-:LANE_W] : '0;
      end
    end
  end

  assign o_need = (cnt_r < 7'(LANE_W)) && !blk_valid_r;
  assign o_word = word_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_no_underrun :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (started_r && i_bx_stb) |-> (cnt_r >= 7'(LANE_W)));

  a_merge_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    blk_valid_r |-> (cnt_shift < 7'(LANE_W)));

  a_load_when_needed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_load |-> o_need);

  a_word_at_strobe :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_bx_stb |=> $stable(word_r));
`endif

endmodule
