// =============================================================================
// erc_periph.sv : periphery shared by the TRIG and STREAM builds
// =============================================================================

module erc_periph
  import erc_pkg::*;
#(
  parameter int unsigned N_DC    = 8,
  parameter bit          STREAM  = 1'b0,
  parameter int unsigned FT_BITS = FT_MAX
) (
  // Chip pins
  input  logic                         i_clk_per,
  input  logic                         i_clk_bx,
  input  logic                         i_rst_per_n,
  input  logic                         i_rst_bx_n,
  input  logic                         i_rst_bx_tap_n,
  input  logic [3:0]                   i_cmd,
  output logic                         o_cal,
  output logic [LANES-1:0][LANE_W-1:0] o_lane,

  // Resets and time base
  output logic                         o_rst_bx_n,
  output logic                         o_rst_per_pin_n,
  output logic                         o_rst_per_sync_n,
  output logic [TS_W-1:0]              o_ts_seed,
  output logic                         o_bx_stb,
  output logic [BX_W-1:0]              o_bx_count,
  output logic                         o_mat_rst,

  // Commands and configuration
  output trig_cmd_t                    o_trig,
  output bx_cmd_t                      o_bcr,
  output bx_cmd_t                      o_ecr,
  output logic                         o_cmd_anchor,
  output logic                         o_cmd_slip,
  output logic                         o_cmd_held,
  output cfg_t                         o_cfg,
  output logic                         o_cnt_clear,
  output pcfg_req_t                    o_pcfg,
  input  pcfg_rsp_t                    i_pcfg_rsp,
  input  trig_stat_t                   i_trig_stat,
  input  evb_stat_t                    i_evb_stat,
  input  sort_stat_t                   i_sort_stat,

  // Guard
  input  dc_status_t [N_DC-1:0]        i_status,
  input  logic                         i_evq_ovf_err,
  output bc_guard_t                    o_bc,
  output xflags_t                      o_xflags,

  // Event items into the encoder
  input  evb_item_t                    i_item,
  input  logic                         i_valid,
  output logic                         o_ready
);

  // ---------------------------------------------------------------------------
  // Resets and time base
  // ---------------------------------------------------------------------------
  logic rst_bx_n;
  logic rst_per_pin_n;
  logic rst_per_sync_n;
  logic rst_per_bx_n;
  // The matrix reset crosses from the tap of its tree in the top, so no
  // synchronizer flop is read alone.
  /* verilator lint_off UNUSEDSIGNAL */
  logic rst_bx_flop_n;
  logic rst_per_flop_n;
  logic rst_per_bx_flop_n;
  /* verilator lint_on UNUSEDSIGNAL */

  // A periphery reset shorter than eight crossings is held to eight, because
  // the first flush of the matrix frees every waiting entry and its counts
  // must reach the periphery while it is still in reset.
  erc_rst_stretch #(
    .EDGES (8)
  ) u_rst_per_stretch (
    .i_clk   (i_clk_bx),
    .i_rst_n (i_rst_per_n),
    .o_rst_n (rst_per_pin_n)
  );

  erc_rst_sync u_rst_bx (
    .i_clk        (i_clk_bx),
    .i_rst_n      (i_rst_bx_n),
    .o_rst_n      (rst_bx_n),
    .o_rst_flop_n (rst_bx_flop_n)
  );

  erc_rst_sync u_rst_per (
    .i_clk        (i_clk_per),
    .i_rst_n      (rst_per_pin_n),
    .o_rst_n      (rst_per_sync_n),
    .o_rst_flop_n (rst_per_flop_n)
  );

  erc_rst_sync u_rst_per_bx (
    .i_clk        (i_clk_bx),
    .i_rst_n      (rst_per_pin_n),
    .o_rst_n      (rst_per_bx_n),
    .o_rst_flop_n (rst_per_bx_flop_n)
  );

  // clk_per reset tree
  // The periphery reset is a data pin of every clk_per flop, so it passes
  // two flop rows after the synchronizer to bound the load of each flop.
  // erc_rst_tree builds the same two rows in each top.
  localparam int unsigned PERIPH_UNITS = 6;

  logic [PERIPH_UNITS-1:0] rst_root_n;
  logic                    rst_tbase_n;
  logic                    rst_cmd_n;
  logic                    rst_cfg_n;
  logic                    rst_guard_n;
  logic                    rst_enc_n;
  logic                    rst_link_n;

  erc_rst_pipe #(
    .COPIES (PERIPH_UNITS)
  ) u_rst_per_root (
    .i_clk       (i_clk_per),
    .i_rst_pin_n (rst_per_pin_n),
    .i_rst_n     ({PERIPH_UNITS{rst_per_sync_n}}),
    .o_rst_n     (rst_root_n)
  );

  erc_rst_pipe #(
    .COPIES (PERIPH_UNITS)
  ) u_rst_per_leaf (
    .i_clk       (i_clk_per),
    .i_rst_pin_n (rst_per_pin_n),
    .i_rst_n     (rst_root_n),
    .o_rst_n     ({rst_tbase_n, rst_cmd_n, rst_cfg_n, rst_guard_n, rst_enc_n, rst_link_n})
  );

  erc_tbase u_tbase (
    .i_clk_bx        (i_clk_bx),
    .i_clk_per       (i_clk_per),
    .i_rst_bx_n      (i_rst_bx_tap_n),
    .i_rst_per_n     (rst_tbase_n),
    .i_rst_per_bx_n  (rst_per_bx_n),
    .o_ts_seed       (o_ts_seed),
    .o_bx_stb        (o_bx_stb),
    .o_bx_count      (o_bx_count),
    .o_mat_rst       (o_mat_rst)
  );

  assign o_rst_bx_n       = rst_bx_n;
  assign o_rst_per_pin_n  = rst_per_pin_n;
  assign o_rst_per_sync_n = rst_per_sync_n;

  // ---------------------------------------------------------------------------
  // Port registers in clk_bx
  // ---------------------------------------------------------------------------
  logic [3:0]                   nibble;
  logic                         cal;
  logic [LANES-1:0][LANE_W-1:0] lane;

  erc_bx_io u_bx_io (
    .i_clk_bx       (i_clk_bx),
    .i_rst_per_bx_n (rst_per_bx_n),
    .i_cmd          (i_cmd),
    .o_nibble       (nibble),
    .i_cal          (cal),
    .o_cal          (o_cal),
    .i_lane         (lane),
    .o_lane         (o_lane)
  );

  // ---------------------------------------------------------------------------
  // Command decoder and configuration
  // ---------------------------------------------------------------------------
  bx_cmd_t     sync;
  reg_req_t    reg_req;
  cmd_stat_t   cmd_stat;
  guard_stat_t guard_stat;
  rdbk_t       rdbk;
  cmd_slip_t   cmd_slip;
  logic        rdbk_valid;
  logic        rdbk_ready;

  erc_cmd u_cmd (
    .i_clk       (i_clk_per),
    .i_rst_n     (rst_cmd_n),
    .i_bx_stb    (o_bx_stb),
    .i_bx_count  (o_bx_count),
    .i_nibble    (nibble),
    .i_cnt_clear (o_cnt_clear),
    .o_trig      (o_trig),
    .o_bcr       (o_bcr),
    .o_ecr       (o_ecr),
    .o_sync      (sync),
    .o_reg       (reg_req),
    .o_cal       (cal),
    .o_anchor    (o_cmd_anchor),
    .o_slip      (cmd_slip),
    .o_stat      (cmd_stat)
  );

  assign o_cmd_slip = cmd_slip.valid;
  assign o_cmd_held = cmd_slip.held;

  erc_cfg #(
    .FT_BITS (FT_BITS)
  ) u_cfg (
    .i_clk        (i_clk_per),
    .i_rst_n      (rst_cfg_n),
    .i_bx_stb     (o_bx_stb),
    .i_mat_rst    (o_mat_rst),
    .i_reg        (reg_req),
    .i_cmd_stat   (cmd_stat),
    .i_trig_stat  (i_trig_stat),
    .i_guard_stat (guard_stat),
    .i_evb_stat   (i_evb_stat),
    .i_sort_stat  (i_sort_stat),
    .i_pcfg_rsp   (i_pcfg_rsp),
    .o_cfg        (o_cfg),
    .o_cnt_clear  (o_cnt_clear),
    .o_pcfg       (o_pcfg),
    .o_rdbk       (rdbk),
    .o_rdbk_valid (rdbk_valid),
    .i_rdbk_ready (rdbk_ready)
  );

  // ---------------------------------------------------------------------------
  // Guard
  // ---------------------------------------------------------------------------
  ctrl_blk_t ctrl;
  logic      ctrl_valid;
  logic      ctrl_ready;

  erc_guard #(
    .N_DC (N_DC)
  ) u_guard (
    .i_clk         (i_clk_per),
    .i_rst_n       (rst_guard_n),
    .i_bx_stb      (o_bx_stb),
    .i_bx_count    (o_bx_count),
    .i_status      (i_status),
    .i_cfg         (o_cfg),
    .i_sync        (sync),
    .i_bcr         (o_bcr),
    .i_evq_ovf_err (i_evq_ovf_err),
    .i_cmd_slip    (cmd_slip),
    .i_cnt_clear   (o_cnt_clear),
    .o_bc          (o_bc),
    .o_xflags      (o_xflags),
    .o_ctrl        (ctrl),
    .o_ctrl_valid  (ctrl_valid),
    .i_ctrl_ready  (ctrl_ready),
    .o_stat        (guard_stat)
  );

  // ---------------------------------------------------------------------------
  // Encoder and link
  // ---------------------------------------------------------------------------
  enc_chunk_t chunk;
  logic       chunk_valid;
  logic       chunk_ready;

  erc_enc #(
    .STREAM  (STREAM),
    .FT_BITS (FT_BITS)
  ) u_enc (
    .i_clk      (i_clk_per),
    .i_rst_n    (rst_enc_n),
    .i_item     (i_item),
    .i_valid    (i_valid),
    .o_ready    (o_ready),
    .i_tot_drop (o_cfg.tot_drop),
    .i_ft_en    (o_cfg.ft_en),
    .o_chunk    (chunk),
    .o_valid    (chunk_valid),
    .i_ready    (chunk_ready)
  );

  erc_link u_link (
    .i_clk           (i_clk_per),
    .i_rst_n         (rst_link_n),
    .i_bx_stb        (o_bx_stb),
    .i_chunk         (chunk),
    .i_chunk_valid   (chunk_valid),
    .o_chunk_ready   (chunk_ready),
    .i_rdbk          (rdbk),
    .i_rdbk_valid    (rdbk_valid),
    .o_rdbk_ready    (rdbk_ready),
    .i_ctrl          (ctrl),
    .i_ctrl_valid    (ctrl_valid),
    .o_ctrl_ready    (ctrl_ready),
    .i_flush_timeout (o_cfg.flush_timeout),
    .i_ctrl_cap      (o_cfg.ctrl_cap),
    .i_align_period  (o_cfg.align_period),
    .o_lane          (lane)
  );

endmodule
