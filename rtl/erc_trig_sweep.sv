// =============================================================================
// erc_trig_sweep.sv : sweep sequencer of the trigger table
// =============================================================================

module erc_trig_sweep
  import erc_pkg::*;
#(
  parameter  int unsigned N_DC     = 4,
  parameter  int unsigned TAG_BITS = 6,
  localparam int unsigned PTR_W    = TAG_BITS + 1
) (
  input  logic                               i_clk,
  input  logic                               i_rst_n,
  input  logic                               i_bx_stb,
  input  logic        [PTR_W-1:0]            i_dec_ptr,
  input  logic        [ TS_W-1:0]            i_key,
  input  logic        [WIN_W-1:0]            i_win,
  input  logic                               i_drain,
  input  logic        [ N_DC-1:0][SEQ_W-1:0] i_dc_done_seq,
  input  logic                               i_abort,
  input  logic        [SEQ_W-1:0]            i_abort_seq,
  output logic        [PTR_W-1:0]            o_ptr,
  output sweep_desc_t                        o_sweep,
  output logic                               o_sw_start,
  output logic                               o_sw_en,
  output logic                               o_sw_abort,
  output logic                               o_purge,
  output logic        [ TS_W-1:0]            o_sw_key,
  output logic        [SEQ_W-1:0]            o_sw_seq
);

  localparam int unsigned GROUP = 16;
  localparam int unsigned N_GRP = (N_DC + GROUP - 1) / GROUP;

  typedef enum logic [2:0] {
    S_IDLE  = 3'd0,
    S_ISSUE = 3'd1,
    S_ARM   = 3'd2,
    S_RUN   = 3'd3,
    S_ABORT = 3'd4,
    S_WAIT  = 3'd5,
    S_NEXT  = 3'd6
  } state_e;

  // ---------------------------------------------------------------------------
  // Done reduction
  // ---------------------------------------------------------------------------
  // Every level carries the sequence number it compared against, so a result
  // left over from the previous sweep is never taken for the new one.
  logic [      SEQ_W-1:0] seq_r;
  logic [       N_DC-1:0] dc_eq_r;
  logic [      N_GRP-1:0] grp_eq_r;
  logic                   all_eq_r;
  logic [      SEQ_W-1:0] seq_l1_r;
  logic [      SEQ_W-1:0] seq_l2_r;
  logic [      SEQ_W-1:0] seq_l3_r;
  logic [N_GRP*GROUP-1:0] dc_eq_pad;
  logic                   done;

  assign dc_eq_pad = {{(N_GRP * GROUP - N_DC) {1'b1}}, dc_eq_r};

  always_ff @(posedge i_clk) begin
    for (int d = 0; d < N_DC; d++) begin
      dc_eq_r[d] <= (i_dc_done_seq[d] == seq_r);
    end
    for (int g = 0; g < N_GRP; g++) begin
      grp_eq_r[g] <= &dc_eq_pad[g*GROUP+:GROUP];
    end
    all_eq_r <= &grp_eq_r;
    seq_l1_r <= seq_r;
    seq_l2_r <= seq_l1_r;
    seq_l3_r <= seq_l2_r;
  end

  assign done = all_eq_r && (seq_l3_r == seq_r);

  // ---------------------------------------------------------------------------
  // Sequencer
  // ---------------------------------------------------------------------------
  state_e             state_r;
  state_e             state_nxt;
  logic   [PTR_W-1:0] ptr_r;
  logic   [ TS_W-1:0] key_r;
  logic   [WIN_W-1:0] win_r;
  logic   [WIN_W-1:0] idx_r;
  logic               drain_r;
  logic               tag_abort_r;
  logic               replace_r;
  logic               abort_hit;
  logic               start_r;

  assign abort_hit = i_abort && (i_abort_seq == seq_r) && ((state_r == S_ARM) || (state_r == S_RUN));

  always_comb begin
    state_nxt = state_r;
    unique case (state_r)
      S_IDLE: begin
        if (ptr_r != i_dec_ptr) begin
          state_nxt = S_ISSUE;
        end
      end
      S_ISSUE: state_nxt = S_ARM;
      S_ARM: begin
        if (i_bx_stb) begin
          state_nxt = (replace_r || abort_hit) ? S_WAIT : S_RUN;
        end
      end
      S_RUN: begin
        if (abort_hit) begin
          state_nxt = S_ABORT;
        end else if (done) begin
          state_nxt = S_NEXT;
        end
      end
      S_ABORT: begin
        if (i_bx_stb) begin
          state_nxt = S_WAIT;
        end
      end
      S_WAIT: begin
        if (done) begin
          state_nxt = S_NEXT;
        end
      end
      S_NEXT:  state_nxt = ((idx_r + 1'b1) == win_r) ? S_IDLE : S_ISSUE;
      default: state_nxt = S_IDLE;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r     <= S_IDLE;
      ptr_r       <= '0;
      seq_r       <= SEQ_W'(1);
      key_r       <= '0;
      win_r       <= WIN_W'(1);
      idx_r       <= '0;
      drain_r     <= 1'b0;
      tag_abort_r <= 1'b0;
      replace_r   <= 1'b0;
      start_r     <= 1'b0;
    end else begin
      state_r <= state_nxt;
      start_r <= (state_r == S_ISSUE);

      // new tag
      if ((state_r == S_IDLE) && (state_nxt == S_ISSUE)) begin
        key_r       <= i_key;
        win_r       <= i_win;
        drain_r     <= i_drain;
        idx_r       <= '0;
        tag_abort_r <= 1'b0;
      end

      if (state_r == S_ISSUE) begin
        replace_r <= tag_abort_r;
      end

      if (abort_hit) begin
        tag_abort_r <= 1'b1;
        replace_r   <= 1'b1;
      end

      // next sweep
      if (state_r == S_NEXT) begin
        seq_r <= seq_r + 1'b1;
        if (state_nxt == S_IDLE) begin
          ptr_r <= ptr_r + 1'b1;
        end else begin
          idx_r <= idx_r + 1'b1;
          key_r <= key_r + 1'b1;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  always_comb begin
    o_sweep       = '0;
    o_sweep.start = start_r;
    o_sweep.seq   = seq_r;
    o_sweep.tag   = TAG_W'(ptr_r[TAG_BITS-1:0]);
    o_sweep.first = (idx_r == '0);
    o_sweep.drain = drain_r;
  end

  // Broadcast fields for the next crossing, loaded by the parent at bx_stb.
  // An abort in the run state waits for the next crossing, because a second
  // purge of one key would take a read owed to an overlapping tag.
  assign o_sw_start = (state_r == S_ARM);
  assign o_sw_en    = ((state_r == S_ARM) && !replace_r && !abort_hit) || (state_r == S_RUN);
  assign o_sw_abort = ((state_r == S_ARM) && (replace_r || abort_hit)) || (state_r == S_ABORT);
  assign o_purge    = o_sw_abort;
  assign o_sw_key   = key_r;
  assign o_sw_seq   = seq_r;
  assign o_ptr      = ptr_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_win_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (state_r != S_IDLE) |-> ((win_r >= WIN_W'(1)) && (win_r <= WIN_W'(WIN_MAX))));

  a_start_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) start_r |=> !start_r);

  a_start_before_bcast :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) start_r |-> (state_r == S_ARM));

  a_ptr_behind_dec :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (PTR_W'(i_dec_ptr - ptr_r) <= PTR_W'(1 << TAG_BITS)));
`endif

endmodule
