// =============================================================================
// hit_tracker.sv : one pixel hit followed through its entry
// =============================================================================

module hit_tracker
  import erc_pkg::*;
  import hit_pkg::*;
#(
    localparam int unsigned READS_W = NREAD_W
) (
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    input  bc_trig_t               i_trig,
    input  logic     [   TS_W-1:0] i_ts,
    input  logic                   i_edge,
    input  logic                   i_accept,
    input  logic                   i_full,
    input  logic     [ SIZE_W-1:0] i_size,
    input  logic     [INDEX_W-1:0] i_index,
    input  logic                   i_alias,
    input  logic                   i_gnt,
    output logic                   o_pick,
    output logic                   o_request,
    output logic                   o_granted,
    output logic                   o_purged,
    output logic                   o_flushed,
    output logic                   o_aliased,
    output phase_e                 o_phase,
    output logic     [   TS_W-1:0] o_key,
    output logic                   o_in_pool,
    output logic     [INDEX_W-1:0] o_index,
    output logic     [READS_W-1:0] o_owed,
    output logic                   o_served,
    output logic     [ SIZE_W-1:0] o_size,
    output logic                   o_left,
    output count_t                 o_count_1,
    output count_t                 o_count_2
);

  // A leading edge of the tracked pixel is picked while no earlier hit is
  // followed. The hit's entry then goes through the state table of the
  // latency buffer, from the broadcast and the grant.
  phase_e phase_r;
  logic [TS_W-1:0] key_r;
  logic in_pool_r;
  logic [INDEX_W-1:0] index_r;
  logic [READS_W-1:0] owed_r;
  logic served_r;
  logic [SIZE_W-1:0] size_r;
  logic left_r;
  count_t count_1_r;
  count_t count_2_r;

  logic match;
  logic leave;
  count_t count_nxt;

  assign o_pick = i_edge && (phase_r == PH_IDLE || phase_r == PH_DONE);

  assign match = i_trig.sw_key == key_r && (!served_r || i_trig.sw_start);
  assign o_request = phase_r == PH_TRIG && match && i_trig.sw_en && !i_trig.sw_abort
                     && !i_trig.flush_all;
  assign o_granted = o_request && i_gnt;
  assign o_purged = phase_r == PH_TRIG && match && i_trig.purge && !i_trig.flush_all;
  assign o_flushed = (phase_r == PH_WAIT && (i_trig.flush_all || i_trig.flush_wait))
                     || (phase_r == PH_TRIG && i_trig.flush_all);
  assign o_aliased = phase_r == PH_WAIT && !o_flushed && i_trig.dec_valid
                     && i_trig.dec_ts == key_r && i_trig.dec_keep && i_alias;

  always_comb begin
    leave = 1'b0;
    case (phase_r)
      PH_WAIT:
      leave = o_flushed || (i_trig.dec_valid && i_trig.dec_ts == key_r
                                     && (!i_trig.dec_keep || i_alias));
      PH_TRIG: leave = o_flushed || ((o_granted || o_purged) && owed_r == READS_W'(1));
      default: ;
    endcase
  end

  // Outcome of this cycle, on o_st two edges later
  always_comb begin
    count_nxt = '{kind: CNT_NONE, in_pool: in_pool_r, size: size_r};
    if (o_pick) begin
      count_nxt.kind    = i_accept ? CNT_ACCEPTED : CNT_FULL;
      count_nxt.in_pool = 1'b0;
      count_nxt.size    = i_size;
    end else if (o_flushed) begin
      count_nxt.kind = CNT_FLUSH;
    end else if (o_aliased) begin
      count_nxt.kind = CNT_ALIAS;
    end else if (o_purged) begin
      count_nxt.kind = CNT_PURGE;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      phase_r   <= PH_IDLE;
      in_pool_r <= 1'b0;
      index_r   <= '0;
      key_r     <= '0;
      owed_r    <= '0;
      served_r  <= 1'b0;
      size_r    <= '0;
      left_r    <= 1'b0;
      count_1_r <= '{kind: CNT_NONE, default: '0};
      count_2_r <= '{kind: CNT_NONE, default: '0};
    end else begin
      count_1_r <= count_nxt;
      count_2_r <= count_1_r;
      left_r    <= leave;

      if (o_pick) begin
        phase_r   <= i_accept ? PH_WAIT : PH_IDLE;
        in_pool_r <= i_full;
        index_r   <= i_index;
        key_r     <= i_ts;
        size_r    <= i_size;
      end else begin
        case (phase_r)
          PH_WAIT: begin
            if (leave) begin
              phase_r <= PH_IDLE;
            end else if (i_trig.dec_valid && i_trig.dec_ts == key_r) begin
              phase_r  <= PH_TRIG;
              key_r    <= i_trig.dec_key;
              owed_r   <= READS_W'(i_trig.dec_nm1) + 1'b1;
              served_r <= 1'b0;
            end
          end

          PH_TRIG: begin
            if (o_flushed) begin
              phase_r <= PH_IDLE;
            end else begin
              if (o_granted || o_purged) begin
                owed_r <= owed_r - 1'b1;
              end
              if (leave) begin
                phase_r <= PH_DONE;
              end
              if (o_granted) begin
                served_r <= 1'b1;
              end else if (i_trig.sw_start) begin
                served_r <= 1'b0;
              end
            end
          end

          // The key is free again once a new crossing is kept under it
          PH_DONE: begin
            if (i_trig.dec_valid && i_trig.dec_keep && i_trig.dec_key == key_r) begin
              phase_r <= PH_IDLE;
            end
          end

          default: ;
        endcase
      end
    end
  end

  assign o_phase   = phase_r;
  assign o_key     = key_r;
  assign o_in_pool = in_pool_r;
  assign o_index   = index_r;
  assign o_owed    = owed_r;
  assign o_served  = served_r;
  assign o_size    = size_r;
  assign o_left    = left_r;
  assign o_count_1 = count_1_r;
  assign o_count_2 = count_2_r;

endmodule
