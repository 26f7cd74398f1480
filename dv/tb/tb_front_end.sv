// =============================================================================
// tb_front_end.sv : discriminator and fine-time outputs with injection
// =============================================================================

module tb_front_end #(
    parameter int unsigned N_CCOL    = 2,
    parameter int unsigned N_CROW    = 2,
    parameter int unsigned FT_BITS   = 3,
    parameter int unsigned INJ_EDGES = 4,
    parameter int unsigned DRIVE_PS  = 5000,
    parameter int unsigned SAMPLE_PS = 12500,
    parameter int unsigned FT_SEED   = 32'h5EED_F7C0
) (
    input  logic                                   i_clk_bx,
    input  logic [8*N_CROW-1:0][8*N_CCOL-1:0]      i_stim_disc,
    input  logic [8*N_CROW-1:0][8*N_CCOL-1:0][2:0] i_stim_ft,
    input  logic [8*N_CROW-1:0][8*N_CCOL-1:0]      i_inj,
    input  logic                                   i_cal,
    output logic [8*N_CROW-1:0][8*N_CCOL-1:0]      o_disc,
    output logic [8*N_CROW-1:0][8*N_CCOL-1:0][2:0] o_ft,
    output int                                     o_cal_count
);

  localparam int unsigned ROWS = 8 * N_CROW;
  localparam int unsigned COLS = 8 * N_CCOL;
  localparam logic [2:0] FT_MASK = 3'((1 << FT_BITS) - 1);

  logic [ROWS-1:0][COLS-1:0] inject;
  logic [ROWS-1:0][COLS-1:0] disc_before;
  logic [ROWS-1:0][COLS-1:0] stim_before;
  int                        inj_start[ROWS][COLS];
  int                        inj_end  [ROWS][COLS];
  logic [31:0]               noise;

  assign o_disc = i_stim_disc | inject;

  // The codes of other edges come from a generator of the module's own, so
  // that drawing them leaves the shared $urandom sequence of the command
  // recovery model, and with it every other case, as it was.
  function automatic logic [31:0] next_noise(input logic [31:0] state);
    logic [31:0] value;
    value = state ^ (state << 13);
    value = value ^ (value >> 17);
    return value ^ (value << 5);
  endfunction

  function automatic logic [2:0] gray(input int bin);
    return 3'(bin ^ (bin >> 1));
  endfunction

  // Gray code of the bin at a leading edge, noise at every other edge
  function automatic void drive_codes();
    for (int r = 0; r < ROWS; r++) begin
      for (int c = 0; c < COLS; c++) begin
        noise = next_noise(noise);
        if (o_disc[r][c] && !disc_before[r][c]) begin
          if (i_stim_disc[r][c] && !stim_before[r][c]) o_ft[r][c] = i_stim_ft[r][c] & FT_MASK;
          else o_ft[r][c] = gray((3 * r + c) % (1 << FT_BITS)) & FT_MASK;
        end else begin
          o_ft[r][c] = noise[2:0] & FT_MASK;
        end
      end
    end
    disc_before = o_disc;
    stim_before = i_stim_disc;
  endfunction

  // A strobe seen at edge n drives the enabled pixels high at edges n+1 .. n+4
  initial begin
    int edge_index;
    edge_index  = -1;
    o_cal_count = 0;
    inject      = '0;
    disc_before = '0;
    stim_before = '0;
    noise       = FT_SEED;
    o_ft        = '0;
    for (int r = 0; r < ROWS; r++) begin
      for (int c = 0; c < COLS; c++) begin
        inj_start[r][c] = -1;
        inj_end[r][c]   = -2;
      end
    end

    // Codes of edge 0, after the player has driven its levels at 1 ps
    #2ps;
    drive_codes();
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

      // Codes once the player's levels for the same edge have settled
      #1ps;
      drive_codes();

      // Strobe as the next edge will sample it
      #((SAMPLE_PS - DRIVE_PS - 1) * 1ps);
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
