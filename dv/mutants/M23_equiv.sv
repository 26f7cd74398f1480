// =============================================================================
// M23_equiv.sv : erc_enc against its M23 copy
// =============================================================================

`define SAME(r) (u_orig.r == u_mut.r)

module M23_equiv
  import erc_pkg::*;
(
    input logic      i_clk,
    input logic      i_rst_n,
    input evb_item_t i_item,
    input logic      i_valid,
    input logic      i_tot_drop,
    input logic      i_ft_en,
    input logic      i_ready
);

  // ===========================================================================
  // Original and mutant
  // ===========================================================================
  logic       orig_in_ready;
  logic       mut_in_ready;
  enc_chunk_t orig_chunk;
  enc_chunk_t mut_chunk;
  logic       orig_valid;
  logic       mut_valid;

  erc_enc u_orig (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_item    (i_item),
      .i_valid   (i_valid),
      .o_ready   (orig_in_ready),
      .i_tot_drop(i_tot_drop),
      .i_ft_en   (i_ft_en),
      .o_chunk   (orig_chunk),
      .o_valid   (orig_valid),
      .i_ready   (i_ready)
  );

  erc_enc_m23 u_mut (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_item    (i_item),
      .i_valid   (i_valid),
      .o_ready   (mut_in_ready),
      .i_tot_drop(i_tot_drop),
      .i_ft_en   (i_ft_en),
      .o_chunk   (mut_chunk),
      .o_valid   (mut_valid),
      .i_ready   (i_ready)
  );

  // ===========================================================================
  // Auxiliary state
  // ===========================================================================
  logic      init_r = 1'b1;
  logic      expect_start_r;
  logic      reloaded_r;
  logic      hold_r;
  evb_item_t item_q;
  logic      in_fire;

  assign in_fire = i_rst_n && i_valid && orig_in_ready;

  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
    hold_r <= i_rst_n && i_valid && !orig_in_ready;
    item_q <= i_item;
    if (!i_rst_n) begin
      expect_start_r <= 1'b1;
      reloaded_r     <= 1'b0;
    end else if (in_fire) begin
      if (i_item.kind == ITEM_START) begin
        expect_start_r <= 1'b0;
        reloaded_r     <= 1'b1;
      end else if (i_item.kind == ITEM_END) begin
        expect_start_r <= 1'b1;
      end
    end
  end

  // Every register except tot_drop_r, whose reset value is the mutation
  logic same_state;

  // The formatter puts each macro call and operator on its own line, so the
  // list below is left as written.
  // verilog_format: off
  assign same_state = `SAME(bank_ccol_r) && `SAME(bank_crow_r) && `SAME(bank_map_r)
                   && `SAME(bank_tot_r) && `SAME(bank_valid_r) && `SAME(frame_open_r)
                   && `SAME(ft_en_r) && `SAME(g_ft.bank_ft_r) && `SAME(g_ft.tok_ft_r)
                   && `SAME(prev_ccol_r) && `SAME(prev_crow_p1_r)
                   && `SAME(have_prev_r) && `SAME(prev_bx_r) && `SAME(prev_bcid_r)
                   && `SAME(inc_cnt_r)
                   && `SAME(tok_r) && `SAME(tok_valid_r)
                   && `SAME(s1_valid_r) && `SAME(s1_end_r) && `SAME(s1_addr_r)
                   && `SAME(s1_addr_len_r) && `SAME(s1_top_r) && `SAME(s1_top_len_r)
                   && `SAME(s1_quad_r) && `SAME(s1_quad_len_r) && `SAME(s1_pix_r)
                   && `SAME(s1_pix_len_r) && `SAME(s1_hit_r) && `SAME(s1_hit_len_r)
                   && `SAME(s1_ctl_r) && `SAME(s1_ctl_len_r)
                   && `SAME(s2_valid_r) && `SAME(s2_end_r) && `SAME(s2_addr_r)
                   && `SAME(s2_addr_len_r) && `SAME(s2_top_r) && `SAME(s2_top_len_r)
                   && `SAME(s2_quad_r) && `SAME(s2_quad_len_r) && `SAME(s2_qhit_r)
                   && `SAME(s2_qhit_len_r) && `SAME(s2_ctl_r) && `SAME(s2_ctl_len_r)
                   && `SAME(s3_valid_r) && `SAME(s3_end_r) && `SAME(s3_tree_r)
                   && `SAME(s3_tree_len_r) && `SAME(s3_chit_r) && `SAME(s3_chit_len_r)
                   && `SAME(s3_ctl_r) && `SAME(s3_ctl_len_r)
                   && `SAME(s4_valid_r) && `SAME(s4_end_r) && `SAME(s4_rec_r)
                   && `SAME(s4_len_r)
                   && `SAME(u_pack.sent_r) && `SAME(u_pack.acc_r) && `SAME(u_pack.acc_len_r)
                   && `SAME(u_pack.flush_r) && `SAME(u_pack.u_out.count_r)
                   && `SAME(u_pack.u_out.head_r) && `SAME(u_pack.u_out.tail_r);
  // verilog_format: on

  // ===========================================================================
  // Environment
  // ===========================================================================
  // Both copies power up in the same state. Most data registers have no reset,
  // so different power-up values would show on o_chunk without the mutation.
  always_comb begin
    if (init_r) begin
      assume (!i_rst_n);
      assume (same_state && `SAME(tot_drop_r));
    end
    if (i_rst_n && hold_r) begin
      assume (i_valid && (i_item == item_q));
    end
    if (i_rst_n && expect_start_r && i_valid) begin
      assume (i_item.kind == ITEM_START);
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================
  always_comb begin
    assert (orig_chunk == mut_chunk);
    assert (orig_valid == mut_valid);
    assert (orig_in_ready == mut_in_ready);

    // State matches, so k-induction closes
    assert (same_state);
    if (!init_r) begin
      assert (!reloaded_r || `SAME(tot_drop_r));
      assert (reloaded_r || expect_start_r);

      // The TRIG build never loads the STREAM frame history, which reads tot_drop_r
      assert (!u_orig.have_prev_r);
    end
  end

endmodule

`undef SAME
