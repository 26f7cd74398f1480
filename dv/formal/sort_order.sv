// =============================================================================
// sort_order.sv : erc_sort frame order and entry count proof harness
// =============================================================================

module sort_order
  import erc_pkg::*;
(
  input logic                 i_clk,
  input logic                 i_rst_n,
  input logic                 i_bx_stb,
  input xflags_t              i_xflags,
  input logic                 i_mat_rst,
  input logic                 i_cnt_clear,
  input str_item_t  [1:0]     i_item,
  input logic       [1:0]     i_valid,
  input logic                 i_ready,
  input logic       [BX_W-1:0] i_bx_start
);

  // Four slots, four entries, groups of two, a release after three crossings
  // and an age drop after six keep the state space small. The BCID table only
  // labels frames, so no BCR is given, and the strobe may come in any cycle,
  // which reaches more orders of events than one strobe in ten cycles.
  localparam int unsigned N_DC = 2;

  logic       [N_DC-1:0] ready;
  evb_item_t             item;
  logic                  valid;
  sort_stat_t            stat;
  logic       [BX_W-1:0] bx_count_r;

  erc_sort #(
    .N_DC     (N_DC),
    .SLOTS    (4),
    .ENTRIES  (4),
    .RELEASE  (3),
    .AGE_DROP (6),
    .GROUP    (2),
    .TABLE    (8),
    .BCR_LAG  (0),
    .HIST_BACK(4)
  ) u_dut (
    .i_clk      (i_clk),
    .i_rst_n    (i_rst_n),
    .i_bx_stb   (i_bx_stb),
    .i_bx_count (bx_count_r),
    .i_bcr      ('0),
    .i_xflags   (i_xflags),
    .i_mat_rst  (i_mat_rst),
    .i_cnt_clear(i_cnt_clear),
    .i_item     (i_item),
    .i_valid    (i_valid),
    .o_ready    (ready),
    .o_item     (item),
    .o_valid    (valid),
    .i_ready    (i_ready),
    .o_stat     (stat)
  );

  // ===========================================================================
  // Auxiliary state
  // ===========================================================================
  logic                   init_r = 1'b1;
  logic [      N_DC-1:0]  hold_r;
  str_item_t [N_DC-1:0]   item_q;
  logic                   in_frame_r;
  logic       [     1:0]  hits_r;
  logic                   frame_late_r;
  logic [           1:0]  taken_r;
  logic                   sent_r;
  logic                   dropped_r;
  logic                   after_rst_r;
  logic [           3:0]  held;
  logic [           3:0]  held_r;
  logic [      BX_W-1:0]  age     [N_DC];
  logic                   last_valid_r;
  logic [      BX_W-1:0]  last_bx_r;
  logic [      BX_W-1:0]  last_dist;
  logic [      BX_W-1:0]  item_dist;
  logic                   take;

  assign take = valid && i_ready;

  // Entries inside: arrival stage, calendar, sorter, output buffer and late
  // buffer
  assign held = 4'(u_dut.in_valid_r) + 4'(u_dut.cal_used) + 4'(u_dut.grp_cnt)
              + 4'(u_dut.frame_held);
  // The last frame is forgotten once it is half the count range old, so
  // that order is decided on the 16-bit count without wrapping.
  assign last_dist = bx_count_r - last_bx_r;
  assign item_dist = bx_count_r - item.bx;

  // The crossing count starts anywhere and steps once per strobe.
  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
    if (init_r) begin
      bx_count_r <= i_bx_start;
    end else if (i_bx_stb) begin
      bx_count_r <= bx_count_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    item_q <= i_item;
    hold_r <= {N_DC{i_rst_n}} & i_valid & ~ready;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_frame_r   <= 1'b0;
      hits_r       <= '0;
      frame_late_r <= 1'b0;
      taken_r      <= '0;
      sent_r       <= 1'b0;
      dropped_r    <= 1'b0;
      held_r       <= '0;
      after_rst_r  <= 1'b1;
      last_valid_r <= 1'b0;
      last_bx_r    <= '0;
    end else begin
      taken_r     <= 2'($countones(ready));
      dropped_r   <= u_dut.is_drop;
      sent_r      <= take && (item.kind == ITEM_HIT);
      held_r      <= held;
      after_rst_r <= 1'b0;
      if (last_dist[BX_W-1]) begin
        last_valid_r <= 1'b0;
      end
      if (take) begin
        unique case (item.kind)
          ITEM_START: begin
            in_frame_r   <= 1'b1;
            hits_r       <= '0;
            frame_late_r <= item.late;
            if (!item.late) begin
              last_valid_r <= 1'b1;
              last_bx_r    <= item.bx;
            end
          end
          ITEM_HIT: hits_r <= (hits_r == 2'd3) ? hits_r : hits_r + 1'b1;
          default: in_frame_r <= 1'b0;
        endcase
      end
    end
  end

  // ===========================================================================
  // Environment
  // ===========================================================================
  always_comb begin
    assume (init_r == !i_rst_n);
    // Flags and counters do not steer frames or entries.
    assume (!i_xflags.valid && !i_mat_rst && !i_cnt_clear);
    // A start near the wrap of the count puts the wrap inside the proof.
    assume (i_bx_start == 16'hFFFA);
    for (int d = 0; d < N_DC; d++) begin
      // Ages of 0 to 7 crossings reach every case: final or not, on time,
      // late and dropped.
      age[d] = bx_count_r - i_item[d].bx;
      assume (age[d] <= BX_W'(7));
      // Payload rides along. Row bit 2 alone gives two core rows to sort.
      assume (i_item[d].tot == '0 && i_item[d].hitmap == 4'h1);
      assume ((i_item[d].row & ~ROW_W'(4)) == '0);
      if (hold_r[d]) begin
        assume (i_valid[d] && (i_item[d] == item_q[d]));
      end
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================
`ifndef SORT_COVER
  always_comb begin
    if (i_rst_n && !init_r) begin
      // Frames that are not late leave in crossing order.
      if (take && (item.kind == ITEM_START) && !item.late && last_valid_r) begin
        assert (item_dist < last_dist);
      end

      // Frames are a start item, one or more hit items and an end item, and
      // a late frame holds at most one group.
      if (valid && (item.kind == ITEM_START)) begin
        assert (!in_frame_r);
      end
      if (valid && (item.kind == ITEM_HIT)) begin
        assert (in_frame_r && !(frame_late_r && hits_r[1]));
      end
      if (valid && (item.kind == ITEM_END)) begin
        assert (in_frame_r && (hits_r != '0));
      end
    end
    if (!i_rst_n) begin
      assert ((ready == '0) && !valid);
    end
  end

  // Every entry taken leaves once as a hit item or is counted once as an age
  // drop, and the rest are held inside. The count is checked step by step
  // from the empty design after reset, which is the same as comparing the
  // totals.
  always_comb begin
    if (i_rst_n && !init_r) begin
      if (after_rst_r) begin
        assert (held == '0);
      end else begin
        assert (held == held_r + 4'(taken_r) - 4'(sent_r) - 4'(dropped_r));
      end
    end
  end
`else
  // The bound reaches frames in order, late frames, drops and both stalls.
  always_comb begin
    if (i_rst_n && !init_r) begin
      cover (take && (item.kind == ITEM_START) && !item.late && last_valid_r);
      cover (take && (item.kind == ITEM_START) && item.late && last_valid_r);
      cover (u_dut.is_drop);
      cover (u_dut.stall_new && u_dut.cal_busy);
      cover (u_dut.stall_new && u_dut.cal_full);
      cover (u_dut.grp_take && !u_dut.grp_first);
    end
  end
`endif

endmodule
