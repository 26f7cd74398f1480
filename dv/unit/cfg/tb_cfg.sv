// =============================================================================
// tb_cfg.sv : configuration unit testbench
// =============================================================================

module tb_cfg
  import erc_pkg::*;
#(
    parameter int unsigned FT_BITS = FT_MAX
);

  // ---------------------------------------------------------------------------
  // Constants
  // ---------------------------------------------------------------------------
  localparam int N_DC = 20;
  localparam int BX_PERIOD = 10;
  localparam int RANDOM_REQUESTS = 6000;
  localparam int WATCHDOG = 400_000;
  localparam int QUEUE_DEPTH = 4;

  // Reset values, in register address order
  localparam longint RESET_VALUE[16] = '{
      0,
      500,
      1,
      1,
      'hFFFF,
      'h3FFF,
      512,
      2048,
      16,
      128,
      4096,
      32,
      32,
      8,
      1024,
      0
  };
  localparam longint FIELD_MAX[16] = '{
      3,
      511,
      8,
      'hFF,
      'hFFFF,
      'h3FFF,
      'hFFFF,
      'hFFFF,
      'hFF,
      'hFF,
      'hFFFF,
      'hFF,
      'hFF,
      'hF,
      'hFFFF,
      'hFFFF
  };

  // ---------------------------------------------------------------------------
  // Clock and DUT
  // ---------------------------------------------------------------------------
  logic                   clk;
  logic                   rst_n;
  logic                   bx_stb;
  logic                   mat_rst;
  reg_req_t               req;
  cmd_stat_t              cmd_stat;
  trig_stat_t             trig_stat;
  trig_stat_t             trig_stat_in;
  bit                     walk_corr;
  bit                     trig_derr;
  bit                     sort_derr;
  sort_stat_t             sort_stat_in;
  guard_stat_t            guard_stat;
  evb_stat_t              evb_stat;
  pcfg_rsp_t   pcfg_rsp;
  cfg_t                   cfg;
  logic                   cnt_clear;
  pcfg_req_t              pcfg;
  rdbk_t                  rdbk;
  logic                   rdbk_valid;
  logic                   rdbk_ready;

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // The trigger table reports its own corrections beside its counters
  always_comb begin
    trig_stat_in           = trig_stat;
    trig_stat_in.seu_corr  = walk_corr;
    trig_stat_in.bcid_derr = trig_derr;
    sort_stat_in           = '0;
    sort_stat_in.bcid_derr = sort_derr;
  end

  erc_cfg #(
      .FT_BITS(FT_BITS)
  ) dut (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_bx_stb    (bx_stb),
      .i_mat_rst   (mat_rst),
      .i_reg       (req),
      .i_cmd_stat  (cmd_stat),
      .i_trig_stat (trig_stat_in),
      .i_guard_stat(guard_stat),
      .i_evb_stat  (evb_stat),
      .i_sort_stat (sort_stat_in),
      .i_pcfg_rsp  (pcfg_rsp),
      .o_cfg       (cfg),
      .o_cnt_clear (cnt_clear),
      .o_pcfg      (pcfg),
      .o_rdbk      (rdbk),
      .o_rdbk_valid(rdbk_valid),
      .i_rdbk_ready(rdbk_ready)
  );

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------
  longint checks;
  longint cyc;
  int     seed;

  task automatic fail(input string msg);
    $display("FAIL %s (cycle %0d, seed %0d)", msg, cyc, seed);
    $fatal(1, "tb_cfg failed");
  endtask

  task automatic expect_eq(input string what, input longint seen, input longint expected);
    checks++;
    if (seen != expected) fail($sformatf("%s: expected %0h seen %0h", what, expected, seen));
  endtask

  // ---------------------------------------------------------------------------
  // Register model
  // ---------------------------------------------------------------------------
  longint           m_reg             [16];
  longint           m_out             [16];
  logic      [27:0] m_pixcfg_word;
  logic      [31:0] m_rdata;
  int               m_seu;
  int               m_drop;
  int               m_derr;
  bit               m_clear_pulse;
  bit               m_clear_next;

  bit               m_pending;
  pcfg_req_t        m_next;
  pcfg_req_t        m_pcfg;

  pcfg_rsp_t        m_rsp_stage;

  rdbk_t            m_queue           [ $];
  bit               m_read3;
  rdbk_t            m_read3_word;
  reg_req_t         stage2;
  bit               upset_now;
  bit               in_reset;
  int               reset_edges;

  function automatic longint cfg_field(input cfg_t value, input int addr);
    case (addr)
      0: return {value.ft_en, value.tot_drop};
      1: return value.latency;
      2: return value.window;
      3: return value.spacing;
      4: return value.hit_limit;
      5: return value.col_limit;
      6: return value.evb_timeout;
      7: return value.storm_thr;
      8: return value.storm_holdoff;
      9: return value.rate_thr;
      10: return value.guard_window;
      11: return value.automask_budget;
      12: return value.flush_timeout;
      13: return value.ctrl_cap;
      14: return value.align_period;
      default: return value.status_period;
    endcase
  endfunction

  function automatic longint written_value(input int addr, input logic [31:0] data);
    longint value = longint'(data);
    if (addr == 0) return (FT_BITS > 0) ? data[1:0] : data[0];
    if (addr == 1) return (value < LATENCY_MIN) ? LATENCY_MIN : (value > 511) ? 511 : value;
    if (addr == 2) return (value == 0) ? 1 : (value > 8) ? 8 : value;
    if (addr == 13) return (value == 0) ? 1 : (value > 15) ? 15 : value;
    return (value > FIELD_MAX[addr]) ? FIELD_MAX[addr] : value;
  endfunction

  function automatic logic [31:0] expected_read(input logic [15:0] addr);
    if (addr <= 16'h000F) return 32'(m_reg[addr]);
    case (addr)
      REG_PIXCFG:         return 32'(m_pixcfg_word);
      REG_PIXCFG_RDATA:   return m_rdata;
      REG_CNT_CLEAR:      return 0;
      REG_VERSION:        return 32'h0000_0102;
      REG_CHIP_ID:        return 32'hE7C0_0001;
      REG_CMD_STATUS:     return 32'(cmd_stat.locked);
      REG_CMD_INVALID:    return 32'(cmd_stat.invalid_sym);
      REG_CMD_CRC:        return 32'(cmd_stat.crc_err);
      REG_CMD_MALFORMED:  return 32'(cmd_stat.malformed);
      REG_CMD_LOCK_LOSS:  return 32'(cmd_stat.lock_loss);
      REG_CMD_UNLOCKED:   return 32'(cmd_stat.unlocked_drop);
      REG_TRIG_RECEIVED:  return trig_stat.received;
      REG_TRIG_ACCEPTED:  return trig_stat.accepted;
      REG_TRIG_REJ_SPACE: return 32'(trig_stat.rej_spacing);
      REG_TRIG_REJ_CAP:   return 32'(trig_stat.rej_capacity);
      REG_TRIG_EVQ_OVF:   return 32'(trig_stat.evq_ovf);
      REG_HITS_ACCEPTED:  return guard_stat.hits_accepted;
      REG_DROP_FULL:      return guard_stat.drop_full;
      REG_DROP_ALIAS:     return guard_stat.drop_alias;
      REG_DROP_PURGE:     return guard_stat.drop_purge;
      REG_DROP_FLUSH:     return guard_stat.drop_flush;
      REG_STORMS:         return 32'(guard_stat.storms);
      REG_HOT_REGIONS:    return 32'(guard_stat.hot_regions);
      REG_STUCK_REGIONS:  return 32'(guard_stat.stuck_regions);
      REG_BUDGET_USED:    return 32'(guard_stat.budget_used);
      REG_BCID_ERR:       return 32'(guard_stat.bcid_err);
      REG_ERRQ_OVF:       return 32'(guard_stat.errq_ovf);
      REG_EVENTS:         return evb_stat.events;
      REG_TRUNCATED:      return 32'(evb_stat.truncated);
      REG_TIMEOUTS:       return 32'(evb_stat.timeouts);
      REG_SEU_CORR:       return 32'(m_seu);
      REG_RDBK_DROP:      return 32'(m_drop);
      REG_BCID_DERR:      return 32'(m_derr);
      default:            return 0;
    endcase
  endfunction

  function automatic int count_next(input int count, input bit clear, input bit inc);
    if (clear) return int'(inc);
    if (inc && count < 'hFFFF) return count + 1;
    return count;
  endfunction

  task automatic model_reset();
    foreach (m_reg[a]) m_reg[a] = RESET_VALUE[a];
    foreach (m_out[a]) m_out[a] = RESET_VALUE[a];
    m_pixcfg_word     = '0;
    m_rdata           = '0;
    m_seu             = 0;
    m_drop            = 0;
    m_derr            = 0;
    m_clear_pulse     = 0;
    m_clear_next      = 0;
    m_pending         = 0;
    m_next            = '0;
    m_pcfg            = '0;
    m_rsp_stage       = '0;
    m_read3           = 0;
    m_queue.delete();
    stage2 = '0;
  endtask

  // ---------------------------------------------------------------------------
  // Cycle loop
  // ---------------------------------------------------------------------------
  bit       running;
  int       stb_timer;
  reg_req_t next_req;
  bit       next_req_set;
  int       n_reads;
  int       n_writes;
  int       n_drops;
  int       n_ft_writes;
  int       n_upsets;
  int       n_walk_corr;
  int       n_derr;
  int       n_pcfg;
  int       n_rsp;
  int       pcfg_crossings;
  bit       ready_hold;
  int       ready_percent;

  always @(posedge clk) begin
    bit     drop_now;
    longint old_out  [16];
    if (running) begin
      cyc++;
      if (cyc > WATCHDOG) fail("watchdog");

      if (in_reset) begin
        // outputs are checked from the second edge of the reset
        if (reset_edges > 0) begin
          expect_eq("o_rdbk_valid in reset", rdbk_valid, 0);
          expect_eq("o_pcfg.valid in reset", pcfg.valid, 0);
          expect_eq("o_cnt_clear in reset", cnt_clear, 0);
        end
        reset_edges++;
      end else begin
        // outputs of this cycle
        for (int a = 0; a < 16; a++) begin
          expect_eq($sformatf("o_cfg field %0d", a), cfg_field(cfg, a), m_out[a]);
        end
        expect_eq("o_cnt_clear", cnt_clear, m_clear_pulse);
        expect_eq("o_pcfg", pcfg, m_pcfg);
        if (pcfg.valid) pcfg_crossings += bx_stb;
        expect_eq("o_rdbk_valid", rdbk_valid, m_queue.size() != 0);

        // stage 3: queue push or drop, decided before this cycle's pop
        drop_now = m_read3 && (m_queue.size() == QUEUE_DEPTH);
        if (rdbk_valid && rdbk_ready) begin
          rdbk_t head;
          head = m_queue.pop_front();
          expect_eq("o_rdbk.addr", rdbk.addr, head.addr);
          expect_eq($sformatf("o_rdbk.data of %04h", head.addr), rdbk.data, head.data);
        end
        if (m_read3 && !drop_now) m_queue.push_back(m_read3_word);
        n_drops += drop_now;

        // stage 2: read value, taken before this edge updates the model
        m_read3 = stage2.valid && !stage2.write;
        if (m_read3) m_read3_word = '{addr: stage2.addr, data: expected_read(stage2.addr)};

        // own counters
        m_seu = count_next(m_seu, m_clear_pulse, upset_now || walk_corr);
        m_drop = count_next(m_drop, m_clear_pulse, drop_now);
        m_derr = count_next(m_derr, m_clear_pulse, trig_derr || sort_derr);
        upset_now = 0;

        m_clear_pulse = stage2.valid && stage2.write && stage2.addr == REG_CNT_CLEAR;

        // pixel configuration readback
        if (m_rsp_stage.valid) begin
          m_rdata = {
            1'b1,
            17'd0,
            m_rsp_stage.stuck,
            m_rsp_stage.hot,
            m_rsp_stage.automask,
            m_rsp_stage.cfg.mask,
            m_rsp_stage.cfg.inj
          };
        end else if (stage2.valid && stage2.write && stage2.addr == REG_PIXCFG &&
                     stage2.data[27:26] == PCFG_READ) begin
          m_rdata[31] = 1'b0;
        end
        m_rsp_stage = bx_stb ? pcfg_rsp : '0;

        // pixel configuration request
        if (bx_stb) m_pcfg = (m_pending && !mat_rst) ? m_next : '0;
        if (stage2.valid && stage2.write && stage2.addr == REG_PIXCFG) begin
          m_pending      = 1;
          m_next.valid   = 1'b1;
          m_next.op      = pcfg_op_e'(stage2.data[27:26]);
          m_next.dc_all  = stage2.data[25] && stage2.data[27:26] != PCFG_READ;
          m_next.dc      = stage2.data[24:17];
          m_next.row_all = stage2.data[16] && stage2.data[27:26] != PCFG_READ;
          m_next.row     = stage2.data[15:8];
          m_next.data    = '{mask: stage2.data[7:4], inj: stage2.data[3:0]};
          m_pixcfg_word  = stage2.data[27:0];
        end else if (bx_stb && !mat_rst) begin
          m_pending = 0;
        end

        // global registers
        foreach (m_out[a]) m_out[a] = m_reg[a];
        if (stage2.valid && stage2.write && stage2.addr <= 16'h000F) begin
          m_reg[stage2.addr] = written_value(int'(stage2.addr), stage2.data);
          if (stage2.addr == REG_CTRL && stage2.data[1]) n_ft_writes++;
        end
      end

      // request pipeline and next inputs
      stage2 = in_reset ? '0 : req;
      if (next_req_set) begin
        req <= next_req;
        next_req_set = 0;
      end else begin
        req <= '0;
      end

      if (stb_timer == BX_PERIOD - 1) begin
        stb_timer = 0;
        bx_stb <= 1'b1;
      end else begin
        stb_timer++;
        bx_stb <= 1'b0;
      end
      if (ready_hold) rdbk_ready <= 1'b0;
      else rdbk_ready <= ($urandom_range(0, 99) < ready_percent);

      // stat inputs change at random
      if ($urandom_range(0, 3) == 0) begin
        cmd_stat <= cmd_stat_t'({$urandom, $urandom, $urandom});
        trig_stat <= trig_stat_t'({$urandom, $urandom, $urandom, $urandom, $urandom});
        guard_stat <= guard_stat_t'({
          $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom
        });
        evb_stat <= evb_stat_t'({$urandom, $urandom});
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stimulus helpers
  // ---------------------------------------------------------------------------
  task automatic issue(input bit write, input logic [15:0] addr, input logic [31:0] data);
    @(negedge clk);
    next_req     = '{valid: 1'b1, write: write, addr: addr, data: data};
    next_req_set = 1;
    @(posedge clk);
    if (write) n_writes++;
    else n_reads++;
  endtask

  task automatic idle(input int cycles);
    repeat (cycles) @(posedge clk);
  endtask

  task automatic wait_strobe();
    @(posedge clk);
    while (!bx_stb) @(posedge clk);
  endtask

  function automatic logic [31:0] random_value(input int addr);
    case ($urandom_range(
        0, 5
    ))
      0:       return 0;
      1:       return $urandom;
      2:       return 32'(FIELD_MAX[addr] + $urandom_range(0, 3));
      default: return 32'($urandom_range(0, int'(FIELD_MAX[addr])));
    endcase
  endfunction

  function automatic logic [15:0] random_address();
    case ($urandom_range(
        0, 9
    ))
      0:       return 16'($urandom);
      1:       return 16'h0100 + 16'($urandom_range(0, 5));
      2:       return 16'h0110 + 16'($urandom_range(0, 4));
      3:       return 16'h0120 + 16'($urandom_range(0, 10));
      4:       return 16'h0130 + 16'($urandom_range(0, 2));
      5:       return 16'h0140 + 16'($urandom_range(0, 2));
      6:       return 16'($urandom_range(16, 18));
      7:       return $urandom_range(0, 1) ? REG_CHIP_ID : REG_VERSION;
      default: return 16'($urandom_range(0, 15));
    endcase
  endfunction

  // Upset one bit of one copy, called between clock edges.
  task automatic flip_copy(input int copy, input int bit_index);
    cfg_t value;
    value = dut.u_global.copy_r[copy];
    value = cfg_t'(value ^ (cfg_t'(1) << bit_index));
    dut.u_global.copy_r[copy] = value;
    checks++;
    if (dut.u_global.copy_r[copy] == dut.u_global.copy_r[(copy+1)%3]) fail("upset did not reach the copy");
    upset_now = 1;
    n_upsets++;
  endtask

  task automatic inject_upset(input int copy, input int bit_index);
    @(negedge clk);
    flip_copy(copy, bit_index);
    @(posedge clk);
  endtask

  // One correction pulse of the trigger table walk, held from one falling
  // edge to the next so that exactly one rising edge samples it. With
  // with_upset a copy of a global register is upset in the same cycle, and
  // the two count once.
  task automatic walk_correction(input bit with_upset);
    @(negedge clk);
    walk_corr = 1'b1;
    if (with_upset) flip_copy($urandom_range(0, 2), $urandom_range(0, $bits(cfg_t) - 1));
    n_walk_corr++;
    @(negedge clk);
    walk_corr = 1'b0;
  endtask

  // One double error pulse of the BCID table of the trigger or of the sorter,
  // or of both. With with_corr a walk correction comes in the same cycle and
  // counts in SEU_CORR alone.
  task automatic double_error(input bit from_trig, input bit from_sort, input bit with_corr);
    @(negedge clk);
    trig_derr = from_trig;
    sort_derr = from_sort;
    walk_corr = with_corr;
    n_derr++;
    n_walk_corr += int'(with_corr);
    @(negedge clk);
    trig_derr = 1'b0;
    sort_derr = 1'b0;
    walk_corr = 1'b0;
  endtask

  // A pixel request goes out on the next strobe and is answered by one DC.
  task automatic pixel_config(input bit broadcast, input pcfg_op_e op);
    logic [31:0] word;
    int          dc;
    word = {
      4'h0,
      op,
      broadcast,
      8'($urandom_range(0, N_DC - 1)),
      broadcast ? 1'b1 : 1'($urandom),
      8'($urandom),
      4'($urandom),
      4'($urandom)
    };
    issue(1'b1, REG_PIXCFG, word);
    n_pcfg++;
    wait_strobe();
    wait_strobe();
    if (op == PCFG_READ) begin
      dc = $urandom_range(0, N_DC - 1);
      @(negedge clk);
      pcfg_rsp = '{
          valid: 1'b1,
          cfg: '{mask: 4'($urandom), inj: 4'($urandom)},
          automask: 4'($urandom),
          hot: 1'($urandom),
          stuck: 1'($urandom)
      };
      wait_strobe();
      @(negedge clk);
      pcfg_rsp = '0;
      n_rsp++;
      idle(3);
      issue(1'b0, REG_PIXCFG_RDATA, '0);
    end
    wait_strobe();
  endtask

  // Two writes while the matrix is in reset, of which the second replaces
  // the first and goes out at the first strobe after the reset.
  task automatic held_requests();
    int sent_before;
    sent_before = pcfg_crossings;
    @(negedge clk);
    mat_rst = 1'b1;
    issue(1'b1, REG_PIXCFG, {4'h0, PCFG_WRITE, 1'b1, 8'd0, 1'b1, 8'd0, 8'h5A});
    repeat (3) wait_strobe();
    issue(1'b1, REG_PIXCFG, {4'h0, PCFG_WRITE, 1'b0, 8'd3, 1'b0, 8'd7, 8'hA5});
    repeat (2) wait_strobe();
    expect_eq("requests sent in matrix reset", pcfg_crossings - sent_before, 0);
    @(negedge clk);
    mat_rst = 1'b0;
    n_pcfg++;
    repeat (2) wait_strobe();
    @(posedge clk);
    expect_eq("requests sent after matrix reset", pcfg_crossings - sent_before, 1);
  endtask

  task automatic drain();
    ready_hold    = 0;
    ready_percent = 100;
    idle(12);
    expect_eq("queue drained", m_queue.size(), 0);
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    checks        = 0;
    cyc           = 0;
    rst_n         = 1'b0;
    bx_stb        = 1'b0;
    mat_rst       = 1'b0;
    req           = '0;
    pcfg_rsp      = '0;
    cmd_stat      = '0;
    trig_stat     = '0;
    walk_corr     = 1'b0;
    n_walk_corr   = 0;
    trig_derr     = 1'b0;
    sort_derr     = 1'b0;
    n_derr        = 0;
    guard_stat    = '0;
    evb_stat      = '0;
    rdbk_ready    = 1'b1;
    ready_percent = 100;
    ready_hold    = 0;
    next_req_set  = 0;
    upset_now     = 0;
    stb_timer     = $urandom_range(0, BX_PERIOD - 1);
    model_reset();
    in_reset    = 1;
    reset_edges = 0;
    running     = 1;
    idle(4);
    @(negedge clk);
    rst_n    = 1'b1;
    in_reset = 0;

    // reset values of every global register
    for (int a = 0; a < 16; a++) issue(1'b0, 16'(a), '0);
    issue(1'b0, REG_CHIP_ID, '0);
    issue(1'b0, REG_VERSION, '0);
    drain();

    // readback queue full: four kept, two dropped
    ready_hold = 1;
    idle(2);
    begin
      int drops_before;
      drops_before = m_drop;
      for (int k = 0; k < 6; k++) issue(1'b0, random_address(), '0);
      idle(4);
      expect_eq("queue full: entries", m_queue.size(), QUEUE_DEPTH);
      expect_eq("queue full: drops", m_drop - drops_before, 2);
    end
    issue(1'b0, REG_RDBK_DROP, '0);
    drain();

    // one upset in each copy, then two copies in one cycle on different bits
    for (int copy = 0; copy < 3; copy++) begin
      inject_upset(copy, $urandom_range(0, $bits(cfg_t) - 1));
      idle(2);
      for (int other = 0; other < 3; other++) begin
        expect_eq($sformatf("copy %0d after upset in %0d", other, copy), dut.u_global.copy_r[other],
                  dut.u_global.copy_r[(other+1)%3]);
      end
    end
    @(negedge clk);
    begin
      cfg_t value;
      value = dut.u_global.copy_r[0];
      dut.u_global.copy_r[0] = cfg_t'(value ^ (cfg_t'(1) << 3));
      value = dut.u_global.copy_r[2];
      dut.u_global.copy_r[2] = cfg_t'(value ^ (cfg_t'(1) << 100));
      upset_now = 1;
      n_upsets += 2;
    end
    @(posedge clk);
    idle(2);
    issue(1'b0, REG_SEU_CORR, '0);
    drain();
    expect_eq("upsets counted", m_seu, 4);

    // walk corrections, alone and in the cycle of a register upset
    walk_correction(1'b0);
    idle(2);
    walk_correction(1'b1);
    idle(2);
    issue(1'b0, REG_SEU_CORR, '0);
    drain();
    expect_eq("upsets and walk corrections counted", m_seu, 6);
    expect_eq("no drops before random traffic", m_drop, 2);

    // double errors of either table, both in one cycle, and one beside a
    // walk correction
    double_error(1'b1, 1'b0, 1'b0);
    idle(1);
    double_error(1'b0, 1'b1, 1'b0);
    double_error(1'b1, 1'b1, 1'b0);
    double_error(1'b1, 1'b0, 1'b1);
    idle(2);
    issue(1'b0, REG_BCID_DERR, '0);
    issue(1'b0, REG_SEU_CORR, '0);
    drain();
    expect_eq("double errors counted", m_derr, 4);
    expect_eq("walk correction beside a double error counted", m_seu, 7);

    // broadcast and single pixel configuration writes and reads
    pixel_config(1'b1, PCFG_WRITE);
    pixel_config(1'b0, PCFG_WRITE);
    pixel_config(1'b0, PCFG_READ);
    pixel_config(1'b1, PCFG_CLR_AUTO);
    drain();

    // requests held in a matrix reset, the last one sent once after it
    held_requests();

    // random traffic
    ready_percent = 60;
    for (int n = 0; n < RANDOM_REQUESTS; n++) begin
      int roll;
      roll = $urandom_range(0, 99);
      if (roll < 35) begin
        int addr;
        addr = $urandom_range(0, 15);
        issue(1'b1, 16'(addr), random_value(addr));
      end else if (roll < 40) begin
        issue(1'b1, random_address() | 16'h0100, $urandom);
      end else if (roll < 85) begin
        issue(1'b0, random_address(), '0);
      end else if (roll < 88) begin
        issue(1'b1, REG_CNT_CLEAR, $urandom);
      end else if (roll < 91) begin
        inject_upset($urandom_range(0, 2), $urandom_range(0, $bits(cfg_t) - 1));
      end else if (roll < 92) begin
        walk_correction($urandom_range(0, 1) == 1);
      end else if (roll < 94) begin
        pixel_config($urandom_range(0, 1) == 1, pcfg_op_e'($urandom_range(0, 3)));
      end else if (roll < 96) begin
        ready_hold = 1;
        repeat (6) issue(1'b0, random_address(), '0);
        ready_hold = 0;
      end else if (roll < 98) begin
        int from;
        from = $urandom_range(1, 3);
        double_error(from[0], from[1], $urandom_range(0, 1) == 1);
      end
      idle($urandom_range(0, 3));
    end
    drain();

    // periphery reset in mid-traffic, access in the first cycle after it
    for (int k = 0; k < 4; k++) begin
      issue(1'b1, 16'($urandom_range(0, 15)), $urandom);
      issue(1'b0, random_address(), '0);
      @(negedge clk);
      rst_n       = 1'b0;
      in_reset    = 1;
      reset_edges = 0;
      idle($urandom_range(2, 6));
      @(negedge clk);
      model_reset();
      rst_n    = 1'b1;
      in_reset = 0;
      req      = '{valid: 1'b1, write: k[0], addr: 16'($urandom_range(0, 15)), data: $urandom};
      if (k[0]) n_writes++;
      else n_reads++;
      @(posedge clk);
      idle(3);
      for (int a = 0; a < 16; a++) issue(1'b0, 16'(a), '0);
      drain();
    end

    $display("requests: %0d writes, %0d reads, %0d dropped reads, %0d upsets, %0d walk corrections, %0d double errors",
             n_writes, n_reads, n_drops, n_upsets, n_walk_corr, n_derr);
    $display("pixel configuration: %0d requests, %0d responses, %0d crossings valid", n_pcfg,
             n_rsp, pcfg_crossings);
    if (n_drops == 0 || n_upsets == 0 || n_walk_corr == 0 || n_derr <= 4 || n_pcfg == 0 || n_rsp == 0
        || n_ft_writes == 0)
      fail("a case was not exercised");
    if (pcfg_crossings != n_pcfg) fail("a pixel request was not valid for exactly one crossing");
    if (checks == 0) fail("no checks");
    $display("PASS tb_cfg seed %0d, FT_BITS %0d: %0d checks, %0d CTRL writes with ft_en", seed,
             FT_BITS, checks, n_ft_writes);
    $finish;
  end

endmodule
