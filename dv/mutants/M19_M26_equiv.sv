// =============================================================================
// M19_M26_equiv.sv : erc_entry against its M19 and M26 copies
// =============================================================================
module M19_M26_equiv
  import erc_pkg::*;
(
  input logic                      i_clk,
  input logic                      i_rst_n,
  input bc_trig_t                  i_trig,
  input logic                      i_alloc,
  input logic [          TS_W-1:0] i_ts,
  input logic [PIX_PER_REGION-1:0] i_info,
  input logic [          TS_W-1:0] i_aged_ts,
  input logic                      i_tot_busy,
  input logic                      i_alias,
  input logic                      i_gnt
);

  // ===========================================================================
  // Original and mutants
  // ===========================================================================
  typedef struct packed {
    logic [1:0]                 state;
    logic [TS_W-1:0]            key;
    logic [PIX_PER_REGION-1:0]  info;
    logic                       free;
    logic                       trig_alias;
    logic                       decided;
    logic                       keep;
    logic                       aliased;
    logic                       purged;
    logic                       flushed;
    logic                       req;
    logic                       read;
  } entry_out_t;

  entry_out_t orig_out;
  entry_out_t m19_out;
  entry_out_t m26_out;

  erc_entry u_orig (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_trig       (i_trig),
    .i_alloc      (i_alloc),
    .i_ts         (i_ts),
    .i_info       (i_info),
    .i_aged_ts    (i_aged_ts),
    .i_tot_busy   (i_tot_busy),
    .i_alias      (i_alias),
    .i_gnt        (i_gnt),
    .o_state      (orig_out.state),
    .o_key        (orig_out.key),
    .o_info       (orig_out.info),
    .o_free       (orig_out.free),
    .o_trig_alias (orig_out.trig_alias),
    .o_decided    (orig_out.decided),
    .o_keep       (orig_out.keep),
    .o_aliased    (orig_out.aliased),
    .o_purged     (orig_out.purged),
    .o_flushed    (orig_out.flushed),
    .o_req        (orig_out.req),
    .o_read       (orig_out.read)
  );

  erc_entry_m19 u_m19 (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_trig       (i_trig),
    .i_alloc      (i_alloc),
    .i_ts         (i_ts),
    .i_info       (i_info),
    .i_aged_ts    (i_aged_ts),
    .i_tot_busy   (i_tot_busy),
    .i_alias      (i_alias),
    .i_gnt        (i_gnt),
    .o_state      (m19_out.state),
    .o_key        (m19_out.key),
    .o_info       (m19_out.info),
    .o_free       (m19_out.free),
    .o_trig_alias (m19_out.trig_alias),
    .o_decided    (m19_out.decided),
    .o_keep       (m19_out.keep),
    .o_aliased    (m19_out.aliased),
    .o_purged     (m19_out.purged),
    .o_flushed    (m19_out.flushed),
    .o_req        (m19_out.req),
    .o_read       (m19_out.read)
  );

  erc_entry_m26 u_m26 (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_trig       (i_trig),
    .i_alloc      (i_alloc),
    .i_ts         (i_ts),
    .i_info       (i_info),
    .i_aged_ts    (i_aged_ts),
    .i_tot_busy   (i_tot_busy),
    .i_alias      (i_alias),
    .i_gnt        (i_gnt),
    .o_state      (m26_out.state),
    .o_key        (m26_out.key),
    .o_info       (m26_out.info),
    .o_free       (m26_out.free),
    .o_trig_alias (m26_out.trig_alias),
    .o_decided    (m26_out.decided),
    .o_keep       (m26_out.keep),
    .o_aliased    (m26_out.aliased),
    .o_purged     (m26_out.purged),
    .o_flushed    (m26_out.flushed),
    .o_req        (m26_out.req),
    .o_read       (m26_out.read)
  );

  // ===========================================================================
  // Auxiliary state
  // ===========================================================================
  // The mutations are the reset values of the read count and the served bit.
  // Both are read only in ENT_TRIG, and the decision that enters ENT_TRIG
  // loads both.
  logic init_r = 1'b1;
  logic trig_now;
  logic same_m19;
  logic same_m26;

  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
  end

  assign trig_now = u_orig.state_r == 2'd2;
  assign same_m19 = (u_orig.state_r == u_m19.state_r) && (u_orig.key_q == u_m19.key_q)
                 && (u_orig.o_info == u_m19.o_info) && (u_orig.g_trig.served_r == u_m19.g_trig.served_r)
                 && (!trig_now || (u_orig.g_trig.nm1_r == u_m19.g_trig.nm1_r));
  assign same_m26 = (u_orig.state_r == u_m26.state_r) && (u_orig.key_q == u_m26.key_q)
                 && (u_orig.o_info == u_m26.o_info) && (u_orig.g_trig.nm1_r == u_m26.g_trig.nm1_r)
                 && (!trig_now || (u_orig.g_trig.served_r == u_m26.g_trig.served_r));

  // ===========================================================================
  // Environment
  // ===========================================================================
  // Reset comes first. All copies power up alike, because only reset values
  // differ. The key flop has no reset and loads from the state even in reset.
  always_comb begin
    if (init_r) begin
      assume (!i_rst_n);
      assume (u_orig.state_r == u_m19.state_r && u_orig.state_r == u_m26.state_r);
      assume (u_orig.g_trig.nm1_r == u_m19.g_trig.nm1_r && u_orig.g_trig.nm1_r == u_m26.g_trig.nm1_r);
      assume (u_orig.g_trig.served_r == u_m19.g_trig.served_r
              && u_orig.g_trig.served_r == u_m26.g_trig.served_r);
      assume (u_orig.key_q == u_m19.key_q && u_orig.key_q == u_m26.key_q);
      assume (u_orig.o_info == u_m19.o_info && u_orig.o_info == u_m26.o_info);
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================
  always_comb begin
    if (!init_r) begin
      assert (m19_out == orig_out);
      assert (m26_out == orig_out);
      assert (same_m19);
      assert (same_m26);
    end
  end

endmodule
