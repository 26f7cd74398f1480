// =============================================================================
// erc_top.sv : Electrum-ROC top level, TRIG build
// =============================================================================

module erc_top
  import erc_pkg::*;
#(
  parameter int unsigned N_CCOL   = 2,
  parameter int unsigned N_CROW   = 2,
  parameter int unsigned TAG_BITS = 6,
  localparam int unsigned N_ROWS  = 8 * N_CROW,
  localparam int unsigned N_COLS  = 8 * N_CCOL
) (
  input  logic                             i_clk_per,
  input  logic                             i_clk_bx,
  input  logic                             i_rst_per_n,
  input  logic                             i_rst_bx_n,
  input  logic [N_ROWS-1:0][N_COLS-1:0]    i_disc,
  output logic [N_ROWS-1:0][N_COLS-1:0]    o_inj,
  output logic                             o_cal,
  input  logic [3:0]                       i_cmd,
  output logic [LANES-1:0][LANE_W-1:0]     o_lane
);

  localparam int unsigned N_DC = 4 * N_CCOL;

  // ---------------------------------------------------------------------------
  // Resets and time base
  // ---------------------------------------------------------------------------
  logic            rst_bx_n;
  logic            rst_per_n;
  logic            rst_per_bx_n;
  logic [TS_W-1:0] ts;
  logic            bx_stb;
  logic [BX_W-1:0] bx_count;
  logic            mat_rst;

  erc_rst_sync u_rst_bx (
    .i_clk   (i_clk_bx),
    .i_rst_n (i_rst_bx_n),
    .o_rst_n (rst_bx_n)
  );

  erc_rst_sync u_rst_per (
    .i_clk   (i_clk_per),
    .i_rst_n (i_rst_per_n),
    .o_rst_n (rst_per_n)
  );

  erc_rst_sync u_rst_per_bx (
    .i_clk   (i_clk_bx),
    .i_rst_n (i_rst_per_n),
    .o_rst_n (rst_per_bx_n)
  );

  erc_tbase u_tbase (
    .i_clk_bx       (i_clk_bx),
    .i_clk_per      (i_clk_per),
    .i_rst_bx_n     (rst_bx_n),
    .i_rst_per_n    (rst_per_n),
    .i_rst_per_bx_n (rst_per_bx_n),
    .o_ts           (ts),
    .o_bx_stb       (bx_stb),
    .o_bx_count     (bx_count),
    .o_mat_rst      (mat_rst)
  );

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
  trig_cmd_t   trig_cmd;
  bx_cmd_t     bcr;
  bx_cmd_t     ecr;
  bx_cmd_t     sync;
  reg_req_t    reg_req;
  cmd_stat_t   cmd_stat;
  trig_stat_t  trig_stat;
  guard_stat_t guard_stat;
  evb_stat_t   evb_stat;
  cfg_t        cfg;
  logic        cnt_clear;
  pcfg_req_t   pcfg;
  pcfg_rsp_t   pcfg_rsp;
  rdbk_t       rdbk;
  logic        rdbk_valid;
  logic        rdbk_ready;

  // command slip report
  logic        cmd_anchor;
  cmd_slip_t   cmd_slip;

  erc_cmd u_cmd (
    .i_clk       (i_clk_per),
    .i_rst_n     (rst_per_n),
    .i_bx_stb    (bx_stb),
    .i_bx_count  (bx_count),
    .i_nibble    (nibble),
    .i_cnt_clear (cnt_clear),
    .o_trig      (trig_cmd),
    .o_bcr       (bcr),
    .o_ecr       (ecr),
    .o_sync      (sync),
    .o_reg       (reg_req),
    .o_cal       (cal),
    .o_anchor    (cmd_anchor),
    .o_slip      (cmd_slip),
    .o_stat      (cmd_stat)
  );

  erc_cfg u_cfg (
    .i_clk        (i_clk_per),
    .i_rst_n      (rst_per_n),
    .i_bx_stb     (bx_stb),
    .i_reg        (reg_req),
    .i_cmd_stat   (cmd_stat),
    .i_trig_stat  (trig_stat),
    .i_guard_stat (guard_stat),
    .i_evb_stat   (evb_stat),
    .i_pcfg_rsp   (pcfg_rsp),
    .o_cfg        (cfg),
    .o_cnt_clear  (cnt_clear),
    .o_pcfg       (pcfg),
    .o_rdbk       (rdbk),
    .o_rdbk_valid (rdbk_valid),
    .i_rdbk_ready (rdbk_ready)
  );

  // ---------------------------------------------------------------------------
  // Matrix
  // ---------------------------------------------------------------------------
  bcast_t                bcast;
  bc_trig_t              bc_trig;
  bc_guard_t             bc_guard;
  logic      [N_DC-1:0][EOC_FREE_W-1:0] eoc_free;
  dc_foot_t  [N_DC-1:0]  foot;
  dc_status_t [N_DC-1:0] dc_status;

  assign bcast.trig  = bc_trig;
  assign bcast.guard = bc_guard;

  erc_matrix #(
    .N_CCOL (N_CCOL),
    .N_CROW (N_CROW),
    .STREAM (1'b0)
  ) u_matrix (
    .i_clk      (i_clk_bx),
    .i_rst_n    (rst_bx_n),
    .i_disc     (i_disc),
    .o_inj      (o_inj),
    .i_ts       (ts),
    .i_bcast    (bcast),
    .i_pcfg     (pcfg),
    .i_eoc_free (eoc_free),
    .o_foot     (foot),
    .o_pcfg_rsp (pcfg_rsp)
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

  for (genvar dc = 0; dc < N_DC; dc++) begin : g_eoc
    assign dc_status[dc] = foot[dc].status;

    erc_eoc #(
      .STREAM (1'b0)
    ) u_eoc (
      .i_clk       (i_clk_per),
      .i_rst_n     (rst_per_n),
      .i_bx_stb    (bx_stb),
      .i_bx_count  (bx_count),
      .i_foot      (foot[dc]),
      .i_sweep     (sweep),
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
  // Trigger table and guard
  // ---------------------------------------------------------------------------
  xflags_t          xflags;
  evq_entry_t       evq;
  logic             evq_valid;
  logic             evq_pop;
  logic [TAG_W-1:0] flag_tag;
  tag_flags_t       tag_flags;
  logic             tag_free;
  logic             abort;
  logic [SEQ_W-1:0] abort_seq;
  logic             evq_ovf_err;
  ctrl_blk_t        ctrl;
  logic             ctrl_valid;
  logic             ctrl_ready;

  erc_trig #(
    .N_DC     (N_DC),
    .TAG_BITS (TAG_BITS)
  ) u_trig (
    .i_clk          (i_clk_per),
    .i_rst_n        (rst_per_n),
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
    .i_cmd_slip     (cmd_slip.valid),
    .o_bc           (bc_trig),
    .o_sweep        (sweep),
    .o_evq          (evq),
    .o_evq_valid    (evq_valid),
    .o_tag_flags    (tag_flags),
    .o_evq_ovf_err  (evq_ovf_err),
    .o_stat         (trig_stat)
  );

  erc_guard #(
    .N_DC (N_DC)
  ) u_guard (
    .i_clk          (i_clk_per),
    .i_rst_n        (rst_per_n),
    .i_bx_stb       (bx_stb),
    .i_bx_count     (bx_count),
    .i_status       (dc_status),
    .i_cfg          (cfg),
    .i_sync         (sync),
    .i_bcr          (bcr),
    .i_evq_ovf_err  (evq_ovf_err),
    .i_cmd_slip     (cmd_slip),
    .i_cnt_clear    (cnt_clear),
    .o_bc           (bc_guard),
    .o_xflags       (xflags),
    .o_ctrl         (ctrl),
    .o_ctrl_valid   (ctrl_valid),
    .i_ctrl_ready   (ctrl_ready),
    .o_stat         (guard_stat)
  );

  // ---------------------------------------------------------------------------
  // Event builder, encoder and link
  // ---------------------------------------------------------------------------
  evb_item_t  evb_item;
  logic       evb_valid;
  logic       evb_ready;
  enc_chunk_t chunk;
  logic       chunk_valid;
  logic       chunk_ready;

  erc_evb #(
    .N_DC (N_DC)
  ) u_evb (
    .i_clk         (i_clk_per),
    .i_rst_n       (rst_per_n),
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

  erc_enc u_enc (
    .i_clk      (i_clk_per),
    .i_rst_n    (rst_per_n),
    .i_item     (evb_item),
    .i_valid    (evb_valid),
    .o_ready    (evb_ready),
    .i_tot_drop (cfg.tot_drop),
    .o_chunk    (chunk),
    .o_valid    (chunk_valid),
    .i_ready    (chunk_ready)
  );

  erc_link u_link (
    .i_clk           (i_clk_per),
    .i_rst_n         (rst_per_n),
    .i_bx_stb        (bx_stb),
    .i_chunk         (chunk),
    .i_chunk_valid   (chunk_valid),
    .o_chunk_ready   (chunk_ready),
    .i_rdbk          (rdbk),
    .i_rdbk_valid    (rdbk_valid),
    .o_rdbk_ready    (rdbk_ready),
    .i_ctrl          (ctrl),
    .i_ctrl_valid    (ctrl_valid),
    .o_ctrl_ready    (ctrl_ready),
    .i_flush_timeout (cfg.flush_timeout),
    .i_ctrl_cap      (cfg.ctrl_cap),
    .i_align_period  (cfg.align_period),
    .o_lane          (lane)
  );

endmodule
