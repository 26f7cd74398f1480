// =============================================================================
// hit_pkg.sv : types of the core hit tracker
// =============================================================================

package hit_pkg;

  localparam int unsigned SIZE_W = $clog2(erc_pkg::PIX_PER_REGION + 1);
  localparam int unsigned INDEX_W = $clog2(erc_pkg::REGION_ENTRIES);

  typedef enum logic [1:0] {
    PH_IDLE = 2'd0,
    PH_WAIT = 2'd1,
    PH_TRIG = 2'd2,
    PH_DONE = 2'd3
  } phase_e;

  typedef enum logic [2:0] {
    CNT_NONE     = 3'd0,
    CNT_ACCEPTED = 3'd1,
    CNT_FULL     = 3'd2,
    CNT_ALIAS    = 3'd3,
    CNT_PURGE    = 3'd4,
    CNT_FLUSH    = 3'd5
  } count_e;

  typedef struct packed {
    count_e            kind;
    logic              in_pool;
    logic [SIZE_W-1:0] size;
  } count_t;

endpackage
