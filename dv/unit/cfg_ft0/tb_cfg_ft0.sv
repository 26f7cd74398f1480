// =============================================================================
// tb_cfg_ft0.sv : configuration unit testbench, build without fine time
// =============================================================================

module tb_cfg_ft0;

  tb_cfg #(
      .FT_BITS(0)
  ) u_tb ();

endmodule
