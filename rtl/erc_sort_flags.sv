// =============================================================================
// erc_sort_flags.sv : per-crossing frame flags of erc_sort
// =============================================================================

module erc_sort_flags
  import erc_pkg::*;
#(
  parameter int unsigned TABLE = BCID_TABLE,
  parameter int unsigned BACK  = STR_AGE_MAX,
  localparam int unsigned AW   = $clog2(TABLE)
) (
  input  logic            i_clk,
  input  logic            i_rst_n,
  input  logic            i_bx_stb,
  // Only the table index bits of the crossings are used, and the storm bit
  // of the flags is not a frame flag.
  /* verilator lint_off UNUSEDSIGNAL */
  input  logic [BX_W-1:0] i_bx_count,
  input  xflags_t         i_xflags,
  input  logic [BX_W-1:0] i_bx,
  /* verilator lint_on UNUSEDSIGNAL */
  input  logic            i_mat_rst,
  output logic            o_hits_lost,
  output logic            o_hist_lost
);

  // ---------------------------------------------------------------------------
  // Matrix drops, from the guard
  // ---------------------------------------------------------------------------
  logic [TABLE-1:0] drop_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      drop_r <= '0;
    end else if (i_xflags.valid) begin
      drop_r[i_xflags.ts[AW-1:0]] <= i_xflags.drop;
    end
  end

  // ---------------------------------------------------------------------------
  // Matrix reset
  // ---------------------------------------------------------------------------
  // A crossing is in reset when the matrix reset was seen in any cycle since
  // the previous strobe, so the crossing in which it ends is included. Each
  // such crossing C flags crossings C - BACK to C.
  logic             rst_since_r;
  logic             mark_r;
  logic             mark_rst_r;
  logic [  AW-1:0]  mark_bx_r;
  logic [TABLE-1:0] hist_r;
  logic [  AW-1:0]  back_dist  [TABLE];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rst_since_r <= 1'b0;
      mark_r      <= 1'b0;
      mark_rst_r  <= 1'b0;
      mark_bx_r   <= '0;
    end else begin
      mark_r <= i_bx_stb;
      if (i_bx_stb) begin
        rst_since_r <= 1'b0;
        mark_rst_r  <= i_mat_rst || rst_since_r;
        mark_bx_r   <= i_bx_count[AW-1:0];
      end else if (i_mat_rst) begin
        rst_since_r <= 1'b1;
      end
    end
  end

  always_comb begin
    for (int i = 0; i < TABLE; i++) begin
      back_dist[i] = mark_bx_r - AW'(i);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hist_r <= '0;
    end else if (mark_r) begin
      for (int i = 0; i < TABLE; i++) begin
        if (mark_rst_r && (back_dist[i] <= AW'(BACK))) begin
          hist_r[i] <= 1'b1;
        end else if (back_dist[i] == '0) begin
          hist_r[i] <= 1'b0;
        end
      end
    end
  end

  assign o_hits_lost = drop_r[i_bx[AW-1:0]];
  assign o_hist_lost = hist_r[i_bx[AW-1:0]];

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_back_fits :
  assert property (@(posedge i_clk) BACK < TABLE);
`endif

endmodule
