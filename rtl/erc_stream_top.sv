// =============================================================================
// erc_stream_top.sv : Electrum-ROC top level, STREAM build
// =============================================================================

module erc_stream_top
  import erc_pkg::*;
#(
  parameter int unsigned N_CCOL    = 2,
  parameter int unsigned N_CROW    = 2,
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
  // Triggers and ECR have no action in STREAM, and a command slip is
  // reported by its error block alone, as no event is marked.
  /* verilator lint_off UNUSEDSIGNAL */
  trig_cmd_t              trig_cmd;
  bx_cmd_t                ecr;
  logic                   cmd_anchor;
  logic                   cmd_slip;
  logic                   cmd_held;
  /* verilator lint_on UNUSEDSIGNAL */
  bx_cmd_t                bcr;
  // The end-of-column FIFOs read only the column limit.
  /* verilator lint_off UNUSEDSIGNAL */
  cfg_t                   cfg;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                   cnt_clear;
  pcfg_req_t              pcfg;
  pcfg_rsp_t              pcfg_rsp;
  sort_stat_t             sort_cfg_stat;
  dc_status_t [N_DC-1:0]  dc_status;
  bc_guard_t              bc_guard;
  xflags_t                xflags;
  evb_item_t              sort_item;
  logic                   sort_valid;
  logic                   sort_ready;

  erc_periph #(
    .N_DC    (N_DC),
    .STREAM  (1'b1),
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
    .i_trig_stat   ('0),
    .i_evb_stat    ('0),
    .i_sort_stat   (sort_cfg_stat),
    .i_status      (dc_status),
    .i_evq_ovf_err (1'b0),
    .o_bc          (bc_guard),
    .o_xflags      (xflags),
    .i_item        (sort_item),
    .i_valid       (sort_valid),
    .o_ready       (sort_ready)
  );

  // ---------------------------------------------------------------------------
  // Reset tree of clk_per
  // ---------------------------------------------------------------------------
  logic [N_DC-1:0] rst_eoc_n;
  logic            rst_per_n;
  logic            rst_dec_n;
  logic            rst_sort_n;

  erc_rst_tree #(
    .N_BUF (N_DC),
    .GROUP (EOC_GROUP),
    .UNITS (3)
  ) u_rst_tree (
    .i_clk        (i_clk_per),
    .i_rst_pin_n  (rst_per_pin_n),
    .i_rst_n      (rst_per_sync_n),
    .o_rst_buf_n  (rst_eoc_n),
    .o_rst_unit_n ({rst_per_n, rst_dec_n, rst_sort_n})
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
  bc_trig_t                              bc_dec;
  logic       [N_DC-1:0][EOC_FREE_W-1:0] eoc_free;
  dc_foot_t   [N_DC-1:0]                 foot;

  assign bcast.trig  = bc_dec;
  assign bcast.guard = bc_guard;

  erc_bcast_tree #(
    .N_CCOL (N_CCOL),
    .GROUP  (CCOL_GROUP)
  ) u_bcast_tree (
    .i_clk     (i_clk_per),
    .i_clk_bx  (i_clk_bx),
    .i_rst_n   (rst_dec_n),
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
    .STREAM  (1'b1),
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
  // End-of-column FIFOs
  // ---------------------------------------------------------------------------
  str_item_t [N_DC-1:0] eoc_item;
  logic      [N_DC-1:0] eoc_valid;
  logic      [N_DC-1:0] eoc_ready;
  logic      [N_DC-1:0] eoc_ovf;

  for (genvar dc = 0; dc < N_DC; dc++) begin : g_eoc
    // The TRIG outputs of the buffer are tied off inside in STREAM.
    /* verilator lint_off UNUSEDSIGNAL */
    logic      [SEQ_W-1:0] done_seq;
    eoc_item_t             trig_item;
    /* verilator lint_on UNUSEDSIGNAL */

    assign dc_status[dc] = foot[dc].status;

    erc_eoc #(
      .STREAM  (1'b1),
      .FT_BITS (FT_BITS)
    ) u_eoc (
      .i_clk       (i_clk_per),
      .i_rst_n     (rst_eoc_n[dc]),
      .i_bx_stb    (bx_stb),
      .i_bx_count  (bx_count),
      .i_foot      (foot[dc]),
      .i_sweep     ('0),
      .i_col_limit (cfg.col_limit),
      .i_cnt_clear (cnt_clear),
      .o_free      (eoc_free[dc]),
      .o_done_seq  (done_seq),
      .o_item      (trig_item),
      .o_str_item  (eoc_item[dc]),
      .o_valid     (eoc_valid[dc]),
      .i_ready     (eoc_ready[dc]),
      .o_ovf       (eoc_ovf[dc])
    );
  end

  // Overflow count, one per crossing with a word lost in any column. The
  // foot credit rules the loss out, so no adder over the columns is spent.
  logic        eoc_ovf_any_r;
  logic [15:0] eoc_ovf_cnt_r;

  always_ff @(posedge i_clk_per) begin
    if (!rst_per_n) begin
      eoc_ovf_any_r <= 1'b0;
      eoc_ovf_cnt_r <= '0;
    end else begin
      eoc_ovf_any_r <= |eoc_ovf;
      if (cnt_clear) begin
        eoc_ovf_cnt_r <= 16'(eoc_ovf_any_r);
      end else if (eoc_ovf_any_r && eoc_ovf_cnt_r != '1) begin
        eoc_ovf_cnt_r <= eoc_ovf_cnt_r + 16'd1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Storm decisions
  // ---------------------------------------------------------------------------
  erc_guard_dec u_dec (
    .i_clk    (i_clk_per),
    .i_rst_n  (rst_dec_n),
    .i_bx_stb (bx_stb),
    .i_xflags (xflags),
    .o_bc     (bc_dec)
  );

  // ---------------------------------------------------------------------------
  // Sorter
  // ---------------------------------------------------------------------------
  // The sorter keeps no overflow count of its own.
  /* verilator lint_off UNUSEDSIGNAL */
  sort_stat_t sort_stat;
  /* verilator lint_on UNUSEDSIGNAL */

  erc_sort #(
    .N_DC    (N_DC),
    .FT_BITS (FT_BITS)
  ) u_sort (
    .i_clk       (i_clk_per),
    .i_rst_n     (rst_sort_n),
    .i_bx_stb    (bx_stb),
    .i_bx_count  (bx_count),
    .i_bcr       (bcr),
    .i_xflags    (xflags),
    .i_mat_rst   (mat_rst),
    .i_cnt_clear (cnt_clear),
    .i_item      (eoc_item),
    .i_valid     (eoc_valid),
    .o_ready     (eoc_ready),
    .o_item      (sort_item),
    .o_valid     (sort_valid),
    .i_ready     (sort_ready),
    .o_stat      (sort_stat)
  );

  always_comb begin
    sort_cfg_stat         = sort_stat;
    sort_cfg_stat.eoc_ovf = eoc_ovf_cnt_r;
  end

endmodule
