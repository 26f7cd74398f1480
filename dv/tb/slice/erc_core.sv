// =============================================================================
// erc_core.sv : slice stand-in for erc_core, linked to the core library
// =============================================================================

module erc_core
  import erc_pkg::*;
#(
    parameter bit          STREAM  = 1'b0,
    parameter int unsigned FT_BITS = FT_MAX
) (
    input  logic                                              i_clk,
    input  logic                                              i_rst_n,
    input  logic      [          CCOL_W-1:0]                  i_ccol,
    input  logic      [          CROW_W-1:0]                  i_crow,
    input  logic      [        CORE_PIX-1:0][ CORE_PIX-1:0]   i_disc,
    input  logic      [        CORE_PIX-1:0][ CORE_PIX-1:0][FT_MAX-1:0] i_ft,
    output logic      [        CORE_PIX-1:0][ CORE_PIX-1:0]   o_inj,
    input  logic      [            TS_W-1:0]                  i_ts,
    input  bcast_t                                            i_bcast,
    input  pcfg_req_t                                         i_pcfg,
    output pcfg_rsp_t [     DC_PER_CORE-1:0]                  o_pcfg_rsp,
    output logic      [REGIONS_PER_CORE-1:0]                  o_req,
    input  logic      [REGIONS_PER_CORE-1:0]                  i_gnt,
    output logic      [REGIONS_PER_CORE-1:0][CORE_WORD_W-1:0] o_word,
    output core_st_t  [     DC_PER_CORE-1:0]                  o_st,
    output logic      [REGIONS_PER_CORE-1:0]                  o_hot,
    output logic      [REGIONS_PER_CORE-1:0]                  o_stuck
);

  localparam int unsigned CCOL_BITS  = $bits(i_ccol);
  localparam int unsigned CROW_BITS  = $bits(i_crow);
  localparam int unsigned DISC_BITS  = $bits(i_disc);
  localparam int unsigned FT_W_BITS  = $bits(i_ft);
  localparam int unsigned TS_BITS    = $bits(i_ts);
  localparam int unsigned BCAST_BITS = $bits(i_bcast);
  localparam int unsigned PCFG_BITS  = $bits(i_pcfg);
  localparam int unsigned RSP_BITS   = $bits(o_pcfg_rsp);
  localparam int unsigned REG_BITS   = $bits(o_req);
  localparam int unsigned WORD_BITS  = $bits(o_word);
  localparam int unsigned ST_BITS    = $bits(o_st);
  localparam int unsigned PORTS      = 17;

  // Port widths in the order of the library's own table
  localparam int unsigned PORT_BITS[PORTS] = '{
      1, 1, CCOL_BITS, CROW_BITS, DISC_BITS, FT_W_BITS, TS_BITS, BCAST_BITS, PCFG_BITS, REG_BITS,
      DISC_BITS, RSP_BITS, REG_BITS, WORD_BITS, ST_BITS, REG_BITS, REG_BITS
  };

  typedef struct packed {
    logic [DISC_BITS-1:0] inj;
    logic [RSP_BITS-1:0]  rsp;
    logic [REG_BITS-1:0]  req;
    logic [WORD_BITS-1:0] word;
    logic [ST_BITS-1:0]   st;
    logic [REG_BITS-1:0]  hot;
    logic [REG_BITS-1:0]  stuck;
  } outputs_t;

  // ---------------------------------------------------------------------------
  // Library calls
  // ---------------------------------------------------------------------------
  import "DPI-C" function chandle erc_core_lib_create(
    input string scope,
    input bit stream,
    input int ft_bits
  );

  import "DPI-C" function void erc_core_lib_port(input chandle core, input int port, input int bits);

  import "DPI-C" function longint erc_core_lib_inputs(
    input chandle core,
    input bit rst_n,
    input bit [CCOL_BITS-1:0] ccol,
    input bit [CROW_BITS-1:0] crow,
    input bit [DISC_BITS-1:0] disc,
    input bit [FT_W_BITS-1:0] ft,
    input bit [TS_BITS-1:0] ts,
    input bit [BCAST_BITS-1:0] bcast,
    input bit [PCFG_BITS-1:0] pcfg
  );

  import "DPI-C" function void erc_core_lib_grant(input chandle core, input bit [REG_BITS-1:0] gnt);

  import "DPI-C" function longint erc_core_lib_clock(input chandle core, input bit clk);

  import "DPI-C" function void erc_core_lib_outputs(
    input chandle core,
    output bit [DISC_BITS-1:0] inj,
    output bit [RSP_BITS-1:0] rsp,
    output bit [REG_BITS-1:0] req,
    output bit [WORD_BITS-1:0] word,
    output bit [ST_BITS-1:0] st,
    output bit [REG_BITS-1:0] hot,
    output bit [REG_BITS-1:0] stuck
  );

  import "DPI-C" function void erc_core_lib_final(input chandle core);

  chandle   core;
  longint   comb_seq;
  longint   clock_seq;
  outputs_t comb_out;
  outputs_t clock_out;
  outputs_t clock_next;

  // The clock's result is older than any until the first edge
  initial begin
    clock_seq = 0;
    core      = erc_core_lib_create($sformatf("%m"), STREAM, FT_BITS);
    for (int port = 0; port < PORTS; port++) begin
      erc_core_lib_port(core, port, PORT_BITS[port]);
    end
  end

  // The grant has a call of its own, because no output of the core depends on
  // it (the library checks this). Passed with the other inputs, it would close
  // a loop through every core of a DC, which the simulator settles by
  // iteration.
  always_comb begin
    comb_seq = erc_core_lib_inputs(core, i_rst_n, i_ccol, i_crow, i_disc, i_ft, i_ts, i_bcast,
                                   i_pcfg);
    erc_core_lib_outputs(core, comb_out.inj, comb_out.rsp, comb_out.req, comb_out.word, comb_out.st,
                         comb_out.hot, comb_out.stuck);
  end

  always_comb begin
    erc_core_lib_grant(core, i_gnt);
  end

  // Both edges, so that the library sees every level of the clock
  always @(i_clk) begin
    clock_seq <= erc_core_lib_clock(core, i_clk);
    erc_core_lib_outputs(core, clock_next.inj, clock_next.rsp, clock_next.req, clock_next.word,
                         clock_next.st, clock_next.hot, clock_next.stuck);
    clock_out <= clock_next;
  end

  // ---------------------------------------------------------------------------
  // Latest result
  // ---------------------------------------------------------------------------
  outputs_t out;

  assign out = (clock_seq > comb_seq) ? clock_out : comb_out;

  assign o_inj      = out.inj;
  assign o_pcfg_rsp = out.rsp;
  assign o_req      = out.req;
  assign o_word     = out.word;
  assign o_st       = out.st;
  assign o_hot      = out.hot;
  assign o_stuck    = out.stuck;

  final erc_core_lib_final(core);

endmodule
