// =============================================================================
// erc_top.sv : Electrum-ROC top level, TRIG build
// =============================================================================

module erc_top
  import erc_pkg::*;
#(
  parameter int unsigned N_CCOL    = 2,
  parameter int unsigned N_CROW    = 2,
  parameter int unsigned TAG_BITS  = 6,
  parameter int unsigned EOC_GROUP = 8,
  parameter int unsigned FT_BITS   = FT_MAX,
  localparam int unsigned N_ROWS    = 8 * N_CROW,
  localparam int unsigned N_COLS    = 8 * N_CCOL,
  localparam int unsigned FT_PORT_W = FT_BITS > 0 ? N_ROWS * N_COLS * FT_BITS : 1
) (
  input  logic                             i_clk_per,
  input  logic                             i_clk_bx,
  input  logic                             i_rst_per_n,
  input  logic                             i_rst_bx_n,
  input  logic [N_ROWS-1:0][N_COLS-1:0]    i_disc,
  input  logic [FT_PORT_W-1:0]             i_ft,
  output logic [N_ROWS-1:0][N_COLS-1:0]    o_inj,
  output logic                             o_cal,
  input  logic [3:0]                       i_cmd,
  output logic [LANES-1:0][LANE_W-1:0]     o_lane
);

  localparam int unsigned N_DC       = 4 * N_CCOL;
  localparam int unsigned N_GROUP    = (N_DC + EOC_GROUP - 1) / EOC_GROUP;
  localparam int unsigned CCOL_GROUP = (EOC_GROUP + DC_PER_CORE - 1) / DC_PER_CORE;

  // ---------------------------------------------------------------------------
  // Shared periphery
  // ---------------------------------------------------------------------------
  logic                   rst_bx_n;
  logic                   rst_bx_tap_n;
  logic                   rst_per_pin_n;
  logic                   rst_per_sync_n;
  logic [TS_W-1:0]        ts_seed;
  logic                   bx_stb;
  logic [BX_W-1:0]        bx_count;
  logic                   mat_rst;
  trig_cmd_t              trig_cmd;
  bx_cmd_t                bcr;
  bx_cmd_t                ecr;
  logic                   cmd_anchor;
  logic                   cmd_slip;
  logic                   cmd_held;
  cfg_t                   cfg;
  logic                   cnt_clear;
  pcfg_req_t              pcfg;
  pcfg_rsp_t              pcfg_rsp;
  trig_stat_t             trig_stat;
  evb_stat_t              evb_stat;
  dc_status_t [N_DC-1:0]  dc_status;
  logic                   evq_ovf_err;
  bc_guard_t              bc_guard;
  xflags_t                xflags;
  evb_item_t              evb_item;
  logic                   evb_valid;
  logic                   evb_ready;

  erc_periph #(
    .N_DC    (N_DC),
    .STREAM  (1'b0),
    .FT_BITS (FT_BITS)
  ) u_periph (
    .i_clk_per     (i_clk_per),
    .i_clk_bx      (i_clk_bx),
    .i_rst_per_n   (i_rst_per_n),
    .i_rst_bx_n    (i_rst_bx_n),
    .i_rst_bx_tap_n (rst_bx_tap_n),
    .i_cmd         (i_cmd),
    .o_cal         (o_cal),
    .o_lane        (o_lane),
    .o_rst_bx_n    (rst_bx_n),
    .o_rst_per_pin_n  (rst_per_pin_n),
    .o_rst_per_sync_n (rst_per_sync_n),
    .o_ts_seed     (ts_seed),
    .o_bx_stb      (bx_stb),
    .o_bx_count    (bx_count),
    .o_mat_rst     (mat_rst),
    .o_trig        (trig_cmd),
    .o_bcr         (bcr),
    .o_ecr         (ecr),
    .o_cmd_anchor  (cmd_anchor),
    .o_cmd_slip    (cmd_slip),
    .o_cmd_held    (cmd_held),
    .o_cfg         (cfg),
    .o_cnt_clear   (cnt_clear),
    .o_pcfg        (pcfg),
    .i_pcfg_rsp    (pcfg_rsp),
    .i_trig_stat   (trig_stat),
    .i_evb_stat    (evb_stat),
    .i_sort_stat   ('0),
    .i_status      (dc_status),
    .i_evq_ovf_err (evq_ovf_err),
    .o_bc          (bc_guard),
    .o_xflags      (xflags),
    .i_item        (evb_item),
    .i_valid       (evb_valid),
    .o_ready       (evb_ready)
  );

  // ---------------------------------------------------------------------------
  // Reset tree of clk_per
  // ---------------------------------------------------------------------------
  logic [N_DC-1:0] rst_eoc_n;
  logic            rst_trig_n;
  logic            rst_evb_n;

  erc_rst_tree #(
    .N_BUF (N_DC),
    .GROUP (EOC_GROUP),
    .UNITS (2)
  ) u_rst_tree (
    .i_clk        (i_clk_per),
    .i_rst_pin_n  (rst_per_pin_n),
    .i_rst_n      (rst_per_sync_n),
    .o_rst_buf_n  (rst_eoc_n),
    .o_rst_unit_n ({rst_trig_n, rst_evb_n})
  );

  // ---------------------------------------------------------------------------
  // Reset tree of clk_bx
  // ---------------------------------------------------------------------------
  // One leaf per core column, and the tap for the periphery
  logic [N_CCOL-1:0] rst_ccol_n;

  erc_rst_tree #(
    .N_BUF (N_CCOL),
    .GROUP (CCOL_GROUP),
    .UNITS (1)
  ) u_rst_bx_tree (
    .i_clk        (i_clk_bx),
    .i_rst_pin_n  (i_rst_bx_n),
    .i_rst_n      (rst_bx_n),
    .o_rst_buf_n  (rst_ccol_n),
    .o_rst_unit_n (rst_bx_tap_n)
  );

  // ---------------------------------------------------------------------------
  // Matrix
  // ---------------------------------------------------------------------------
  bcast_t                                bcast;
  bcast_t     [N_CCOL-1:0]               bcast_ccol;
  pcfg_req_t  [N_CCOL-1:0]               pcfg_ccol;
  logic       [N_CCOL-1:0][TS_W-1:0]     ts_seed_ccol;
  bc_trig_t                              bc_trig;
  logic       [N_DC-1:0][EOC_FREE_W-1:0] eoc_free;
  dc_foot_t   [N_DC-1:0]                 foot;

  assign bcast.trig  = bc_trig;
  assign bcast.guard = bc_guard;

  erc_bcast_tree #(
    .N_CCOL (N_CCOL),
    .GROUP  (CCOL_GROUP)
  ) u_bcast_tree (
    .i_clk     (i_clk_per),
    .i_clk_bx  (i_clk_bx),
    .i_rst_n   (rst_trig_n),
    .i_bcast   (bcast),
    .i_pcfg    (pcfg),
    .i_ts_seed (ts_seed),
    .o_bcast   (bcast_ccol),
    .o_pcfg    (pcfg_ccol),
    .o_ts_seed (ts_seed_ccol)
  );

  // ---------------------------------------------------------------------------
  // Fine-time inputs
  // ---------------------------------------------------------------------------
  // Each pixel's code is widened to FT_MAX bits with the upper bits clear.
  logic [N_ROWS-1:0][N_COLS-1:0][FT_MAX-1:0] ft;

  if (FT_BITS > 0) begin : g_ft
    for (genvar row = 0; row < N_ROWS; row++) begin : g_row
      for (genvar col = 0; col < N_COLS; col++) begin : g_col
        assign ft[row][col] = FT_MAX'(i_ft[(row*N_COLS+col)*FT_BITS+:FT_BITS]);
      end
    end
  end else begin : g_no_ft
    /* verilator lint_off UNUSEDSIGNAL */
    logic unused;
    /* verilator lint_on UNUSEDSIGNAL */

    assign unused = i_ft[0];
    assign ft     = '0;
  end

  erc_matrix #(
    .N_CCOL  (N_CCOL),
    .N_CROW  (N_CROW),
    .STREAM  (1'b0),
    .FT_BITS (FT_BITS)
  ) u_matrix (
    .i_clk        (i_clk_bx),
    .i_rst_n      (rst_ccol_n),
    .i_rst_root_n (rst_bx_tap_n),
    .i_disc       (i_disc),
    .i_ft         (ft),
    .o_inj        (o_inj),
    .i_ts_seed    (ts_seed_ccol),
    .i_bcast      (bcast_ccol),
    .i_pcfg       (pcfg_ccol),
    .i_eoc_free   (eoc_free),
    .o_foot       (foot),
    .o_pcfg_rsp   (pcfg_rsp)
  );

  // ---------------------------------------------------------------------------
  // End-of-column buffers
  // ---------------------------------------------------------------------------
  sweep_desc_t                     sweep;
  logic      [N_DC-1:0][SEQ_W-1:0] done_seq;
  eoc_item_t [N_DC-1:0]            eoc_item;
  logic      [N_DC-1:0]            eoc_valid;
  logic      [N_DC-1:0]            eoc_ready;
  // STREAM outputs of the buffers
  /* verilator lint_off UNUSEDSIGNAL */
  str_item_t [N_DC-1:0]            eoc_str_item;
  logic      [N_DC-1:0]            eoc_ovf;
  /* verilator lint_on UNUSEDSIGNAL */

  // Sweep copies
  // The sweep descriptor is registered once per group of buffers, so its
  // start flop does not drive every buffer. Keep holds the copies apart.
  sweep_desc_t [N_GROUP-1:0] sweep_group_r;

  for (genvar group = 0; group < N_GROUP; group++) begin : g_sweep
    (* keep *)
    always_ff @(posedge i_clk_per) begin
      if (!rst_trig_n) begin
        sweep_group_r[group] <= '0;
      end else begin
        sweep_group_r[group] <= sweep;
      end
    end
  end

  for (genvar dc = 0; dc < N_DC; dc++) begin : g_eoc
    assign dc_status[dc] = foot[dc].status;

    erc_eoc #(
      .STREAM  (1'b0),
      .FT_BITS (FT_BITS)
    ) u_eoc (
      .i_clk       (i_clk_per),
      .i_rst_n     (rst_eoc_n[dc]),
      .i_bx_stb    (bx_stb),
      .i_bx_count  (bx_count),
      .i_foot      (foot[dc]),
      .i_sweep     (sweep_group_r[dc/EOC_GROUP]),
      .i_col_limit (cfg.col_limit),
      .i_cnt_clear (cnt_clear),
      .o_free      (eoc_free[dc]),
      .o_done_seq  (done_seq[dc]),
      .o_item      (eoc_item[dc]),
      .o_str_item  (eoc_str_item[dc]),
      .o_valid     (eoc_valid[dc]),
      .i_ready     (eoc_ready[dc]),
      .o_ovf       (eoc_ovf[dc])
    );
  end

  // ---------------------------------------------------------------------------
  // Trigger table and event builder
  // ---------------------------------------------------------------------------
  evq_entry_t       evq;
  logic             evq_valid;
  logic             evq_pop;
  logic [TAG_W-1:0] flag_tag;
  tag_flags_t       tag_flags;
  logic             tag_free;
  logic             abort;
  logic [SEQ_W-1:0] abort_seq;

  erc_trig #(
    .N_DC     (N_DC),
    .TAG_BITS (TAG_BITS)
  ) u_trig (
    .i_clk          (i_clk_per),
    .i_rst_n        (rst_trig_n),
    .i_bx_stb       (bx_stb),
    .i_bx_count     (bx_count),
    .i_trig         (trig_cmd),
    .i_bcr          (bcr),
    .i_ecr          (ecr),
    .i_cfg          (cfg),
    .i_mat_rst      (mat_rst),
    .i_xflags       (xflags),
    .i_dc_done_seq  (done_seq),
    .i_evq_pop      (evq_pop),
    .i_flag_tag     (flag_tag),
    .i_tag_free     (tag_free),
    .i_abort        (abort),
    .i_abort_seq    (abort_seq),
    .i_cnt_clear    (cnt_clear),
    .i_cmd_anchor   (cmd_anchor),
    .i_cmd_slip     (cmd_slip),
    .i_cmd_held     (cmd_held),
    .o_bc           (bc_trig),
    .o_sweep        (sweep),
    .o_evq          (evq),
    .o_evq_valid    (evq_valid),
    .o_tag_flags    (tag_flags),
    .o_evq_ovf_err  (evq_ovf_err),
    .o_stat         (trig_stat)
  );

  erc_evb #(
    .N_DC    (N_DC),
    .FT_BITS (FT_BITS)
  ) u_evb (
    .i_clk         (i_clk_per),
    .i_rst_n       (rst_evb_n),
    .i_bx_stb      (bx_stb),
    .i_eoc_item    (eoc_item),
    .i_eoc_valid   (eoc_valid),
    .o_eoc_ready   (eoc_ready),
    .i_evq         (evq),
    .i_evq_valid   (evq_valid),
    .o_evq_pop     (evq_pop),
    .o_flag_tag    (flag_tag),
    .i_tag_flags   (tag_flags),
    .o_tag_free    (tag_free),
    .o_abort       (abort),
    .o_abort_seq   (abort_seq),
    .i_hit_limit   (cfg.hit_limit),
    .i_timeout     (cfg.evb_timeout),
    .i_cnt_clear   (cnt_clear),
    .o_item        (evb_item),
    .o_valid       (evb_valid),
    .i_ready       (evb_ready),
    .o_stat        (evb_stat)
  );

endmodule
