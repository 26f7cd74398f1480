// =============================================================================
// erc_cfg.sv : triplicated registers, pixel configuration and readback
// =============================================================================

module erc_cfg
  import erc_pkg::*;
#(
    parameter int unsigned FT_BITS = FT_MAX
) (
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    input  logic                   i_bx_stb,
    input  logic                   i_mat_rst,
    input  reg_req_t               i_reg,
    input  cmd_stat_t              i_cmd_stat,
    input  trig_stat_t             i_trig_stat,
    input  guard_stat_t            i_guard_stat,
    input  evb_stat_t              i_evb_stat,
    // The TRIG build has no sorter and leaves this port open.
    input  sort_stat_t             i_sort_stat = '0,
    input  pcfg_rsp_t             i_pcfg_rsp,
    output cfg_t                   o_cfg,
    output logic                   o_cnt_clear,
    output pcfg_req_t              o_pcfg,
    output rdbk_t                  o_rdbk,
    output logic                   o_rdbk_valid,
    input  logic                   i_rdbk_ready
);

  localparam int unsigned CNT_W = 16;
  localparam int unsigned RDBK_DEPTH = 4;
  localparam int unsigned RDBK_PTR_W = 2;

  localparam cfg_t CFG_RESET = '{
      tot_drop: 1'b0,
      ft_en: 1'b0,
      latency: TS_W'(500),
      window: WIN_W'(1),
      spacing: 8'd1,
      hit_limit: 16'hFFFF,
      col_limit: DC_CNT_W'(14'h3FFF),
      evb_timeout: 16'd512,
      storm_thr: 16'd2048,
      storm_holdoff: 8'd16,
      rate_thr: RATE_W'(128),
      guard_window: 16'd4096,
      automask_budget: 8'd32,
      flush_timeout: 8'd32,
      ctrl_cap: 4'd8,
      align_period: 16'd1024,
      status_period: 16'd0
  };

  // PIXCFG_RDATA fields
  localparam int unsigned RDATA_VALID = 31;

  // ---------------------------------------------------------------------------
  // Write value limits
  // ---------------------------------------------------------------------------
  function automatic logic [31:0] saturate(input logic [31:0] value, input logic [31:0] max);
    return (value > max) ? max : value;
  endfunction

  function automatic logic [31:0] clamp(input logic [31:0] value, input logic [31:0] min,
                                        input logic [31:0] max);
    if (value < min) return min;
    return saturate(value, max);
  endfunction

  // ---------------------------------------------------------------------------
  // Stage 1: request register
  // ---------------------------------------------------------------------------
  reg_req_t req_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      req_r <= '0;
    end else begin
      req_r <= i_reg;
    end
  end

  logic write_en;
  logic read_en;

  assign write_en = req_r.valid && req_r.write;
  assign read_en  = req_r.valid && !req_r.write;

  // ---------------------------------------------------------------------------
  // Triplicated global registers
  // ---------------------------------------------------------------------------
  cfg_t majority;
  cfg_t written;
  logic mismatch;

  // Every copy reloads the written or majority value, so an upset lasts one cycle.
  erc_tmr_reg #(
    .WIDTH($bits(cfg_t)),
    .RESET(CFG_RESET)
  ) u_global (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_d    (written),
    .o_q    (majority),
    .o_corr (mismatch)
  );

  always_comb begin
    written = majority;
    if (write_en) begin
      unique case (req_r.addr)
        REG_CTRL: begin
          written.tot_drop = req_r.data[0];
          written.ft_en    = (FT_BITS > 0) && req_r.data[1];
        end
        REG_LATENCY:         written.latency = TS_W'(clamp(req_r.data, LATENCY_MIN, LATENCY_MAX));
        REG_WINDOW:          written.window = WIN_W'(clamp(req_r.data, 1, WIN_MAX));
        REG_SPACING:         written.spacing = 8'(saturate(req_r.data, 32'hFF));
        REG_HIT_LIMIT:       written.hit_limit = EV_CNT_W'(saturate(req_r.data, 32'hFFFF));
        REG_COL_LIMIT:       written.col_limit = DC_CNT_W'(saturate(req_r.data, 32'h3FFF));
        REG_EVB_TIMEOUT:     written.evb_timeout = 16'(saturate(req_r.data, 32'hFFFF));
        REG_STORM_THR:       written.storm_thr = 16'(saturate(req_r.data, 32'hFFFF));
        REG_STORM_HOLDOFF:   written.storm_holdoff = 8'(saturate(req_r.data, 32'hFF));
        REG_RATE_THR:        written.rate_thr = RATE_W'(saturate(req_r.data, 32'hFF));
        REG_GUARD_WINDOW:    written.guard_window = 16'(saturate(req_r.data, 32'hFFFF));
        REG_AUTOMASK_BUDGET: written.automask_budget = 8'(saturate(req_r.data, 32'hFF));
        REG_FLUSH_TIMEOUT:   written.flush_timeout = 8'(saturate(req_r.data, 32'hFF));
        REG_CTRL_CAP:        written.ctrl_cap = 4'(clamp(req_r.data, 1, 32'hF));
        REG_ALIGN_PERIOD:    written.align_period = 16'(saturate(req_r.data, 32'hFFFF));
        REG_STATUS_PERIOD:   written.status_period = 16'(saturate(req_r.data, 32'hFFFF));
        default:             ;
      endcase
    end
  end

  cfg_t cfg_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cfg_r <= CFG_RESET;
    end else begin
      cfg_r <= majority;
    end
  end

  assign o_cfg = cfg_r;

  // ---------------------------------------------------------------------------
  // Counter clear
  // ---------------------------------------------------------------------------
  logic cnt_clear_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cnt_clear_r <= 1'b0;
    end else begin
      cnt_clear_r <= write_en && (req_r.addr == REG_CNT_CLEAR);
    end
  end

  assign o_cnt_clear = cnt_clear_r;

  // ---------------------------------------------------------------------------
  // Pixel configuration request
  // ---------------------------------------------------------------------------
  logic             pixcfg_write;
  logic             pcfg_pending_r;
  pcfg_req_t        pcfg_next_r;
  pcfg_req_t        pcfg_r;
  logic      [27:0] pixcfg_word_r;

  assign pixcfg_write = write_en && (req_r.addr == REG_PIXCFG);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pcfg_pending_r <= 1'b0;
      pcfg_next_r    <= '0;
      pcfg_r         <= '0;
      pixcfg_word_r  <= '0;
    end else begin
      // A read goes to one DC and one row, because only one foot may answer.
      if (pixcfg_write) begin
        pcfg_pending_r      <= 1'b1;
        pcfg_next_r.valid   <= 1'b1;
        pcfg_next_r.op      <= pcfg_op_e'(req_r.data[27:26]);
        pcfg_next_r.dc_all  <= req_r.data[25] && (req_r.data[27:26] != PCFG_READ);
        pcfg_next_r.dc      <= req_r.data[24:17];
        pcfg_next_r.row_all <= req_r.data[16] && (req_r.data[27:26] != PCFG_READ);
        pcfg_next_r.row     <= req_r.data[15:8];
        pcfg_next_r.data    <= '{mask: req_r.data[7:4], inj: req_r.data[3:0]};
        pixcfg_word_r       <= req_r.data[27:0];
      end else if (i_bx_stb && !i_mat_rst) begin
        pcfg_pending_r <= 1'b0;
      end

      // The request changes only at the end of a strobe cycle. It waits
      // while the matrix is in reset, because the column registers that
      // take it are cleared then.
      if (i_bx_stb) begin
        pcfg_r <= (pcfg_pending_r && !i_mat_rst) ? pcfg_next_r : '0;
      end
    end
  end

  assign o_pcfg = pcfg_r;

  // ---------------------------------------------------------------------------
  // Pixel configuration readback
  // ---------------------------------------------------------------------------
  // The matrix root register holds the one response of a read, so the
  // crossing into clk_per is flop to flop.
  pcfg_rsp_t              rsp_r;
  logic      [      31:0] rdata_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rsp_r   <= '0;
      rdata_r <= '0;
    end else begin
      rsp_r <= i_bx_stb ? i_pcfg_rsp : '0;
      if (rsp_r.valid) begin
        rdata_r <= {
          1'b1, 17'd0, rsp_r.stuck, rsp_r.hot, rsp_r.automask, rsp_r.cfg.mask, rsp_r.cfg.inj
        };
      end else if (pixcfg_write && req_r.data[27:26] == PCFG_READ) begin
        rdata_r[RDATA_VALID] <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Own counters
  // ---------------------------------------------------------------------------
  logic [CNT_W-1:0] seu_corr_r;
  logic [CNT_W-1:0] rdbk_drop_r;
  logic [CNT_W-1:0] bcid_derr_r;
  logic             rdbk_drop;

  function automatic logic [CNT_W-1:0] count_next(input logic [CNT_W-1:0] count, input logic clear,
                                                  input logic inc);
    if (clear) return CNT_W'(inc);
    if (inc && count != '1) return count + 1'b1;
    return count;
  endfunction

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      seu_corr_r  <= '0;
      rdbk_drop_r <= '0;
      bcid_derr_r <= '0;
    end else begin
      seu_corr_r  <= count_next(seu_corr_r, cnt_clear_r, mismatch || i_trig_stat.seu_corr || i_sort_stat.seu_corr);
      rdbk_drop_r <= count_next(rdbk_drop_r, cnt_clear_r, rdbk_drop);
      bcid_derr_r <= count_next(bcid_derr_r, cnt_clear_r, i_trig_stat.bcid_derr || i_sort_stat.bcid_derr);
    end
  end

  // ---------------------------------------------------------------------------
  // Read mux
  // ---------------------------------------------------------------------------
  logic [31:0] read_value;

  always_comb begin
    unique case (req_r.addr)
      REG_CTRL:            read_value = 32'({majority.ft_en, majority.tot_drop});
      REG_LATENCY:         read_value = 32'(majority.latency);
      REG_WINDOW:          read_value = 32'(majority.window);
      REG_SPACING:         read_value = 32'(majority.spacing);
      REG_HIT_LIMIT:       read_value = 32'(majority.hit_limit);
      REG_COL_LIMIT:       read_value = 32'(majority.col_limit);
      REG_EVB_TIMEOUT:     read_value = 32'(majority.evb_timeout);
      REG_STORM_THR:       read_value = 32'(majority.storm_thr);
      REG_STORM_HOLDOFF:   read_value = 32'(majority.storm_holdoff);
      REG_RATE_THR:        read_value = 32'(majority.rate_thr);
      REG_GUARD_WINDOW:    read_value = 32'(majority.guard_window);
      REG_AUTOMASK_BUDGET: read_value = 32'(majority.automask_budget);
      REG_FLUSH_TIMEOUT:   read_value = 32'(majority.flush_timeout);
      REG_CTRL_CAP:        read_value = 32'(majority.ctrl_cap);
      REG_ALIGN_PERIOD:    read_value = 32'(majority.align_period);
      REG_STATUS_PERIOD:   read_value = 32'(majority.status_period);
      REG_PIXCFG:          read_value = 32'(pixcfg_word_r);
      REG_PIXCFG_RDATA:    read_value = rdata_r;
      REG_VERSION:         read_value = VERSION_VALUE;
      REG_CHIP_ID:         read_value = CHIP_ID_VALUE;

      REG_CMD_STATUS:    read_value = 32'(i_cmd_stat.locked);
      REG_CMD_INVALID:   read_value = 32'(i_cmd_stat.invalid_sym);
      REG_CMD_CRC:       read_value = 32'(i_cmd_stat.crc_err);
      REG_CMD_MALFORMED: read_value = 32'(i_cmd_stat.malformed);
      REG_CMD_LOCK_LOSS: read_value = 32'(i_cmd_stat.lock_loss);
      REG_CMD_UNLOCKED:  read_value = 32'(i_cmd_stat.unlocked_drop);

      REG_TRIG_RECEIVED:  read_value = i_trig_stat.received;
      REG_TRIG_ACCEPTED:  read_value = i_trig_stat.accepted;
      REG_TRIG_REJ_SPACE: read_value = 32'(i_trig_stat.rej_spacing);
      REG_TRIG_REJ_CAP:   read_value = 32'(i_trig_stat.rej_capacity);
      REG_TRIG_EVQ_OVF:   read_value = 32'(i_trig_stat.evq_ovf);

      REG_HITS_ACCEPTED: read_value = i_guard_stat.hits_accepted;
      REG_DROP_FULL:     read_value = i_guard_stat.drop_full;
      REG_DROP_ALIAS:    read_value = i_guard_stat.drop_alias;
      REG_DROP_PURGE:    read_value = i_guard_stat.drop_purge;
      REG_DROP_FLUSH:    read_value = i_guard_stat.drop_flush;
      REG_STORMS:        read_value = 32'(i_guard_stat.storms);
      REG_HOT_REGIONS:   read_value = 32'(i_guard_stat.hot_regions);
      REG_STUCK_REGIONS: read_value = 32'(i_guard_stat.stuck_regions);
      REG_BUDGET_USED:   read_value = 32'(i_guard_stat.budget_used);
      REG_BCID_ERR:      read_value = 32'(i_guard_stat.bcid_err);
      REG_ERRQ_OVF:      read_value = 32'(i_guard_stat.errq_ovf);

      REG_EVENTS:    read_value = i_evb_stat.events;
      REG_TRUNCATED: read_value = 32'(i_evb_stat.truncated);
      REG_TIMEOUTS:  read_value = 32'(i_evb_stat.timeouts);

      REG_SORT_FRAMES:   read_value = i_sort_stat.frames;
      REG_SORT_LATE:     read_value = i_sort_stat.late;
      REG_SORT_DROP_AGE: read_value = i_sort_stat.drop_age;
      REG_EOC_OVF:       read_value = 32'(i_sort_stat.eoc_ovf);
      REG_SORT_STALLS:   read_value = 32'(i_sort_stat.stalls);

      REG_SEU_CORR:  read_value = 32'(seu_corr_r);
      REG_RDBK_DROP: read_value = 32'(rdbk_drop_r);
      REG_BCID_DERR: read_value = 32'(bcid_derr_r);
      default:       read_value = '0;
    endcase
  end

  logic  read_r;
  rdbk_t read_word_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_r      <= 1'b0;
      read_word_r <= '0;
    end else begin
      read_r      <= read_en;
      read_word_r <= '{addr: req_r.addr, data: read_value};
    end
  end

  // ---------------------------------------------------------------------------
  // Readback queue
  // ---------------------------------------------------------------------------
  rdbk_t [RDBK_DEPTH-1:0] queue_r;
  logic  [RDBK_PTR_W-1:0] head_r;
  logic  [RDBK_PTR_W-1:0] tail_r;
  logic  [  RDBK_PTR_W:0] fill_r;
  logic                   full;
  logic                   push;
  logic                   pop;

  // A read that finds four entries is dropped even if one leaves in that cycle.
  assign full      = (fill_r == (RDBK_PTR_W + 1)'(RDBK_DEPTH));
  assign push      = read_r && !full;
  assign rdbk_drop = read_r && full;
  assign pop       = o_rdbk_valid && i_rdbk_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_r <= '0;
      tail_r <= '0;
      fill_r <= '0;
    end else begin
      if (push) tail_r <= tail_r + 1'b1;
      if (pop) head_r <= head_r + 1'b1;
      fill_r <= fill_r + (RDBK_PTR_W + 1)'(push) - (RDBK_PTR_W + 1)'(pop);
    end
  end

  // Queue entries are data only, qualified by the fill count.
  always_ff @(posedge i_clk) begin
    if (push) queue_r[tail_r] <= read_word_r;
  end

  assign o_rdbk       = queue_r[head_r];
  assign o_rdbk_valid = (fill_r != '0);

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  a_fill_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fill_r <= (RDBK_PTR_W + 1)'(RDBK_DEPTH));

  a_rdbk_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_rdbk_valid && !i_rdbk_ready |=> o_rdbk_valid && $stable(
      o_rdbk
  ));

  a_push_or_drop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) read_r |-> push != rdbk_drop);

  a_pcfg_on_strobe :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$past(i_bx_stb) |-> $stable(o_pcfg));

  a_pcfg_held_in_reset :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_bx_stb && i_mat_rst |=> !o_pcfg.valid);

  a_pcfg_one_crossing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_bx_stb && o_pcfg.valid && !pcfg_pending_r |=> !o_pcfg.valid);

  a_latency_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_cfg.latency >= TS_W'(LATENCY_MIN) && o_cfg.window >= WIN_W'(1) && o_cfg.window <= WIN_W'(WIN_MAX)
    && o_cfg.ctrl_cap != '0);

endmodule
