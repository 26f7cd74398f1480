// =============================================================================
// evb_node_fv.sv : merge node order and conservation proof
// =============================================================================

module evb_node_fv
  import erc_pkg::*;
  import erc_evb_pkg::*;
(
    input logic      i_clk,
    input logic      i_rst_n,
    input mrg_item_t i_a,
    input logic      i_a_valid,
    input mrg_item_t i_b,
    input logic      i_b_valid,
    input logic      i_ready
);

  logic      a_ready;
  logic      b_ready;
  mrg_item_t out;
  logic      out_valid;

  erc_merge_node u_dut (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_a      (i_a),
      .i_a_valid(i_a_valid),
      .o_a_ready(a_ready),
      .i_b      (i_b),
      .i_b_valid(i_b_valid),
      .o_b_ready(b_ready),
      .o_item   (out),
      .o_valid  (out_valid),
      .i_ready  (i_ready)
  );

  // ===========================================================================
  // Auxiliary state
  // ===========================================================================
  // Entries carry a 4-bit serial number per input in tot[3:0].
  logic                      init_r = 1'b1;
  logic      [          3:0] a_ser_r;
  logic      [          3:0] b_ser_r;
  logic      [    SEQ_W-1:0] in_sweep_r;
  logic                      a_open_r;
  logic                      b_open_r;
  logic      [MRG_KEY_W-1:0] a_key_r;
  logic      [MRG_KEY_W-1:0] b_key_r;
  logic      [          3:0] join_a_r;
  logic      [          3:0] join_b_r;
  logic      [          3:0] out_a_r;
  logic      [          3:0] out_b_r;
  logic      [    SEQ_W-1:0] out_sweep_r;
  logic                      out_open_r;
  logic      [MRG_KEY_W-1:0] out_key_r;
  mrg_item_t                 a_q;
  mrg_item_t                 b_q;
  logic                      a_wait_r;
  logic                      b_wait_r;

  logic                      a_take;
  logic                      b_take;
  logic                      out_take;
  logic      [MRG_KEY_W-1:0] a_key;
  logic      [MRG_KEY_W-1:0] b_key;
  logic      [MRG_KEY_W-1:0] out_key;

  assign a_take   = i_a_valid && a_ready;
  assign b_take   = i_b_valid && b_ready;
  assign out_take = out_valid && i_ready;
  assign a_key    = mrg_key(i_a.dc, i_a.row[ROW_W-1:2]);
  assign b_key    = mrg_key(i_b.dc, i_b.row[ROW_W-1:2]);
  assign out_key  = mrg_key(out.dc, out.row[ROW_W-1:2]);

  always_ff @(posedge i_clk) begin
    init_r   <= 1'b0;
    a_q      <= i_a;
    b_q      <= i_b;
    a_wait_r <= i_rst_n && i_a_valid && !a_ready;
    b_wait_r <= i_rst_n && i_b_valid && !b_ready;
    if (!i_rst_n) begin
      a_ser_r     <= '0;
      b_ser_r     <= '0;
      in_sweep_r  <= '0;
      a_open_r    <= 1'b0;
      b_open_r    <= 1'b0;
      a_key_r     <= '0;
      b_key_r     <= '0;
      join_a_r    <= '0;
      join_b_r    <= '0;
      out_a_r     <= '0;
      out_b_r     <= '0;
      out_sweep_r <= '0;
      out_open_r  <= 1'b0;
      out_key_r   <= '0;
    end else begin
      if (a_take && !i_a.marker) begin
        a_ser_r  <= a_ser_r + 4'd1;
        a_open_r <= 1'b1;
        a_key_r  <= a_key;
      end
      if (b_take && !i_b.marker) begin
        b_ser_r  <= b_ser_r + 4'd1;
        b_open_r <= 1'b1;
        b_key_r  <= b_key;
      end
      if (a_take && i_a.marker) begin
        in_sweep_r <= in_sweep_r + SEQ_W'(1);
        a_open_r   <= 1'b0;
        b_open_r   <= 1'b0;
        join_a_r   <= a_ser_r;
        join_b_r   <= b_ser_r;
      end
      if (out_take) begin
        if (out.marker) begin
          out_sweep_r <= out_sweep_r + SEQ_W'(1);
          out_open_r  <= 1'b0;
        end else begin
          out_open_r <= 1'b1;
          out_key_r  <= out_key;
          if (out.dc[0]) begin
            out_b_r <= out_b_r + 4'd1;
          end else begin
            out_a_r <= out_a_r + 4'd1;
          end
        end
      end
    end
  end

  // ===========================================================================
  // Environment
  // ===========================================================================
  always_comb begin
    assume (init_r == !i_rst_n);
    if (a_wait_r) begin
      assume (i_a_valid && (i_a == a_q));
    end
    if (b_wait_r) begin
      assume (i_b_valid && (i_b == b_q));
    end
    // Fields that only ride along are held at zero to keep the state small.
    assume (i_a.hitmap == '0 && i_a.tot[15:4] == '0 && i_a.dropped == '0 && !i_a.col_ovf);
    assume (i_b.hitmap == '0 && i_b.tot[15:4] == '0 && i_b.dropped == '0 && !i_b.col_ovf);
    assume (i_a.ft == '0 && i_b.ft == '0);
    assume (i_a.dc[DC_W-1:2] == '0 && i_a.row[ROW_W-1:4] == '0 && i_a.row[1:0] == '0);
    assume (i_b.dc[DC_W-1:2] == '0 && i_b.row[ROW_W-1:4] == '0 && i_b.row[1:0] == '0);
    if (i_a_valid) begin
      assume (!i_a.dc[0]);
      assume (i_a.seq == in_sweep_r);
      if (!i_a.marker) begin
        assume (i_a.tot[3:0] == a_ser_r);
        assume (!a_open_r || (a_key >= a_key_r));
      end
    end
    if (i_b_valid) begin
      assume (i_b.dc[0]);
      assume (i_b.seq == in_sweep_r);
      if (!i_b.marker) begin
        assume (i_b.tot[3:0] == b_ser_r);
        assume (!b_open_r || (b_key >= b_key_r));
      end
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================
  always_comb begin
    if (i_rst_n && !init_r) begin
      // Markers leave both inputs together
      if (a_take && i_a.marker) begin
        assert (b_take && i_b.marker);
      end
      if (b_take && i_b.marker) begin
        assert (a_take && i_a.marker);
      end
      if (out_valid) begin
        assert (out.seq == out_sweep_r);
        if (out.marker) begin
          assert (out_a_r == join_a_r);
          assert (out_b_r == join_b_r);
        end else begin
          assert (!out_open_r || (out_key >= out_key_r));
          if (out.dc[0]) begin
            assert (out.tot[3:0] == out_b_r);
          end else begin
            assert (out.tot[3:0] == out_a_r);
          end
        end
      end
    end
  end

endmodule
