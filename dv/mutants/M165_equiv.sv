// =============================================================================
// M165_equiv.sv : erc_sort M165 copy beside the original stall flag
// =============================================================================
module M165_equiv
  import erc_pkg::*;
(
  input logic                  i_clk,
  input logic                  i_rst_n,
  input logic                  i_bx_stb,
  input logic       [BX_W-1:0] i_bx_count,
  input bx_cmd_t               i_bcr,
  input xflags_t               i_xflags,
  input logic                  i_mat_rst,
  input logic                  i_cnt_clear,
  input str_item_t  [     1:0] i_item,
  input logic       [     1:0] i_valid,
  input logic                  i_ready
);

  // ===========================================================================
  // Mutant
  // ===========================================================================
  logic       [1:0] ready;
  evb_item_t        item;
  logic             valid;
  sort_stat_t       stat;

  erc_sort_m165 #(
    .N_DC(2)
  ) u_mut (
    .i_clk      (i_clk),
    .i_rst_n    (i_rst_n),
    .i_bx_stb   (i_bx_stb),
    .i_bx_count (i_bx_count),
    .i_bcr      (i_bcr),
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
  // Original stall flag
  // ===========================================================================
  // The flag is written as erc_sort writes it, with the reset value of the
  // design, and driven by the signals of the mutant copy. The flag is read
  // only by stall_new, so a copy whose stall_new always equals the one this
  // flag gives behaves as the design does.
  logic orig_stalled_r;
  logic orig_stall_new;

  assign orig_stall_new = u_mut.to_cal && (u_mut.cal_busy || u_mut.cal_full) && !orig_stalled_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      orig_stalled_r <= 1'b0;
    end else if (u_mut.load || u_mut.in_done) begin
      orig_stalled_r <= 1'b0;
    end else if (orig_stall_new) begin
      orig_stalled_r <= 1'b1;
    end
  end

  // ===========================================================================
  // Environment
  // ===========================================================================
  // Reset comes first, and the flags power up alike.
  logic init_r = 1'b1;

  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
  end

  always_comb begin
    if (init_r) begin
      assume (!i_rst_n);
      assume (orig_stalled_r == u_mut.in_stalled_r);
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================
  // The flags differ only while the arrival stage is empty, where the stage
  // reads neither.
  always_comb begin
    if (!init_r) begin
      assert (!u_mut.in_valid_r || (orig_stalled_r == u_mut.in_stalled_r));
      assert (orig_stall_new == u_mut.stall_new);
    end
  end

endmodule
