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
  localparam int unsigned N_DC  = 2;
  localparam int unsigned TABLE = 8;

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
    .TABLE    (TABLE),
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
  logic [           2:0]  dropped_r;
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

  // The crossing count starts at i_bx_start in the reset cycle and steps
  // once per strobe.
  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
    if (i_bx_stb) begin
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
      dropped_r    <= '0;
      held_r       <= '0;
      after_rst_r  <= 1'b1;
      last_valid_r <= 1'b0;
      last_bx_r    <= '0;
    end else begin
      taken_r     <= 2'($countones(ready));
      dropped_r   <= 3'(u_dut.age_drops);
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
  // Calendar lists
  // ===========================================================================
  // The harness keeps the owner of every calendar entry (a slot, the
  // pending slot, the walk, the free list or never used) and its place in
  // its list, and the length of every list.
  localparam int unsigned SLOTS      = 4;
  localparam int unsigned ENTRIES    = 4;
  localparam int unsigned PW         = 2;
  localparam int unsigned LEN_W      = 3;
  localparam int unsigned FREE_SPOTS = ENTRIES + 3;

  typedef enum logic [2:0] {
    OWN_SLOT0 = 3'd0,
    OWN_PEND  = 3'd4,
    OWN_WALK  = 3'd5,
    OWN_FREE  = 3'd6,
    OWN_FRESH = 3'd7
  } owner_e;

  owner_e           owner_r    [ENTRIES];
  logic [PW-1:0]    place_r    [ENTRIES];
  logic [LEN_W-1:0] slot_len_r [SLOTS];
  logic [LEN_W-1:0] pend_len_r;
  logic [LEN_W-1:0] walk_left_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pend_len_r  <= '0;
      walk_left_r <= '0;
      for (int s = 0; s < SLOTS; s++) begin
        slot_len_r[s] <= '0;
      end
      for (int e = 0; e < ENTRIES; e++) begin
        owner_r[e] <= OWN_FRESH;
        place_r[e] <= '0;
      end
    end else begin
      if (u_dut.cal_go) begin
        slot_len_r[u_dut.u_cal.ins_slot] <= u_dut.u_cal.ins_append
            ? slot_len_r[u_dut.u_cal.ins_slot] + 1'b1 : LEN_W'(1);
      end
      if (u_dut.u_cal.rel_take) begin
        pend_len_r <= slot_len_r[u_dut.u_cal.rel_slot];
      end
      if (u_dut.u_cal.walk_start) begin
        walk_left_r <= pend_len_r;
      end else if (u_dut.u_cal.walk_cont) begin
        walk_left_r <= walk_left_r - 1'b1;
      end

      for (int e = 0; e < ENTRIES; e++) begin
        if (u_dut.u_cal.walk_take && (u_dut.u_cal.cur_r == PW'(e))) begin
          owner_r[e] <= OWN_FREE;
        end else if ((owner_r[e] == OWN_WALK) && u_dut.u_cal.walk_cont) begin
          place_r[e] <= place_r[e] - 1'b1;
        end
        if ((owner_r[e] == OWN_PEND) && u_dut.u_cal.walk_start) begin
          owner_r[e] <= OWN_WALK;
        end
        if ((owner_r[e] == owner_e'(u_dut.u_cal.rel_slot)) && u_dut.u_cal.rel_take) begin
          owner_r[e] <= OWN_PEND;
        end
        if (u_dut.cal_go && (u_dut.u_cal.free_ptr == PW'(e))) begin
          owner_r[e] <= owner_e'(u_dut.u_cal.ins_slot);
          place_r[e] <= u_dut.u_cal.ins_append ? PW'(slot_len_r[u_dut.u_cal.ins_slot]) : '0;
        end
      end
    end
  end

  // Design state
  logic [PW-1:0]    next_mem  [ENTRIES];
  logic [PW-1:0]    free_mem  [ENTRIES];
  logic [PW-1:0]    head_ptr  [SLOTS];
  logic             placed    [OWN_FREE][ENTRIES];
  logic             in_free   [ENTRIES];
  logic [LEN_W-1:0] list_len  [8];
  logic [PW-1:0]    free_spot [FREE_SPOTS];
  logic             free_used [FREE_SPOTS];

  always_comb begin
    for (int e = 0; e < ENTRIES; e++) begin
      next_mem[e] = u_dut.u_cal.u_next.g_flops.mem_r[e];
      free_mem[e] = u_dut.u_cal.u_free.u_ram.g_flops.mem_r[e];
    end
    // Head word: pointer, BCID and bcid_err
    for (int s = 0; s < SLOTS; s++) begin
      head_ptr[s] = PW'(u_dut.u_cal.u_head.g_flops.mem_r[s] >> (BCID_W + 1));
    end

    // Free list in order: RAM ring, read in flight, head queue
    for (int i = 0; i < ENTRIES; i++) begin
      free_spot[i] = free_mem[PW'(u_dut.u_cal.u_free.rd_addr_r + PW'(i))];
      free_used[i] = ((PW + 1)'(i) < u_dut.u_cal.u_free.ram_cnt_r);
    end
    free_spot[ENTRIES]   = u_dut.u_cal.u_free.rd_data;
    free_used[ENTRIES]   = u_dut.u_cal.u_free.rd_pend_r;
    for (int i = 0; i < 2; i++) begin
      free_spot[ENTRIES+1+i] = u_dut.u_cal.u_free.head_r[i];
      free_used[ENTRIES+1+i] = (2'(i) < u_dut.u_cal.u_free.head_cnt_r);
    end

    // Places taken in each list, entries found in the free list
    for (int o = 0; o < OWN_FREE; o++) begin
      for (int k = 0; k < ENTRIES; k++) begin
        placed[o][k] = 1'b0;
        for (int e = 0; e < ENTRIES; e++) begin
          placed[o][k] |= (owner_r[e] == owner_e'(o)) && (place_r[e] == PW'(k));
        end
      end
    end
    for (int e = 0; e < ENTRIES; e++) begin
      in_free[e] = 1'b0;
      for (int i = 0; i < FREE_SPOTS; i++) begin
        in_free[e] |= free_used[i] && (free_spot[i] == PW'(e));
      end
    end

    // Length each list should have
    for (int s = 0; s < SLOTS; s++) begin
      list_len[s] = u_dut.u_cal.occ_r[s] ? slot_len_r[s] : '0;
    end
    list_len[OWN_PEND]  = u_dut.u_cal.pend_valid_r ? pend_len_r : '0;
    list_len[OWN_WALK]  = u_dut.u_cal.walk_valid_r ? walk_left_r : '0;
    list_len[OWN_FREE]  = LEN_W'(u_dut.u_cal.u_free.ram_cnt_r) + LEN_W'(u_dut.u_cal.u_free.rd_pend_r)
                        + LEN_W'(u_dut.u_cal.u_free.head_cnt_r);
    list_len[OWN_FRESH] = LEN_W'(ENTRIES) - LEN_W'(u_dut.u_cal.u_free.fresh_r);
  end

  // ===========================================================================
  // Crossing distances
  // ===========================================================================
  // Distance behind the count of the release pointer and of each frame on
  // its way out. A frame that opens with ITEM_START is called a new frame.
  logic [BX_W-1:0] rel_dist;
  logic [BX_W-1:0] limit_dist;
  logic [BX_W-1:0] pend_dist;
  logic [BX_W-1:0] walk_dist;
  logic [BX_W-1:0] grp_dist;
  logic [BX_W-1:0] buf_dist;
  logic            walk_new;
  logic            grp_held;
  logic            grp_new;
  logic            buf_slot;
  logic            buf_new;
  logic            frame_open;
  logic            stb_ok;

  assign rel_dist   = bx_count_r - u_dut.u_cal.rel_r;
  assign limit_dist = bx_count_r - u_dut.u_cal.rel_limit_r;
  assign pend_dist  = bx_count_r - u_dut.u_cal.pend_bx_r;
  assign walk_dist  = bx_count_r - u_dut.u_cal.xing_r.bx;
  assign grp_dist   = bx_count_r - u_dut.u_group.xing_r.bx;
  assign buf_dist   = bx_count_r - u_dut.u_frame.buf_xing_r.bx;

  assign walk_new = u_dut.u_cal.walk_valid_r && u_dut.u_cal.first_r;
  assign grp_held = (u_dut.u_group.cnt_r != '0);
  assign grp_new  = grp_held && u_dut.u_group.first_r;
  assign buf_slot = u_dut.u_frame.buf_valid && !u_dut.u_frame.buf_late_r;
  assign buf_new  = buf_slot && u_dut.u_frame.buf_start_r;
  assign frame_open = u_dut.u_frame.open_r || u_dut.u_frame.drop_open_r;

  // Strobe allowed
  localparam logic [BX_W-1:0] DIST_MAX = 16'h7FFF;
  assign stb_ok = (rel_dist < DIST_MAX)
               && (!u_dut.u_cal.pend_valid_r || (pend_dist < DIST_MAX))
               && (!u_dut.u_cal.walk_valid_r || (walk_dist < DIST_MAX))
               && (!grp_held || (grp_dist < DIST_MAX))
               && (!buf_slot || (buf_dist < DIST_MAX));

  // ===========================================================================
  // Environment
  // ===========================================================================
  always_comb begin
    assume (init_r == !i_rst_n);
    // Flags and counters do not steer frames or entries.
    assume (!i_xflags.valid && !i_mat_rst && !i_cnt_clear);
    // A start near the wrap of the count puts the wrap inside the proof.
    assume (i_bx_start == 16'hFFFA);
    if (init_r) begin
      assume (bx_count_r == i_bx_start);
    end
    // The 16-bit count orders crossings only within half its range. The
    // count is held while a crossing still inside is that old, which needs
    // the output held back for 32,767 crossings.
    if (!init_r && i_bx_stb) begin
      assume (stb_ok);
    end
    for (int d = 0; d < N_DC; d++) begin
      // Ages of 0 to 7 crossings reach every case: final or not, on time,
      // late and dropped.
      age[d] = bx_count_r - i_item[d].bx;
      assume (age[d] <= BX_W'(7));
      // Payload rides along. Row bit 2 alone gives two core rows to sort.
      assume (i_item[d].tot == '0 && i_item[d].ft == '0 && i_item[d].hitmap == 4'h1);
      assume ((i_item[d].row & ~ROW_W'(4)) == '0);
      if (hold_r[d]) begin
        assume (i_valid[d] && (i_item[d] == item_q[d]));
      end
    end
  end

`ifndef SORT_COVER
  // ===========================================================================
  // Proof groups
  // ===========================================================================
  // Each group is proved by its own task. A later task assumes only groups
  // that an earlier task proved without it, which hold in every reachable
  // state, so no proof rests on itself.
`ifdef SORT_LISTS_PROVED
  `define LISTS_CHECK assume
`else
  `define LISTS_CHECK assert
`endif
`ifdef SORT_FRAMES_PROVED
  `define FRAMES_CHECK assume
`else
  `define FRAMES_CHECK assert
`endif
`ifdef SORT_RELEASE_PROVED
  `define RELEASE_CHECK assume
`else
  `define RELEASE_CHECK assert
`endif
`ifdef SORT_SORTER_PROVED
  `define SORTER_CHECK assume
`else
  `define SORTER_CHECK assert
`endif
`ifdef SORT_OUTPUT_PROVED
  `define OUTPUT_CHECK assume
`else
  `define OUTPUT_CHECK assert
`endif

  // ===========================================================================
  // Free list and calendar lists
  // ===========================================================================
`ifdef SORT_LISTS
  always_comb begin
    if (i_rst_n && !init_r) begin
      // Free list
      `LISTS_CHECK (u_dut.u_cal.u_free.fresh_r <= (PW + 1)'(ENTRIES));
      `LISTS_CHECK (u_dut.u_cal.u_free.ram_cnt_r <= (PW + 1)'(ENTRIES));
      `LISTS_CHECK ((3'(u_dut.u_cal.u_free.head_cnt_r) + 3'(u_dut.u_cal.u_free.rd_pend_r)) <= 3'd2);
      `LISTS_CHECK (u_dut.u_cal.u_free.wr_addr_r
              == u_dut.u_cal.u_free.rd_addr_r + PW'(u_dut.u_cal.u_free.ram_cnt_r));

      // Lists
      for (int o = 0; o < 8; o++) begin
        `LISTS_CHECK (list_len[o] <= LEN_W'(ENTRIES));
      end
      for (int o = 0; o < OWN_FREE; o++) begin
        for (int k = 0; k < ENTRIES; k++) begin
          if (LEN_W'(k) < list_len[o]) begin
            `LISTS_CHECK (placed[o][k]);
          end
        end
      end
      for (int e = 0; e < ENTRIES; e++) begin
        if (owner_r[e] == OWN_FREE) begin
          `LISTS_CHECK (in_free[e]);
        end
      end
      for (int e = 0; e < ENTRIES; e++) begin
        `LISTS_CHECK ((owner_r[e] == OWN_FRESH) == (u_dut.u_cal.u_free.fresh_r <= (PW + 1)'(e)));
        if (owner_r[e] < OWN_FREE) begin
          `LISTS_CHECK (LEN_W'(place_r[e]) < list_len[owner_r[e]]);
          if ((LEN_W'(place_r[e]) + 1'b1) != list_len[owner_r[e]]) begin
            `LISTS_CHECK (owner_r[next_mem[e]] == owner_r[e]);
            `LISTS_CHECK (place_r[next_mem[e]] == place_r[e] + 1'b1);
          end
          for (int f = e + 1; f < ENTRIES; f++) begin
            `LISTS_CHECK ((owner_r[f] != owner_r[e]) || (place_r[f] != place_r[e]));
          end
        end
      end
      for (int s = 0; s < SLOTS; s++) begin
        if (u_dut.u_cal.occ_r[s]) begin
          `LISTS_CHECK ((owner_r[head_ptr[s]] == owner_e'(s)) && (place_r[head_ptr[s]] == '0));
          `LISTS_CHECK (owner_r[u_dut.u_cal.tail_r[s]] == owner_e'(s));
          `LISTS_CHECK (LEN_W'(place_r[u_dut.u_cal.tail_r[s]]) + 1'b1 == slot_len_r[s]);
        end
      end
      if (u_dut.u_cal.pend_valid_r) begin
        `LISTS_CHECK (owner_r[u_dut.u_cal.pend_head.ptr] == OWN_PEND);
        `LISTS_CHECK (place_r[u_dut.u_cal.pend_head.ptr] == '0);
        `LISTS_CHECK (owner_r[u_dut.u_cal.pend_tail_r] == OWN_PEND);
        `LISTS_CHECK (LEN_W'(place_r[u_dut.u_cal.pend_tail_r]) + 1'b1 == pend_len_r);
      end
      if (u_dut.u_cal.walk_valid_r) begin
        `LISTS_CHECK ((owner_r[u_dut.u_cal.cur_r] == OWN_WALK) && (place_r[u_dut.u_cal.cur_r] == '0));
        `LISTS_CHECK (owner_r[u_dut.u_cal.last_r] == OWN_WALK);
        `LISTS_CHECK (LEN_W'(place_r[u_dut.u_cal.last_r]) + 1'b1 == walk_left_r);
        if (walk_left_r != LEN_W'(1)) begin
          `LISTS_CHECK (u_dut.u_cal.next_ptr == next_mem[u_dut.u_cal.cur_r]);
        end
      end
      for (int i = 0; i < FREE_SPOTS; i++) begin
        if (free_used[i]) begin
          `LISTS_CHECK (owner_r[free_spot[i]] == OWN_FREE);
          for (int j = i + 1; j < FREE_SPOTS; j++) begin
            `LISTS_CHECK (!free_used[j] || (free_spot[j] != free_spot[i]));
          end
        end
      end
      `LISTS_CHECK (LEN_W'(u_dut.cal_used) == list_len[OWN_PEND] + list_len[OWN_WALK] + list_len[0]
              + list_len[1] + list_len[2] + list_len[3]);
    end
  end
`endif

  // ===========================================================================
  // Frames
  // ===========================================================================
`ifdef SORT_FRAMES
  always_comb begin
    if (i_rst_n && !init_r) begin
      // Frames are a start item, one or more hit items and an end item, and
      // a late frame holds at most one group.
      if (valid && (item.kind == ITEM_START)) begin
        `FRAMES_CHECK (!in_frame_r);
      end
      if (valid && (item.kind == ITEM_HIT)) begin
        `FRAMES_CHECK (in_frame_r && !(frame_late_r && hits_r[1]));
      end
      if (valid && (item.kind == ITEM_END)) begin
        `FRAMES_CHECK (in_frame_r && (hits_r != '0));
      end

      // Sorter, walk and output buffer. A frame is open while it is sent or
      // while the rest of a dropped frame is discarded.
      `FRAMES_CHECK (u_dut.u_group.cnt_r <= 2'd2);
      `FRAMES_CHECK (u_dut.u_group.done_r
              == (grp_held && (u_dut.u_group.last_r || (u_dut.u_group.cnt_r == 2'd2))));
      `FRAMES_CHECK (!(u_dut.u_frame.open_r && u_dut.u_frame.drop_open_r));
      if (grp_held) begin
        `FRAMES_CHECK (u_dut.u_group.first_r == !frame_open);
      end
      if (u_dut.u_cal.walk_valid_r) begin
        if (u_dut.u_cal.first_r) begin
          `FRAMES_CHECK (!grp_held || u_dut.u_group.last_r);
        end else if (grp_held) begin
          `FRAMES_CHECK (!u_dut.u_group.last_r && (walk_dist == grp_dist));
        end else begin
          `FRAMES_CHECK (frame_open);
        end
      end else if (grp_held) begin
        `FRAMES_CHECK (u_dut.u_group.last_r);
      end
      if (frame_open) begin
        `FRAMES_CHECK (grp_held || (u_dut.u_cal.walk_valid_r && !u_dut.u_cal.first_r));
      end
      if (u_dut.u_frame.drop_open_r) begin
        `FRAMES_CHECK (!u_dut.u_frame.buf_valid);
      end

      // No frame is loaded at an age of TABLE or more, so its flags are
      // those of its own crossing.
      if (u_dut.u_frame.late_load) begin
        `FRAMES_CHECK (BX_W'(bx_count_r - u_dut.u_frame.late_xing_r.bx) < BX_W'(TABLE));
      end
      if (u_dut.u_frame.grp_load && u_dut.u_group.first_r) begin
        `FRAMES_CHECK (grp_dist < BX_W'(TABLE));
      end
      `FRAMES_CHECK (u_dut.u_frame.late_cnt_r <= 2'd2);
      `FRAMES_CHECK (u_dut.u_frame.buf_cnt_r <= 2'd2);
      if (u_dut.u_frame.buf_start_r) begin
        `FRAMES_CHECK (u_dut.u_frame.buf_cnt_r != '0);
      end

      // Frame items sent so far
      if (u_dut.u_frame.buf_valid) begin
        `FRAMES_CHECK (u_dut.u_frame.open_r == !u_dut.u_frame.buf_end_r);
        `FRAMES_CHECK (!u_dut.u_frame.buf_late_r || u_dut.u_frame.buf_end_r);
        `FRAMES_CHECK (in_frame_r == !u_dut.u_frame.buf_start_r);
        if (in_frame_r) begin
          `FRAMES_CHECK (frame_late_r == u_dut.u_frame.buf_late_r);
          `FRAMES_CHECK ((hits_r != '0) || (u_dut.u_frame.buf_cnt_r != '0));
          if (frame_late_r) begin
            `FRAMES_CHECK ((3'(hits_r) + 3'(u_dut.u_frame.buf_cnt_r)) <= 3'd2);
          end
        end
      end else begin
        `FRAMES_CHECK (in_frame_r == u_dut.u_frame.open_r);
        if (in_frame_r) begin
          `FRAMES_CHECK (!frame_late_r && (hits_r != '0));
        end
      end
    end
    if (!i_rst_n) begin
      `FRAMES_CHECK ((ready == '0) && !valid);
    end
  end
`endif

  // ===========================================================================
  // Entry count
  // ===========================================================================
`ifdef SORT_COUNT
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
`endif

  // ===========================================================================
  // Frame order
  // ===========================================================================
`ifdef SORT_RELEASE
  always_comb begin
    if (i_rst_n && !init_r) begin
      `RELEASE_CHECK ((limit_dist == BX_W'(3)) || (limit_dist == BX_W'(4)));
      `RELEASE_CHECK ((rel_dist >= limit_dist - 1'b1) && (rel_dist <= DIST_MAX));
      if (u_dut.u_cal.pend_valid_r) begin
        `RELEASE_CHECK ((pend_dist > rel_dist) && (pend_dist <= DIST_MAX));
      end
      if (u_dut.u_cal.walk_valid_r) begin
        `RELEASE_CHECK (walk_dist <= DIST_MAX);
      end
      if (walk_new) begin
        `RELEASE_CHECK (walk_dist > rel_dist);
        if (u_dut.u_cal.pend_valid_r) begin
          `RELEASE_CHECK (walk_dist > pend_dist);
        end
      end
    end
  end
`endif

`ifdef SORT_SORTER
  always_comb begin
    if (i_rst_n && !init_r) begin
      if (grp_held) begin
        `SORTER_CHECK (grp_dist <= DIST_MAX);
      end
      if (grp_new) begin
        `SORTER_CHECK (grp_dist > rel_dist);
        if (u_dut.u_cal.pend_valid_r) begin
          `SORTER_CHECK (grp_dist > pend_dist);
        end
        if (walk_new) begin
          `SORTER_CHECK (grp_dist > walk_dist);
        end
      end
    end
  end
`endif

`ifdef SORT_OUTPUT
  always_comb begin
    if (i_rst_n && !init_r) begin
      if (buf_slot) begin
        `OUTPUT_CHECK (buf_dist <= DIST_MAX);
      end
      if (buf_new) begin
        `OUTPUT_CHECK (buf_dist > rel_dist);
        if (u_dut.u_cal.pend_valid_r) begin
          `OUTPUT_CHECK (buf_dist > pend_dist);
        end
        if (walk_new) begin
          `OUTPUT_CHECK (buf_dist > walk_dist);
        end
        if (grp_new) begin
          `OUTPUT_CHECK (buf_dist > grp_dist);
        end
      end
    end
  end
`endif

`ifdef SORT_ORDER
  always_comb begin
    if (i_rst_n && !init_r) begin
      // Frames that are not late leave in crossing order.
      if (take && (item.kind == ITEM_START) && !item.late && last_valid_r) begin
        assert (item_dist < last_dist);
      end

      // Every new frame still inside is newer than the last one sent.
      if (last_valid_r) begin
        assert (last_dist <= DIST_MAX + 1'b1);
        assert (rel_dist < last_dist);
        if (u_dut.u_cal.pend_valid_r) begin
          assert (pend_dist < last_dist);
        end
        if (walk_new) begin
          assert (walk_dist < last_dist);
        end
        if (grp_new) begin
          assert (grp_dist < last_dist);
        end
        if (buf_new) begin
          assert (buf_dist < last_dist);
        end
      end
    end
  end
`endif
`else
  // The bound reaches frames in order, late frames, drops, both stalls and
  // dropped late and slot frames.
  always_comb begin
    if (i_rst_n && !init_r) begin
      cover (take && (item.kind == ITEM_START) && !item.late && last_valid_r);
      cover (take && (item.kind == ITEM_START) && item.late && last_valid_r);
      cover (u_dut.is_drop);
      cover (u_dut.stall_new && u_dut.cal_busy);
      cover (u_dut.stall_new && u_dut.cal_full);
      cover (u_dut.grp_take && !u_dut.grp_first);
      cover (u_dut.u_frame.late_drop);
      cover (u_dut.u_frame.grp_drop && !u_dut.grp_first);
    end
  end
`endif

endmodule
