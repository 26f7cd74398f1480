// =============================================================================
// erc_trig_dec.sv : covering count and key of one decided crossing
// =============================================================================

module erc_trig_dec
  import erc_pkg::*;
#(
  parameter  int unsigned TAG_BITS = 6,
  localparam int unsigned TAGS     = 1 << TAG_BITS,
  localparam int unsigned PTR_W    = TAG_BITS + 1,
  localparam int unsigned SLOTS    = WIN_MAX,
  localparam int unsigned SLOT_W   = $clog2(SLOTS)
) (
  input  logic                       i_clk,
  input  logic                       i_rst_n,
  input  logic                       i_start,
  input  logic [ BX_W-1:0]           i_h,
  input  logic [PTR_W-1:0]           i_dec_ptr,
  input  logic [PTR_W-1:0]           i_alloc_ptr,
  input  logic [ TAGS-1:0][BX_W-1:0] i_tag_x,
  input  logic [ TAGS-1:0][BX_W-1:0] i_tag_end,
  input  logic [ TAGS-1:0][TS_W-1:0] i_tag_key,
  output logic                       o_valid,
  output logic [ SLOT_W:0]           o_n,
  output logic [ TS_W-1:0]           o_key,
  output logic [ SLOT_W:0]           o_adv,
  output logic [ TAGS-1:0]           o_cover
);

  // Accepted crossings strictly increase in tag order and a window is at most
  // SLOTS long, so every tag that covers h lies in the SLOTS tags that start
  // at the oldest tag whose window has not ended.

  // ---------------------------------------------------------------------------
  // Slot load
  // ---------------------------------------------------------------------------
  logic                       load_r;
  logic [ BX_W-1:0]           h_r;
  logic [PTR_W-1:0]           base_r;
  logic [SLOTS-1:0]           slot_valid_r;
  logic [SLOTS-1:0][BX_W-1:0] slot_x_r;
  logic [SLOTS-1:0][BX_W-1:0] slot_end_r;
  logic [SLOTS-1:0][TS_W-1:0] slot_key_r;
  logic [PTR_W-1:0]           pending;

  assign pending = i_alloc_ptr - i_dec_ptr;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      load_r <= 1'b0;
    end else begin
      load_r <= i_start;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_start) begin
      h_r    <= i_h;
      base_r <= i_dec_ptr;
      for (int i = 0; i < SLOTS; i++) begin
        slot_valid_r[i] <= (PTR_W'(i) < pending);
        slot_x_r[i]     <= i_tag_x[TAG_BITS'(i_dec_ptr+PTR_W'(i))];
        slot_end_r[i]   <= i_tag_end[TAG_BITS'(i_dec_ptr+PTR_W'(i))];
        slot_key_r[i]   <= i_tag_key[TAG_BITS'(i_dec_ptr+PTR_W'(i))];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Window compare
  // ---------------------------------------------------------------------------
  logic                       cmp_r;
  logic [SLOTS-1:0]           cover_r;
  logic [SLOTS-1:0]           ended_r;
  logic [SLOTS-1:0][TS_W-1:0] key_h_r;
  logic [ BX_W-1:0]           from_start[SLOTS];
  logic [ BX_W-1:0]           to_end    [SLOTS];

  always_comb begin
    for (int i = 0; i < SLOTS; i++) begin
      from_start[i] = h_r - slot_x_r[i];
      to_end[i]     = slot_end_r[i] - h_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cmp_r <= 1'b0;
    end else begin
      cmp_r <= load_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (load_r) begin
      for (int i = 0; i < SLOTS; i++) begin
        cover_r[i] <= slot_valid_r[i] && !from_start[i][BX_W-1] && !to_end[i][BX_W-1];
        ended_r[i] <= slot_valid_r[i] && (to_end[i][BX_W-1] || (to_end[i] == '0));
        key_h_r[i] <= slot_key_r[i] + TS_W'(from_start[i][SLOT_W-1:0]);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Count, key and list advance
  // ---------------------------------------------------------------------------
  logic [SLOT_W:0] n_nxt;
  logic [SLOT_W:0] adv_nxt;
  logic [TS_W-1:0] key_nxt;
  logic [TAGS-1:0] cover_tags_nxt;
  logic            found;
  logic            run;

  always_comb begin
    n_nxt          = '0;
    adv_nxt        = '0;
    key_nxt        = '0;
    cover_tags_nxt = '0;
    found          = 1'b0;
    run            = 1'b1;
    for (int i = 0; i < SLOTS; i++) begin
      n_nxt = n_nxt + (SLOT_W + 1)'(cover_r[i]);
      if (cover_r[i] && !found) begin
        key_nxt = key_h_r[i];
        found   = 1'b1;
      end
      run     = run && ended_r[i];
      adv_nxt = adv_nxt + (SLOT_W + 1)'(run);
      if (cover_r[i]) begin
        cover_tags_nxt[TAG_BITS'(base_r+PTR_W'(i))] = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_valid <= 1'b0;
    end else begin
      o_valid <= cmp_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (cmp_r) begin
      o_n     <= n_nxt;
      o_key   <= key_nxt;
      o_adv   <= adv_nxt;
      o_cover <= cover_tags_nxt;
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_start_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |=> !i_start [* 3]);

  a_pending_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> (pending <= PTR_W'(TAGS)));
`endif

endmodule
