// =============================================================================
// erc_eoc_buf.sv : end-of-column RAM buffer with output slots
// =============================================================================

module erc_eoc_buf
  import erc_pkg::*;
#(
  parameter  int unsigned DEPTH   = 16,
  parameter  int unsigned WIDTH   = 64,
  // The low FT_FIELD_W bits of a word are fine time, of which the RAM and
  // the output slots keep FT_BITS bits per pixel.
  parameter  int unsigned FT_BITS = FT_MAX,
  localparam int unsigned OCC_W   = $clog2(DEPTH) + 2
) (
  input  logic             i_clk,
  input  logic             i_rst_n,
  input  logic             i_we,
  input  logic [WIDTH-1:0] i_wdata,
  output logic [WIDTH-1:0] o_rdata,
  output logic             o_valid,
  input  logic             i_ready,
  output logic [OCC_W-1:0] o_occ
);

  localparam int unsigned ADDR_W = $clog2(DEPTH);
  localparam int unsigned OUT_SLOTS = 2;
  localparam int unsigned FT_RAM_W = PIX_PER_REGION * FT_BITS;
  localparam int unsigned RAM_W = WIDTH - FT_FIELD_W + FT_RAM_W;

  // ---------------------------------------------------------------------------
  // Fine-time packing
  // ---------------------------------------------------------------------------
  function automatic logic [RAM_W-1:0] pack(input logic [WIDTH-1:0] data);
    logic [RAM_W-1:0] word;
    word = RAM_W'(data[WIDTH-1:FT_FIELD_W]) << FT_RAM_W;
    for (int p = 0; p < PIX_PER_REGION; p++) begin
      for (int b = 0; b < int'(FT_BITS); b++) begin
        word[p*FT_BITS+b] = data[p*FT_MAX+b];
      end
    end
    return word;
  endfunction

  function automatic logic [WIDTH-1:0] unpack(input logic [RAM_W-1:0] word);
    logic [WIDTH-1:0] data;
    data = WIDTH'(word >> FT_RAM_W) << FT_FIELD_W;
    for (int p = 0; p < PIX_PER_REGION; p++) begin
      for (int b = 0; b < int'(FT_BITS); b++) begin
        data[p*FT_MAX+b] = word[p*FT_BITS+b];
      end
    end
    return data;
  endfunction

  // ---------------------------------------------------------------------------
  // RAM
  // ---------------------------------------------------------------------------
  logic [ ADDR_W-1:0]                wr_ptr_r;
  logic [ ADDR_W-1:0]                rd_ptr_r;
  logic [  OCC_W-1:0]                ram_cnt_r;
  logic [  OCC_W-1:0]                occ_r;
  logic                              re;
  logic                              pop;
  logic [  RAM_W-1:0]                rd_data;
  logic                              rd_pend_r;
  logic [        1:0]                out_cnt_r;
  logic [OUT_SLOTS-1:0][RAM_W-1:0]   out_q_r;

  assign pop = (out_cnt_r != '0) && i_ready;
  assign re  = (ram_cnt_r != '0) && ((2'(out_cnt_r + 2'(rd_pend_r)) < 2'(OUT_SLOTS)) || pop);

  erc_ram_1r1w #(
    .DEPTH(DEPTH),
    .WIDTH(RAM_W)
  ) u_ram (
    .i_clk  (i_clk),
    .i_we   (i_we),
    .i_waddr(wr_ptr_r),
    .i_wdata(pack(i_wdata)),
    .i_re   (re),
    .i_raddr(rd_ptr_r),
    .o_rdata(rd_data)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_ptr_r  <= '0;
      rd_ptr_r  <= '0;
      ram_cnt_r <= '0;
      occ_r     <= '0;
      rd_pend_r <= 1'b0;
    end else begin
      wr_ptr_r  <= wr_ptr_r + ADDR_W'(i_we);
      rd_ptr_r  <= rd_ptr_r + ADDR_W'(re);
      ram_cnt_r <= ram_cnt_r + OCC_W'(i_we) - OCC_W'(re);
      occ_r     <= occ_r + OCC_W'(i_we) - OCC_W'(pop);
      rd_pend_r <= re;
    end
  end

  // ---------------------------------------------------------------------------
  // Output slots
  // ---------------------------------------------------------------------------
  logic [OUT_SLOTS-1:0][RAM_W-1:0] out_q_nxt;
  logic [          1:0]            out_cnt_nxt;

  always_comb begin
    out_q_nxt   = out_q_r;
    out_cnt_nxt = out_cnt_r;
    if (pop) begin
      out_q_nxt[0] = out_q_r[1];
      out_cnt_nxt  = out_cnt_r - 1'b1;
    end
    if (rd_pend_r) begin
      out_q_nxt[out_cnt_nxt[0]] = rd_data;
      out_cnt_nxt               = out_cnt_nxt + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_cnt_r <= '0;
    end else begin
      out_cnt_r <= out_cnt_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    out_q_r <= out_q_nxt;
  end

  assign o_rdata = unpack(out_q_r[0]);
  assign o_valid = (out_cnt_r != '0);
  assign o_occ   = occ_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_no_write_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_we |-> (occ_r < OCC_W'(DEPTH)));

  a_ft_packed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_we |-> (unpack(pack(i_wdata)) == i_wdata));

  a_occ_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) occ_r <= OCC_W'(DEPTH));

  a_occ_sum :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    occ_r == ram_cnt_r + OCC_W'(rd_pend_r) + OCC_W'(out_cnt_r));

  a_out_slots :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    2'(out_cnt_r + 2'(rd_pend_r)) <= 2'(OUT_SLOTS));

  a_valid_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_valid && !i_ready) |=> (o_valid && $stable(o_rdata)));
`endif

endmodule
