// =============================================================================
// erc_guard_flag.sv : lowest flagged region picker with clear hold
// =============================================================================

module erc_guard_flag
  import erc_pkg::*;
#(
    parameter  int unsigned N_DC     = 8,
    parameter  int unsigned CLR_HOLD = STATUS_LAT + 4,
    localparam int unsigned GROUP    = 16,
    localparam int unsigned GROUPS   = (N_DC + GROUP - 1) / GROUP,
    localparam int unsigned HOLD_W   = $clog2(CLR_HOLD + 1)
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic                             i_valid,
    input logic       [N_DC-1:0]            i_flag,
    input logic       [N_DC-1:0][ROW_W-1:0] i_row,
    input flag_kind_e [N_DC-1:0]            i_kind,

    output logic                   o_pick,
    output logic       [ DC_W-1:0] o_dc,
    output logic       [ROW_W-1:0] o_row,
    output flag_kind_e             o_kind
);

  localparam int unsigned GIDX_W = $clog2(GROUP);

  // ---------------------------------------------------------------------------
  // Clear hold per double column
  // ---------------------------------------------------------------------------
  // A region stays flagged in the status chain until its clear has gone round
  // the matrix, so its DC is skipped for CLR_HOLD crossings after a pick.
  logic [N_DC-1:0][HOLD_W-1:0] hold_r;
  logic [N_DC-1:0]             eligible;

  for (genvar d = 0; d < N_DC; d++) begin : g_elig
    assign eligible[d] = i_flag[d] && (hold_r[d] == '0);
  end

  // ---------------------------------------------------------------------------
  // Stage 1: lowest eligible DC in each group
  // ---------------------------------------------------------------------------
  logic       [GROUPS-1:0]             grp_any_r;
  logic       [GROUPS-1:0][GIDX_W-1:0] grp_idx_r;
  logic       [GROUPS-1:0][ ROW_W-1:0] grp_row_r;
  flag_kind_e [GROUPS-1:0]             grp_kind_r;
  logic                                s1_valid_r;

  always_ff @(posedge i_clk) begin
    for (int g = 0; g < GROUPS; g++) begin
      grp_any_r[g]  <= 1'b0;
      grp_idx_r[g]  <= '0;
      grp_row_r[g]  <= '0;
      grp_kind_r[g] <= FLAG_NONE;
      for (int i = GROUP - 1; i >= 0; i--) begin
        if (g * GROUP + i < N_DC) begin
          if (eligible[g*GROUP+i]) begin
            grp_any_r[g]  <= 1'b1;
            grp_idx_r[g]  <= GIDX_W'(i);
            grp_row_r[g]  <= i_row[g*GROUP+i];
            grp_kind_r[g] <= i_kind[g*GROUP+i];
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 2: lowest group
  // ---------------------------------------------------------------------------
  logic                   pick_r;
  logic       [ DC_W-1:0] dc_r;
  logic       [ROW_W-1:0] row_r;
  flag_kind_e             kind_r;
  logic                   pick_nxt;
  logic       [ DC_W-1:0] dc_nxt;
  logic       [ROW_W-1:0] row_nxt;
  flag_kind_e             kind_nxt;

  always_comb begin
    pick_nxt = 1'b0;
    dc_nxt   = '0;
    row_nxt  = '0;
    kind_nxt = FLAG_NONE;
    for (int g = GROUPS - 1; g >= 0; g--) begin
      if (grp_any_r[g]) begin
        pick_nxt = s1_valid_r;
        dc_nxt   = DC_W'(g * GROUP) + DC_W'(grp_idx_r[g]);
        row_nxt  = grp_row_r[g];
        kind_nxt = grp_kind_r[g];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r <= 1'b0;
      pick_r     <= 1'b0;
      hold_r     <= '0;
    end else begin
      s1_valid_r <= i_valid;
      pick_r     <= pick_nxt;

      for (int d = 0; d < N_DC; d++) begin
        if (i_valid && hold_r[d] != '0) begin
          hold_r[d] <= hold_r[d] - HOLD_W'(1);
        end
      end
      if (pick_nxt) begin
        hold_r[dc_nxt] <= HOLD_W'(CLR_HOLD);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (pick_nxt) begin
      dc_r   <= dc_nxt;
      row_r  <= row_nxt;
      kind_r <= kind_nxt;
    end
  end

  assign o_pick = pick_r;
  assign o_dc   = dc_r;
  assign o_row  = row_r;
  assign o_kind = kind_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_valid_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |=> !i_valid ##1 !i_valid);

  a_pick_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pick_nxt |-> (dc_nxt < DC_W'(N_DC)));

  logic [N_DC-1:0] eligible_q;
  always_ff @(posedge i_clk) eligible_q <= eligible;

  a_pick_was_eligible :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    pick_nxt |-> ((eligible_q & (N_DC'(1) << dc_nxt)) != '0));
`endif

endmodule
