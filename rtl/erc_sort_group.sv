// =============================================================================
// erc_sort_group.sv : insertion sorter of one group by core
// =============================================================================

module erc_sort_group
  import erc_pkg::*;
  import erc_sort_pkg::*;
#(
  parameter int unsigned GROUP   = SORT_GROUP,
  parameter int unsigned FT_BITS = FT_MAX,
  localparam int unsigned CW   = $clog2(GROUP + 1)
) (
  input  logic                    i_clk,
  input  logic                    i_rst_n,
  // entries of released slots
  input  logic                    i_valid,
  input  sort_entry_t             i_entry,
  input  sort_xing_t              i_xing,
  input  logic                    i_first,
  input  logic                    i_last,
  output logic                    o_ready,
  // sorted group
  output logic                    o_grp_valid,
  output sort_entry_t [GROUP-1:0] o_grp_entry,
  output logic        [   CW-1:0] o_grp_cnt,
  output sort_xing_t              o_grp_xing,
  output logic                    o_grp_first,
  output logic                    o_grp_last,
  input  logic                    i_grp_take
);

  localparam logic [FT_FIELD_W-1:0] FT_KEEP = {PIX_PER_REGION{FT_MAX'((1 << FT_BITS) - 1)}};

  // ---------------------------------------------------------------------------
  // Group state
  // ---------------------------------------------------------------------------
  sort_entry_t [GROUP-1:0] entry_r;
  logic        [   CW-1:0] cnt_r;
  logic                    done_r;
  sort_xing_t              xing_r;
  logic                    first_r;
  logic                    last_r;
  logic                    accept;
  logic        [   CW-1:0] fill;

  // A new group starts in the cycle the full one is taken.
  assign o_ready = !done_r || i_grp_take;
  assign accept  = i_valid && o_ready;
  assign fill    = i_grp_take ? '0 : cnt_r;

  // ---------------------------------------------------------------------------
  // Insertion
  // ---------------------------------------------------------------------------
  // Every held entry with a higher key moves up one place. Equal keys keep
  // their arrival order.
  logic [SORT_KEY_W-1:0]   new_key;
  logic [     GROUP-1:0]   above;
  sort_entry_t             entry_in;
  sort_entry_t [GROUP-1:0] entry_nxt;

  always_comb begin
    entry_in    = i_entry;
    entry_in.ft = i_entry.ft & FT_KEEP;
  end

  assign new_key = sort_key(i_entry);

  always_comb begin
    for (int i = 0; i < GROUP; i++) begin
      above[i] = (CW'(i) >= fill) || (sort_key(entry_r[i]) > new_key);
    end
    for (int i = 0; i < GROUP; i++) begin
      if (!above[i]) begin
        entry_nxt[i] = entry_r[i];
      end else if ((i == 0) || !above[(i == 0) ? 0 : i - 1]) begin
        entry_nxt[i] = entry_in;
      end else begin
        entry_nxt[i] = entry_r[(i == 0) ? 0 : i - 1];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (accept) begin
      entry_r <= entry_nxt;
      if (fill == '0) begin
        xing_r  <= i_xing;
        first_r <= i_first;
      end
      last_r <= i_last;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cnt_r  <= '0;
      done_r <= 1'b0;
    end else if (accept) begin
      cnt_r  <= fill + 1'b1;
      done_r <= i_last || (fill == CW'(GROUP - 1));
    end else if (i_grp_take) begin
      cnt_r  <= '0;
      done_r <= 1'b0;
    end
  end

  assign o_grp_valid = done_r;
  assign o_grp_entry = entry_r;
  assign o_grp_cnt   = cnt_r;
  assign o_grp_xing  = xing_r;
  assign o_grp_first = first_r;
  assign o_grp_last  = last_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  logic sorted;

  always_comb begin
    sorted = 1'b1;
    for (int i = 1; i < GROUP; i++) begin
      if ((CW'(i) < cnt_r) && (sort_key(entry_r[i-1]) > sort_key(entry_r[i]))) begin
        sorted = 1'b0;
      end
    end
  end

  a_sorted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) sorted);

  a_take_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_grp_take |-> done_r);

  a_one_crossing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    accept && (fill != '0) |-> (i_xing == xing_r) && !i_first);

  a_group_starts_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    accept && i_first |-> fill == '0);

  a_done_rule :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    done_r == ((cnt_r != '0) && (last_r || (cnt_r == CW'(GROUP)))));

  a_count_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cnt_r <= CW'(GROUP));
`endif

endmodule
