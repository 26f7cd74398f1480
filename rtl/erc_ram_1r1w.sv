// =============================================================================
// erc_ram_1r1w.sv : one read, one write port RAM, registered read
// =============================================================================

module erc_ram_1r1w #(
  parameter  int unsigned DEPTH = 64,
  parameter  int unsigned WIDTH = 8,
  // Register file macros by default above 4,096 bits, flops below
  parameter  bit          MACRO = (DEPTH * WIDTH > 4096),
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

  // ---------------------------------------------------------------------------
  // Macro shape
  // ---------------------------------------------------------------------------
  // Tiles are 128 x 64 register files. A narrow array is folded, FOLD entries
  // to a row written through the bit mask, so that its depth fits one bank.
  localparam int unsigned TILE_DEPTH = 128;
  localparam int unsigned TILE_WIDTH = 64;
  localparam int unsigned TILE_AW = 7;
  localparam int unsigned FIT = (WIDTH >= TILE_WIDTH) ? 1 : TILE_WIDTH / WIDTH;
  localparam int unsigned FIT_POW2 = 1 << ($clog2(FIT + 1) - 1);
  localparam int unsigned NEED = (DEPTH + TILE_DEPTH - 1) / TILE_DEPTH;
  localparam int unsigned NEED_POW2 = 1 << $clog2(NEED);
  localparam int unsigned FOLD = (NEED_POW2 < FIT_POW2) ? NEED_POW2 : FIT_POW2;
  localparam int unsigned FOLD_W = (FOLD > 1) ? $clog2(FOLD) : 1;
  localparam int unsigned ROW_BITS = WIDTH * FOLD;
  localparam int unsigned ROWS = (DEPTH + FOLD - 1) / FOLD;
  localparam int unsigned ROW_AW = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam int unsigned BANKS = (ROWS + TILE_DEPTH - 1) / TILE_DEPTH;
  localparam int unsigned SLICES = (ROW_BITS + TILE_WIDTH - 1) / TILE_WIDTH;
  localparam int unsigned BANK_W = (BANKS > 1) ? $clog2(BANKS) : 1;
  localparam int unsigned PAD_W = SLICES * TILE_WIDTH;

  if (MACRO) begin : g_macro

    // -------------------------------------------------------------------------
    // Row, lane and bank
    // -------------------------------------------------------------------------
    logic [  ROW_AW-1:0]   wrow;
    logic [  ROW_AW-1:0]   rrow;
    logic [ROW_BITS-1:0]   row_wdata;
    logic [ROW_BITS-1:0]   row_wmask;
    logic [  BANK_W-1:0]   wbank;
    logic [  BANK_W-1:0]   rbank;
    logic [   PAD_W-1:0]   wdata_pad;
    logic [   PAD_W-1:0]   wmask_pad;

    if (FOLD > 1) begin : g_fold
      logic [FOLD_W-1:0] wlane;

      assign wlane     = i_waddr[FOLD_W-1:0];
      assign wrow      = ROW_AW'(i_waddr >> FOLD_W);
      assign rrow      = ROW_AW'(i_raddr >> FOLD_W);
      assign row_wdata = {FOLD{i_wdata}};

      always_comb begin
        row_wmask = '0;
        row_wmask[wlane*WIDTH+:WIDTH] = '1;
      end
    end else begin : g_flat
      assign wrow      = ROW_AW'(i_waddr);
      assign rrow      = ROW_AW'(i_raddr);
      assign row_wdata = i_wdata;
      assign row_wmask = '1;
    end

    if (BANKS > 1) begin : g_banks
      assign wbank = BANK_W'(wrow >> TILE_AW);
      assign rbank = BANK_W'(rrow >> TILE_AW);
    end else begin : g_one_bank
      assign wbank = '0;
      assign rbank = '0;
    end

    assign wdata_pad = PAD_W'(row_wdata);
    assign wmask_pad = PAD_W'(row_wmask);

    // -------------------------------------------------------------------------
    // Macro tiles
    // -------------------------------------------------------------------------
    // Tile columns above the row width are written with zeros and never read.
    /* verilator lint_off UNUSEDSIGNAL */
    logic [BANKS-1:0][PAD_W-1:0] bank_rdata;
    logic [PAD_W-1:0]            rdata_pad;
    /* verilator lint_on UNUSEDSIGNAL */

    for (genvar b = 0; b < BANKS; b++) begin : g_bank
      for (genvar s = 0; s < SLICES; s++) begin : g_slice
        fakeregfile_128x64 u_tile (
          .rclk     (i_clk),
          .wclk     (i_clk),
          .ren_in   (i_re && (rbank == BANK_W'(b))),
          .wen_in   (i_we && (wbank == BANK_W'(b))),
          .raddr_in (TILE_AW'(rrow)),
          .waddr_in (TILE_AW'(wrow)),
          .wdata_in (wdata_pad[s*TILE_WIDTH+:TILE_WIDTH]),
          .wmask_in (wmask_pad[s*TILE_WIDTH+:TILE_WIDTH]),
          .rdata_out(bank_rdata[b][s*TILE_WIDTH+:TILE_WIDTH])
        );
      end
    end

    // -------------------------------------------------------------------------
    // Read bank and lane select
    // -------------------------------------------------------------------------
    if (BANKS > 1) begin : g_rbank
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

    if (FOLD > 1) begin : g_rlane
      logic [FOLD_W-1:0] rlane_r;

      always_ff @(posedge i_clk) begin
        if (i_re) begin
          rlane_r <= i_raddr[FOLD_W-1:0];
        end
      end

      assign o_rdata = rdata_pad[rlane_r*WIDTH+:WIDTH];
    end else begin : g_rwhole
      assign o_rdata = rdata_pad[WIDTH-1:0];
    end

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
