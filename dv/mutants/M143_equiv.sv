// =============================================================================
// M143_equiv.sv : erc_link_pack against its M143 copy
// =============================================================================
module M143_equiv
  import erc_pkg::*;
(
  input logic       i_clk,
  input logic       i_rst_n,
  input enc_chunk_t i_chunk,
  input logic       i_chunk_valid,
  input logic [7:0] i_flush_timeout,
  input logic       i_pop
);

  // ===========================================================================
  // Original and mutant
  // ===========================================================================
  localparam int unsigned DEPTH = 4;

  logic        orig_chunk_ready;
  logic        mut_chunk_ready;
  logic [63:0] orig_block;
  logic [63:0] mut_block;
  logic        orig_block_valid;
  logic        mut_block_valid;

  erc_link_pack #(
    .DEPTH(DEPTH)
  ) u_orig (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .i_chunk        (i_chunk),
    .i_chunk_valid  (i_chunk_valid),
    .o_chunk_ready  (orig_chunk_ready),
    .i_flush_timeout(i_flush_timeout),
    .o_block        (orig_block),
    .o_block_valid  (orig_block_valid),
    .i_pop          (i_pop)
  );

  erc_link_pack_m143 #(
    .DEPTH(DEPTH)
  ) u_mut (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .i_chunk        (i_chunk),
    .i_chunk_valid  (i_chunk_valid),
    .o_chunk_ready  (mut_chunk_ready),
    .i_flush_timeout(i_flush_timeout),
    .o_block        (mut_block),
    .o_block_valid  (mut_block_valid),
    .i_pop          (i_pop)
  );

  // ===========================================================================
  // Auxiliary state
  // ===========================================================================
  // The mutation is the reset value of the idle timer. The timer is read only
  // while the packer holds bits, and it restarts from zero whenever the packer
  // is empty, which it is after reset.
  logic init_r = 1'b1;
  logic same_mem;
  logic same_state;

  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
  end

  always_comb begin
    same_mem = 1'b1;
    for (int i = 0; i < DEPTH; i++) begin
      same_mem &= u_orig.mem_r[i] == u_mut.mem_r[i];
    end
  end

  assign same_state = same_mem && (u_orig.acc_r == u_mut.acc_r) && (u_orig.fill_r == u_mut.fill_r)
                   && (u_orig.ended_r == u_mut.ended_r) && (u_orig.wr_ptr_r == u_mut.wr_ptr_r)
                   && (u_orig.rd_ptr_r == u_mut.rd_ptr_r) && (u_orig.count_r == u_mut.count_r)
                   && (u_orig.ready_r == u_mut.ready_r)
                   && ((u_orig.fill_r == '0) || (u_orig.idle_r == u_mut.idle_r));

  // ===========================================================================
  // Environment
  // ===========================================================================
  // Reset comes first, and both copies power up alike, because only a reset
  // value differs.
  always_comb begin
    if (init_r) begin
      assume (!i_rst_n);
      assume (same_state && (u_orig.idle_r == u_mut.idle_r));
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================
  always_comb begin
    if (!init_r) begin
      assert (mut_chunk_ready == orig_chunk_ready);
      assert (mut_block_valid == orig_block_valid);
      assert (mut_block == orig_block);
      assert (same_state);
    end
  end

endmodule
