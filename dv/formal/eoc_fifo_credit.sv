// =============================================================================
// eoc_fifo_credit.sv : STREAM end-of-column FIFO under the foot credit
// =============================================================================

module eoc_fifo_credit
  import erc_pkg::*;
#(
  parameter int unsigned DEPTH = EOC_DEPTH
) (
  input logic i_clk,
  input logic i_rst_n,
  input logic i_mat_rst_n,
  input logic i_req,
  input logic i_restart,
  input logic i_ready
);

  // Product crossing of ten clk_per cycles, with the strobe in the third
  // cycle after the shared edge as erc_tbase gives it.
  localparam int unsigned PERIOD = 10;
  localparam int unsigned STB_PHASE = 2;
  localparam int unsigned PHASE_W = $clog2(PERIOD);
  localparam int unsigned SUM_W = EOC_FREE_W + 2;

  logic init_r = 1'b1;

  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
  end

  // ---------------------------------------------------------------------------
  // Crossing phase and strobe
  // ---------------------------------------------------------------------------
  // clk_bx never stops, so the phase runs through every reset. Strobes stop
  // with a periphery reset and resume at a crossing chosen by i_restart,
  // which covers every delay of the strobe toggle after the release.
  logic [PHASE_W-1:0] phase_r;
  logic               bx_edge;
  logic               stb_on_r;
  logic               bx_stb;

  assign bx_edge = (phase_r == PHASE_W'(PERIOD - 1));
  assign bx_stb  = stb_on_r && (phase_r == PHASE_W'(STB_PHASE));

  always_ff @(posedge i_clk) begin
    if (init_r) begin
      phase_r <= '0;
    end else if (bx_edge) begin
      phase_r <= '0;
    end else begin
      phase_r <= phase_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (init_r || !i_rst_n) begin
      stb_on_r <= 1'b0;
    end else if (bx_edge && i_restart) begin
      stb_on_r <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Foot of the DC
  // ---------------------------------------------------------------------------
  // Flushes and aborts of the matrix only take grants away, so any request
  // is allowed.
  logic [EOC_FREE_W-1:0] free;
  logic [EOC_FREE_W-1:0] free_edge_r;
  logic                  sent_r;
  logic                  foot_valid_r;
  bus_word_t             word;

  foot_credit u_foot (
    .i_clk      (i_clk),
    .i_clear    (init_r),
    .i_edge     (bx_edge),
    .i_rst_n    (i_mat_rst_n),
    .i_req      (i_req),
    .i_free     (free),
    .o_free_edge(free_edge_r),
    .o_sent     (sent_r),
    .o_valid    (foot_valid_r)
  );

  // Word contents do not reach the credit. The timestamp is one crossing
  // old, which keeps the FIFO's age check quiet.
  always_comb begin
    word       = '0;
    word.valid = foot_valid_r;
    word.ts    = '1;
  end

  // ---------------------------------------------------------------------------
  // FIFO
  // ---------------------------------------------------------------------------
  /* verilator lint_off UNUSEDSIGNAL */
  str_item_t item;
  /* verilator lint_on UNUSEDSIGNAL */
  logic      valid;
  logic      ovf;

  erc_eoc_fifo #(
    .DEPTH(DEPTH)
  ) u_fifo (
    .i_clk     (i_clk),
    .i_rst_n   (i_rst_n && !init_r),
    .i_bx_stb  (bx_stb),
    .i_bx_count('0),
    .i_word    (word),
    .o_free    (free),
    .o_item    (item),
    .o_valid   (valid),
    .i_ready   (i_ready),
    .o_ovf     (ovf)
  );

  // ---------------------------------------------------------------------------
  // Properties and induction invariants
  // ---------------------------------------------------------------------------
`ifdef FORMAL
  localparam int unsigned ADDR_W = $clog2(DEPTH);

  logic [SUM_W-1:0] occ;
  logic [SUM_W-1:0] pending;
  logic [SUM_W-1:0] reserved;

  // Words held by the FIFO, being written, or on the foot awaiting the strobe
  assign occ      = SUM_W'(u_fifo.u_buf.occ_r);
  assign pending  = SUM_W'(stb_on_r && foot_valid_r && (phase_r <= PHASE_W'(STB_PHASE)));
  assign reserved = occ + SUM_W'(u_fifo.sample_valid_r) + pending;

  always_comb begin
    if (init_r) begin
      assume (!i_rst_n);
    end
  end

  always_comb begin
    if (!init_r) begin
      // No word ever meets a full FIFO, so the overflow pulse never rises
      assert (!(u_fifo.sample_valid_r && u_fifo.full));
      assert (!ovf);

      // Buffer pointers and counts
      assert (u_fifo.u_buf.occ_r ==
              u_fifo.u_buf.ram_cnt_r + u_fifo.u_buf.rd_pend_r + u_fifo.u_buf.out_cnt_r);
      assert (u_fifo.u_buf.out_cnt_r + u_fifo.u_buf.rd_pend_r <= 2);
      assert (u_fifo.u_buf.ram_cnt_r <= DEPTH);
      assert (u_fifo.u_buf.occ_r <= DEPTH);
      assert (ADDR_W'(u_fifo.u_buf.wr_ptr_r - u_fifo.u_buf.rd_ptr_r) ==
              ADDR_W'(u_fifo.u_buf.ram_cnt_r));

      // Phase and sample in step with the crossing
      assert (phase_r < PHASE_W'(PERIOD));
      if (u_fifo.sample_valid_r) begin
        assert (stb_on_r && foot_valid_r && phase_r == PHASE_W'(STB_PHASE + 1));
      end

      // A FIFO without strobes since its reset is empty and offers nothing
      if (!stb_on_r) begin
        assert (occ == '0);
        assert (!u_fifo.sample_valid_r);
        assert (u_fifo.free_r == '0);
      end

      // Credit: what the FIFO holds and what is on its way never exceeds the
      // depth, and the foot's count leaves room for the words it has not seen
      assert (u_fifo.free_r <= EOC_FREE_W'(DEPTH));
      assert (free_edge_r <= EOC_FREE_W'(DEPTH));
      assert (reserved <= SUM_W'(DEPTH));
      assert (reserved + SUM_W'(free_edge_r) <=
              SUM_W'(DEPTH) + SUM_W'(sent_r) + SUM_W'(foot_valid_r));
      if (stb_on_r && phase_r > PHASE_W'(STB_PHASE)) begin
        assert (occ + SUM_W'(u_fifo.sample_valid_r) + SUM_W'(u_fifo.free_r) <=
                SUM_W'(DEPTH) + SUM_W'(foot_valid_r));
      end
    end
  end

`ifdef REACH
  // The FIFO fills behind a stalled reader, so the credit proof is not
  // vacuous.
  always_comb begin
    if (!init_r) begin
      cover (u_fifo.full);
    end
  end
`endif
`endif

endmodule
