// =============================================================================
// erc_evb_tree.sv : recursive merge tree over N_IN streams
// =============================================================================

module erc_evb_tree
  import erc_pkg::*;
  import erc_evb_pkg::*;
#(
    parameter int unsigned N_IN    = 2,
    parameter int unsigned FT_BITS = FT_MAX
) (
    input  logic                 i_clk,
    input  logic                 i_rst_n,
    input  mrg_item_t [N_IN-1:0] i_item,
    input  logic      [N_IN-1:0] i_valid,
    output logic      [N_IN-1:0] o_ready,
    output mrg_item_t            o_item,
    output logic                 o_valid,
    input  logic                 i_ready
);

  localparam int unsigned N_LO = N_IN / 2;
  localparam int unsigned N_HI = N_IN - N_LO;

  if (N_IN == 1) begin : g_leaf

    erc_evb_skid #(
        .T   (mrg_item_t),
        .KEEP(mrg_keep(FT_BITS))
    ) u_buf (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_data (i_item[0]),
        .i_valid(i_valid[0]),
        .o_ready(o_ready[0]),
        .o_data (o_item),
        .o_valid(o_valid),
        .i_ready(i_ready)
    );

  end else begin : g_split

    // -------------------------------------------------------------------------
    // Subtrees
    // -------------------------------------------------------------------------
    mrg_item_t lo_item;
    logic      lo_valid;
    logic      lo_ready;
    mrg_item_t hi_item;
    logic      hi_valid;
    logic      hi_ready;

    erc_evb_tree #(
        .N_IN   (N_LO),
        .FT_BITS(FT_BITS)
    ) u_lo (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_item (i_item[N_LO-1:0]),
        .i_valid(i_valid[N_LO-1:0]),
        .o_ready(o_ready[N_LO-1:0]),
        .o_item (lo_item),
        .o_valid(lo_valid),
        .i_ready(lo_ready)
    );

    erc_evb_tree #(
        .N_IN   (N_HI),
        .FT_BITS(FT_BITS)
    ) u_hi (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_item (i_item[N_IN-1:N_LO]),
        .i_valid(i_valid[N_IN-1:N_LO]),
        .o_ready(o_ready[N_IN-1:N_LO]),
        .o_item (hi_item),
        .o_valid(hi_valid),
        .i_ready(hi_ready)
    );

    // -------------------------------------------------------------------------
    // Node
    // -------------------------------------------------------------------------
    erc_merge_node #(
        .FT_BITS(FT_BITS)
    ) u_node (
        .i_clk    (i_clk),
        .i_rst_n  (i_rst_n),
        .i_a      (lo_item),
        .i_a_valid(lo_valid),
        .o_a_ready(lo_ready),
        .i_b      (hi_item),
        .i_b_valid(hi_valid),
        .o_b_ready(hi_ready),
        .o_item   (o_item),
        .o_valid  (o_valid),
        .i_ready  (i_ready)
    );

  end

endmodule
