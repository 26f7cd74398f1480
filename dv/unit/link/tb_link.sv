// =============================================================================
// tb_link.sv : erc_link testbench with lane decoder
// =============================================================================

// The models below update testbench state with blocking assignments on the
// clock edge, which is intended here.
/* verilator lint_off BLKSEQ */

module tb_link;
  import erc_pkg::*;

  localparam int unsigned BX_DIV = 10;
  localparam int unsigned WATCHDOG = 400_000;

  // ---------------------------------------------------------------------------
  // Run settings
  // ---------------------------------------------------------------------------
  int unsigned                         seed;
  int unsigned                         traffic_cycles;
  int unsigned                         resets;
  int unsigned                         busy_pct;
  int unsigned                         ctrl_pct;

  logic        [      7:0]             flush_timeout;
  logic        [      3:0]             ctrl_cap;
  logic        [     15:0]             align_period;

  // ---------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------
  logic                                clk;
  logic                                rst_n;
  logic                                bx_stb;
  enc_chunk_t                          chunk;
  logic                                chunk_valid;
  logic                                chunk_ready;
  rdbk_t                               rdbk;
  logic                                rdbk_valid;
  logic                                rdbk_ready;
  ctrl_blk_t                           ctrl;
  logic                                ctrl_valid;
  logic                                ctrl_ready;
  logic        [LANES-1:0][LANE_W-1:0] lane;

  erc_link u_dut (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_bx_stb       (bx_stb),
      .i_chunk        (chunk),
      .i_chunk_valid  (chunk_valid),
      .o_chunk_ready  (chunk_ready),
      .i_rdbk         (rdbk),
      .i_rdbk_valid   (rdbk_valid),
      .o_rdbk_ready   (rdbk_ready),
      .i_ctrl         (ctrl),
      .i_ctrl_valid   (ctrl_valid),
      .o_ctrl_ready   (ctrl_ready),
      .i_flush_timeout(flush_timeout),
      .i_ctrl_cap     (ctrl_cap),
      .i_align_period (align_period),
      .o_lane         (lane)
  );

  // ---------------------------------------------------------------------------
  // Clock, strobe and watchdog
  // ---------------------------------------------------------------------------
  int unsigned cycle;
  int unsigned phase;

  initial clk = 1'b0;
  always #1 clk = ~clk;

  initial begin
    cycle  = 0;
    phase  = 0;
    bx_stb = 1'b0;
  end

  always @(posedge clk) begin
    cycle  <= cycle + 1;
    phase  <= (phase == BX_DIV - 1) ? 0 : phase + 1;
    bx_stb <= (phase == BX_DIV - 2);
    if (cycle > WATCHDOG) begin
      $display("FAIL watchdog at cycle %0d", cycle);
      $fatal(1);
    end
  end

  // ---------------------------------------------------------------------------
  // Checks and failures
  // ---------------------------------------------------------------------------
  int unsigned n_data;
  int unsigned n_rdbk;
  int unsigned n_ctrl;
  int unsigned n_idle;
  int unsigned n_marker;
  int unsigned n_fill;
  int unsigned n_cap;
  int unsigned n_slot;
  int unsigned n_reset_cycles;

  task automatic fail(input string msg);
    $display("FAIL cycle %0d seed %0d: %s", cycle, seed, msg);
    $fatal(1);
  endtask

  // ---------------------------------------------------------------------------
  // Expected data blocks from the packing and fill rules
  // ---------------------------------------------------------------------------
  logic        [63:0] exp_data    [$];
  rdbk_t              exp_rdbk    [$];
  ctrl_blk_t          exp_ctrl    [$];
  logic        [63:0] model_acc;
  int unsigned        model_fill;
  int unsigned        model_idle;
  logic               model_ended;
  logic               rst_q;

  task automatic model_reset();
    exp_data.delete();
    exp_rdbk.delete();
    exp_ctrl.delete();
    model_acc   = '0;
    model_fill  = 0;
    model_idle  = 0;
    model_ended = 1'b0;
  endtask

  task automatic model_chunk(input enc_chunk_t c);
    for (int i = 0; i < int'(c.nbits); i++) begin
      model_acc[63-model_fill] = c.data[63-i];
      model_fill++;
      if (model_fill == 64) begin
        exp_data.push_back(model_acc);
        model_acc  = '0;
        model_fill = 0;
      end
    end
  endtask

  always @(posedge clk) begin
    if (rst_n) begin
      if (chunk_valid && chunk_ready) begin
        model_chunk(chunk);
        model_idle  = 0;
        model_ended = (chunk.nbits < 64);
      end else if (!chunk_valid && chunk_ready && model_fill != 0 && model_ended
                   && model_idle >= int'(flush_timeout)) begin
        for (int i = model_fill; i < 64; i++) begin
          model_acc[63-i] = 1'b1;
        end
        exp_data.push_back(model_acc);
        model_acc  = '0;
        model_fill = 0;
        model_idle = 0;
        n_fill++;
      end else if (chunk_valid || model_fill == 0) begin
        model_idle = 0;
      end else begin
        model_idle++;
      end

      if (rdbk_valid && rdbk_ready) begin
        exp_rdbk.push_back(rdbk);
      end
      if (ctrl_valid && ctrl_ready) begin
        exp_ctrl.push_back(ctrl);
      end
    end else if (!rst_q) begin
      n_reset_cycles++;
      if (lane != '0) begin
        fail($sformatf("lane word %h during reset", lane));
      end
    end

    // Nothing may be taken in reset or in the first cycle after it.
    if (!rst_q && (chunk_ready || rdbk_ready || ctrl_ready)) begin
      fail("ready asserted during reset");
    end
    rst_q <= rst_n;
  end

  // ---------------------------------------------------------------------------
  // Lane decoder
  // ---------------------------------------------------------------------------
  logic        [    127:0]             lane_bits [LANES];
  int unsigned                         lane_nbits[LANES];
  logic                                lane_live [LANES];
  logic        [     57:0]             descr     [LANES];
  logic        [     65:0]             lane_blk  [LANES] [$];
  int unsigned                         zero_words[LANES];
  int                                  last_ctrl [LANES];
  int unsigned                         slot;
  logic                                stb_seen;
  logic        [LANES-1:0][LANE_W-1:0] lane_prev;

  task automatic decoder_reset();
    for (int l = 0; l < LANES; l++) begin
      lane_bits[l]  = '0;
      lane_nbits[l] = 0;
      lane_live[l]  = 1'b0;
      descr[l]      = '1;
      lane_blk[l].delete();
      zero_words[l] = 0;
      last_ctrl[l]  = -1000;
    end
    slot = 0;
  endtask

  // Serial descrambler, bit 0 of the history is the latest received bit.
  function automatic logic [63:0] descramble(inout logic [57:0] hist, input logic [63:0] bits);
    logic [63:0] out;
    for (int i = 63; i >= 0; i--) begin
      out[i] = bits[i] ^ hist[38] ^ hist[57];
      hist   = {hist[56:0], bits[i]};
    end
    return out;
  endfunction

  task automatic lane_word(input int l, input logic [31:0] w);
    logic [65:0] blk;
    if (!lane_live[l]) begin
      if (w == '0) begin
        zero_words[l]++;
        if (zero_words[l] > 2) begin
          fail($sformatf("lane %0d silent for %0d words after reset", l, zero_words[l]));
        end
        return;
      end
      lane_live[l] = 1'b1;
    end
    lane_bits[l][127-lane_nbits[l]-:32] = w;
    lane_nbits[l] += 32;
    if (lane_nbits[l] >= 66) begin
      blk = lane_bits[l][127-:66];
      lane_bits[l] = lane_bits[l] << 66;
      lane_nbits[l] -= 66;
      if (blk[65:64] != 2'b01 && blk[65:64] != 2'b10) begin
        fail($sformatf("lane %0d block %0d bad sync header %b", l, slot, blk[65:64]));
      end
      blk[63:0] = descramble(descr[l], blk[63:0]);
      lane_blk[l].push_back(blk);
    end
  endtask

  task automatic check_slot();
    logic      [65:0] blk             [LANES];
    logic             marker_expected;
    logic      [ 7:0] btype;
    logic      [55:0] pay;
    rdbk_t            r;
    ctrl_blk_t        c;

    for (int l = 0; l < LANES; l++) begin
      blk[l] = lane_blk[l].pop_front();
    end
    marker_expected = (align_period != 0) && (slot % int'(align_period) == 0);

    for (int l = 0; l < LANES; l++) begin
      btype = blk[l][63:56];
      pay   = blk[l][55:0];

      if (blk[l][65:64] == 2'b10 && btype == BLK_ALIGN) begin
        if (!marker_expected) begin
          fail($sformatf("marker on lane %0d at block %0d, period %0d", l, slot, align_period));
        end
        if (pay != {4'(l), 16'(slot / int'(align_period)), 36'd0}) begin
          fail($sformatf("marker payload %h on lane %0d at block %0d", pay, l, slot));
        end
        n_marker++;
        continue;
      end
      if (marker_expected) begin
        fail($sformatf("no marker on lane %0d at block %0d", l, slot));
      end

      if (blk[l][65:64] == 2'b01) begin
        if (exp_data.size() == 0) begin
          fail($sformatf("unexpected data block %h on lane %0d", blk[l][63:0], l));
        end
        if (blk[l][63:0] != exp_data[0]) begin
          fail($sformatf(
               "data block %0d lane %0d: expected %h seen %h", slot, l, exp_data[0], blk[l][63:0]));
        end
        void'(exp_data.pop_front());
        n_data++;
        continue;
      end

      case (btype)
        BLK_IDLE: begin
          if (pay != '0) begin
            fail($sformatf("idle payload %h", pay));
          end
          n_idle++;
        end
        BLK_RDBK: begin
          if (exp_rdbk.size() == 0) begin
            fail("unexpected readback block");
          end
          r = exp_rdbk.pop_front();
          if (pay != {r.addr, r.data, 8'd0}) begin
            fail($sformatf("readback expected %h %h seen %h", r.addr, r.data, pay));
          end
          n_rdbk++;
        end
        BLK_STAT, BLK_ERR: begin
          if (exp_ctrl.size() == 0) begin
            fail("unexpected status or error block");
          end
          c = exp_ctrl.pop_front();
          if (blk[l][63:0] != c) begin
            fail($sformatf("control block expected %h seen %h", c, blk[l][63:0]));
          end
          n_ctrl++;
        end
        default: fail($sformatf("unknown block type %h on lane %0d", btype, l));
      endcase

      if (btype != BLK_IDLE) begin
        if (ctrl_cap > 1 && int'(slot) - last_ctrl[l] < int'(ctrl_cap)) begin
          fail($sformatf(
               "lane %0d control blocks at %0d and %0d, cap %0d", l, last_ctrl[l], slot, ctrl_cap));
        end
        last_ctrl[l] = slot;
        n_cap++;
      end
    end
    slot++;
    n_slot++;
  endtask

  always @(posedge clk) begin
    stb_seen <= bx_stb && rst_n;
  end

  always @(negedge clk) begin
    if (rst_q && lane != lane_prev && !stb_seen) begin
      fail("lane word changed outside a crossing strobe");
    end
    lane_prev <= lane;
    if (rst_n && stb_seen) begin
      for (int l = 0; l < LANES; l++) begin
        lane_word(l, lane[l]);
      end
      while (lane_blk[0].size() > 0 && lane_blk[1].size() > 0 && lane_blk[2].size() > 0
             && lane_blk[3].size() > 0) begin
        check_slot();
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Sources
  // ---------------------------------------------------------------------------
  logic        stop_traffic;
  logic        src_abort;
  logic [15:0] rdbk_addr;

  function automatic int unsigned rand_range(input int unsigned lo, input int unsigned hi);
    return lo + ($urandom % (hi - lo + 1));
  endfunction

  task automatic wait_cycles(input int unsigned n);
    repeat (n) @(negedge clk);
  endtask

  task automatic send_chunk(input logic [63:0] bits, input int unsigned nbits);
    chunk.nbits = 7'(nbits);
    chunk.data  = bits | ({$urandom, $urandom} & ({64{1'b1}} >> nbits));
    chunk_valid = 1'b1;
    do begin
      @(posedge clk);
      if (!rst_n) begin
        src_abort = 1'b1;
      end
    end while (!(chunk_valid && chunk_ready) && !src_abort);
    @(negedge clk);
    chunk_valid = 1'b0;
    chunk.data  = 64'($urandom);
  endtask

  // An event is a 0 bit and random bits after it, sent in full chunks and a
  // short last one. An event that fills its last chunk is closed by a chunk of
  // 0 bits, or not, as an encoder without that rule would do.
  task automatic send_event();
    int unsigned length;
    int unsigned left;
    int unsigned n;
    logic [63:0] bits;
    case ($urandom % 8)
      0: length = 64 * rand_range(1, 6);
      1: length = rand_range(200, 900);
      default: length = rand_range(1, 120);
    endcase
    left = length;
    src_abort = 1'b0;
    while (left > 0 && !src_abort) begin
      n    = (left > 64) ? 64 : left;
      bits = {$urandom, $urandom} & ~({64{1'b1}} >> n);
      if (left == length) begin
        bits[63] = 1'b0;
      end
      send_chunk(bits, n);
      left -= n;
      if (left > 0 && $urandom % 100 >= busy_pct) begin
        wait_cycles(rand_range(0, 3 * int'(flush_timeout) + 6));
      end
    end
    if (!src_abort && length % 64 == 0 && $urandom % 2 == 0) begin
      send_chunk('0, 0);
    end
  endtask

  initial begin
    chunk_valid = 1'b0;
    chunk       = '0;
    src_abort   = 1'b0;
    wait (rst_n === 1'b1);
    @(negedge clk);
    while (!stop_traffic) begin
      if (!rst_n) begin
        @(negedge clk);
        continue;
      end
      send_event();
      if ($urandom % 100 >= busy_pct) begin
        wait_cycles(rand_range(0, 3 * int'(flush_timeout) + 6));
      end
    end

    // A last empty chunk lets the final event be closed with fill
    send_chunk('0, 0);
  end

  always @(posedge clk) begin
    if (!rst_n || (stop_traffic && !(rdbk_valid && !rdbk_ready))) begin
      rdbk_valid <= 1'b0;
    end else if (!(rdbk_valid && !rdbk_ready) && $urandom % 1000 < ctrl_pct) begin
      rdbk_addr  <= rdbk_addr + 16'd1;
      rdbk.addr  <= rdbk_addr;
      rdbk.data  <= $urandom;
      rdbk_valid <= 1'b1;
    end else if (rdbk_ready) begin
      rdbk_valid <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (!rst_n || (stop_traffic && !(ctrl_valid && !ctrl_ready))) begin
      ctrl_valid <= 1'b0;
    end else if (!(ctrl_valid && !ctrl_ready) && $urandom % 1000 < ctrl_pct) begin
      ctrl.btype   <= ($urandom % 2 == 0) ? BLK_STAT : BLK_ERR;
      ctrl.payload <= 56'({$urandom, $urandom});
      ctrl_valid   <= 1'b1;
    end else if (ctrl_ready) begin
      ctrl_valid <= 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  task automatic apply_reset(input int unsigned len);
    @(negedge clk);
    rst_n = 1'b0;
    wait_cycles(len);
    model_reset();
    decoder_reset();
    rst_n = 1'b1;
  endtask

  initial begin
    int unsigned reset_at[$];
    int unsigned drain;

    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    if (!$value$plusargs("cycles=%d", traffic_cycles)) begin
      traffic_cycles = 60_000;
    end
    if (!$value$plusargs("resets=%d", resets)) begin
      resets = 2;
    end
    void'($urandom(seed));

    flush_timeout = 8'(rand_range(0, 40));
    ctrl_cap      = 4'(rand_range(0, 8));
    align_period  = ($urandom % 6 == 0) ? 16'd0 : 16'(rand_range(2, 60));
    busy_pct      = rand_range(10, 95);
    ctrl_pct      = rand_range(2, 60);
    void'($value$plusargs("flush=%d", flush_timeout));
    void'($value$plusargs("cap=%d", ctrl_cap));
    void'($value$plusargs("align=%d", align_period));
    $display("seed %0d flush_timeout %0d ctrl_cap %0d align_period %0d busy %0d%% ctrl %0d/1000",
             seed, flush_timeout, ctrl_cap, align_period, busy_pct, ctrl_pct);

    n_data = 0;
    n_rdbk = 0;
    n_ctrl = 0;
    n_idle = 0;
    n_marker = 0;
    n_fill = 0;
    n_cap = 0;
    n_slot = 0;
    n_reset_cycles = 0;
    stop_traffic = 1'b0;
    lane_prev = '0;
    rst_q = 1'b1;
    model_reset();
    decoder_reset();

    // Reset from random state
    rst_n = 1'b0;
    wait_cycles(rand_range(3, 20));
    rst_n = 1'b1;

    for (int i = 0; i < int'(resets); i++) begin
      reset_at.push_back(rand_range(traffic_cycles / 8, traffic_cycles - traffic_cycles / 8));
    end
    reset_at.sort();
    for (int i = 0; i < reset_at.size(); i++) begin
      wait (cycle >= reset_at[i]);
      apply_reset(rand_range(1, 30));
    end
    wait (cycle >= traffic_cycles);

    // Drain
    stop_traffic = 1'b1;
    drain = 0;
    while ((exp_data.size() != 0 || exp_rdbk.size() != 0 || exp_ctrl.size() != 0
            || model_fill != 0) && drain < 20_000) begin
      @(negedge clk);
      drain++;
    end
    if (drain >= 20_000) begin
      fail($sformatf(
           "not drained: %0d data, %0d readback, %0d control blocks, %0d bits left",
           exp_data.size(),
           exp_rdbk.size(),
           exp_ctrl.size(),
           model_fill
           ));
    end
    wait_cycles(200);

    $display("slots %0d data %0d readback %0d control %0d idle %0d markers %0d fills %0d", n_slot,
             n_data, n_rdbk, n_ctrl, n_idle, n_marker, n_fill);
    if (n_data == 0 || n_slot < 1000 || (align_period != 0 && n_marker == 0)) begin
      fail("too little traffic checked");
    end
    $display("PASS tb_link seed %0d: %0d checks", seed,
             n_slot + n_data + n_rdbk + n_ctrl + n_idle + n_marker + n_cap);
    $finish;
  end

endmodule
