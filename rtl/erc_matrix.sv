// =============================================================================
// erc_matrix.sv : cores, DC buses, status chains and feet
// =============================================================================

module erc_matrix
  import erc_pkg::*;
#(
  parameter  int unsigned N_CCOL  = 1,
  parameter  int unsigned N_CROW  = 1,
  parameter  bit          STREAM  = 1'b0,
  parameter  int unsigned FT_BITS = FT_MAX,
  localparam int unsigned N_DC    = DC_PER_CORE * N_CCOL,
  localparam int unsigned N_PROW  = CORE_PIX * N_CROW,
  localparam int unsigned N_PCOL  = CORE_PIX * N_CCOL
) (
  input  logic                                               i_clk,
  input  logic      [N_CCOL-1:0]                             i_rst_n,
  input  logic                                               i_rst_root_n,
  input  logic      [N_PROW-1:0][    N_PCOL-1:0]             i_disc,
  input  logic      [N_PROW-1:0][    N_PCOL-1:0][FT_MAX-1:0] i_ft,
  output logic      [N_PROW-1:0][    N_PCOL-1:0]             o_inj,
  input  logic      [N_CCOL-1:0][      TS_W-1:0]             i_ts_seed,
  input  bcast_t    [N_CCOL-1:0]                             i_bcast,
  input  pcfg_req_t [N_CCOL-1:0]                             i_pcfg,
  input  logic      [  N_DC-1:0][EOC_FREE_W-1:0]             i_eoc_free,
  output dc_foot_t  [  N_DC-1:0]                             o_foot,
  output pcfg_rsp_t                                          o_pcfg_rsp
);

  localparam int unsigned SEGMENTS = 3;
  localparam int unsigned TS_DELAY = STATUS_LAT - 1;

  typedef struct packed {
    logic [DC_CNT_W-1:0] accepted;
    logic [DC_CNT_W-1:0] drop_full;
    logic [DC_CNT_W-1:0] drop_alias;
    logic [DC_CNT_W-1:0] drop_purge;
    logic [DC_CNT_W-1:0] drop_flush;
  } dc_sum_t;

  typedef struct packed {
    logic             valid;
    logic [ROW_W-1:0] row;
    flag_kind_e       kind;
  } dc_flag_t;

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------
  function automatic int unsigned segment_of(input int unsigned crow);
    return (crow * SEGMENTS) / N_CROW;
  endfunction

  function automatic dc_sum_t widen(input core_st_t st);
    dc_sum_t sum;
    sum.accepted   = DC_CNT_W'(st.accepted);
    sum.drop_full  = DC_CNT_W'(st.drop_full);
    sum.drop_alias = DC_CNT_W'(st.drop_alias);
    sum.drop_purge = DC_CNT_W'(st.drop_purge);
    sum.drop_flush = DC_CNT_W'(st.drop_flush);
    return sum;
  endfunction

  function automatic dc_sum_t add_sum(input dc_sum_t a, input dc_sum_t b);
    dc_sum_t sum;
    sum.accepted   = a.accepted + b.accepted;
    sum.drop_full  = a.drop_full + b.drop_full;
    sum.drop_alias = a.drop_alias + b.drop_alias;
    sum.drop_purge = a.drop_purge + b.drop_purge;
    sum.drop_flush = a.drop_flush + b.drop_flush;
    return sum;
  endfunction

  // ---------------------------------------------------------------------------
  // Edge registers, one set per core column
  // ---------------------------------------------------------------------------
  // Every clk_per value the matrix reads is taken into clk_bx at the foot of
  // each core column and only then fanned out up that column, so the
  // crossings are flop to flop and no clk_bx net spans the matrix. Keep goes
  // on each process, because columns that share a repeater would be merged
  // otherwise. The broadcast register is loaded in reset as well, so the feet
  // see the sweeps and flushes that run while the matrix is in reset.
  bcast_t    [N_CCOL-1:0]                         bcast_r;
  pcfg_req_t [N_CCOL-1:0]                         pcfg_r;
  logic      [N_CCOL-1:0][    TS_W-1:0]           ts_r;
  logic      [N_CCOL-1:0][TS_DELAY-1:0][TS_W-1:0] ts_delay_r;

  for (genvar ccol = 0; ccol < N_CCOL; ccol++) begin : g_edge
    (* keep *)
    always_ff @(posedge i_clk) begin
      bcast_r[ccol] <= i_bcast[ccol];
    end

    (* keep *)
    always_ff @(posedge i_clk) begin
      if (!i_rst_n[ccol]) begin
        pcfg_r[ccol] <= '0;
      end else begin
        pcfg_r[ccol] <= i_pcfg[ccol];
      end
    end

    // While the column is in reset its timestamp is loaded from the
    // periphery, so the crossing count and every BCID run on unbroken
    // through a matrix reset. The seed holds the next crossing's count.
    (* keep *)
    always_ff @(posedge i_clk) begin
      if (!i_rst_n[ccol]) begin
        ts_r[ccol] <= i_ts_seed[ccol];
      end else begin
        ts_r[ccol] <= ts_r[ccol] + 1'b1;
      end
    end

    // Timestamp delay for the status word
    (* keep *)
    always_ff @(posedge i_clk) begin
      ts_delay_r[ccol] <= {ts_delay_r[ccol][TS_DELAY-2:0], ts_r[ccol]};
    end
  end

  // ---------------------------------------------------------------------------
  // Per-core signals
  // ---------------------------------------------------------------------------
  logic      [N_CCOL-1:0][N_CROW-1:0][REGIONS_PER_CORE-1:0]             core_req;
  logic      [N_CCOL-1:0][N_CROW-1:0][REGIONS_PER_CORE-1:0]             core_gnt;
  logic      [N_CCOL-1:0][N_CROW-1:0][REGIONS_PER_CORE-1:0][CORE_WORD_W-1:0] core_word;
  logic      [N_CCOL-1:0][N_CROW-1:0][REGIONS_PER_CORE-1:0]             core_hot;
  logic      [N_CCOL-1:0][N_CROW-1:0][REGIONS_PER_CORE-1:0]             core_stuck;
  core_st_t  [N_CCOL-1:0][N_CROW-1:0][     DC_PER_CORE-1:0]             core_st;
  pcfg_rsp_t [N_CCOL-1:0][N_CROW-1:0][     DC_PER_CORE-1:0]             core_rsp;

  // ---------------------------------------------------------------------------
  // Per-DC chains, index 0 at the foot
  // ---------------------------------------------------------------------------
  // The chains are split into one variable per link for Verilator. Kept whole,
  // each reads itself, so the simulator settles every column in a loop.
  logic      [  N_DC-1:0]                                               bus_en;
  logic      [  N_DC-1:0][  N_CROW:0]                                   req_chain  /*verilator split_var*/;
  logic      [  N_DC-1:0][  N_CROW:0]                                   ahead_chain  /*verilator split_var*/;
  bus_word_t [  N_DC-1:0][  N_CROW:0]                                   bus_chain  /*verilator split_var*/;

  // ---------------------------------------------------------------------------
  // Cores and bus slices
  // ---------------------------------------------------------------------------
  for (genvar ccol = 0; ccol < N_CCOL; ccol++) begin : g_ccol
    for (genvar crow = 0; crow < N_CROW; crow++) begin : g_crow
      logic [CORE_PIX-1:0][CORE_PIX-1:0] disc;
      logic [CORE_PIX-1:0][CORE_PIX-1:0][FT_MAX-1:0] ft;
      logic [CORE_PIX-1:0][CORE_PIX-1:0] inj;

      for (genvar prow = 0; prow < CORE_PIX; prow++) begin : g_prow
        for (genvar pcol = 0; pcol < CORE_PIX; pcol++) begin : g_pcol
          assign disc[prow][pcol] = i_disc[CORE_PIX*crow+prow][CORE_PIX*ccol+pcol];
          assign ft[prow][pcol] = i_ft[CORE_PIX*crow+prow][CORE_PIX*ccol+pcol];
          assign o_inj[CORE_PIX*crow+prow][CORE_PIX*ccol+pcol] = inj[prow][pcol];
        end
      end

      erc_core #(
        .STREAM (STREAM),
        .FT_BITS(FT_BITS)
      ) u_core (
        .i_clk     (i_clk),
        .i_rst_n   (i_rst_n[ccol]),
        .i_ccol    (CCOL_W'(ccol)),
        .i_crow    (CROW_W'(crow)),
        .i_disc    (disc),
        .i_ft      (ft),
        .o_inj     (inj),
        .i_ts      (ts_r[ccol]),
        .i_bcast   (bcast_r[ccol]),
        .i_pcfg    (pcfg_r[ccol]),
        .o_pcfg_rsp(core_rsp[ccol][crow]),
        .o_req     (core_req[ccol][crow]),
        .i_gnt     (core_gnt[ccol][crow]),
        .o_word    (core_word[ccol][crow]),
        .o_st      (core_st[ccol][crow]),
        .o_hot     (core_hot[ccol][crow]),
        .o_stuck   (core_stuck[ccol][crow])
      );

      for (genvar dcs = 0; dcs < DC_PER_CORE; dcs++) begin : g_slice
        localparam int unsigned DC = DC_PER_CORE * ccol + dcs;

        erc_core_bus #(
          .STREAM (STREAM),
          .FT_BITS(FT_BITS)
        ) u_bus (
          .i_clk        (i_clk),
          .i_rst_n      (i_rst_n[ccol]),
          .i_crow       (CROW_W'(crow)),
          .i_en         (bus_en[DC]),
          .i_req_below  (req_chain[DC][crow]),
          .o_req_below  (req_chain[DC][crow+1]),
          .i_req_any    (req_chain[DC][N_CROW]),
          .i_ahead_below(ahead_chain[DC][crow]),
          .o_ahead_below(ahead_chain[DC][crow+1]),
          .i_ahead_any  (ahead_chain[DC][N_CROW]),
          .i_req        (core_req[ccol][crow][ROWS_PER_CORE*dcs+:ROWS_PER_CORE]),
          .i_word       (core_word[ccol][crow][ROWS_PER_CORE*dcs+:ROWS_PER_CORE]),
          .o_gnt        (core_gnt[ccol][crow][ROWS_PER_CORE*dcs+:ROWS_PER_CORE]),
          .i_bus        (bus_chain[DC][crow+1]),
          .o_bus        (bus_chain[DC][crow])
        );
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Chain ends
  // ---------------------------------------------------------------------------
  for (genvar dc = 0; dc < N_DC; dc++) begin : g_chain_end
    assign req_chain[dc][0]      = 1'b0;
    assign ahead_chain[dc][0]    = 1'b0;
    assign bus_chain[dc][N_CROW] = '0;
  end

  // ---------------------------------------------------------------------------
  // Status chains and feet
  // ---------------------------------------------------------------------------
  for (genvar dc = 0; dc < N_DC; dc++) begin : g_dc
    localparam int unsigned CCOL = dc / DC_PER_CORE;
    localparam int unsigned DCS = dc % DC_PER_CORE;

    dc_sum_t   [SEGMENTS-1:0] seg_sum;
    dc_flag_t  [SEGMENTS-1:0] seg_flag;
    dc_sum_t   [SEGMENTS-1:0] seg_sum_r;
    dc_flag_t  [SEGMENTS-1:0] seg_flag_r;
    dc_sum_t                  upper_sum_r;
    dc_flag_t                 upper_flag_r;
    dc_sum_t                  lower_sum_r;
    dc_flag_t                 lower_flag_r;
    dc_sum_t                  column_sum_r;
    dc_flag_t                 column_flag_r;
    pcfg_rsp_t                cfg_rsp;
    logic                     done;
    logic                     done_rst;
    dc_foot_t                 foot_r;

    // Segment sums and lowest flag
    always_comb begin
      seg_sum  = '0;
      seg_flag = '0;
      for (int crow = N_CROW - 1; crow >= 0; crow--) begin
        seg_sum[segment_of(crow)] =
            add_sum(seg_sum[segment_of(crow)], widen(core_st[CCOL][crow][DCS]));
        for (int rr = ROWS_PER_CORE - 1; rr >= 0; rr--) begin
          if (core_hot[CCOL][crow][ROWS_PER_CORE*DCS+rr]
              || core_stuck[CCOL][crow][ROWS_PER_CORE*DCS+rr]) begin
            seg_flag[segment_of(crow)].valid = 1'b1;
            seg_flag[segment_of(crow)].row = ROW_W'(ROWS_PER_CORE * crow + rr);
            seg_flag[segment_of(
              crow
            )].kind = flag_kind_e'({
              core_stuck[CCOL][crow][ROWS_PER_CORE*DCS+rr],
              core_hot[CCOL][crow][ROWS_PER_CORE*DCS+rr]
            });
          end
        end
      end
    end

    // Readback, lowest responding core row
    always_comb begin
      cfg_rsp = '0;
      for (int crow = N_CROW - 1; crow >= 0; crow--) begin
        if (core_rsp[CCOL][crow][DCS].valid) begin
          cfg_rsp = core_rsp[CCOL][crow][DCS];
        end
      end
    end

    // Pipeline down the column
    always_ff @(posedge i_clk) begin
      if (!i_rst_n[CCOL]) begin
        seg_sum_r     <= '0;
        seg_flag_r    <= '0;
        upper_sum_r   <= '0;
        upper_flag_r  <= '0;
        lower_sum_r   <= '0;
        lower_flag_r  <= '0;
        column_sum_r  <= '0;
        column_flag_r <= '0;
      end else begin
        seg_sum_r    <= seg_sum;
        seg_flag_r   <= seg_flag;

        upper_sum_r  <= add_sum(seg_sum_r[2], seg_sum_r[1]);
        upper_flag_r <= seg_flag_r[1].valid ? seg_flag_r[1] : seg_flag_r[2];
        lower_sum_r  <= seg_sum_r[0];
        lower_flag_r <= seg_flag_r[0];

        column_sum_r  <= add_sum(upper_sum_r, lower_sum_r);
        column_flag_r <= lower_flag_r.valid ? lower_flag_r : upper_flag_r;
      end
    end

    // A flush frees every entry, so the DC is done as well. The sequence
    // number is taken from the broadcast the regions requested under, so a
    // done is never credited to a later sweep. In reset only a sweep that the
    // broadcast carries is done, because between sweeps sw_seq already names
    // the next one. The periphery reset broadcast carries flush_all and
    // sw_seq 0, so old sequence numbers do not survive it.
    assign done = bcast_r[CCOL].trig.sw_abort || bcast_r[CCOL].trig.flush_all
                  || (bcast_r[CCOL].trig.sw_en && !req_chain[dc][N_CROW]);
    assign done_rst = bcast_r[CCOL].trig.sw_abort || bcast_r[CCOL].trig.flush_all
                      || bcast_r[CCOL].trig.sw_en;

    // Foot register. The status timestamp runs on through a matrix reset,
    // because the timestamp is loaded from the crossing count then, and a
    // status word with timestamp 0 would name a wrong crossing to the guard.
    always_ff @(posedge i_clk) begin
      if (!i_rst_n[CCOL]) begin
        foot_r           <= '0;
        foot_r.done_seq  <= done_rst ? bcast_r[CCOL].trig.sw_seq : foot_r.done_seq;
        foot_r.status.ts <= ts_delay_r[CCOL][TS_DELAY-1];
      end else begin
        foot_r.word              <= bus_chain[dc][0];
        foot_r.done_seq          <= done ? bcast_r[CCOL].trig.sw_seq : foot_r.done_seq;
        foot_r.status.ts         <= ts_delay_r[CCOL][TS_DELAY-1];
        foot_r.status.accepted   <= column_sum_r.accepted;
        foot_r.status.drop_full  <= column_sum_r.drop_full;
        foot_r.status.drop_alias <= column_sum_r.drop_alias;
        foot_r.status.drop_purge <= column_sum_r.drop_purge;
        foot_r.status.drop_flush <= column_sum_r.drop_flush;
        foot_r.status.flag_valid <= column_flag_r.valid;
        foot_r.status.flag_row   <= column_flag_r.row;
        foot_r.status.flag_kind  <= column_flag_r.kind;
        foot_r.cfg_rsp           <= cfg_rsp;
      end
    end

    // Credit
    // free_r is the buffer's free count taken at the strobe of the last
    // crossing. It does not yet know the word on the foot, sampled at that
    // strobe, nor the word loaded since, so both are subtracted.
    logic [EOC_FREE_W-1:0] free_r;
    logic                  sent_r;
    logic [           1:0] in_flight;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n[CCOL]) begin
        free_r <= '0;
        sent_r <= 1'b0;
      end else begin
        free_r <= i_eoc_free[dc];
        sent_r <= foot_r.word.valid;
      end
    end

    assign in_flight  = 2'(foot_r.word.valid) + 2'(sent_r);
    assign bus_en[dc] = (free_r > EOC_FREE_W'(in_flight)) && !bcast_r[CCOL].trig.sw_abort;

    assign o_foot[dc] = foot_r;

    // -------------------------------------------------------------------------
    // Assertions
    // -------------------------------------------------------------------------
`ifndef SYNTHESIS
    localparam int unsigned DC_ROWS = N_CROW * ROWS_PER_CORE;

    logic [DC_ROWS-1:0]          dc_req;
    logic [DC_ROWS-1:0]          dc_gnt;
    logic [DC_ROWS-1:0][ROW_W:0] wait_r;
    logic [DC_ROWS-1:0][ROW_W:0] wait_cnt;

    for (genvar crow = 0; crow < N_CROW; crow++) begin : g_sva_row
      assign dc_req[ROWS_PER_CORE*crow+:ROWS_PER_CORE] =
        core_req[CCOL][crow][ROWS_PER_CORE*DCS+:ROWS_PER_CORE];
      assign dc_gnt[ROWS_PER_CORE*crow+:ROWS_PER_CORE] =
        core_gnt[CCOL][crow][ROWS_PER_CORE*DCS+:ROWS_PER_CORE];
    end

    // A region waits only in cycles in which the bus may grant.
    always_ff @(posedge i_clk) begin
      if (!i_rst_n[CCOL]) begin
        wait_r <= '0;
      end else begin
        for (int row = 0; row < DC_ROWS; row++) begin
          if (dc_gnt[row] || !dc_req[row]) begin
            wait_r[row] <= '0;
          end else if (bus_en[dc]) begin
            wait_r[row] <= wait_cnt[row] + 1'b1;
          end else begin
            wait_r[row] <= wait_cnt[row];
          end
        end
      end
    end

    if (STREAM) begin : g_sva_stream
      // Continuous grant bound: one turn of every other core row between two
      // turns of a slice, and at most ROWS_PER_CORE turns of the slice.
      localparam int unsigned BOUND = ROWS_PER_CORE * N_CROW;

      assign wait_cnt = wait_r;

      for (genvar row = 0; row < DC_ROWS; row++) begin : g_sva_bound
        a_grant_bound_stream :
        assert property (@(posedge i_clk) disable iff (!i_rst_n[CCOL])
          (dc_req[row] && bus_en[dc]) |-> (wait_cnt[row] < (ROW_W + 1)'(BOUND)));
      end
    end else begin : g_sva_trig
      // Sweep grant bound: the requests of the sw_start crossing are counted.
      logic [ROW_W:0] start_reqs_r;
      logic [ROW_W:0] start_reqs;

      always_comb begin
        start_reqs = start_reqs_r;
        wait_cnt   = wait_r;
        if (bcast_r[CCOL].trig.sw_start) begin
          start_reqs = (ROW_W + 1)'($countones(dc_req));
          wait_cnt   = '0;
        end
      end

      always_ff @(posedge i_clk) begin
        if (!i_rst_n[CCOL]) begin
          start_reqs_r <= '0;
        end else begin
          start_reqs_r <= start_reqs;
        end
      end

      for (genvar row = 0; row < DC_ROWS; row++) begin : g_sva_bound
        a_grant_bound :
        assert property (@(posedge i_clk) disable iff (!i_rst_n[CCOL])
          (dc_req[row] && bus_en[dc]) |-> (wait_cnt[row] < start_reqs));
      end
    end

    a_one_grant :
    assert property (@(posedge i_clk) disable iff (!i_rst_n[CCOL]) $onehot0(dc_gnt));

    a_grant_when_enabled :
    assert property (@(posedge i_clk) disable iff (!i_rst_n[CCOL]) (dc_gnt != '0) |-> bus_en[dc]);

    a_work_conserving :
    assert property (@(posedge i_clk) disable iff (!i_rst_n[CCOL])
      (bus_en[dc] && (dc_req != '0)) |-> (dc_gnt != '0));

    a_done_after_word :
    assert property (@(posedge i_clk) disable iff (!i_rst_n[CCOL]) done |-> !bus_chain[dc][0].valid);

    // A code shows only for a pixel of a valid word's hit map.
    for (genvar p = 0; p < PIX_PER_REGION; p++) begin : g_sva_ft
      a_foot_ft_in_map :
      assert property (@(posedge i_clk) disable iff (!i_rst_n[CCOL])
        !(bus_chain[dc][0].valid && bus_chain[dc][0].hitmap[p])
        |-> bus_chain[dc][0].ft[p*FT_MAX+:FT_MAX] == '0);
    end
`endif
  end

  // ---------------------------------------------------------------------------
  // Readback at the matrix root
  // ---------------------------------------------------------------------------
  // A read addresses one DC, so at most one foot holds a response. The
  // response is joined in clk_bx and registered here, so the periphery
  // samples one flop.
  pcfg_rsp_t pcfg_rsp_any;
  pcfg_rsp_t pcfg_rsp_r;

  always_comb begin
    pcfg_rsp_any = '0;
    for (int dc = 0; dc < N_DC; dc++) begin
      pcfg_rsp_any = pcfg_rsp_any | o_foot[dc].cfg_rsp;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_root_n) begin
      pcfg_rsp_r <= '0;
    end else begin
      pcfg_rsp_r <= pcfg_rsp_any;
    end
  end

  assign o_pcfg_rsp = pcfg_rsp_r;

`ifndef SYNTHESIS
  logic [N_DC-1:0] foot_rsp_valid;

  for (genvar dc = 0; dc < N_DC; dc++) begin : g_rsp_valid
    assign foot_rsp_valid[dc] = o_foot[dc].cfg_rsp.valid;
  end

  a_one_response :
  assert property (@(posedge i_clk) disable iff (!i_rst_root_n) $onehot0(foot_rsp_valid));

  // Every column decodes the same broadcast, request and timestamp
  a_copies_agree :
  assert property (@(posedge i_clk) disable iff (!i_rst_root_n)
    (bcast_r == {N_CCOL{bcast_r[0]}}) && (pcfg_r == {N_CCOL{pcfg_r[0]}})
    && (ts_r == {N_CCOL{ts_r[0]}}));
`endif

endmodule
