// =============================================================================
// erc_ram_fakeregfile_128x64.sv : simulation model of the ASAP7 register file
// =============================================================================

// The module carries the macro's own name and pins, so that synthesis with
// the macro library black-boxes it and keeps the liberty view.
module fakeregfile_128x64 (
  input  logic        rclk,
  input  logic        wclk,
  input  logic        ren_in,
  input  logic        wen_in,
  input  logic [ 6:0] raddr_in,
  input  logic [ 6:0] waddr_in,
  input  logic [63:0] wdata_in,
  input  logic [63:0] wmask_in,
  output logic [63:0] rdata_out
);

  logic [63:0] mem_r[128];

  always_ff @(posedge wclk) begin
    if (wen_in) begin
      mem_r[waddr_in] <= (mem_r[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

  // The output holds between reads. A read of the row being written returns
  // the old data.
  always_ff @(posedge rclk) begin
    if (ren_in) begin
      rdata_out <= mem_r[raddr_in];
    end
  end

endmodule
