// =============================================================================
// bcast_rules.sv : trigger broadcast rules assumed by the region proofs
// =============================================================================

module bcast_rules
  import erc_pkg::*;
#(
    parameter int unsigned READS_MAX = 4
) (
    input  logic                i_clk,
    input  logic                i_init,
    input  bc_trig_t            i_trig,
    input  logic     [TS_W-1:0] i_ts,
    input  logic     [TS_W-1:0] i_latency,
    output logic     [TS_W-1:0] o_latency,
    output logic                o_ok
);

  // Decisions follow the latency in force, which changes only with a flush.
  // Read counts stay within READS_MAX tags, and a purge always carries
  // sw_abort.
  logic [TS_W-1:0] latency_r;

  always_ff @(posedge i_clk) begin
    if (i_init || i_trig.flush_wait || i_trig.flush_all) begin
      latency_r <= i_latency;
    end
  end

  always_comb begin
    o_ok = latency_r != '0;
    if (!i_trig.flush_wait && !i_trig.flush_all) begin
      o_ok &= i_trig.dec_valid && i_trig.dec_ts == i_ts - latency_r;
    end
    if (i_trig.dec_valid && i_trig.dec_keep) begin
      o_ok &= 32'(i_trig.dec_nm1) < READS_MAX;
    end
    if (i_trig.purge) begin
      o_ok &= i_trig.sw_abort;
    end
  end

  assign o_latency = latency_r;

endmodule
