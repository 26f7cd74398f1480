// =============================================================================
// erc_ram_1r1w.sv : one read, one write port RAM, registered read
// =============================================================================

module erc_ram_1r1w #(
  parameter  int unsigned DEPTH = 64,
  parameter  int unsigned WIDTH = 8,
  localparam int unsigned AW    = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
  input  logic             i_clk,
  input  logic             i_we,
  input  logic [   AW-1:0] i_waddr,
  input  logic [WIDTH-1:0] i_wdata,
  input  logic             i_re,
  input  logic [   AW-1:0] i_raddr,
  output logic [WIDTH-1:0] o_rdata
);

  // Arrays above FLOP_MAX_BITS go on 128 x 64 register file macros, banked
  // by depth and placed side by side for width. Smaller ones stay in flops.
  localparam int unsigned FLOP_MAX_BITS = 4096;
  localparam int unsigned TILE_DEPTH = 128;
  localparam int unsigned TILE_WIDTH = 64;
  localparam int unsigned TILE_AW = 7;
  localparam bit USE_MACRO = (DEPTH * WIDTH > FLOP_MAX_BITS);
  localparam int unsigned BANKS = (DEPTH + TILE_DEPTH - 1) / TILE_DEPTH;
  localparam int unsigned SLICES = (WIDTH + TILE_WIDTH - 1) / TILE_WIDTH;
  localparam int unsigned BANK_W = (BANKS > 1) ? $clog2(BANKS) : 1;
  localparam int unsigned PAD_W = SLICES * TILE_WIDTH;

  if (USE_MACRO) begin : g_macro

    // -------------------------------------------------------------------------
    // Macro tiles
    // -------------------------------------------------------------------------
    logic [ PAD_W-1:0] wdata_pad;
    logic [ BANKS-1:0][PAD_W-1:0] bank_rdata;
    logic [TILE_AW-1:0] waddr_tile;
    logic [TILE_AW-1:0] raddr_tile;
    logic [ BANK_W-1:0] wbank;
    logic [ BANK_W-1:0] rbank;

    assign wdata_pad  = PAD_W'(i_wdata);
    assign waddr_tile = TILE_AW'(i_waddr);
    assign raddr_tile = TILE_AW'(i_raddr);

    if (BANKS > 1) begin : g_banks
      assign wbank = BANK_W'(i_waddr >> TILE_AW);
      assign rbank = BANK_W'(i_raddr >> TILE_AW);
    end else begin : g_one_bank
      assign wbank = '0;
      assign rbank = '0;
    end

    for (genvar b = 0; b < BANKS; b++) begin : g_bank
      for (genvar s = 0; s < SLICES; s++) begin : g_slice
        fakeregfile_128x64 u_tile (
          .rclk     (i_clk),
          .wclk     (i_clk),
          .ren_in   (i_re && (rbank == BANK_W'(b))),
          .wen_in   (i_we && (wbank == BANK_W'(b))),
          .raddr_in (raddr_tile),
          .waddr_in (waddr_tile),
          .wdata_in (wdata_pad[s*TILE_WIDTH+:TILE_WIDTH]),
          .wmask_in ({TILE_WIDTH{1'b1}}),
          .rdata_out(bank_rdata[b][s*TILE_WIDTH+:TILE_WIDTH])
        );
      end
    end

    // -------------------------------------------------------------------------
    // Read bank select
    // -------------------------------------------------------------------------
    // Tile columns above WIDTH are written with zeros and never read.
    /* verilator lint_off UNUSEDSIGNAL */
    logic [PAD_W-1:0] rdata_pad;
    /* verilator lint_on UNUSEDSIGNAL */

    if (BANKS > 1) begin : g_rsel
      logic [BANK_W-1:0] rbank_r;

      always_ff @(posedge i_clk) begin
        if (i_re) begin
          rbank_r <= rbank;
        end
      end

      assign rdata_pad = bank_rdata[rbank_r];
    end else begin : g_rdirect
      assign rdata_pad = bank_rdata[0];
    end

    assign o_rdata = rdata_pad[WIDTH-1:0];

  end else begin : g_flops

    // -------------------------------------------------------------------------
    // Flop array
    // -------------------------------------------------------------------------
    logic [WIDTH-1:0] mem_r  [DEPTH];
    logic [WIDTH-1:0] rdata_r;

    // Write and read of one address in one cycle returns the old data.
    always_ff @(posedge i_clk) begin
      if (i_we) begin
        mem_r[i_waddr] <= i_wdata;
      end
      if (i_re) begin
        rdata_r <= mem_r[i_raddr];
      end
    end

    assign o_rdata = rdata_r;

  end

endmodule
