// =============================================================================
// region_rules.sv : contract of one TRIG region at its core ports
// =============================================================================

module region_rules
  import erc_pkg::*;
#(
    localparam int unsigned NPIX = PIX_PER_REGION
) (
    input  bc_trig_t                   i_trig,
    input  logic     [       NPIX-1:0] i_lead,
    input  logic     [       NPIX-1:0][FT_MAX-1:0] i_lead_ft,
    input  logic                       i_full,
    input  logic                       i_pool_ok,
    input  logic                       i_req,
    input  logic     [CORE_WORD_W-1:0] i_word,
    input  logic     [            2:0] i_cnt_accepted,
    input  logic     [            2:0] i_cnt_full,
    input  logic     [            2:0] i_cnt_alias,
    input  logic     [            2:0] i_cnt_purge,
    input  logic     [            5:0] i_cnt_flush,
    output logic                       o_req_ok,
    output logic                       o_word_ok,
    output logic                       o_count_ok
);

  localparam int unsigned MAP_LSB = NPIX * TOT_W;
  localparam int unsigned ENTRY_HITS = REGION_ENTRIES * NPIX;

  logic [TS_W-1:0] word_ts;
  logic [NPIX-1:0] word_map;
  logic [NPIX-1:0][TOT_W-1:0] word_tot;
  logic [NPIX-1:0][FT_MAX-1:0] word_ft;
  logic flush;

  assign {word_ts, word_map, word_tot, word_ft} = i_word;
  assign flush = i_trig.flush_wait | i_trig.flush_all;

  // Requests only in an open sweep
  assign o_req_ok = !i_req || (i_trig.sw_en && !i_trig.sw_abort && !i_trig.flush_all);

  // One entry's word while requesting, else nothing. Codes appear only for
  // pixels of the word's map, and towards the pool only for lead pixels.
  always_comb begin
    o_word_ok = word_ts == '0;
    if (i_req) begin
      o_word_ok &= word_map != '0;
    end else begin
      o_word_ok &= i_word == '0;
    end
    for (int p = 0; p < NPIX; p++) begin
      if (!word_map[p]) begin
        o_word_ok &= word_tot[p] == '0 && word_ft[p] == '0;
      end
      if (!i_lead[p]) begin
        o_word_ok &= i_lead_ft[p] == '0;
      end
    end
  end

  // Counts of the cycle
  always_comb begin
    o_count_ok = 4'(i_cnt_accepted) + 4'(i_cnt_full) == 4'($countones(i_lead));
    o_count_ok &= i_cnt_accepted == '0 || i_cnt_full == '0;
    o_count_ok &= i_cnt_full == '0 || (i_full && !i_pool_ok);
    o_count_ok &= 32'(i_cnt_alias) <= NPIX;
    o_count_ok &= i_cnt_alias == '0 || (i_trig.dec_valid && i_trig.dec_keep && !flush);
    o_count_ok &= 32'(i_cnt_purge) <= NPIX;
    o_count_ok &= i_cnt_purge == '0 || (i_trig.purge && !i_trig.flush_all);
    o_count_ok &= 32'(i_cnt_flush) <= ENTRY_HITS;
    o_count_ok &= i_cnt_flush == '0 || flush;
  end

endmodule
