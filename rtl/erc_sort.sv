// =============================================================================
// erc_sort.sv : STREAM time-order sorter
// =============================================================================

module erc_sort
  import erc_pkg::*;
  import erc_sort_pkg::*;
#(
  parameter int unsigned N_DC      = 8,
  parameter int unsigned SLOTS     = SORT_SLOTS,
  parameter int unsigned ENTRIES   = SORT_ENTRIES,
  parameter int unsigned RELEASE   = SORT_RELEASE,
  parameter int unsigned AGE_DROP  = SORT_AGE_DROP,
  parameter int unsigned GROUP     = SORT_GROUP,
  parameter int unsigned TABLE     = BCID_TABLE,
  parameter int unsigned BCR_LAG   = SORT_BCR_LAG,
  parameter int unsigned HIST_BACK = SORT_HIST_BACK,
  parameter int unsigned FT_BITS   = FT_MAX
) (
  input  logic                        i_clk,
  input  logic                        i_rst_n,
  input  logic                        i_bx_stb,
  input  logic       [      BX_W-1:0] i_bx_count,
  input  bx_cmd_t                     i_bcr,
  input  xflags_t                     i_xflags,
  input  logic                        i_mat_rst,
  input  logic                        i_cnt_clear,
  input  str_item_t  [      N_DC-1:0] i_item,
  input  logic       [      N_DC-1:0] i_valid,
  output logic       [      N_DC-1:0] o_ready,
  output evb_item_t                   o_item,
  output logic                        o_valid,
  input  logic                        i_ready,
  output sort_stat_t                  o_stat
);

  localparam int unsigned DC_IDX_W = (N_DC > 1) ? $clog2(N_DC) : 1;
  localparam int unsigned TW       = $clog2(TABLE);
  localparam int unsigned PW       = $clog2(ENTRIES);
  localparam int unsigned CW       = $clog2(GROUP + 1);

  localparam logic [FT_FIELD_W-1:0] FT_KEEP = {PIX_PER_REGION{FT_MAX'((1 << FT_BITS) - 1)}};

  // ---------------------------------------------------------------------------
  // Round-robin input
  // ---------------------------------------------------------------------------
  logic [DC_IDX_W-1:0] rr_last_r;
  logic [DC_IDX_W-1:0] grant;
  logic                grant_any;
  logic                load;

  always_comb begin
    grant     = '0;
    grant_any = 1'b0;
    for (int d = N_DC - 1; d >= 0; d--) begin
      if (i_valid[d]) begin
        grant     = DC_IDX_W'(d);
        grant_any = 1'b1;
      end
    end
    for (int d = N_DC - 1; d >= 0; d--) begin
      if (i_valid[d] && (DC_IDX_W'(d) > rr_last_r)) begin
        grant = DC_IDX_W'(d);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Arrival stage
  // ---------------------------------------------------------------------------
  logic              in_valid_r;
  str_item_t         in_item_r;
  logic [  DC_W-1:0] in_dc_r;
  logic              in_stalled_r;
  logic              in_done;
  logic [BCID_W-1:0] in_bcid;
  logic              in_bcid_fixed;
  logic              in_bcid_err;
  logic              bcr_corr;

  assign load = i_rst_n && grant_any && (!in_valid_r || in_done);

  always_comb begin
    o_ready = '0;
    if (load) begin
      o_ready[grant] = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_valid_r <= 1'b0;
      rr_last_r  <= DC_IDX_W'(N_DC - 1);
    end else if (load) begin
      in_valid_r <= 1'b1;
      rr_last_r  <= grant;
    end else if (in_done) begin
      in_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (load) begin
      in_item_r <= i_item[grant];
      in_dc_r   <= DC_W'(grant);
    end
  end

  // The table is read again every cycle the entry waits, so its output
  // always belongs to the entry in the arrival stage.
  erc_sort_bcid #(
    .TABLE(TABLE),
    .LAG  (BCR_LAG)
  ) u_bcid (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_bx_stb    (i_bx_stb),
    .i_bx_count  (i_bx_count),
    .i_bcr       (i_bcr),
    .i_re        (1'b1),
    .i_raddr     (load ? i_item[grant].bx[TW-1:0] : in_item_r.bx[TW-1:0]),
    .o_bcid      (in_bcid),
    .o_bcid_fixed(in_bcid_fixed),
    .o_bcid_err  (in_bcid_err),
    .o_corr      (bcr_corr)
  );

  // ---------------------------------------------------------------------------
  // Classification
  // ---------------------------------------------------------------------------
  logic [BX_W-1:0] age;
  logic [BX_W-1:0] rel_gap;
  logic [BX_W-1:0] rel_bx;
  logic            too_old;
  logic            not_final;
  logic            is_late;
  logic            is_drop;
  logic            to_late;
  logic            to_cal;
  logic            late_go;
  logic            cal_go;
  logic            cal_busy;
  logic            cal_full;
  logic            late_ready;
  logic            late_load;
  logic            stall_new;
  sort_entry_t     in_entry;
  sort_xing_t      in_xing;

  assign age       = i_bx_count - in_item_r.bx;
  assign rel_gap   = rel_bx - in_item_r.bx;
  assign too_old   = (age >= BX_W'(AGE_DROP));
  assign not_final = (age <= BX_W'(BCR_LAG));
  assign is_late   = !rel_gap[BX_W-1] && (rel_gap != '0);

  assign is_drop = in_valid_r && too_old;
  assign to_late = in_valid_r && !too_old && !not_final && is_late;
  assign to_cal  = in_valid_r && !too_old && !not_final && !is_late;
  assign late_go = to_late && late_ready;
  assign cal_go  = to_cal && !cal_busy && !cal_full;
  assign in_done = is_drop || late_go || cal_go;

  // A stall is counted once for each entry held by its slot or a full RAM.
  assign stall_new = to_cal && (cal_busy || cal_full) && !in_stalled_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_stalled_r <= 1'b0;
    end else if (load || in_done) begin
      in_stalled_r <= 1'b0;
    end else if (stall_new) begin
      in_stalled_r <= 1'b1;
    end
  end

  assign in_entry = '{
    dc:     in_dc_r,
    row:    in_item_r.row,
    hitmap: in_item_r.hitmap,
    tot:    in_item_r.tot,
    ft:     in_item_r.ft & FT_KEEP
  };
  assign in_xing  = '{bx: in_item_r.bx, bcid: in_bcid, bcid_err: in_bcid_err};

  // ---------------------------------------------------------------------------
  // Calendar, sorter and frames
  // ---------------------------------------------------------------------------
  logic                    rel_valid;
  sort_entry_t             rel_entry;
  sort_xing_t              rel_xing;
  logic                    rel_first;
  logic                    rel_last;
  logic                    rel_ready;
  logic [PW:0]             cal_used;
  logic                    grp_valid;
  sort_entry_t [GROUP-1:0] grp_entry;
  logic [CW-1:0]           grp_cnt;
  sort_xing_t              grp_xing;
  logic                    grp_first;
  logic                    grp_last;
  logic                    grp_take;
  logic [CW:0]             frame_held;
  logic [CW:0]             frame_dropped;
  evb_item_t               item;
  logic                    item_valid;

  erc_sort_cal #(
    .SLOTS  (SLOTS),
    .ENTRIES(ENTRIES),
    .RELEASE(RELEASE),
    .FT_BITS(FT_BITS)
  ) u_cal (
    .i_clk      (i_clk),
    .i_rst_n    (i_rst_n),
    .i_bx_count (i_bx_count),
    .i_ins      (cal_go),
    .i_ins_xing (in_xing),
    .i_ins_entry(in_entry),
    .o_busy     (cal_busy),
    .o_full     (cal_full),
    .o_rel_bx   (rel_bx),
    .o_valid    (rel_valid),
    .o_entry    (rel_entry),
    .o_xing     (rel_xing),
    .o_first    (rel_first),
    .o_last     (rel_last),
    .i_ready    (rel_ready),
    .o_used     (cal_used)
  );

  erc_sort_group #(
    .GROUP  (GROUP),
    .FT_BITS(FT_BITS)
  ) u_group (
    .i_clk      (i_clk),
    .i_rst_n    (i_rst_n),
    .i_valid    (rel_valid),
    .i_entry    (rel_entry),
    .i_xing     (rel_xing),
    .i_first    (rel_first),
    .i_last     (rel_last),
    .o_ready    (rel_ready),
    .o_grp_valid(grp_valid),
    .o_grp_entry(grp_entry),
    .o_grp_cnt  (grp_cnt),
    .o_grp_xing (grp_xing),
    .o_grp_first(grp_first),
    .o_grp_last (grp_last),
    .i_grp_take (grp_take)
  );

  erc_sort_frame #(
    .GROUP  (GROUP),
    .TABLE  (TABLE),
    .BACK   (HIST_BACK),
    .FT_BITS(FT_BITS)
  ) u_frame (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_bx_stb    (i_bx_stb),
    .i_bx_count  (i_bx_count),
    .i_xflags    (i_xflags),
    .i_mat_rst   (i_mat_rst),
    .i_grp_valid (grp_valid),
    .i_grp_entry (grp_entry),
    .i_grp_cnt   (grp_cnt),
    .i_grp_xing  (grp_xing),
    .i_grp_first (grp_first),
    .i_grp_last  (grp_last),
    .o_grp_take  (grp_take),
    .i_late_valid(to_late),
    .i_late_entry(in_entry),
    .i_late_xing (in_xing),
    .o_late_ready(late_ready),
    .o_late_load (late_load),
    .o_item      (item),
    .o_valid     (item_valid),
    .i_ready     (i_ready),
    .o_held      (frame_held),
    .o_dropped   (frame_dropped)
  );

  assign o_item  = item;
  assign o_valid = item_valid && i_rst_n;

  // ---------------------------------------------------------------------------
  // Counters
  // ---------------------------------------------------------------------------
  logic        item_take;
  logic        frame_end;
  logic [CW:0] age_drops;
  logic [CW:0] age_drops_r;
  logic        late_load_r;
  sort_stat_t  stat_r;

  assign item_take = o_valid && i_ready;
  assign frame_end = item_take && (item.kind == ITEM_END);
  assign age_drops = (CW + 1)'(is_drop) + frame_dropped;

  // Counters saturate, and a clear in the cycle of an increment keeps it.
  function automatic logic [31:0] bump(input logic [31:0] value, input logic clear,
                                       input logic inc, input logic [31:0] limit);
    logic [31:0] base;
    base = clear ? '0 : value;
    return (inc && (base != limit)) ? base + 32'd1 : base;
  endfunction

  // An entry at the input and a dropped frame can add to drop_age in one cycle.
  function automatic logic [31:0] bump_by(input logic [31:0] value, input logic clear,
                                          input logic [CW:0] inc);
    logic [31:0] base;
    logic [32:0] sum;
    base = clear ? '0 : value;
    sum  = 33'(base) + 33'(inc);
    return sum[32] ? '1 : sum[31:0];
  endfunction

  // Drops and late loads are counted a cycle later, which keeps the load
  // decision and its age compare out of the counter adders.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      age_drops_r <= '0;
      late_load_r <= 1'b0;
    end else begin
      age_drops_r <= age_drops;
      late_load_r <= late_load;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stat_r <= '0;
    end else begin
      stat_r.frames    <= bump(stat_r.frames, i_cnt_clear, frame_end, '1);
      stat_r.late      <= bump(stat_r.late, i_cnt_clear, late_load_r, '1);
      stat_r.drop_age  <= bump_by(stat_r.drop_age, i_cnt_clear, age_drops_r);
      stat_r.stalls    <= 16'(bump(32'(stat_r.stalls), i_cnt_clear, stall_new, 32'hFFFF));
      stat_r.eoc_ovf   <= '0;
      stat_r.seu_corr  <= bcr_corr || (in_bcid_fixed && (cal_go || late_go));
      stat_r.bcid_derr <= in_bcid_err && (cal_go || late_go);
    end
  end

  assign o_stat = stat_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  // Auxiliary state: entries taken, entries given as hit items and age drops,
  // and the crossing of the last frame that was not late.
`ifndef SYNTHESIS
  logic [31:0]     taken_r;
  logic [31:0]     sent_r;
  logic [31:0]     dropped_r;
  logic [31:0]     held;
  logic            order_valid_r;
  logic [BX_W-1:0] order_bx_r;
  logic [BX_W-1:0] order_last_dist;
  logic [BX_W-1:0] order_item_dist;
  logic            start_in_order;
  logic            balanced;
  logic            frame_open_r;
  logic            frame_late_r;
  logic [CW:0]     frame_hits_r;

  assign held = 32'(in_valid_r) + 32'(cal_used) + 32'(grp_cnt) + 32'(frame_held);
  assign balanced = (taken_r - sent_r - dropped_r) == held;

  // The last frame is forgotten once it is half the count range old, so
  // that order is decided on the 16-bit count without wrapping.
  assign order_last_dist = i_bx_count - order_bx_r;
  assign order_item_dist = i_bx_count - item.bx;
  assign start_in_order  = !order_valid_r || (order_item_dist < order_last_dist);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      taken_r       <= '0;
      sent_r        <= '0;
      dropped_r     <= '0;
      order_valid_r <= 1'b0;
      order_bx_r    <= '0;
      frame_open_r  <= 1'b0;
      frame_late_r  <= 1'b0;
      frame_hits_r  <= '0;
    end else begin
      taken_r   <= taken_r + 32'(load);
      sent_r    <= sent_r + 32'(item_take && (item.kind == ITEM_HIT));
      dropped_r <= dropped_r + 32'(age_drops);
      if (order_last_dist[BX_W-1]) begin
        order_valid_r <= 1'b0;
      end
      if (item_take && (item.kind == ITEM_START) && !item.late) begin
        order_valid_r <= 1'b1;
        order_bx_r    <= item.bx;
      end
      if (item_take) begin
        unique case (item.kind)
          ITEM_START: begin
            frame_open_r <= 1'b1;
            frame_late_r <= item.late;
            frame_hits_r <= '0;
          end
          ITEM_HIT: begin
            if (frame_hits_r <= (CW + 1)'(GROUP)) begin
              frame_hits_r <= frame_hits_r + 1'b1;
            end
          end
          default:  frame_open_r <= 1'b0;
        endcase
      end
    end
  end

  a_frame_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    item_take && (item.kind == ITEM_START) |-> !frame_open_r);

  a_frame_hit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    item_take && (item.kind == ITEM_HIT) |-> frame_open_r
      && !(frame_late_r && (frame_hits_r == (CW + 1)'(GROUP))));

  a_frame_end :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    item_take && (item.kind == ITEM_END) |-> frame_open_r && (frame_hits_r != '0));

  a_frame_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    item_take && (item.kind == ITEM_START) && !item.late |-> start_in_order);

  a_entries_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) balanced);

  a_no_ready_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> (o_ready == '0) && !o_valid);

  a_one_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_ready));

  a_ready_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_ready & ~i_valid) == '0);

  a_output_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_valid && !i_ready |=> o_valid && $stable(o_item));

  for (genvar d = 0; d < N_DC; d++) begin : g_in_hold
    a_input_hold :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid[d] && !o_ready[d] |=> i_valid[d] && $stable(i_item[d]));
  end
`endif

endmodule
