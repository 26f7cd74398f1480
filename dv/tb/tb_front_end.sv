// =============================================================================
// tb_front_end.sv : discriminator outputs with calibration injection
// =============================================================================

module tb_front_end #(
    parameter int unsigned N_CCOL    = 2,
    parameter int unsigned N_CROW    = 2,
    parameter int unsigned INJ_EDGES = 4,
    parameter int unsigned DRIVE_PS  = 5000,
    parameter int unsigned SAMPLE_PS = 12500
) (
    input  logic                              i_clk_bx,
    input  logic [8*N_CROW-1:0][8*N_CCOL-1:0] i_stim_disc,
    input  logic [8*N_CROW-1:0][8*N_CCOL-1:0] i_inj,
    input  logic                              i_cal,
    output logic [8*N_CROW-1:0][8*N_CCOL-1:0] o_disc,
    output int                                o_cal_count
);

  localparam int unsigned ROWS = 8 * N_CROW;
  localparam int unsigned COLS = 8 * N_CCOL;

  logic [ROWS-1:0][COLS-1:0] inject;
  int                        inj_start[ROWS][COLS];
  int                        inj_end  [ROWS][COLS];

  assign o_disc = i_stim_disc | inject;

  // A strobe seen at edge n drives the enabled pixels high at edges n+1 .. n+4
  initial begin
    int edge_index;
    edge_index  = -1;
    o_cal_count = 0;
    inject      = '0;
    for (int r = 0; r < ROWS; r++) begin
      for (int c = 0; c < COLS; c++) begin
        inj_start[r][c] = -1;
        inj_end[r][c]   = -2;
      end
    end
    forever begin
      @(posedge i_clk_bx);
      edge_index++;

      // Level for the next edge
      #(DRIVE_PS * 1ps);
      for (int r = 0; r < ROWS; r++) begin
        for (int c = 0; c < COLS; c++) begin
          inject[r][c] = (edge_index + 1 >= inj_start[r][c]) && (edge_index + 1 <= inj_end[r][c]);
        end
      end

      // Strobe as the next edge will sample it
      #((SAMPLE_PS - DRIVE_PS) * 1ps);
      if (i_cal === 1'b1) begin
        o_cal_count++;
        for (int r = 0; r < ROWS; r++) begin
          for (int c = 0; c < COLS; c++) begin
            if (i_inj[r][c] === 1'b1) begin
              if (edge_index + 2 > inj_end[r][c] + 1) inj_start[r][c] = edge_index + 2;
              inj_end[r][c] = edge_index + 1 + INJ_EDGES;
            end
          end
        end
      end
    end
  end

endmodule
