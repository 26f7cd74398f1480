// =============================================================================
// M84_equiv.sv : cores behind the M84 configuration register
// =============================================================================
`define CORE_SAME(path) (u_orig.path == u_mut.path)
module M84_equiv
  import erc_pkg::*;
#(
    parameter bit STREAM = 1'b0
) (
    input logic                                     i_clk,
    input logic                                     i_rst_n,
    input logic      [  CCOL_W-1:0]                 i_ccol,
    input logic      [  CROW_W-1:0]                 i_crow,
    input logic      [CORE_PIX-1:0][CORE_PIX-1:0]   i_disc,
    input logic      [CORE_PIX-1:0][CORE_PIX-1:0][FT_MAX-1:0] i_ft,
    input logic      [    TS_W-1:0]                 i_ts,
    input bcast_t                                   i_bcast,
    input pcfg_req_t                                i_pcfg,
    input logic      [REGIONS_PER_CORE-1:0]         i_gnt
);

  localparam int unsigned NREG = REGIONS_PER_CORE;

  // ===========================================================================
  // Configuration registers
  // ===========================================================================
  // Both are written as erc_matrix writes pcfg_r, with the reset value of the
  // design and of the mutant. The script of the proof checks that the mutant
  // copy of erc_matrix holds this reset value.
  pcfg_req_t orig_pcfg_r;
  pcfg_req_t mut_pcfg_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      orig_pcfg_r <= '0;
      mut_pcfg_r  <= '1;
    end else begin
      orig_pcfg_r <= i_pcfg;
      mut_pcfg_r  <= i_pcfg;
    end
  end

  // ===========================================================================
  // Cores
  // ===========================================================================
  typedef struct packed {
    logic      [CORE_PIX-1:0][CORE_PIX-1:0]    inj;
    pcfg_rsp_t [DC_PER_CORE-1:0]               pcfg_rsp;
    logic      [NREG-1:0]                      req;
    logic      [NREG-1:0][CORE_WORD_W-1:0]     word;
    core_st_t  [DC_PER_CORE-1:0]               st;
    logic      [NREG-1:0]                      hot;
    logic      [NREG-1:0]                      stuck;
  } core_out_t;

  core_out_t orig_out;
  core_out_t mut_out;

  `define CORE(name, pcfg, out) \
  erc_core #( \
    .STREAM(STREAM) \
  ) name ( \
    .i_clk     (i_clk), \
    .i_rst_n   (i_rst_n), \
    .i_ccol    (i_ccol), \
    .i_crow    (i_crow), \
    .i_disc    (i_disc), \
    .i_ft      (i_ft), \
    .o_inj     (out.inj), \
    .i_ts      (i_ts), \
    .i_bcast   (i_bcast), \
    .i_pcfg    (pcfg), \
    .o_pcfg_rsp(out.pcfg_rsp), \
    .o_req     (out.req), \
    .i_gnt     (i_gnt), \
    .o_word    (out.word), \
    .o_st      (out.st), \
    .o_hot     (out.hot), \
    .o_stuck   (out.stuck) \
  );

  `CORE(u_orig, orig_pcfg_r, orig_out)
  `CORE(u_mut, mut_pcfg_r, mut_out)

  // ===========================================================================
  // State of both copies
  // ===========================================================================
  // Entry state at path, with the read state of a TRIG entry
  `define ENTRY_SAME(path, i) \
  (`CORE_SAME(path.g_entry[i].u_entry.state_r) && `CORE_SAME(path.g_entry[i].u_entry.u_key.q_r) && \
   `CORE_SAME(path.g_entry[i].u_entry.u_info.q_r) && `CORE_SAME(path.g_entry[i].g_tot[0].u_tot.q_r) && \
   `CORE_SAME(path.g_entry[i].g_tot[1].u_tot.q_r) && `CORE_SAME(path.g_entry[i].g_tot[2].u_tot.q_r) && \
   `CORE_SAME(path.g_entry[i].g_tot[3].u_tot.q_r))
  `define TRIG_ENTRY_SAME(path, i) \
  (`ENTRY_SAME(path, i) && `CORE_SAME(path.g_entry[i].u_entry.g_trig.nm1_r) && \
   `CORE_SAME(path.g_entry[i].u_entry.g_trig.served_r))
  `define REGION_SAME(r, name) `CORE_SAME(g_region[r].u_region.name)

  logic [NREG-1:0] region_same;
  logic            pool_same;
  logic            core_same;
  logic            pcfg_alike;

  for (genvar r = 0; r < NREG; r++) begin : g_region_same
    logic [REGION_ENTRIES-1:0] entry_same;
    logic                      pixel_same;
    logic                      older_same;

    assign pixel_same =
        `REGION_SAME(r, cfg_r) && `REGION_SAME(r, automask_r) && `REGION_SAME(r, hot_r) &&
        `REGION_SAME(r, stuck_r) && `REGION_SAME(r, disc_r) && `REGION_SAME(r, level_r) &&
        `REGION_SAME(r, arm_r) && `REGION_SAME(r, count_r) && `REGION_SAME(r, ptr_pool_r) &&
        `REGION_SAME(r, ptr_idx_r) && `REGION_SAME(r, rate_r) && `REGION_SAME(r, g_ft.live_r) &&
        `REGION_SAME(r, g_ft.ft_r);

    // A STREAM region holds STR_ENTRIES entries and its age order, a TRIG
    // region REGION_ENTRIES entries
    if (STREAM) begin : g_stream
      for (genvar i = 0; i < REGION_ENTRIES; i++) begin : g_entry
        if (i < STR_ENTRIES) begin : g_held
          assign entry_same[i] = `ENTRY_SAME(g_region[r].u_region, i);
        end else begin : g_none
          assign entry_same[i] = 1'b1;
        end
      end
      assign older_same = `REGION_SAME(r, g_oldest.older_r);
    end else begin : g_trig
      for (genvar i = 0; i < REGION_ENTRIES; i++) begin : g_entry
        assign entry_same[i] = `TRIG_ENTRY_SAME(g_region[r].u_region, i);
      end
      assign older_same = 1'b1;
    end

    assign region_same[r] = pixel_same && older_same && (&entry_same);
  end

  if (STREAM) begin : g_no_pool_same
    assign pool_same = 1'b1;
  end else begin : g_pool_same
    logic [POOL_ENTRIES-1:0] entry_same;

    for (genvar i = 0; i < POOL_ENTRIES; i++) begin : g_entry
      assign entry_same[i] = `TRIG_ENTRY_SAME(g_pool.u_pool, i);
    end

    assign pool_same = (&entry_same) && `CORE_SAME(g_pool.u_pool.o_cnt_alias) &&
                       `CORE_SAME(g_pool.u_pool.o_cnt_purge) && `CORE_SAME(g_pool.u_pool.o_cnt_flush);
  end

  assign core_same = `CORE_SAME(region_sum_r) && `CORE_SAME(o_st) && `CORE_SAME(o_pcfg_rsp);

  // The registers differ only in the cycle after a reset, where the design
  // holds all zeros and the mutant all ones.
  assign pcfg_alike = (orig_pcfg_r == mut_pcfg_r) || (orig_pcfg_r == '0 && mut_pcfg_r == '1);

  // ===========================================================================
  // Environment
  // ===========================================================================
  // Reset comes first, and both copies power up alike, because only a reset
  // value differs.
  logic init_r = 1'b1;

  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
  end

  always_comb begin
    if (init_r) begin
      assume (!i_rst_n);
      assume (orig_pcfg_r == mut_pcfg_r);
      assume ((&region_same) && pool_same && core_same);
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================
  always_comb begin
    if (!init_r) begin
      assert (pcfg_alike);
      assert (&region_same);
      assert (pool_same);
      assert (core_same);
      assert (orig_out == mut_out);
    end
  end

endmodule
