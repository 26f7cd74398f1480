// =============================================================================
// M169_count.sv : STREAM overflow count block, design or mutant text
// =============================================================================
module M169_count #(
    parameter bit MUTANT = 1'b0
) (
    input  logic        i_clk_per,
    input  logic        i_rst_per_n,
    input  logic        i_ovf,
    input  logic        i_cnt_clear,
    output logic        o_any,
    output logic [15:0] o_cnt
);

  // The included block is cut from erc_stream_top and its M169 copy and
  // reads these names.
  logic rst_per_n;
  logic eoc_ovf;
  logic cnt_clear;

  assign rst_per_n = i_rst_per_n;
  assign eoc_ovf   = i_ovf;
  assign cnt_clear = i_cnt_clear;

  if (MUTANT) begin : g_mutant
    `include "M169_count_mutant.svh"
    assign o_any = eoc_ovf_any_r;
    assign o_cnt = eoc_ovf_cnt_r;
  end else begin : g_design
    `include "M169_count_design.svh"
    assign o_any = eoc_ovf_any_r;
    assign o_cnt = eoc_ovf_cnt_r;
  end

endmodule
