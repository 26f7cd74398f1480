// =============================================================================
// M164_equiv.sv : erc_sort_frame against its M164 copy
// =============================================================================
`define SAME(r) (u_orig.r == u_mut.r)
module M164_equiv
  import erc_pkg::*;
  import erc_sort_pkg::*;
#(
  localparam int unsigned GROUP = 4,
  localparam int unsigned TABLE = 16,
  localparam int unsigned BACK  = 8,
  localparam int unsigned CW    = $clog2(GROUP + 1)
) (
  input logic                    i_clk,
  input logic                    i_rst_n,
  input logic                    i_bx_stb,
  input logic        [ BX_W-1:0] i_bx_count,
  input xflags_t                 i_xflags,
  input logic                    i_mat_rst,
  input logic                    i_grp_valid,
  input sort_entry_t [GROUP-1:0] i_grp_entry,
  input logic        [   CW-1:0] i_grp_cnt,
  input sort_xing_t              i_grp_xing,
  input logic                    i_grp_first,
  input logic                    i_grp_last,
  input logic                    i_late_valid,
  input sort_entry_t             i_late_entry,
  input sort_xing_t              i_late_xing,
  input logic                    i_ready
);

  // ===========================================================================
  // Original and mutant
  // ===========================================================================
  typedef struct packed {
    logic            grp_take;
    logic            late_ready;
    logic            late_load;
    evb_item_t       item;
    logic            valid;
    logic [CW:0]     held;
    logic [CW:0]     dropped;
  } frame_out_t;

  frame_out_t orig_out;
  frame_out_t mut_out;

  erc_sort_frame #(
    .GROUP(GROUP),
    .TABLE(TABLE),
    .BACK (BACK)
  ) u_orig (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_bx_stb    (i_bx_stb),
    .i_bx_count  (i_bx_count),
    .i_xflags    (i_xflags),
    .i_mat_rst   (i_mat_rst),
    .i_grp_valid (i_grp_valid),
    .i_grp_entry (i_grp_entry),
    .i_grp_cnt   (i_grp_cnt),
    .i_grp_xing  (i_grp_xing),
    .i_grp_first (i_grp_first),
    .i_grp_last  (i_grp_last),
    .o_grp_take  (orig_out.grp_take),
    .i_late_valid(i_late_valid),
    .i_late_entry(i_late_entry),
    .i_late_xing (i_late_xing),
    .o_late_ready(orig_out.late_ready),
    .o_late_load (orig_out.late_load),
    .o_item      (orig_out.item),
    .o_valid     (orig_out.valid),
    .i_ready     (i_ready),
    .o_held      (orig_out.held),
    .o_dropped   (orig_out.dropped)
  );

  erc_sort_frame_m164 #(
    .GROUP(GROUP),
    .TABLE(TABLE),
    .BACK (BACK)
  ) u_mut (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_bx_stb    (i_bx_stb),
    .i_bx_count  (i_bx_count),
    .i_xflags    (i_xflags),
    .i_mat_rst   (i_mat_rst),
    .i_grp_valid (i_grp_valid),
    .i_grp_entry (i_grp_entry),
    .i_grp_cnt   (i_grp_cnt),
    .i_grp_xing  (i_grp_xing),
    .i_grp_first (i_grp_first),
    .i_grp_last  (i_grp_last),
    .o_grp_take  (mut_out.grp_take),
    .i_late_valid(i_late_valid),
    .i_late_entry(i_late_entry),
    .i_late_xing (i_late_xing),
    .o_late_ready(mut_out.late_ready),
    .o_late_load (mut_out.late_load),
    .o_item      (mut_out.item),
    .o_valid     (mut_out.valid),
    .i_ready     (i_ready),
    .o_held      (mut_out.held),
    .o_dropped   (mut_out.dropped)
  );

  // ===========================================================================
  // Equal state
  // ===========================================================================
  // The mutant shifts one place past the buffer, so the last entry takes an X
  // (a free value here) where the design keeps it. Each shift takes one hit
  // off the count, so the entries that differ always lie at or above the
  // count, where no item reads them.
  logic same_state;
  logic same_hits;

  assign same_state = `SAME(late_entry_r) && `SAME(late_cnt_r) && `SAME(late_xing_r) &&
                      `SAME(buf_cnt_r) && `SAME(buf_start_r) && `SAME(buf_end_r) &&
                      `SAME(buf_late_r) && `SAME(buf_xing_r) && `SAME(buf_hits_lost_r) &&
                      `SAME(buf_hist_lost_r) && `SAME(open_r) && `SAME(drop_open_r) &&
                      `SAME(after_late_r) &&
                      `SAME(u_flags.drop_r) && `SAME(u_flags.rst_since_r) &&
                      `SAME(u_flags.mark_r) && `SAME(u_flags.mark_rst_r) &&
                      `SAME(u_flags.mark_bx_r) && `SAME(u_flags.hist_r);

  always_comb begin
    same_hits = 1'b1;
    for (int i = 0; i < GROUP; i++) begin
      if ((CW'(i) < u_orig.buf_cnt_r) && !`SAME(buf_entry_r[i])) begin
        same_hits = 1'b0;
      end
    end
  end

  // ===========================================================================
  // Environment
  // ===========================================================================
  // Reset comes first, and both copies power up alike. A group holds at most
  // GROUP entries, as erc_sort_group asserts of its count.
  logic init_r = 1'b1;

  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
  end

  always_comb begin
    assume (i_grp_cnt <= CW'(GROUP));
    if (init_r) begin
      assume (!i_rst_n);
      assume (same_state && `SAME(buf_entry_r));
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================
  always_comb begin
    if (!init_r) begin
      assert (same_state);
      assert (u_orig.buf_cnt_r <= CW'(GROUP));
      assert (u_orig.late_cnt_r <= CW'(GROUP));
      assert (same_hits);
      assert (orig_out == mut_out);
    end
  end

endmodule
