// =============================================================================
// erc_enc.sv : core quad-tree, event and frame encoder
// =============================================================================

module erc_enc
  import erc_pkg::*;
  import erc_enc_pkg::*;
#(
    parameter bit          STREAM  = 1'b0,
    parameter int unsigned FT_BITS = FT_MAX
) (
    input  logic       i_clk,
    input  logic       i_rst_n,
    input  evb_item_t  i_item,
    input  logic       i_valid,
    output logic       o_ready,
    input  logic       i_tot_drop,
    input  logic       i_ft_en,
    output enc_chunk_t o_chunk,
    output logic       o_valid,
    input  logic       i_ready
);

  // Hit field strings of a region, a quadrant and a core, ToT then fine time
  localparam int unsigned FT_W = (FT_BITS > 0) ? FT_BITS : 1;
  localparam int unsigned RFT_W = PIX_PER_REGION * FT_W;
  localparam int unsigned HIT_W = TOT_W + FT_BITS;
  localparam int unsigned RHIT_W = PIX_PER_REGION * HIT_W;
  localparam int unsigned QHIT_W = 4 * RHIT_W;
  localparam int unsigned CHIT_W = 16 * RHIT_W;
  localparam int unsigned RHIT_LEN_W = $clog2(RHIT_W + 1);
  localparam int unsigned QHIT_LEN_W = $clog2(QHIT_W + 1);
  localparam int unsigned CHIT_LEN_W = $clog2(CHIT_W + 1);

  // A record holds a core and the control item that closed it, in whole
  // words. A STREAM core has a fixed address and is closed by a hit or the
  // 1-bit end of frame.
  localparam int unsigned CORE_ADDR_MAX = STREAM ? STR_ADDR_LEN : ADDR_MAX_LEN;
  localparam int unsigned CORE_CTL_MAX = STREAM ? 1 : CORE_CTL_MAX_LEN;
  localparam int unsigned REC_MAX_LEN = CORE_ADDR_MAX + TREE_MAX_LEN + CHIT_W + CORE_CTL_MAX;
  localparam int unsigned REC_W = CHUNK_W * ((REC_MAX_LEN + CHUNK_W - 1) / CHUNK_W);
  localparam int unsigned REC_LEN_W = $clog2(REC_W) + 1;

  // Option field: reserved bits, then the fine-time width
  localparam logic [OPT_W-1:0] OPTIONS = {2'b00, 2'(FT_BITS)};

  // ===========================================================================
  // Core collection
  // ===========================================================================
  logic                                      bank_valid_r;
  logic     [CCOL_W-1:0]                     bank_ccol_r;
  logic     [CROW_W-1:0]                     bank_crow_r;
  logic     [      15:0][PIX_PER_REGION-1:0] bank_map_r;
  logic     [      15:0][        RTOT_W-1:0] bank_tot_r;
  logic     [CCOL_W-1:0]                     prev_ccol_r;
  // The carry bit is read only by the TRIG order check.
  /* verilator lint_off UNUSEDSIGNAL */
  logic     [  CROW_W:0]                     prev_crow_p1_r;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                      tot_drop_r;
  logic                                      ft_en_r;
  logic                                      ft_take;
  logic                                      frame_open_r;
  enc_tok_t                                  tok_r;
  enc_tok_t                                  tok_nxt;
  logic                                      tok_valid_r;
  logic                                      tok_ready;

  logic                                      in_fire;
  logic                                      is_hit;
  logic                                      same_core;
  logic                                      make_tok;
  logic     [       3:0]                     region;

  // STREAM header choice
  logic                                      have_prev_r;
  logic     [  BX_W-1:0]                     prev_bx_r;
  logic     [BCID_W-1:0]                     prev_bcid_r;
  logic     [INC_CNT_W-1:0]                  inc_cnt_r;
  logic     [  BX_W-1:0]                     bx_step;
  logic     [BCID_W-1:0]                     bcid_step;
  logic                                      inc_ok;
  logic                                      start_fire;

  assign o_ready   = (!tok_valid_r || tok_ready) && i_rst_n;
  assign in_fire   = i_valid && o_ready;
  assign is_hit    = (i_item.kind == ITEM_HIT);
  assign same_core = bank_valid_r && (i_item.ccol == bank_ccol_r) && (i_item.crow == bank_crow_r);
  assign make_tok  = in_fire && (!is_hit || (bank_valid_r && !same_core));
  assign region    = morton(i_item.dc_in_core, i_item.row_in_core);

  // A build without fine time never sends options
  assign ft_take = (FT_BITS > 0) && i_ft_en;

  assign start_fire = in_fire && (i_item.kind == ITEM_START);
  assign bx_step    = i_item.bx - prev_bx_r;
  assign bcid_step  = i_item.bcid - prev_bcid_r;
  assign inc_ok     = have_prev_r
                      && (bx_step != '0) && (bx_step <= BX_W'(FRAME_DELTA_MAX))
                      && (bcid_step == bx_step[BCID_W-1:0])
                      && (i_tot_drop == tot_drop_r) && (ft_take == ft_en_r)
                      && !i_item.late && !i_item.flags.hist_lost && !i_item.flags.hits_lost
                      && !i_item.flags.bcid_err
                      && (inc_cnt_r != INC_CNT_W'(FRAME_FULL_PERIOD - 1));

  // Token from the open core and the control item
  always_comb begin
    tok_nxt            = '0;
    tok_nxt.core       = bank_valid_r;
    tok_nxt.same_col   = (bank_ccol_r == prev_ccol_r);
    tok_nxt.col_step   = bank_ccol_r - prev_ccol_r - CCOL_W'(1);
    tok_nxt.row_step   = tok_nxt.same_col ? bank_crow_r - prev_crow_p1_r[CROW_W-1:0] : bank_crow_r;
    tok_nxt.map        = bank_map_r;
    tok_nxt.tot        = bank_tot_r;
    tok_nxt.tot_drop   = (i_item.kind == ITEM_START) ? i_tot_drop : tot_drop_r;
    tok_nxt.ft_en      = (i_item.kind == ITEM_START) ? ft_take : ft_en_r;
    tok_nxt.ctl        = !is_hit;
    tok_nxt.kind       = i_item.kind;
    tok_nxt.frame_open = frame_open_r;
    tok_nxt.label      = i_item.label;
    tok_nxt.bcid       = i_item.bcid;
    tok_nxt.trig_cnt   = i_item.trig_cnt;
    tok_nxt.dropped    = i_item.dropped;
    tok_nxt.evq_lost   = i_item.evq_lost;
    tok_nxt.flags      = i_item.flags;
    tok_nxt.ccol       = bank_ccol_r;
    tok_nxt.crow       = bank_crow_r;
    tok_nxt.inc        = inc_ok;
    tok_nxt.delta      = bx_step[DELTA_W-1:0];
    tok_nxt.bx         = i_item.bx;
    tok_nxt.frame_flags = {i_item.flags.bcid_err, i_item.late, i_item.flags.hist_lost, i_item.flags.hits_lost};
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bank_valid_r   <= 1'b0;
      bank_ccol_r    <= '0;
      bank_crow_r    <= '0;
      bank_map_r     <= '0;
      prev_ccol_r    <= '0;
      prev_crow_p1_r <= '0;
      tot_drop_r     <= 1'b0;
      ft_en_r        <= 1'b0;
      frame_open_r   <= 1'b0;
      tok_valid_r    <= 1'b0;
    end else begin
      if (make_tok) begin
        tok_valid_r <= 1'b1;
      end else if (tok_ready) begin
        tok_valid_r <= 1'b0;
      end

      // Open core
      if (in_fire && is_hit) begin
        bank_valid_r <= 1'b1;
        bank_ccol_r  <= i_item.ccol;
        bank_crow_r  <= i_item.crow;
        if (same_core) begin
          bank_map_r[region] <= bank_map_r[region] | i_item.hitmap;
        end else begin
          bank_map_r         <= '0;
          bank_map_r[region] <= i_item.hitmap;
        end
      end else if (in_fire) begin
        bank_valid_r <= 1'b0;
      end

      // Address context and event mode
      if (in_fire && (i_item.kind inside {ITEM_START, ITEM_FRAME})) begin
        prev_ccol_r    <= '0;
        prev_crow_p1_r <= '0;
      end else if (make_tok && bank_valid_r) begin
        prev_ccol_r    <= bank_ccol_r;
        prev_crow_p1_r <= {1'b0, bank_crow_r} + (CROW_W + 1)'(1);
      end
      if (in_fire && (i_item.kind == ITEM_START)) begin
        tot_drop_r <= i_tot_drop;
        ft_en_r    <= ft_take;
      end
      if (in_fire && !is_hit) begin
        frame_open_r <= (i_item.kind == ITEM_FRAME) || (STREAM && i_item.kind == ITEM_START);
      end
    end
  end

  // Previous frame, for the increment header
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      have_prev_r <= 1'b0;
      prev_bx_r   <= '0;
      prev_bcid_r <= '0;
      inc_cnt_r   <= '0;
    end else if (STREAM && start_fire) begin
      have_prev_r <= 1'b1;
      prev_bx_r   <= i_item.bx;
      prev_bcid_r <= i_item.bcid;
      inc_cnt_r   <= inc_ok ? inc_cnt_r + 1'b1 : '0;
    end
  end

  // ToT of the pixels that are hit, no reset needed
  always_ff @(posedge i_clk) begin
    if (in_fire && is_hit) begin
      for (int p = 0; p < PIX_PER_REGION; p++) begin
        if (i_item.hitmap[p] || !same_core) begin
          bank_tot_r[region][TOT_W*p+:TOT_W] <= i_item.tot[TOT_W*p+:TOT_W];
        end
      end
    end
    if (make_tok) begin
      tok_r <= tok_nxt;
    end
  end

  // Fine time of the pixels that are hit, kept like the ToT
  logic [15:0][RFT_W-1:0] tok_ft;

  if (FT_BITS > 0) begin : g_ft
    logic [15:0][RFT_W-1:0] bank_ft_r;
    logic [15:0][RFT_W-1:0] tok_ft_r;

    always_ff @(posedge i_clk) begin
      if (in_fire && is_hit) begin
        for (int p = 0; p < PIX_PER_REGION; p++) begin
          if (i_item.hitmap[p] || !same_core) begin
            bank_ft_r[region][FT_W*p+:FT_W] <= i_item.ft[FT_MAX*p+:FT_W];
          end
        end
      end
      if (make_tok) begin
        tok_ft_r <= bank_ft_r;
      end
    end

    assign tok_ft = tok_ft_r;
  end else begin : g_no_ft
    assign tok_ft = '0;
  end

  // ===========================================================================
  // Stage 1: codes of masks, address, ToT and control
  // ===========================================================================
  logic                               s1_valid_r;
  logic                               s1_ready;
  logic                               s1_end_r;
  logic [ ADDR_W-1:0]                 s1_addr_r;
  logic [        5:0]                 s1_addr_len_r;
  logic [MCODE_W-1:0]                 s1_top_r;
  logic [        2:0]                 s1_top_len_r;
  logic [        3:0][   MCODE_W-1:0] s1_quad_r;
  logic [        3:0][           2:0] s1_quad_len_r;
  logic [       15:0][   MCODE_W-1:0] s1_pix_r;
  logic [       15:0][           2:0] s1_pix_len_r;
  logic [       15:0][    RHIT_W-1:0] s1_hit_r;
  logic [       15:0][RHIT_LEN_W-1:0] s1_hit_len_r;
  logic [  CTL_W-1:0]                 s1_ctl_r;
  logic [        5:0]                 s1_ctl_len_r;

  logic [ ADDR_W-1:0]                 addr;
  logic [        5:0]                 addr_len;
  logic [        3:0]                 top_mask;
  logic [        3:0][           3:0] quad_mask;
  logic [  CTL_W-1:0]                 ctl;
  logic [        5:0]                 ctl_len;
  logic [       15:0][    RHIT_W-1:0] rhit;
  logic [       15:0][RHIT_LEN_W-1:0] rhit_len;
  logic [       10:0]                 eg_col;
  logic [       10:0]                 eg_row;

  assign tok_ready = !s1_valid_r || s1_ready;
  assign eg_col    = exp_golomb(tok_r.col_step, 1'b0);
  assign eg_row    = exp_golomb(tok_r.row_step, 1'b1);

  // Core address, absolute in STREAM
  always_comb begin
    addr     = '0;
    addr_len = '0;
    if (tok_r.core && STREAM) begin
      addr     = ADDR_W'({1'b1, tok_r.ccol, tok_r.crow});
      addr_len = 6'(STR_ADDR_LEN);
    end else if (tok_r.core) begin
      if (tok_r.same_col) begin
        addr     = (ADDR_W'(1) << eg_row[3:0]) | ADDR_W'(eg_row[10:4]);
        addr_len = 6'(eg_row[3:0]) + 6'd1;
      end else begin
        addr     = (((ADDR_W'(1) << eg_col[3:0]) | ADDR_W'(eg_col[10:4])) << eg_row[3:0])
                   | ADDR_W'(eg_row[10:4]);
        addr_len = 6'(eg_col[3:0]) + 6'(eg_row[3:0]) + 6'd2;
      end
    end
  end

  // Child masks and the hit fields of each region
  always_comb begin
    for (int q = 0; q < 4; q++) begin
      for (int k = 0; k < 4; k++) begin
        quad_mask[q][k] = tok_r.core && (tok_r.map[4*q+k] != '0);
      end
      top_mask[q] = (quad_mask[q] != '0);
    end
    for (int r = 0; r < 16; r++) begin
      rhit[r]     = '0;
      rhit_len[r] = '0;
      for (int p = 0; p < PIX_PER_REGION; p++) begin
        if (tok_r.core && !tok_r.tot_drop && tok_r.map[r][p]) begin
          rhit[r]     = (rhit[r] << TOT_W) | RHIT_W'(tok_r.tot[r][TOT_W*p+:TOT_W]);
          rhit_len[r] = rhit_len[r] + RHIT_LEN_W'(TOT_W);
        end
        if (tok_r.core && tok_r.ft_en && tok_r.map[r][p]) begin
          rhit[r]     = (rhit[r] << FT_BITS) | RHIT_W'(tok_ft[r][FT_W*p+:FT_W]);
          rhit_len[r] = rhit_len[r] + RHIT_LEN_W'(FT_BITS);
        end
      end
    end
  end

  // Header, frame marks and trailer
  always_comb begin
    ctl     = '0;
    ctl_len = '0;
    if (tok_r.ctl && STREAM) begin
      unique case (tok_r.kind)
        ITEM_START: begin
          if (tok_r.inc) begin
            {ctl, ctl_len} = (CTL_W + 6)'(inc_header(tok_r.delta));
          end else if (tok_r.ft_en) begin
            ctl = CTL_W'({2'b01, OPT_ZEROS'(0), OPTIONS, tok_r.tot_drop, tok_r.bx, tok_r.bcid,
                          tok_r.frame_flags});
            ctl_len = 6'(FULL_HDR_LEN + OPT_ZEROS + OPT_W);
          end else begin
            ctl = CTL_W'({2'b00, tok_r.tot_drop, tok_r.bx, tok_r.bcid, tok_r.frame_flags});
            ctl_len = 6'(FULL_HDR_LEN);
          end
        end
        ITEM_END: begin
          ctl_len = 6'd1;
        end
        default: begin
          ctl_len = '0;
        end
      endcase
    end else if (tok_r.ctl) begin
      unique case (tok_r.kind)
        ITEM_START: begin
          if (tok_r.ft_en) begin
            ctl = CTL_W'({1'b0, tok_r.tot_drop, tok_r.label, tok_r.bcid, tok_r.trig_cnt, 2'b00,
                          OPTIONS});
            ctl_len = 6'(HDR_LEN + OPT_LEN);
          end else begin
            ctl     = CTL_W'({1'b0, tok_r.tot_drop, tok_r.label, tok_r.bcid, tok_r.trig_cnt});
            ctl_len = 6'(HDR_LEN);
          end
        end
        ITEM_FRAME: begin
          ctl     = tok_r.frame_open ? CTL_W'(3'b001) : CTL_W'(1'b1);
          ctl_len = tok_r.frame_open ? 6'd3 : 6'd1;
        end
        ITEM_END: begin
          if ((tok_r.flags == '0) && (tok_r.dropped == '0) && (tok_r.evq_lost == '0)) begin
            ctl_len = tok_r.frame_open ? 6'd4 : 6'd2;
          end else begin
            ctl     = CTL_W'({1'b1, tok_r.flags, tok_r.dropped, tok_r.evq_lost});
            ctl_len = tok_r.frame_open ? 6'(TRL_LEN + 3) : 6'(TRL_LEN + 1);
          end
        end
        default: begin
          ctl_len = '0;
        end
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r <= 1'b0;
    end else if (tok_ready) begin
      s1_valid_r <= tok_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (tok_ready && tok_valid_r) begin
      s1_end_r                 <= tok_r.ctl && (tok_r.kind == ITEM_END);
      s1_addr_r                <= addr;
      s1_addr_len_r            <= addr_len;
      {s1_top_r, s1_top_len_r} <= mask_code(top_mask);
      for (int q = 0; q < 4; q++) begin
        {s1_quad_r[q], s1_quad_len_r[q]} <= mask_code(quad_mask[q]);
      end
      for (int r = 0; r < 16; r++) begin
        {s1_pix_r[r], s1_pix_len_r[r]} <= mask_code(tok_r.core ? tok_r.map[r] : 4'b0000);
      end
      s1_hit_r     <= rhit;
      s1_hit_len_r <= rhit_len;
      s1_ctl_r     <= ctl;
      s1_ctl_len_r <= ctl_len;
    end
  end

  // ===========================================================================
  // Stage 2: quadrant strings
  // ===========================================================================
  logic                               s2_valid_r;
  logic                               s2_ready;
  logic                               s2_end_r;
  logic [ ADDR_W-1:0]                 s2_addr_r;
  logic [        5:0]                 s2_addr_len_r;
  logic [MCODE_W-1:0]                 s2_top_r;
  logic [        2:0]                 s2_top_len_r;
  logic [        3:0][    QUAD_W-1:0] s2_quad_r;
  logic [        3:0][           5:0] s2_quad_len_r;
  logic [        3:0][    QHIT_W-1:0] s2_qhit_r;
  logic [        3:0][QHIT_LEN_W-1:0] s2_qhit_len_r;
  logic [  CTL_W-1:0]                 s2_ctl_r;
  logic [        5:0]                 s2_ctl_len_r;

  logic [        3:0][    QUAD_W-1:0] quad;
  logic [        3:0][           5:0] quad_len;
  logic [        3:0][    QHIT_W-1:0] qhit;
  logic [        3:0][QHIT_LEN_W-1:0] qhit_len;

  assign s1_ready = !s2_valid_r || s2_ready;

  // Each string is the OR of its pieces shifted by the length of what follows.
  always_comb begin
    for (int q = 0; q < 4; q++) begin
      quad[q]     = '0;
      quad_len[q] = '0;
      qhit[q]     = '0;
      qhit_len[q] = '0;
      for (int k = 3; k >= 0; k--) begin
        quad[q]     = quad[q] | (QUAD_W'(s1_pix_r[4*q+k]) << quad_len[q]);
        quad_len[q] = quad_len[q] + 6'(s1_pix_len_r[4*q+k]);
        qhit[q]     = qhit[q] | (QHIT_W'(s1_hit_r[4*q+k]) << qhit_len[q]);
        qhit_len[q] = qhit_len[q] + QHIT_LEN_W'(s1_hit_len_r[4*q+k]);
      end
      quad[q]     = quad[q] | (QUAD_W'(s1_quad_r[q]) << quad_len[q]);
      quad_len[q] = quad_len[q] + 6'(s1_quad_len_r[q]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s2_valid_r <= 1'b0;
    end else if (s1_ready) begin
      s2_valid_r <= s1_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (s1_ready && s1_valid_r) begin
      s2_end_r      <= s1_end_r;
      s2_addr_r     <= s1_addr_r;
      s2_addr_len_r <= s1_addr_len_r;
      s2_top_r      <= s1_top_r;
      s2_top_len_r  <= s1_top_len_r;
      s2_quad_r     <= quad;
      s2_quad_len_r <= quad_len;
      s2_qhit_r     <= qhit;
      s2_qhit_len_r <= qhit_len;
      s2_ctl_r      <= s1_ctl_r;
      s2_ctl_len_r  <= s1_ctl_len_r;
    end
  end

  // ===========================================================================
  // Stage 3: tree string and hit string of the core
  // ===========================================================================
  logic                  s3_valid_r;
  logic                  s3_ready;
  logic                  s3_end_r;
  logic [    TREE_W-1:0] s3_tree_r;
  logic [           7:0] s3_tree_len_r;
  logic [    CHIT_W-1:0] s3_chit_r;
  logic [CHIT_LEN_W-1:0] s3_chit_len_r;
  logic [     CTL_W-1:0] s3_ctl_r;
  logic [           5:0] s3_ctl_len_r;

  logic [    TREE_W-1:0] tree;
  logic [           7:0] tree_len;
  logic [    CHIT_W-1:0] chit;
  logic [CHIT_LEN_W-1:0] chit_len;

  assign s2_ready = !s3_valid_r || s3_ready;

  always_comb begin
    tree     = '0;
    tree_len = '0;
    chit     = '0;
    chit_len = '0;
    for (int q = 3; q >= 0; q--) begin
      tree     = tree | (TREE_W'(s2_quad_r[q]) << tree_len);
      tree_len = tree_len + 8'(s2_quad_len_r[q]);
      chit     = chit | (CHIT_W'(s2_qhit_r[q]) << chit_len);
      chit_len = chit_len + CHIT_LEN_W'(s2_qhit_len_r[q]);
    end
    tree     = tree | (TREE_W'(s2_top_r) << tree_len);
    tree_len = tree_len + 8'(s2_top_len_r);
    tree     = tree | (TREE_W'(s2_addr_r) << tree_len);
    tree_len = tree_len + 8'(s2_addr_len_r);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s3_valid_r <= 1'b0;
    end else if (s2_ready) begin
      s3_valid_r <= s2_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (s2_ready && s2_valid_r) begin
      s3_end_r      <= s2_end_r;
      s3_tree_r     <= tree;
      s3_tree_len_r <= tree_len;
      s3_chit_r     <= chit;
      s3_chit_len_r <= chit_len;
      s3_ctl_r      <= s2_ctl_r;
      s3_ctl_len_r  <= s2_ctl_len_r;
    end
  end

  // ===========================================================================
  // Stage 4: record
  // ===========================================================================
  logic                 s4_valid_r;
  logic                 s4_done;
  logic                 s4_end_r;
  logic [    REC_W-1:0] s4_rec_r;
  logic [REC_LEN_W-1:0] s4_len_r;
  logic [    REC_W-1:0] rec;
  logic [REC_LEN_W-1:0] rec_len;
  logic [REC_LEN_W-1:0] tail_len;

  assign s3_ready = !s4_valid_r || s4_done;
  assign tail_len = REC_LEN_W'(s3_chit_len_r) + REC_LEN_W'(s3_ctl_len_r);
  assign rec      = (REC_W'(s3_tree_r) << tail_len)
                  | (REC_W'(s3_chit_r) << s3_ctl_len_r)
                  | REC_W'(s3_ctl_r);
  assign rec_len = tail_len + REC_LEN_W'(s3_tree_len_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s4_valid_r <= 1'b0;
    end else if (s3_ready) begin
      s4_valid_r <= s3_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (s3_ready && s3_valid_r) begin
      s4_end_r <= s3_end_r;
      s4_rec_r <= rec;
      s4_len_r <= rec_len;
    end
  end

  // ===========================================================================
  // Chunk packer
  // ===========================================================================
  erc_enc_pack #(
      .REC_W(REC_W)
  ) u_pack (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_rec      (s4_rec_r),
      .i_len      (s4_len_r),
      .i_event_end(s4_end_r),
      .i_valid    (s4_valid_r),
      .o_done     (s4_done),
      .o_chunk    (o_chunk),
      .o_valid    (o_valid),
      .i_ready    (i_ready)
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  a_hit_in_frame :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) in_fire && is_hit |-> frame_open_r);
  a_no_pixel_twice :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   in_fire && is_hit && same_core |-> (bank_map_r[region] & i_item.hitmap) == '0);
  a_hitmap_set :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   in_fire && is_hit |-> i_item.hitmap != '0);

  // Bins above FT_BITS bits are zero by the width of the build
  if (FT_BITS < FT_MAX) begin : g_ft_width
    for (genvar p = 0; p < PIX_PER_REGION; p++) begin : g_pixel
      a_ft_width :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
                       in_fire && is_hit |-> i_item.ft[FT_MAX*p+FT_BITS+:FT_MAX-FT_BITS] == '0);
    end
  end
  a_start_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   in_fire && (i_item.kind == ITEM_START) |-> !bank_valid_r && !frame_open_r);
  a_record_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   s3_valid_r |-> rec_len <= REC_LEN_W'(REC_W) && s3_tree_len_r <= 8'(TREE_W));

  // The length sums are checked without wrap, so that no field of the
  // longest core record overflows into the next
  a_record_no_wrap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   s3_valid_r |-> int'(s3_tree_len_r) + int'(s3_chit_len_r) + int'(s3_ctl_len_r)
                                  <= REC_W);
  a_hit_string_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   s2_valid_r |-> int'(s2_qhit_len_r[0]) + int'(s2_qhit_len_r[1])
                                  + int'(s2_qhit_len_r[2]) + int'(s2_qhit_len_r[3]) <= CHIT_W);
  a_ctl_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   tok_valid_r |-> ctl_len <= 6'(CTL_W) && addr_len <= 6'(CORE_ADDR_MAX));
  a_core_ctl_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   tok_valid_r && tok_r.core |-> ctl_len <= 6'(CORE_CTL_MAX));
  a_tree_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   s3_valid_r |-> s3_tree_len_r <= 8'(CORE_ADDR_MAX + TREE_MAX_LEN));

  if (FT_BITS == 0) begin : g_no_ft_checks
    a_no_options :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) tok_valid_r |-> !tok_r.ft_en);
  end
  a_in_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_valid && !o_ready |=> i_valid && $stable(
      i_item
  ));

  // A STREAM frame of more than one sort group may revisit a core, and its
  // end item carries no hit count.
  if (STREAM) begin : g_stream_checks
    a_no_frame_item :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     i_valid |-> i_item.kind != ITEM_FRAME);
  end else begin : g_trig_checks
    logic [EV_CNT_W-1:0] ev_hits_r;
    logic                hits_check_r;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        ev_hits_r <= '0;
      end else if (in_fire && (i_item.kind == ITEM_START)) begin
        ev_hits_r <= '0;
      end else if (in_fire && is_hit) begin
        ev_hits_r <= ev_hits_r + EV_CNT_W'(popcount4(i_item.hitmap));
      end
    end

    assign hits_check_r = in_fire && (i_item.kind == ITEM_END);

    a_end_hits :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     hits_check_r |-> i_item.hits == ev_hits_r);
    a_core_order :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     make_tok && bank_valid_r |->
                     {bank_ccol_r, 1'b0, bank_crow_r} >= {prev_ccol_r, prev_crow_p1_r});
  end
`endif

endmodule
