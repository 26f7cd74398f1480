// =============================================================================
// trig_dec.sv : decision count proof harness
// =============================================================================

module trig_dec
  import erc_pkg::*;
#(
  parameter  int unsigned TAG_BITS = 4,
  localparam int unsigned TAGS     = 1 << TAG_BITS,
  localparam int unsigned PTR_W    = TAG_BITS + 1,
  localparam int unsigned SLOT_W   = $clog2(WIN_MAX)
) (
  input logic                        i_clk,
  input logic                        i_rst_n,
  input logic                        i_start,
  input logic [ BX_W-1:0]            i_h,
  input logic [PTR_W-1:0]            i_free_ptr,
  input logic [PTR_W-1:0]            i_dec_ptr,
  input logic [PTR_W-1:0]            i_alloc_ptr,
  input logic [ TAGS-1:0][ BX_W-1:0] i_tag_x,
  input logic [ TAGS-1:0][WIN_W-1:0] i_tag_win,
  input logic [ TAGS-1:0][ TS_W-1:0] i_tag_key
);

  localparam logic [BX_W-1:0] STEP_MAX = 16'd1024;
  localparam logic [BX_W-1:0] AGE_MAX = 16'd4096;

  logic [TAGS-1:0][BX_W-1:0] tag_end;
  logic                      out_valid;
  logic [SLOT_W:0]           out_n;
  logic [TS_W-1:0]           out_key;
  logic [SLOT_W:0]           out_adv;
  logic [TAGS-1:0]           out_cover;

  always_comb begin
    for (int t = 0; t < TAGS; t++) begin
      tag_end[t] = i_tag_x[t] + BX_W'(i_tag_win[t]) - 1'b1;
    end
  end

  erc_trig_dec #(
    .TAG_BITS(TAG_BITS)
  ) u_dec (
    .i_clk      (i_clk),
    .i_rst_n    (i_rst_n),
    .i_start    (i_start),
    .i_h        (i_h),
    .i_dec_ptr  (i_dec_ptr),
    .i_alloc_ptr(i_alloc_ptr),
    .i_tag_x    (i_tag_x),
    .i_tag_end  (tag_end),
    .i_tag_key  (i_tag_key),
    .o_valid    (out_valid),
    .o_n        (out_n),
    .o_key      (out_key),
    .o_adv      (out_adv),
    .o_cover    (out_cover)
  );

  // ---------------------------------------------------------------------------
  // Table rules at a decision
  // ---------------------------------------------------------------------------
  // Tags from i_free_ptr to i_alloc_ptr are in flight, in acceptance order,
  // with strictly increasing crossings and windows of 1 to WIN_MAX. Tags
  // before i_dec_ptr have ended, and the tag at i_dec_ptr has not, which is
  // what the advance of the previous decision leaves.
  logic [   PTR_W-1:0] in_flight;
  logic [   PTR_W-1:0] older;
  logic [   PTR_W-1:0] rel       [TAGS];
  logic                live      [TAGS];
  logic [TAG_BITS-1:0] next_tag;

  assign in_flight = i_alloc_ptr - i_free_ptr;
  assign older     = i_dec_ptr - i_free_ptr;

  always_comb begin
    for (int t = 0; t < TAGS; t++) begin
      rel[t]  = PTR_W'(t) - PTR_W'(i_free_ptr[TAG_BITS-1:0]);
      rel[t]  = {1'b0, rel[t][TAG_BITS-1:0]};
      live[t] = rel[t] < in_flight;
    end
  end

  always_comb begin
    if (i_start) begin
      assume (in_flight <= PTR_W'(TAGS));
      assume (older <= in_flight);
      for (int t = 0; t < TAGS; t++) begin
        next_tag = TAG_BITS'(t + 1);
        if (live[t]) begin
          assume ((i_tag_win[t] >= WIN_W'(1)) && (i_tag_win[t] <= WIN_W'(WIN_MAX)));
          if (rel[t] + 1'b1 < in_flight) begin
            assume (((i_tag_x[next_tag] - i_tag_x[t]) >= 16'd1) && ((i_tag_x[next_tag] - i_tag_x[t]) <= STEP_MAX));
          end
          if (rel[t] < older) begin
            assume (((i_h - tag_end[t]) >= 16'd1) && ((i_h - tag_end[t]) <= AGE_MAX));
          end
          if (rel[t] == older) begin
            assume ((tag_end[t] - i_h) <= AGE_MAX);
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Reference: every tag in flight, no window list
  // ---------------------------------------------------------------------------
  logic [  SLOT_W+1:0] ref_n;
  logic [    TAGS-1:0] ref_cover;
  logic [    TS_W-1:0] ref_key;
  logic                ref_found;
  logic [    BX_W-1:0] from_start;
  logic [    BX_W-1:0] to_end;
  logic [TAG_BITS-1:0] tag_idx;

  always_comb begin
    ref_n     = '0;
    ref_cover = '0;
    ref_key   = '0;
    ref_found = 1'b0;
    for (int r = 0; r < TAGS; r++) begin
      tag_idx    = TAG_BITS'(i_free_ptr[TAG_BITS-1:0] + TAG_BITS'(r));
      from_start = i_h - i_tag_x[tag_idx];
      to_end     = tag_end[tag_idx] - i_h;
      if ((PTR_W'(r) < in_flight) && !from_start[BX_W-1] && !to_end[BX_W-1]) begin
        ref_n              = ref_n + 1'b1;
        ref_cover[tag_idx] = 1'b1;
        if (!ref_found) begin
          ref_key   = i_tag_key[tag_idx] + TS_W'(from_start[SLOT_W-1:0]);
          ref_found = 1'b1;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Pipeline tracking and properties
  // ---------------------------------------------------------------------------
  logic              init_r = 1'b1;
  logic [       2:0] busy_r;
  logic [SLOT_W+1:0] exp_n_r;
  logic [  TAGS-1:0] exp_cover_r;
  logic [  TS_W-1:0] exp_key_r;

  always_comb begin
    if (init_r) begin
      assume (!i_rst_n);
    end
    if (busy_r != '0) begin
      assume (!i_start);
    end
  end

  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
    if (!i_rst_n) begin
      busy_r <= '0;
    end else begin
      busy_r <= {busy_r[1:0], i_start};
    end
    if (i_start) begin
      exp_n_r     <= ref_n;
      exp_cover_r <= ref_cover;
      exp_key_r   <= ref_key;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!init_r && i_rst_n) begin
      assert (out_valid == busy_r[2]);
      if (busy_r[2]) begin
        // the count equals the number of accepted windows covering h
        assert ((SLOT_W + 2)'(out_n) == exp_n_r);
        assert (out_cover == exp_cover_r);
        if (exp_n_r != '0) begin
          assert (out_key == exp_key_r);
        end
      end
    end
  end

endmodule
