// =============================================================================
// tb_cmd_cdr.sv : command recovery model with bit errors and slips
// =============================================================================

module tb_cmd_cdr #(
    parameter int unsigned DRIVE_PS = 6000
) (
    input  logic       i_clk_bx,
    input  logic [3:0] i_nibble,
    output logic [3:0] o_nibble,
    output int         o_flips,
    output int         o_slips
);

  real         ber;
  int unsigned ber_threshold;
  int          slip_edge;
  int unsigned seed;
  bit          serial        [$];

  // Recovered nibble for the next edge
  task automatic recover(input int edge_index);
    bit [3:0] nibble;
    for (int b = 3; b >= 0; b--) serial.push_back(i_nibble[b]);

    // The recovered clock repeats one bit, so the stream arrives one bit late
    if (edge_index == slip_edge) begin
      serial.push_front(serial[0]);
      o_slips++;
    end

    for (int b = 3; b >= 0; b--) begin
      nibble[b] = serial.pop_front();
      if (ber_threshold != 0 && $urandom() < ber_threshold) begin
        nibble[b] = !nibble[b];
        o_flips++;
      end
    end
    o_nibble = nibble;
  endtask

  initial begin
    int    edge_index;
    string text;

    // Options
    ber       = 0.0;
    slip_edge = -1;
    seed      = 1;
    if ($value$plusargs("ber=%s", text)) ber = text.atoreal();
    void'($value$plusargs("slip=%d", slip_edge));
    void'($value$plusargs("seed=%d", seed));
    if (ber < 0.0 || ber > 1.0) begin
      $display("FAIL cdr: +ber=%f out of range", ber);
      $fatal(1, "bad option");
    end
    ber_threshold = 32'(longint'(ber * 4294967295.0));
    void'($urandom(seed));

    o_nibble = '0;
    o_flips  = 0;
    o_slips  = 0;
    #(DRIVE_PS * 1ps);
    edge_index = 0;
    recover(edge_index);
    forever begin
      @(posedge i_clk_bx);
      #(DRIVE_PS * 1ps);
      edge_index++;
      recover(edge_index);
    end
  end

endmodule
