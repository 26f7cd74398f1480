// =============================================================================
// erc_eoc_fifo.sv : STREAM end-of-column FIFO
// =============================================================================

module erc_eoc_fifo
  import erc_pkg::*;
#(
  parameter int unsigned DEPTH   = EOC_DEPTH,
  parameter int unsigned FT_BITS = FT_MAX
) (
  input  logic                  i_clk,
  input  logic                  i_rst_n,
  input  logic                  i_bx_stb,
  input  logic [      BX_W-1:0] i_bx_count,
  input  bus_word_t             i_word,
  output logic [EOC_FREE_W-1:0] o_free,
  output str_item_t             o_item,
  output logic                  o_valid,
  input  logic                  i_ready,
  output logic                  o_ovf
);

  localparam int unsigned OCC_W = $clog2(DEPTH) + 2;
  localparam int unsigned ITEM_W = $bits(str_item_t);
  localparam logic [FT_FIELD_W-1:0] FT_KEEP = {PIX_PER_REGION{FT_MAX'((1 << FT_BITS) - 1)}};

  // Crossings from the region's age check to the sample here
  localparam int unsigned AGE_SLACK = 4;

  // ---------------------------------------------------------------------------
  // Foot sample
  // ---------------------------------------------------------------------------
  logic                            sample_valid_r;
  logic [                BX_W-1:0] sample_count_r;
  logic [                TS_W-1:0] sample_ts_r;
  logic [               ROW_W-1:0] sample_row_r;
  logic [      PIX_PER_REGION-1:0] sample_hitmap_r;
  logic [PIX_PER_REGION*TOT_W-1:0] sample_tot_r;
  logic [          FT_FIELD_W-1:0] sample_ft_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sample_valid_r <= 1'b0;
    end else begin
      sample_valid_r <= i_bx_stb && i_word.valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_bx_stb) begin
      sample_count_r  <= i_bx_count;
      sample_ts_r     <= i_word.ts;
      sample_row_r    <= i_word.row;
      sample_hitmap_r <= i_word.hitmap;
      sample_tot_r    <= i_word.tot;
      sample_ft_r     <= i_word.ft & FT_KEEP;
    end
  end

  // ---------------------------------------------------------------------------
  // Timestamp extension
  // ---------------------------------------------------------------------------
  // The word's entry is younger than STR_AGE_MAX plus the foot, well below
  // 512 crossings, so its age modulo 512 is its age.
  logic [TS_W-1:0] age;
  str_item_t       wr_item;

  assign age = sample_count_r[TS_W-1:0] - sample_ts_r;

  always_comb begin
    wr_item.bx     = sample_count_r - BX_W'(age);
    wr_item.row    = sample_row_r;
    wr_item.hitmap = sample_hitmap_r;
    wr_item.tot    = sample_tot_r;
    wr_item.ft     = sample_ft_r;
  end

  // ---------------------------------------------------------------------------
  // Buffer
  // ---------------------------------------------------------------------------
  logic [ OCC_W-1:0] occ;
  logic              full;
  logic [ITEM_W-1:0] rd_item;

  assign full = (occ == OCC_W'(DEPTH));

  erc_eoc_buf #(
    .DEPTH  (DEPTH),
    .WIDTH  (ITEM_W),
    .FT_BITS(FT_BITS)
  ) u_buf (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_we   (sample_valid_r && !full),
    .i_wdata(wr_item),
    .o_rdata(rd_item),
    .o_valid(o_valid),
    .i_ready(i_ready),
    .o_occ  (occ)
  );

  assign o_item = str_item_t'(rd_item);

  // ---------------------------------------------------------------------------
  // Free places and overflow
  // ---------------------------------------------------------------------------
  logic [EOC_FREE_W-1:0] free_r;
  logic [     OCC_W-1:0] reserved;
  logic                  ovf_r;

  assign reserved = occ + OCC_W'(sample_valid_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      free_r <= '0;
      ovf_r  <= 1'b0;
    end else begin
      if (i_bx_stb) begin
        free_r <= (reserved >= OCC_W'(DEPTH)) ? '0 : EOC_FREE_W'(OCC_W'(DEPTH) - reserved);
      end
      ovf_r <= sample_valid_r && full;
    end
  end

  assign o_free = free_r;
  assign o_ovf  = ovf_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) sample_valid_r |-> !full);

  a_free_at_strobe :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (!$past(i_bx_stb) && $past(i_rst_n)) |-> $stable(free_r));

  a_age_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    sample_valid_r |-> ((age != '0) && (age <= TS_W'(STR_AGE_MAX + AGE_SLACK))));
`endif

endmodule
