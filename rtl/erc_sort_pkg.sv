// =============================================================================
// erc_sort_pkg.sv : erc_sort entry and frame types
// =============================================================================

package erc_sort_pkg;

  import erc_pkg::*;

  // Crossings between a BCR's own crossing and the write of that crossing's
  // BCID table entry. erc_cmd gives a BCR three cycles after the strobe three
  // crossings after its crossing, so four leave a crossing for registers in
  // the top level. A larger value holds young entries at the input longer.
  localparam int unsigned SORT_BCR_LAG = 4;

  // Crossings before a matrix reset whose frames are flagged
  localparam int unsigned SORT_HIST_BACK = STR_AGE_MAX;

  // Place in the sorter key: core column, then core row
  localparam int unsigned SORT_KEY_W = CCOL_W + CROW_W;

  // ---------------------------------------------------------------------------
  // One region entry as it is held in the calendar
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [DC_W-1:0]                 dc;
    logic [ROW_W-1:0]                row;
    logic [PIX_PER_REGION-1:0]       hitmap;
    logic [PIX_PER_REGION*TOT_W-1:0] tot;
    logic [FT_FIELD_W-1:0]           ft;
  } sort_entry_t;

  // ---------------------------------------------------------------------------
  // Crossing of a frame and its label
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [BX_W-1:0]   bx;
    logic [BCID_W-1:0] bcid;
    logic              bcid_err;
  } sort_xing_t;

  // The key uses only the core bits of the DC and row.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [SORT_KEY_W-1:0] sort_key(input sort_entry_t entry);
    return {entry.dc[DC_W-1:2], entry.row[ROW_W-1:2]};
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

endpackage
