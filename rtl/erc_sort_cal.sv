// =============================================================================
// erc_sort_cal.sv : calendar of crossing slots as linked lists
// =============================================================================

module erc_sort_cal
  import erc_pkg::*;
  import erc_sort_pkg::*;
#(
  parameter int unsigned SLOTS   = SORT_SLOTS,
  parameter int unsigned ENTRIES = SORT_ENTRIES,
  parameter int unsigned RELEASE = SORT_RELEASE,
  parameter int unsigned FT_BITS = FT_MAX,
  localparam int unsigned SW     = $clog2(SLOTS),
  localparam int unsigned PW     = $clog2(ENTRIES)
) (
  input  logic              i_clk,
  input  logic              i_rst_n,
  input  logic [  BX_W-1:0] i_bx_count,
  // insert
  input  logic              i_ins,
  input  sort_xing_t        i_ins_xing,
  input  sort_entry_t       i_ins_entry,
  output logic              o_busy,
  output logic              o_full,
  output logic [  BX_W-1:0] o_rel_bx,
  // released entries in slot order
  output logic              o_valid,
  output sort_entry_t       o_entry,
  output sort_xing_t        o_xing,
  output logic              o_first,
  output logic              o_last,
  input  logic              i_ready,
  output logic [    PW:0]   o_used
);

  localparam int unsigned EPOCH_W = BX_W - SW;
  localparam int unsigned ENTRY_W = $bits(sort_entry_t);
  localparam int unsigned FT_RAM_W = PIX_PER_REGION * FT_BITS;
  localparam int unsigned RAM_W = ENTRY_W - FT_FIELD_W + FT_RAM_W;

  typedef struct packed {
    logic [PW-1:0]     ptr;
    logic [BCID_W-1:0] bcid;
    logic              bcid_err;
  } slot_head_t;

  // ---------------------------------------------------------------------------
  // Slot state
  // ---------------------------------------------------------------------------
  // Occupancy, crossing and tail are flops because every insert reads and
  // writes them in one cycle. Head and BCID with its flag are written once
  // per slot and sit in a RAM.
  logic [SLOTS-1:0]               occ_r;
  logic [SLOTS-1:0][EPOCH_W-1:0]  epoch_r;
  logic [SLOTS-1:0][     PW-1:0]  tail_r;

  logic [     SW-1:0] ins_slot;
  logic [EPOCH_W-1:0] ins_epoch;
  logic               ins_append;
  logic               free_avail;
  logic [     PW-1:0] free_ptr;

  assign ins_slot   = i_ins_xing.bx[SW-1:0];
  assign ins_epoch  = i_ins_xing.bx[BX_W-1:SW];
  assign ins_append = occ_r[ins_slot];

  assign o_busy = occ_r[ins_slot] && (epoch_r[ins_slot] != ins_epoch);
  assign o_full = !free_avail;

  // ---------------------------------------------------------------------------
  // Release pointer
  // ---------------------------------------------------------------------------
  logic [   BX_W-1:0] rel_r;
  logic [   BX_W-1:0] rel_limit_r;
  logic [   BX_W-1:0] rel_dist;
  logic               rel_due;
  logic [     SW-1:0] rel_slot;
  logic               rel_hit;
  logic               rel_blocked;
  logic               rel_step;
  logic               rel_take;

  // Pending slot: captured, head and BCID on the head RAM output
  logic               pend_valid_r;
  logic [     PW-1:0] pend_tail_r;
  logic [   BX_W-1:0] pend_bx_r;
  slot_head_t         pend_head;

  // Walk over the list of the slot being read
  logic               walk_valid_r;
  logic [     PW-1:0] cur_r;
  logic [     PW-1:0] last_r;
  logic               first_r;
  sort_xing_t         xing_r;
  logic [     PW-1:0] next_ptr;
  logic               walk_take;
  logic               walk_cont;
  logic               walk_start;
  logic               walk_re;
  logic [     PW-1:0] walk_addr;

  assign rel_dist    = rel_limit_r - rel_r;
  assign rel_due     = !rel_dist[BX_W-1];
  assign rel_slot    = rel_r[SW-1:0];
  assign rel_hit     = occ_r[rel_slot] && (epoch_r[rel_slot] == rel_r[BX_W-1:SW]);

  // An insert into the slot wins, so no entry joins a slot while it is read.
  assign rel_blocked = i_ins && (ins_slot == rel_slot);
  assign rel_step    = rel_due && !rel_blocked && (!rel_hit || !pend_valid_r || walk_start);
  assign rel_take    = rel_step && rel_hit;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rel_r       <= i_bx_count - BX_W'(RELEASE - 1);
      rel_limit_r <= i_bx_count - BX_W'(RELEASE);
    end else begin
      rel_limit_r <= i_bx_count - BX_W'(RELEASE);
      if (rel_step) begin
        rel_r <= rel_r + 1'b1;
      end
    end
  end

  assign o_rel_bx = rel_r;

  // ---------------------------------------------------------------------------
  // Slot update
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      occ_r <= '0;
    end else begin
      if (rel_take) begin
        occ_r[rel_slot] <= 1'b0;
      end
      if (i_ins) begin
        occ_r[ins_slot] <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_ins) begin
      epoch_r[ins_slot] <= ins_epoch;
      tail_r[ins_slot]  <= free_ptr;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pend_valid_r <= 1'b0;
    end else if (rel_take) begin
      pend_valid_r <= 1'b1;
    end else if (walk_start) begin
      pend_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (rel_take) begin
      pend_tail_r <= tail_r[rel_slot];
      pend_bx_r   <= rel_r;
    end
  end

  // ---------------------------------------------------------------------------
  // RAMs
  // ---------------------------------------------------------------------------
  erc_ram_1r1w #(
    .DEPTH(SLOTS),
    .WIDTH($bits(slot_head_t))
  ) u_head (
    .i_clk  (i_clk),
    .i_we   (i_ins && !ins_append),
    .i_waddr(ins_slot),
    .i_wdata({free_ptr, i_ins_xing.bcid, i_ins_xing.bcid_err}),
    .i_re   (rel_take),
    .i_raddr(rel_slot),
    .o_rdata(pend_head)
  );

  erc_ram_1r1w #(
    .DEPTH(ENTRIES),
    .WIDTH(PW)
  ) u_next (
    .i_clk  (i_clk),
    .i_we   (i_ins && ins_append),
    .i_waddr(tail_r[ins_slot]),
    .i_wdata(free_ptr),
    .i_re   (walk_re),
    .i_raddr(walk_addr),
    .o_rdata(next_ptr)
  );

  // The payload keeps FT_BITS bits of each pixel's fine time.
  function automatic logic [RAM_W-1:0] pack(input sort_entry_t entry);
    logic [RAM_W-1:0] word;
    word = RAM_W'(entry[ENTRY_W-1:FT_FIELD_W]) << FT_RAM_W;
    for (int p = 0; p < PIX_PER_REGION; p++) begin
      for (int b = 0; b < int'(FT_BITS); b++) begin
        word[p*FT_BITS+b] = entry.ft[p*FT_MAX+b];
      end
    end
    return word;
  endfunction

  function automatic sort_entry_t unpack(input logic [RAM_W-1:0] word);
    logic [ENTRY_W-1:0] entry;
    entry = ENTRY_W'(word >> FT_RAM_W) << FT_FIELD_W;
    for (int p = 0; p < PIX_PER_REGION; p++) begin
      for (int b = 0; b < int'(FT_BITS); b++) begin
        entry[p*FT_MAX+b] = word[p*FT_BITS+b];
      end
    end
    return sort_entry_t'(entry);
  endfunction

  logic [RAM_W-1:0] entry_word;

  erc_ram_1r1w #(
    .DEPTH(ENTRIES),
    .WIDTH(RAM_W)
  ) u_payload (
    .i_clk  (i_clk),
    .i_we   (i_ins),
    .i_waddr(free_ptr),
    .i_wdata(pack(i_ins_entry)),
    .i_re   (walk_re),
    .i_raddr(walk_addr),
    .o_rdata(entry_word)
  );

  assign o_entry = unpack(entry_word);

  // ---------------------------------------------------------------------------
  // Free list
  // ---------------------------------------------------------------------------
  erc_sort_free #(
    .DEPTH(ENTRIES)
  ) u_free (
    .i_clk     (i_clk),
    .i_rst_n   (i_rst_n),
    .i_push    (walk_take),
    .i_push_ptr(cur_r),
    .i_pop     (i_ins),
    .o_avail   (free_avail),
    .o_ptr     (free_ptr),
    .o_used    (o_used)
  );

  // ---------------------------------------------------------------------------
  // List walk
  // ---------------------------------------------------------------------------
  // The next pointer read from the RAM addresses the following read in the
  // same cycle, so a list is read at one entry per cycle.
  assign walk_take  = walk_valid_r && i_ready;
  assign walk_cont  = walk_take && (cur_r != last_r);
  assign walk_start = pend_valid_r && (!walk_valid_r || (walk_take && (cur_r == last_r)));
  assign walk_re    = walk_cont || walk_start;
  assign walk_addr  = walk_cont ? next_ptr : pend_head.ptr;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      walk_valid_r <= 1'b0;
    end else if (walk_start) begin
      walk_valid_r <= 1'b1;
    end else if (walk_take && !walk_cont) begin
      walk_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (walk_start) begin
      cur_r   <= pend_head.ptr;
      last_r  <= pend_tail_r;
      first_r <= 1'b1;
      xing_r  <= '{bx: pend_bx_r, bcid: pend_head.bcid, bcid_err: pend_head.bcid_err};
    end else if (walk_cont) begin
      cur_r   <= next_ptr;
      first_r <= 1'b0;
    end
  end

  assign o_valid = walk_valid_r;
  assign o_xing  = xing_r;
  assign o_first = first_r;
  assign o_last  = (cur_r == last_r);

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_insert_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_ins |-> !o_busy && free_avail);

  a_ft_packed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_ins |-> (unpack(pack(i_ins_entry)) == i_ins_entry));

  a_release_not_early :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    rel_take |-> (BX_W'(i_bx_count - rel_r) >= BX_W'(RELEASE)));

  a_output_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_valid && !i_ready |=> o_valid && $stable(o_entry) && $stable(o_xing) && $stable(o_last));

  a_walk_allocated :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> o_used != '0);
`endif

endmodule
