// =============================================================================
// erc_entry.sv : one region or pool buffer entry
// =============================================================================

module erc_entry
  import erc_pkg::*;
#(
    parameter bit          STREAM = 1'b0,
    parameter int unsigned INFO_W = PIX_PER_REGION
) (
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    /* verilator lint_off UNUSEDSIGNAL */
    input  bc_trig_t              i_trig,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                  i_alloc,
    input  logic     [  TS_W-1:0] i_ts,
    input  logic     [INFO_W-1:0] i_info,
    // STREAM only
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic     [  TS_W-1:0] i_aged_ts,
    input  logic                  i_tot_busy,
    // TRIG only
    input  logic                  i_alias,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                  i_gnt,
    output logic     [       1:0] o_state,
    output logic     [  TS_W-1:0] o_key,
    output logic     [INFO_W-1:0] o_info,
    output logic                  o_free,
    output logic                  o_trig_alias,
    output logic                  o_decided,
    output logic                  o_keep,
    output logic                  o_aliased,
    output logic                  o_purged,
    output logic                  o_flushed,
    output logic                  o_req,
    output logic                  o_read
);

  // ENT_TRIG is a triggered entry in TRIG and a decided, ready one in STREAM.
  typedef enum logic [1:0] {
    ENT_FREE = 2'd0,
    ENT_WAIT = 2'd1,
    ENT_TRIG = 2'd2
  } ent_state_e;

  // Keep the two-bit code: Yosys would recode the state one-hot, one flop
  // more per entry.
  (* fsm_encoding = "none" *) ent_state_e state_r;
  ent_state_e state_nxt;
  logic [TS_W-1:0] key_q;

  logic is_free;
  logic is_wait;
  logic is_trig;
  logic dec_eq;
  logic aux_eq;

  assign is_free = state_r == ENT_FREE;
  assign is_wait = state_r == ENT_WAIT;
  assign is_trig = state_r == ENT_TRIG;

  // Two comparators per entry. In TRIG the first matches the decided
  // timestamp while waiting and the new key for the alias check once
  // triggered, and the second the sweep key. In STREAM they match the
  // decided timestamp and the timestamp that reaches the age limit now.
  // The operand is an AND-OR of the state decodes rather than a mux, which
  // maps to one cell per bit. A free entry compares with 0, and no rule uses
  // that result.
  logic [TS_W-1:0] dec_operand;

  assign dec_operand = STREAM ? i_trig.dec_ts
                     : (i_trig.dec_ts & {TS_W{is_wait}}) | (i_trig.dec_key & {TS_W{is_trig}});
  assign dec_eq      = key_q == dec_operand;
  assign aux_eq      = key_q == (STREAM ? i_aged_ts : i_trig.sw_key);

  assign o_state = state_r;
  assign o_key   = key_q;
  assign o_free  = is_free;

  // ---------------------------------------------------------------------------
  // TRIG: latency buffer entry
  // ---------------------------------------------------------------------------
  if (!STREAM) begin : g_trig
    logic [NREAD_W-1:0] nm1_r;
    logic [NREAD_W-1:0] nm1_nxt;
    logic served_r;
    logic served_nxt;
    logic unserved;
    logic match;
    logic grant;

    assign o_flushed    = (i_trig.flush_all & ~is_free) | (i_trig.flush_wait & is_wait);
    assign o_decided    = i_trig.dec_valid & is_wait & dec_eq & ~i_trig.flush_wait
                          & ~i_trig.flush_all;
    assign o_keep       = o_decided & i_trig.dec_keep & ~i_alias;
    assign o_aliased    = o_decided & i_trig.dec_keep & i_alias;
    assign o_trig_alias = is_trig & dec_eq;

    assign unserved = ~served_r | i_trig.sw_start;
    assign match    = is_trig & aux_eq & unserved & ~i_trig.flush_all;
    assign o_req    = match & i_trig.sw_en & ~i_trig.sw_abort;
    assign o_purged = match & i_trig.purge;
    assign grant    = o_req & i_gnt;
    assign o_read   = grant | o_purged;

    always_comb begin
      state_nxt  = state_r;
      nm1_nxt    = nm1_r;
      served_nxt = (served_r & ~i_trig.sw_start) | grant;
      if (i_alloc) begin
        state_nxt = ENT_WAIT;
      end else if (o_flushed) begin
        state_nxt = ENT_FREE;
      end else if (o_decided) begin
        state_nxt  = o_keep ? ENT_TRIG : ENT_FREE;
        nm1_nxt    = i_trig.dec_nm1;
        served_nxt = 1'b0;
      end else if (o_read) begin
        if (nm1_r == '0) begin
          state_nxt = ENT_FREE;
        end else begin
          nm1_nxt = nm1_r - 1'b1;
        end
      end
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        nm1_r    <= '0;
        served_r <= 1'b0;
      end else begin
        nm1_r    <= nm1_nxt;
        served_r <= served_nxt;
      end
    end

  // ---------------------------------------------------------------------------
  // STREAM: output buffer entry
  // ---------------------------------------------------------------------------
  end else begin : g_stream
    logic aged;

    // An entry at the age limit neither requests nor takes a decision, so no
    // word older than STR_AGE_MAX - 1 crossings leaves the region.
    assign o_flushed    = i_trig.flush_all & ~is_free;
    assign aged         = ~is_free & aux_eq & ~i_trig.flush_all;
    assign o_aliased    = aged;
    assign o_decided    = i_trig.dec_valid & is_wait & dec_eq & ~i_trig.flush_all & ~aged;
    assign o_keep       = o_decided & ~i_trig.dec_storm;
    assign o_purged     = o_decided & i_trig.dec_storm;
    assign o_trig_alias = 1'b0;
    assign o_req        = is_trig & ~i_tot_busy & ~aged & ~i_trig.flush_all;
    assign o_read       = o_req & i_gnt;

    always_comb begin
      state_nxt = state_r;
      if (i_alloc) begin
        state_nxt = ENT_WAIT;
      end else if (o_flushed || aged || o_purged || o_read) begin
        state_nxt = ENT_FREE;
      end else if (o_keep) begin
        state_nxt = ENT_TRIG;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= ENT_FREE;
    end else begin
      state_r <= state_nxt;
    end
  end

  // ---------------------------------------------------------------------------
  // Storage
  // ---------------------------------------------------------------------------
  // Allocation and keep never meet, because one needs a free entry and the
  // other a waiting one, so the key data is an AND-OR with no priority.
  logic key_keep;

  assign key_keep = o_keep & ~STREAM;

  erc_cg_reg #(
      .WIDTH(TS_W)
  ) u_key (
      .i_clk(i_clk),
      .i_en (i_alloc | key_keep),
      .i_d  ((i_ts & {TS_W{i_alloc}}) | (i_trig.dec_key & {TS_W{key_keep}})),
      .o_q  (key_q)
  );

  erc_cg_reg #(
      .WIDTH(INFO_W)
  ) u_info (
      .i_clk(i_clk),
      .i_en (i_alloc),
      .i_d  (i_info),
      .o_q  (o_info)
  );

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_state_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    state_r inside {ENT_FREE, ENT_WAIT, ENT_TRIG});

  a_alloc_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_alloc |-> is_free);
`endif

endmodule
