// =============================================================================
// erc_guard_sum.sv : registered adder tree over the double columns
// =============================================================================

module erc_guard_sum #(
    parameter  int unsigned N      = 8,
    parameter  int unsigned IN_W   = 14,
    localparam int unsigned LEVELS = (N > 1) ? $clog2(N) : 1,
    localparam int unsigned OUT_W  = IN_W + LEVELS
) (
    input  logic                       i_clk,
    input  logic [    N-1:0][IN_W-1:0] i_in,
    output logic [OUT_W-1:0]           o_sum
);

  localparam int unsigned LEAVES = 1 << LEVELS;

  for (genvar lvl = 0; lvl <= LEVELS; lvl++) begin : g_lvl
    localparam int unsigned NODES = LEAVES >> lvl;
    logic [NODES-1:0][OUT_W-1:0] node;

    if (lvl == 0) begin : g_leaf
      for (genvar i = 0; i < NODES; i++) begin : g_in
        if (i < N) begin : g_used
          assign node[i] = OUT_W'(i_in[i]);
        end else begin : g_pad
          assign node[i] = '0;
        end
      end
    end else begin : g_add
      logic [NODES-1:0][OUT_W-1:0] node_r;
      always_ff @(posedge i_clk) begin
        for (int i = 0; i < NODES; i++) begin
          node_r[i] <= g_lvl[lvl-1].node[2*i] + g_lvl[lvl-1].node[2*i+1];
        end
      end
      assign node = node_r;
    end
  end

  assign o_sum = g_lvl[LEVELS].node[0];

endmodule
