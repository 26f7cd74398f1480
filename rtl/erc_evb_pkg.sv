// =============================================================================
// erc_evb_pkg.sv : merge tree item type
// =============================================================================

package erc_evb_pkg;

  import erc_pkg::*;

  // ---------------------------------------------------------------------------
  // Merge tree item
  // ---------------------------------------------------------------------------
  localparam int unsigned MRG_KEY_W = CCOL_W + CROW_W + 2;

  typedef struct packed {
    logic                            marker;
    logic [SEQ_W-1:0]                seq;
    logic [DC_W-1:0]                 dc;
    logic [ROW_W-1:0]                row;
    logic [PIX_PER_REGION-1:0]       hitmap;
    logic [PIX_PER_REGION*TOT_W-1:0] tot;
    logic [FT_FIELD_W-1:0]           ft;
    logic [EV_CNT_W-1:0]             dropped;
    logic                            col_ovf;
  } mrg_item_t;

  // Bits of a merge tree item that are stored when FT_BITS bits of fine time
  // are kept per pixel
  function automatic mrg_item_t mrg_keep(input int unsigned ft_bits);
    mrg_item_t keep;
    keep    = mrg_item_t'({$bits(mrg_item_t){1'b1}});
    keep.ft = {PIX_PER_REGION{FT_MAX'((1 << ft_bits) - 1)}};
    return keep;
  endfunction

  // Core column, core row, then DC in core
  function automatic logic [MRG_KEY_W-1:0] mrg_key(input logic [DC_W-1:0] dc,
                                                   input logic [ROW_W-1:2] crow);
    return {dc[DC_W-1:2], crow, dc[1:0]};
  endfunction

  function automatic logic [EV_CNT_W-1:0] sat_add(input logic [EV_CNT_W-1:0] a,
                                                  input logic [EV_CNT_W-1:0] b);
    logic [EV_CNT_W:0] sum;
    sum = {1'b0, a} + {1'b0, b};
    return sum[EV_CNT_W] ? '1 : sum[EV_CNT_W-1:0];
  endfunction

endpackage
