// =============================================================================
// erc_guard_dec.sv : STREAM storm decisions to the matrix broadcast
// =============================================================================

module erc_guard_dec
  import erc_pkg::*;
(
    input  logic     i_clk,
    input  logic     i_rst_n,
    input  logic     i_bx_stb,
    // The drop bit goes to erc_sort, not to the broadcast.
    /* verilator lint_off UNUSEDSIGNAL */
    input  xflags_t  i_xflags,
    /* verilator lint_on UNUSEDSIGNAL */
    output bc_trig_t o_bc
);

  // ---------------------------------------------------------------------------
  // Decision of the last crossing the guard reported
  // ---------------------------------------------------------------------------
  logic            pend_r;
  logic [TS_W-1:0] pend_ts_r;
  logic            pend_storm_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pend_r       <= 1'b0;
      pend_ts_r    <= '0;
      pend_storm_r <= 1'b0;
    end else if (i_bx_stb) begin
      pend_r <= 1'b0;
    end else if (i_xflags.valid) begin
      pend_r       <= 1'b1;
      pend_ts_r    <= i_xflags.ts;
      pend_storm_r <= i_xflags.storm;
    end
  end

  // ---------------------------------------------------------------------------
  // Broadcast
  // ---------------------------------------------------------------------------
  // The reset value flushes every region entry while the periphery is in
  // reset. The register changes only at the end of a strobe cycle, and a
  // report that arrives in the strobe cycle itself goes out at once.
  bc_trig_t bc_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bc_r <= BC_TRIG_RESET;
    end else if (i_bx_stb) begin
      bc_r           <= '0;
      bc_r.dec_valid <= pend_r || i_xflags.valid;
      bc_r.dec_ts    <= i_xflags.valid ? i_xflags.ts : pend_ts_r;
      bc_r.dec_storm <= i_xflags.valid ? i_xflags.storm : pend_storm_r;
    end
  end

  assign o_bc = bc_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_bc_at_strobe :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_bx_stb |=> $stable(o_bc));

  a_one_report_per_crossing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(pend_r && i_xflags.valid));
`endif

endmodule
