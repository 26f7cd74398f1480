// =============================================================================
// tb_cmd.sv : command decoder testbench
// =============================================================================

module tb_cmd;
  import erc_pkg::*;
  import erc_cmd_pkg::sym_kind_e;
  import erc_cmd_pkg::SYM_INVALID;

  // ---------------------------------------------------------------------------
  // Code and timing constants
  // ---------------------------------------------------------------------------
  localparam logic [15:0] SYNC = 16'h04BF;
  localparam logic [15:0] IDLE = 16'h0213;
  localparam int BX_PERIOD = 10;
  localparam int SYMBOLS_PER_SYNC = 32;
  localparam int INTERVAL = 4 * SYMBOLS_PER_SYNC;
  localparam int RELOCK_LIMIT = 2 * INTERVAL;
  localparam int CLEAN_SYMBOLS = 94 * SYMBOLS_PER_SYNC;
  localparam int CUT_SYMBOLS = 5 * SYMBOLS_PER_SYNC;
  localparam int NOISY_SYMBOLS = 100_000;
  localparam int WATCHDOG = 6_000_000;

  typedef enum int {
    K_INV,
    K_IDLE,
    K_SYNC,
    K_CAL,
    K_BCR,
    K_ECR,
    K_WRITE,
    K_READ,
    K_DATA,
    K_TRIG
  } kind_t;

  typedef struct {
    bit          trig;
    logic [3:0]  pattern;
    logic [5:0]  id;
    bit          bcr;
    bit          ecr;
    bit          sync;
    bit          reg_valid;
    bit          reg_write;
    logic [15:0] reg_addr;
    logic [31:0] reg_data;
    logic [15:0] bx;
    bit          inc_invalid;
    bit          inc_crc;
    bit          inc_malformed;
    bit          inc_loss;
    bit          inc_drop;
    bit          locked;
    bit          anchor;
    bit          slip;
    bit          slip_loss;
    bit          slip_held;
    logic [15:0] slip_first;
    logic [8:0]  slip_span;
    logic [4:0]  slip_acted;
  } record_t;

  // ---------------------------------------------------------------------------
  // Clock, reset and DUT
  // ---------------------------------------------------------------------------
  logic                 clk;
  logic                 rst_n;
  logic                 bx_stb;
  logic      [BX_W-1:0] bx_count;
  logic      [     3:0] nibble;
  logic                 cnt_clear;
  trig_cmd_t            trig;
  bx_cmd_t              bcr;
  bx_cmd_t              ecr;
  bx_cmd_t              sync;
  reg_req_t             reg_req;
  logic                 cal;
  logic                 anchor;
  cmd_slip_t            slip;
  cmd_stat_t            stat;

  initial clk = 1'b0;
  always #1 clk = ~clk;

  erc_cmd dut (
      .i_clk      (clk),
      .i_rst_n    (rst_n),
      .i_bx_stb   (bx_stb),
      .i_bx_count (bx_count),
      .i_nibble   (nibble),
      .i_cnt_clear(cnt_clear),
      .o_trig     (trig),
      .o_bcr      (bcr),
      .o_ecr      (ecr),
      .o_sync     (sync),
      .o_reg      (reg_req),
      .o_cal      (cal),
      .o_anchor   (anchor),
      .o_slip     (slip),
      .o_stat     (stat)
  );

  // ---------------------------------------------------------------------------
  // Decoder map instances for the exhaustive and flip checks
  // ---------------------------------------------------------------------------
  logic      [15:0] map_base;
  logic      [15:0] map_flip;
  logic      [ 4:0] map_weight;
  logic             map_on;
  sym_kind_e        base_kind;
  sym_kind_e        flip_kind;
  logic      [ 9:0] base_payload;
  logic      [ 9:0] flip_payload;

  erc_cmd_sym u_sym_base (
      .i_sym    (map_base),
      .o_kind   (base_kind),
      .o_payload(base_payload)
  );

  erc_cmd_sym u_sym_flip (
      .i_sym    (map_flip),
      .o_kind   (flip_kind),
      .o_payload(flip_payload)
  );

  a_flip_rejected :
  assert property (@(posedge clk) map_on && base_kind != SYM_INVALID &&
                   (map_weight == 5'd1 || map_weight == 5'd2) |-> flip_kind == SYM_INVALID);

  // ---------------------------------------------------------------------------
  // Check bookkeeping
  // ---------------------------------------------------------------------------
  longint checks;
  int     seed;
  longint cyc;

  task automatic fail(input string msg);
    $display("FAIL %s (cycle %0d, seed %0d)", msg, cyc, seed);
    $fatal(1, "tb_cmd failed");
  endtask

  task automatic expect_eq(input string what, input longint seen, input longint expected);
    checks++;
    if (seen != expected) fail($sformatf("%s: expected %0h seen %0h", what, expected, seen));
  endtask

  // ---------------------------------------------------------------------------
  // Code model
  // ---------------------------------------------------------------------------
  kind_t       kind_tab   [65536];
  logic  [9:0] payload_tab[65536];

  function automatic logic [15:0] encode(input logic [10:0] data);
    logic [ 3:0] column[11];
    logic [ 3:0] check;
    logic [15:0] word;
    column = '{4'h3, 4'h5, 4'h6, 4'h7, 4'h9, 4'hA, 4'hB, 4'hC, 4'hD, 4'hE, 4'hF};
    check  = '0;
    for (int i = 0; i < 11; i++) if (data[i]) check ^= column[i];
    word    = {data, check, 1'b0};
    word[0] = ^word;
    return word;
  endfunction

  function automatic kind_t classify(input logic [10:0] data, output logic [9:0] payload);
    payload = '0;
    if (data[10]) begin
      payload = data[9:0];
      return (data[9:6] != 0) ? K_TRIG : K_INV;
    end
    if (data[10:8] == 3'b010) begin
      payload = {2'b00, data[7:0]};
      return K_DATA;
    end
    if (data[10:9] != 2'b00) return K_INV;
    if (data[8:4] == 5'h03) begin
      payload = {6'h00, data[3:0]};
      return K_CAL;
    end
    case (data[8:0])
      9'h010:  return K_IDLE;
      9'h025:  return K_SYNC;
      9'h040:  return K_BCR;
      9'h050:  return K_ECR;
      9'h060:  return K_WRITE;
      9'h070:  return K_READ;
      default: return K_INV;
    endcase
  endfunction

  function automatic kind_t from_rtl(input sym_kind_e kind);
    case (kind)
      erc_cmd_pkg::SYM_IDLE:  return K_IDLE;
      erc_cmd_pkg::SYM_SYNC:  return K_SYNC;
      erc_cmd_pkg::SYM_CAL:   return K_CAL;
      erc_cmd_pkg::SYM_BCR:   return K_BCR;
      erc_cmd_pkg::SYM_ECR:   return K_ECR;
      erc_cmd_pkg::SYM_WRITE: return K_WRITE;
      erc_cmd_pkg::SYM_READ:  return K_READ;
      erc_cmd_pkg::SYM_DATA:  return K_DATA;
      erc_cmd_pkg::SYM_TRIG:  return K_TRIG;
      default:                return K_INV;
    endcase
  endfunction

  function automatic logic [15:0] crc16(input logic [15:0] crc, input logic [7:0] value);
    logic [15:0] result;
    result = crc ^ {value, 8'h00};
    repeat (8) result = result[15] ? ((result << 1) ^ 16'h1021) : (result << 1);
    return result;
  endfunction

  function automatic int weight16(input logic [15:0] value);
    int count = 0;
    for (int i = 0; i < 16; i++) count += value[i];
    return count;
  endfunction

  // ---------------------------------------------------------------------------
  // Decoder reference model, one call per nibble
  // ---------------------------------------------------------------------------
  logic [15:0] m_window;
  int          m_count;
  int          m_symbols      [4];
  int          m_anchor       [4];
  bit          m_anchor_valid [4];
  bit          m_locked;
  int          m_phase;
  int          m_lock_symbols;
  bit          m_miss;
  bit          m_judge;
  bit          m_slot_seen;
  bit          m_early;
  bit          m_sync_hist    [2];
  bit          m_open;
  bit          m_write;
  int          m_bytes;
  logic [ 7:0] m_frame        [8];
  logic [15:0] m_crc;
  logic [15:0] m_cal_pending;
  logic [15:0] m_anchor_bx;
  logic [ 4:0] m_acted;
  bit          m_suspect;
  bit          m_held_pend;
  logic [15:0] m_held_first;
  logic [ 4:0] m_held_acted;
  int          m_confirm_moves;

  task automatic model_reset();
    m_window       = '0;
    m_count        = 0;
    m_locked       = 0;
    m_phase        = 0;
    m_lock_symbols = 0;
    m_miss         = 0;
    m_judge        = 0;
    m_slot_seen    = 0;
    m_early        = 0;
    m_sync_hist    = '{0, 0};
    m_open         = 0;
    m_cal_pending  = '0;
    m_anchor_bx    = '0;
    m_acted        = '0;
    m_suspect      = 0;
    m_held_pend    = 0;
    m_held_first   = '0;
    m_held_acted   = '0;
    for (int a = 0; a < 4; a++) begin
      m_symbols[a]      = 0;
      m_anchor_valid[a] = 0;
    end
  endtask

  task automatic model_move(input int phase, inout record_t rec);
    m_phase        = phase;
    m_lock_symbols = 0;
    m_miss         = 0;
    rec.inc_loss   = 1;
  endtask

  task automatic model_step(input logic [3:0] nib, input logic [15:0] bx_now, output record_t rec);
    int           align;
    bit           sync_like;
    bit           confirm;
    bit           was_locked;
    int           old_phase;
    bit           at_lock;
    bit           slot;
    bit           act;
    kind_t        kind;
    logic  [ 9:0] payload;
    int           distance;
    bit           back;
    bit           hold;
    logic  [15:0] span;

    rec      = '{default: 0};
    back     = 0;
    hold     = 0;
    m_window = {m_window[11:0], nib};
    align    = m_count % 4;
    m_count++;
    kind      = kind_tab[m_window];
    payload   = payload_tab[m_window];
    sync_like = weight16(m_window ^ SYNC) <= 1;
    rec.bx    = bx_now - 16'd3;

    // hunter of this alignment
    m_symbols[align]++;
    confirm = 0;
    if (m_anchor_valid[align] && m_symbols[align] - m_anchor[align] > 4 * SYMBOLS_PER_SYNC) begin
      m_anchor_valid[align] = 0;
    end
    if (sync_like) begin
      distance              = m_symbols[align] - m_anchor[align];
      confirm               = m_anchor_valid[align] && (distance % SYMBOLS_PER_SYNC == 0);
      m_anchor[align]       = m_symbols[align];
      m_anchor_valid[align] = 1;
    end

    // lock
    was_locked = m_locked;
    old_phase  = m_phase;
    at_lock    = (align == m_phase);
    slot       = 0;
    if (at_lock) begin
      m_lock_symbols++;
      slot = (m_lock_symbols % SYMBOLS_PER_SYNC == 0);
    end

    if (m_judge) begin
      m_judge = 0;
      if (m_slot_seen) begin
        m_miss = 0;
        hold   = 1;
      end else if (m_early) begin
        model_move((m_phase + 3) % 4, rec);
        back = 1;
      end else if (sync_like) begin
        model_move(align, rec);
      end else if (m_miss) begin
        m_locked     = 0;
        m_miss       = 0;
        rec.inc_loss = 1;
      end else begin
        m_miss = 1;
      end
    end else if (m_locked && m_miss && confirm && !(at_lock && slot)) begin
      model_move(align, rec);
      m_confirm_moves++;
    end else if (!m_locked && confirm) begin
      m_locked       = 1;
      m_phase        = align;
      m_lock_symbols = 0;
      m_miss         = 0;
      rec.anchor     = 1;
    end

    // slip report: the interval since the last good sync
    if (was_locked && at_lock && slot && sync_like && !rec.inc_loss) rec.anchor = 1;
    if (rec.inc_loss) begin
      span           = rec.bx - m_anchor_bx;
      rec.slip       = 1;
      rec.slip_loss  = !m_locked;
      rec.slip_first = m_anchor_bx;
      rec.slip_span  = (span > 16'd511) ? 9'd511 : span[8:0];
      rec.slip_acted = m_acted;
      m_acted        = '0;
      if (m_locked) m_anchor_bx = back ? rec.bx - 16'd2 : rec.bx;
    end

    // held lock: the interval closed by this slot sync is judged at the next
    // nibble, and the slot window itself belongs to that interval
    if (hold && m_held_pend) begin
      span           = rec.bx - m_held_first;
      rec.slip       = 1;
      rec.slip_held  = 1;
      rec.slip_first = m_held_first;
      rec.slip_span  = (span > 16'd511) ? 9'd511 : span[8:0];
      rec.slip_acted = m_held_acted;
    end
    m_held_pend = 0;
    if (rec.anchor && was_locked) begin
      m_held_pend  = (m_suspect || kind == K_INV) && (m_acted != 0);
      m_held_first = m_anchor_bx;
      m_held_acted = m_acted;
    end
    if (rec.anchor || rec.inc_loss) m_suspect = 0;

    if (rec.anchor) begin
      m_anchor_bx = rec.bx;
      m_acted     = '0;
    end

    if (was_locked && at_lock && slot && !rec.inc_loss) begin
      m_judge     = 1;
      m_slot_seen = sync_like;
      m_early     = m_sync_hist[0];
    end
    m_sync_hist[1] = m_sync_hist[0];
    m_sync_hist[0] = sync_like;

    // action at the old alignment
    act            = was_locked && (align == old_phase) && !rec.inc_loss;
    rec.inc_drop   = !was_locked && (align == old_phase) && !(kind inside {K_INV, K_IDLE, K_SYNC});

    if (rec.inc_loss && m_open) begin
      m_open            = 0;
      rec.inc_malformed = 1;
    end

    if (act) begin
      case (kind)
        K_INV: begin
          rec.inc_invalid = 1;
          if (!rec.anchor) m_suspect = 1;
          if (m_open) rec.inc_malformed = 1;
          m_open = 0;
        end
        K_TRIG: begin
          rec.trig    = 1;
          rec.pattern = payload[9:6];
          rec.id      = payload[5:0];
          m_acted[4]  = 1'b1;
        end
        K_BCR: begin
          rec.bcr    = 1;
          m_acted[2] = 1'b1;
        end
        K_ECR: begin
          rec.ecr    = 1;
          m_acted[1] = 1'b1;
        end
        K_SYNC:  rec.sync = 1;
        K_CAL: begin
          m_cal_pending[payload[3:0]] = 1'b1;
          m_acted[3]                  = 1'b1;
        end
        K_WRITE, K_READ: begin
          if (m_open) rec.inc_malformed = 1;
          m_open  = 1;
          m_write = (kind == K_WRITE);
          m_bytes = 0;
          m_crc   = 16'hFFFF;
        end
        K_DATA: begin
          if (!m_open) begin
            rec.inc_malformed = 1;
          end else begin
            m_frame[m_bytes] = payload[7:0];
            m_crc            = crc16(m_crc, payload[7:0]);
            m_bytes++;
            if (m_bytes == (m_write ? 8 : 4)) begin
              m_open = 0;
              if (m_crc == 0) begin
                m_acted[0]    = 1'b1;
                rec.reg_valid = 1;
                rec.reg_write = m_write;
                rec.reg_addr  = {m_frame[0], m_frame[1]};
                rec.reg_data  = m_write ? {m_frame[2], m_frame[3], m_frame[4], m_frame[5]} : 32'h0;
              end else begin
                rec.inc_crc = 1;
              end
            end
          end
        end
        default: ;
      endcase
    end
    rec.locked = m_locked;
  endtask

  // ---------------------------------------------------------------------------
  // Sender: symbol stream with its own expectations for clean runs
  // ---------------------------------------------------------------------------
  typedef struct {
    logic [3:0] value;
    bit         last;
    int         symbol;
  } nib_t;

  nib_t           tx_q           [$];
  int             sym_index;
  int             sent_nibbles;
  logic    [ 7:0] frame_q        [$];
  bit             frame_write;
  bit             wipe_syncs;
  int             wipe_left;
  bit             quiet;
  bit             crc_ok_pending;
  logic    [15:0] pending_addr;
  logic    [31:0] pending_data;

  // sender expectations, clean phase
  bit             sender_check;
  record_t        expect_q       [$];
  int             expect_cal     [longint];
  int             sent_invalid;
  int             sent_crc;
  int             sent_malformed;

  function automatic logic [15:0] random_invalid();
    logic [15:0] word;
    int          pick;
    pick = $urandom_range(0, 2);
    if (pick == 0) begin
      // one or two flipped bits of a random codeword
      word = encode(11'($urandom)) ^ (16'h1 << $urandom_range(0, 15));
      if ($urandom_range(0, 1) == 1) word ^= 16'h1 << $urandom_range(0, 15);
      if (word == encode(word[15:5])) word ^= 16'h8000;
      return word;
    end
    if (pick == 1) return encode(11'h180 | 11'($urandom_range(0, 127)));
    return encode({2'b00, 5'h08 + 5'($urandom_range(0, 7)), 4'($urandom)});
  endfunction

  task automatic push_symbol(input logic [15:0] word, input bit expected, input record_t rec);
    longint first;
    first = sent_nibbles;
    for (int k = 0; k < 4; k++) begin
      tx_q.push_back('{value: word[15-4*k-:4], last: (k == 3), symbol: sym_index});
      sent_nibbles++;
    end
    if (expected && sender_check) begin
      rec.bx = 16'(first);
      expect_q.push_back(rec);
    end
    sym_index++;
  endtask

  task automatic start_frame(input bit write, input bit bad_crc);
    logic [15:0] crc;
    logic [15:0] addr;
    logic [31:0] data;
    frame_q.delete();
    frame_write = write;
    addr        = 16'($urandom);
    data        = $urandom;
    frame_q.push_back(addr[15:8]);
    frame_q.push_back(addr[7:0]);
    if (write) begin
      frame_q.push_back(data[31:24]);
      frame_q.push_back(data[23:16]);
      frame_q.push_back(data[15:8]);
      frame_q.push_back(data[7:0]);
    end
    crc = 16'hFFFF;
    foreach (frame_q[i]) crc = crc16(crc, frame_q[i]);
    if (bad_crc) crc ^= 16'(1 << $urandom_range(0, 15));
    frame_q.push_back(crc[15:8]);
    frame_q.push_back(crc[7:0]);
  endtask

  task automatic next_symbol();
    record_t        rec;
    logic    [15:0] word;
    bit             active;
    int             roll;
    logic    [ 9:0] payload;

    rec    = '{default: 0};
    active = sender_check && (sym_index > SYMBOLS_PER_SYNC);

    // sync slot
    if (sym_index % SYMBOLS_PER_SYNC == 0) begin
      if (wipe_syncs && wipe_left > 0) begin
        wipe_left--;
        push_symbol(IDLE, 0, rec);
      end else begin
        rec.sync = 1;
        push_symbol(SYNC, active, rec);
      end
      return;
    end

    // idle first interval and trigger-only stretches
    if (sender_check && sym_index <= SYMBOLS_PER_SYNC) begin
      push_symbol(IDLE, 0, rec);
      return;
    end
    if (quiet) begin
      if ($urandom_range(0, 1) == 1) begin
        push_symbol(IDLE, 0, rec);
      end else begin
        push_symbol(encode({1'b1, 4'($urandom_range(1, 15)), 6'($urandom)}), 0, rec);
      end
      return;
    end

    roll = $urandom_range(0, 99);

    // frame bytes
    if (frame_q.size() > 0 && roll < 55) begin
      word = encode({3'b010, frame_q.pop_front()});
      if (frame_q.size() == 0 && active) begin
        if (crc_ok_pending) begin
          rec.reg_valid = 1;
          rec.reg_write = frame_write;
          rec.reg_addr  = pending_addr;
          rec.reg_data  = pending_data;
          push_symbol(word, 1, rec);
        end else begin
          sent_crc++;
          push_symbol(word, 0, rec);
        end
        return;
      end
      push_symbol(word, 0, rec);
      return;
    end

    roll = $urandom_range(0, 999);
    if (roll < 300) begin
      push_symbol(IDLE, 0, rec);
    end else if (roll < 650) begin
      word        = encode({1'b1, 4'($urandom_range(1, 15)), 6'($urandom)});
      rec.trig    = 1;
      rec.pattern = word[14:11];
      rec.id      = word[10:5];
      push_symbol(word, active, rec);
    end else if (roll < 690) begin
      rec.bcr = 1;
      push_symbol(encode(11'h040), active, rec);
    end else if (roll < 730) begin
      rec.ecr = 1;
      push_symbol(encode(11'h050), active, rec);
    end else if (roll < 780) begin
      payload = 10'($urandom_range(0, 15));
      if (active) expect_cal[longint'(sent_nibbles+3+1+payload)] = 1;
      push_symbol(encode({7'h03, payload[3:0]}), 0, rec);
    end else if (roll < 880) begin
      if (frame_q.size() > 0 && active) sent_malformed++;
      open_frame($urandom_range(0, 1) == 1, $urandom_range(0, 3) == 0, active);
      push_symbol(encode(frame_write ? 11'h060 : 11'h070), 0, rec);
    end else if (roll < 920) begin
      if (active) begin
        sent_invalid++;
        if (frame_q.size() > 0) sent_malformed++;
      end
      frame_q.delete();
      push_symbol(random_invalid(), 0, rec);
    end else if (roll < 940) begin
      if (frame_q.size() == 0) begin
        if (active) sent_malformed++;
        push_symbol(encode({3'b010, 8'($urandom)}), 0, rec);
      end else begin
        push_symbol(IDLE, 0, rec);
      end
    end else begin
      push_symbol(IDLE, 0, rec);
    end
  endtask

  task automatic open_frame(input bit write, input bit bad_crc, input bit active);
    start_frame(write, bad_crc);
    crc_ok_pending = !bad_crc;
    pending_addr   = {frame_q[0], frame_q[1]};
    pending_data   = write ? {frame_q[2], frame_q[3], frame_q[4], frame_q[5]} : 32'h0;
  endtask

  // ---------------------------------------------------------------------------
  // Channel: bit errors, bursts and slips
  // ---------------------------------------------------------------------------
  bit           noisy;
  int           burst_left;
  longint       next_event;
  int           true_phase;
  longint       decoder_nibbles;
  longint       sampled_nibbles;
  bit           drive_last;
  logic   [3:0] last_value;
  bit           last_flag;

  longint       slip_time;
  bit           slip_pending;
  bit           slip_seen_symbol;
  longint       loss_time;
  bit           loss_pending;
  bit           dut_locked_prev;
  int           worst_loss_relock;
  int           worst_slip_relock;
  int           losses;
  int           slips;
  int           bursts;
  int           bit_errors;
  longint       misaligned_crossings;

  task automatic pop_tx(output nib_t item);
    while (tx_q.size() == 0) next_symbol();
    item = tx_q.pop_front();
  endtask

  task automatic channel_nibble(output logic [3:0] value);
    nib_t item;
    bit   from_stream;
    from_stream = 1;

    if (noisy && burst_left == 0 && decoder_nibbles >= next_event) begin
      if (slip_pending || loss_pending) fail("relock still pending at the next channel event");
      case ($urandom_range(
          0, 2
      ))
        0: begin
          burst_left = $urandom_range(8, 250);
          bursts++;
        end
        1: begin
          pop_tx(item);
          slip_time = decoder_nibbles;
          slip_pending = 1;
          slip_seen_symbol = 0;
          slips++;
        end
        default: begin
          from_stream = 0;
          slip_time = decoder_nibbles;
          slip_pending = 1;
          slip_seen_symbol = 0;
          slips++;
        end
      endcase
      next_event = decoder_nibbles + $urandom_range(1500, 4000);
    end

    if (from_stream) begin
      pop_tx(item);
      last_value = item.value;
      last_flag  = item.last;
    end
    value = last_value;
    drive_last = last_flag;
    if (last_flag && slip_pending && decoder_nibbles > slip_time) slip_seen_symbol = 1;

    if (burst_left > 0) begin
      value = 4'($urandom);
      burst_left--;
    end else if (noisy) begin
      for (int b = 0; b < 4; b++) begin
        if ($urandom_range(0, 9999) == 0) begin
          value[b] = ~value[b];
          bit_errors++;
        end
      end
    end
    decoder_nibbles++;
  endtask

  // Alignment of the decoder against the sender, sampled once per crossing.
  task automatic measure_relock();
    bit locked_now;
    bit aligned;
    locked_now = dut.u_align.locked_r;
    aligned    = locked_now && (int'(dut.u_align.lock_phase_r) == true_phase);

    if (dut_locked_prev && !locked_now && (noisy || in_cut)) begin
      loss_time    = decoder_nibbles;
      loss_pending = 1;
      losses++;
    end
    dut_locked_prev = locked_now;

    if (loss_pending && aligned) begin
      loss_pending = 0;
      if (decoder_nibbles - loss_time > worst_loss_relock)
        worst_loss_relock = int'(decoder_nibbles - loss_time);
      checks++;
      if (decoder_nibbles - loss_time > RELOCK_LIMIT)
        fail($sformatf("relock after loss took %0d crossings", decoder_nibbles - loss_time));
    end
    if (slip_pending && slip_seen_symbol && aligned) begin
      slip_pending = 0;
      if (decoder_nibbles - slip_time > worst_slip_relock)
        worst_slip_relock = int'(decoder_nibbles - slip_time);
      checks++;
      if (decoder_nibbles - slip_time > RELOCK_LIMIT)
        fail($sformatf("relock after slip took %0d crossings", decoder_nibbles - slip_time));
    end
    if (locked_now && !aligned && !slip_pending) misaligned_crossings++;
    if ((loss_pending && decoder_nibbles - loss_time > RELOCK_LIMIT + 8) ||
        (slip_pending && decoder_nibbles - slip_time > RELOCK_LIMIT + 8)) begin
      fail($sformatf(
           "no relock within %0d crossings (loss %0b slip %0b)",
           RELOCK_LIMIT,
           loss_pending,
           slip_pending
           ));
    end
  endtask

  // ---------------------------------------------------------------------------
  // Cycle loop: compare, update model, drive inputs
  // ---------------------------------------------------------------------------
  record_t due_q              [$];
  longint  due_cycle          [$];
  int      m_invalid;
  int      m_crc_cnt;
  int      m_malformed;
  int      m_loss;
  int      m_drop;
  bit      m_locked_reg;
  bit      m_cal_reg;
  int      stb_timer;
  bit      running;
  int      n_trig;
  int      n_reg;
  int      n_cal;
  int      n_cmd;
  int      slip_reports;
  int      slip_losses;
  int      slip_triggers;
  int      held_reports;
  int      held_triggers;
  longint  clear_at;
  longint  clear_check_at;
  bit      clear_with_invalid;
  int      clear_checks;
  int      cut_reg_seen;
  bit      in_cut;
  bit      in_reset;
  int      reset_edges;

  function automatic int sat_next(input int count, input bit clear, input bit inc);
    if (clear) return int'(inc);
    if (inc && count < 16'hFFFF) return count + 1;
    return count;
  endfunction

  task automatic compare_pulses(input record_t rec, input bit valid);
    expect_eq("o_trig.valid", trig.valid, valid && rec.trig);
    expect_eq("o_bcr.valid", bcr.valid, valid && rec.bcr);
    expect_eq("o_ecr.valid", ecr.valid, valid && rec.ecr);
    expect_eq("o_sync.valid", sync.valid, valid && rec.sync);
    expect_eq("o_reg.valid", reg_req.valid, valid && rec.reg_valid);
    expect_eq("o_anchor", anchor, valid && rec.anchor);
    expect_eq("o_slip.valid", slip.valid, valid && rec.slip);
    if (!valid) return;
    if (rec.slip) begin
      expect_eq("o_slip.loss", slip.loss, rec.slip_loss);
      expect_eq("o_slip.held", slip.held, rec.slip_held);
      expect_eq("o_slip.first", slip.first, rec.slip_first);
      expect_eq("o_slip.span", slip.span, rec.slip_span);
      expect_eq("o_slip.acted", slip.acted, rec.slip_acted);
      if (rec.slip_held) begin
        held_reports++;
        if (rec.slip_acted[4]) held_triggers++;
      end else begin
        slip_reports++;
        slip_losses += rec.slip_loss;
        if (rec.slip_acted[4]) slip_triggers++;
      end
    end
    if (rec.trig) begin
      expect_eq("o_trig.pattern", trig.pattern, rec.pattern);
      expect_eq("o_trig.id", trig.id, rec.id);
      expect_eq("o_trig.bx", trig.bx, rec.bx);
    end
    if (rec.bcr) expect_eq("o_bcr.bx", bcr.bx, rec.bx);
    if (rec.ecr) expect_eq("o_ecr.bx", ecr.bx, rec.bx);
    if (rec.sync) expect_eq("o_sync.bx", sync.bx, rec.bx);
    if (rec.reg_valid) begin
      expect_eq("o_reg.write", reg_req.write, rec.reg_write);
      expect_eq("o_reg.addr", reg_req.addr, rec.reg_addr);
      expect_eq("o_reg.data", reg_req.data, rec.reg_data);
    end
  endtask

  // Clean-phase scoreboard from the sender, independent of the model.
  task automatic compare_sender();
    record_t exp_rec;
    bit      any;
    any = trig.valid || bcr.valid || ecr.valid || sync.valid || reg_req.valid;
    if (!any) return;
    if (expect_q.size() == 0) fail("sender: command output with nothing sent");
    exp_rec = expect_q.pop_front();
    expect_eq("sender trig", trig.valid, exp_rec.trig);
    expect_eq("sender bcr", bcr.valid, exp_rec.bcr);
    expect_eq("sender ecr", ecr.valid, exp_rec.ecr);
    expect_eq("sender sync", sync.valid, exp_rec.sync);
    expect_eq("sender reg", reg_req.valid, exp_rec.reg_valid);
    if (trig.valid) begin
      expect_eq("sender trig pattern", trig.pattern, exp_rec.pattern);
      expect_eq("sender trig id", trig.id, exp_rec.id);
      expect_eq("sender trig bx", trig.bx, exp_rec.bx + bx_base);
    end
    if (bcr.valid) expect_eq("sender bcr bx", bcr.bx, exp_rec.bx + bx_base);
    if (ecr.valid) expect_eq("sender ecr bx", ecr.bx, exp_rec.bx + bx_base);
    if (sync.valid) expect_eq("sender sync bx", sync.bx, exp_rec.bx + bx_base);
    if (reg_req.valid) begin
      expect_eq("sender reg write", reg_req.write, exp_rec.reg_write);
      expect_eq("sender reg addr", reg_req.addr, exp_rec.reg_addr);
      expect_eq("sender reg data", reg_req.data, exp_rec.reg_data);
    end
  endtask

  logic   [15:0] bx_base;
  longint        crossing;

  always @(posedge clk) begin
    record_t rec;
    bit      due;
    if (running) begin
      cyc++;
      if (cyc > WATCHDOG) fail("watchdog");

      if (in_reset) begin
        // outputs are checked from the second edge of the reset
        if (reset_edges > 0) begin
          expect_eq("o_trig.valid in reset", trig.valid, 0);
          expect_eq("o_reg.valid in reset", reg_req.valid, 0);
          expect_eq("o_sync.valid in reset", sync.valid, 0);
          expect_eq("o_cal in reset", cal, 0);
          expect_eq("o_anchor in reset", anchor, 0);
          expect_eq("o_slip.valid in reset", slip.valid, 0);
          expect_eq("o_stat.locked in reset", stat.locked, 0);
          expect_eq("o_stat.invalid_sym in reset", stat.invalid_sym, 0);
        end
        reset_edges++;
      end else begin
        // pulses due from the model
        due = (due_cycle.size() > 0) && (due_cycle[0] == cyc);
        if (due) begin
          rec = due_q.pop_front();
          void'(due_cycle.pop_front());
        end else begin
          rec = '{default: 0};
        end
        compare_pulses(rec, due);
        if (sender_check && !noisy) compare_sender();
        if (in_cut && reg_req.valid) cut_reg_seen++;
        n_trig += trig.valid;
        n_reg += reg_req.valid;
        n_cmd += trig.valid + bcr.valid + ecr.valid + reg_req.valid;

        // status and calibration
        expect_eq("o_stat.locked", stat.locked, m_locked_reg);
        expect_eq("o_stat.invalid_sym", stat.invalid_sym, m_invalid);
        expect_eq("o_stat.crc_err", stat.crc_err, m_crc_cnt);
        expect_eq("o_stat.malformed", stat.malformed, m_malformed);
        expect_eq("o_stat.lock_loss", stat.lock_loss, m_loss);
        expect_eq("o_stat.unlocked_drop", stat.unlocked_drop, m_drop);
        expect_eq("o_cal", cal, m_cal_reg);
        if (cyc == clear_check_at) begin
          expect_eq("clear with increment: invalid_sym", stat.invalid_sym, 1);
          clear_checks++;
        end
        n_cal += cal;

        m_invalid   = sat_next(m_invalid, cnt_clear, due && rec.inc_invalid);
        m_crc_cnt   = sat_next(m_crc_cnt, cnt_clear, due && rec.inc_crc);
        m_malformed = sat_next(m_malformed, cnt_clear, due && rec.inc_malformed);
        m_loss      = sat_next(m_loss, cnt_clear, due && rec.inc_loss);
        m_drop      = sat_next(m_drop, cnt_clear, due && rec.inc_drop);
        if (due) m_locked_reg = rec.locked;

        // strobe cycle: calibration shift and one model step
        if (bx_stb) begin
          if (sender_check && !noisy) begin
            checks++;
            if (expect_cal.exists(crossing - 1) != (m_cal_pending[0] == 1'b1)) begin
              fail($sformatf(
                   "sender: calibration at crossing %0d expected %0b model %0b",
                   crossing - 1,
                   expect_cal.exists(
                       crossing - 1
                   ),
                   m_cal_pending[0]
                   ));
            end
          end
          m_cal_reg     = m_cal_pending[0];
          m_cal_pending = m_cal_pending >> 1;
          // sender alignment in the decoder's own nibble count
          if (drive_last) true_phase = int'(sampled_nibbles % 4);
          sampled_nibbles++;
          model_step(nibble, bx_count, rec);
          if (clear_with_invalid && rec.inc_invalid) begin
            clear_with_invalid = 0;
            clear_at           = cyc + 3;
            clear_check_at     = cyc + 4;
          end
          due_q.push_back(rec);
          due_cycle.push_back(cyc + 3);
          measure_relock();
        end
      end

      // next inputs
      cnt_clear <= (cyc + 1 == clear_at);
      if (stb_timer == BX_PERIOD - 1) begin
        logic [3:0] value;
        stb_timer = 0;
        channel_nibble(value);
        bx_stb   <= 1'b1;
        nibble   <= value;
        bx_count <= bx_base + 16'(crossing);
        crossing++;
      end else begin
        stb_timer++;
        bx_stb <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Exhaustive decoder map and flips
  // ---------------------------------------------------------------------------
  task automatic check_map();
    logic [9:0] payload;
    int         flips;
    int         words;
    words = 0;
    for (int d = 0; d < 65536; d++) kind_tab[d] = K_INV;
    for (int d = 0; d < 65536; d++) payload_tab[d] = '0;
    for (int d = 0; d < 2048; d++) begin
      kind_tab[encode(11'(d))]    = classify(11'(d), payload);
      payload_tab[encode(11'(d))] = payload;
    end
    expect_eq("SYNC codeword", encode(11'h025), SYNC);
    expect_eq("IDLE codeword", encode(11'h010), IDLE);

    // every 16-bit word against the table
    map_on = 1'b0;
    for (int w = 0; w < 65536; w++) begin
      map_base = 16'(w);
      @(negedge clk);
      expect_eq($sformatf("kind of %04h", w), from_rtl(base_kind), kind_tab[w]);
      if (kind_tab[w] inside {K_TRIG, K_DATA, K_CAL}) begin
        expect_eq($sformatf("payload of %04h", w), base_payload, payload_tab[w]);
      end
      words++;
    end

    // every single and double flip of every acting or framing codeword
    flips  = 0;
    map_on = 1'b1;
    for (int d = 0; d < 2048; d++) begin
      for (int i = 0; i < 16; i++) begin
        for (int j = i; j < 16; j++) begin
          map_base   = encode(11'(d));
          map_flip   = map_base ^ (16'h1 << i) ^ ((i == j) ? 16'h0 : (16'h1 << j));
          map_weight = (i == j) ? 5'd1 : 5'd2;
          @(negedge clk);
          expect_eq($sformatf("flip %04h -> %04h", map_base, map_flip), flip_kind, SYM_INVALID);
          expect_eq($sformatf("flip %04h -> %04h in model", map_base, map_flip), kind_tab[map_flip],
                    K_INV);
          flips++;
        end
      end
    end
    map_on = 1'b0;
    $display("map: %0d words checked, %0d single and double flips rejected", words, flips);
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  task automatic wait_symbols(input int count);
    while (sym_index < count) @(posedge clk);
  endtask

  task automatic wait_crossings(input longint count);
    longint target = crossing + count;
    while (crossing < target) @(posedge clk);
  endtask

  // ---------------------------------------------------------------------------
  // Slip and slip back within one sync interval
  // ---------------------------------------------------------------------------
  cmd_slip_t seen_slip;
  int        seen_slips;
  trig_cmd_t seen_trig;
  int        seen_trigs;
  int        seen_anchors;

  always @(posedge clk) begin
    if (running && !in_reset) begin
      if (slip.valid) begin
        seen_slip = slip;
        seen_slips++;
      end
      if (trig.valid) begin
        seen_trig = trig;
        seen_trigs++;
      end
      seen_anchors += anchor;
    end
  end

  // Trigger codeword A whose last three nibbles and the first nibble of IDLE
  // form another trigger codeword, so the window after a lost first nibble of
  // A acts as a trigger.
  task automatic pick_shifted_trigger(output logic [15:0] picked);
    logic [15:0] found[$];
    logic [15:0] word;
    for (int d = 0; d < 1024; d++) begin
      word = encode({1'b1, 10'(d)});
      if (kind_tab[word] == K_TRIG && kind_tab[{word[11:0], IDLE[15:12]}] == K_TRIG) begin
        found.push_back(word);
      end
    end
    if (found.size() == 0) fail("no trigger codeword gives a trigger one nibble later");
    picked = found[$urandom_range(0, found.size() - 1)];
  endtask

  // Counts taken before an interval is judged
  typedef struct {
    int slips;
    int trigs;
    int anchors;
    int invalid;
    int loss;
  } counts_t;

  function automatic counts_t take_counts();
    counts_t counts;
    counts.slips   = seen_slips;
    counts.trigs   = seen_trigs;
    counts.anchors = seen_anchors;
    counts.invalid = stat.invalid_sym;
    counts.loss    = stat.lock_loss;
    return counts;
  endfunction

  // Waits until the sync that opens an interval has been sent in full.
  task automatic open_interval(input string name, output longint sync_first);
    while (frame_q.size() > 0) @(posedge clk);
    while (sym_index % SYMBOLS_PER_SYNC != 1) @(posedge clk);
    while (tx_q.size() > 0) @(posedge clk);
    if (sym_index % SYMBOLS_PER_SYNC != 1) fail($sformatf("%s: sender passed the sync", name));
    sync_first = sent_nibbles - 4;
  endtask

  // Sends the closing sync and two IDLE, which keep the sender's own traffic
  // out of the check, and returns once the closing sync is judged.
  task automatic close_interval(input string name, input logic [15:0] closing, input int invalid_windows,
                                output counts_t start);
    record_t none;
    none = '{default: 0};
    push_symbol(closing, 0, none);
    push_symbol(IDLE, 0, none);
    push_symbol(IDLE, 0, none);

    // the report of the previous interval is judged at the first nibble
    wait_crossings(2);
    start = take_counts();
    while (tx_q.size() > 0) @(posedge clk);
    wait_crossings(2);
    expect_eq({name, ": locked"}, stat.locked, 1);
    expect_eq({name, ": no move or loss"}, stat.lock_loss - start.loss, 0);
    expect_eq({name, ": invalid windows"}, stat.invalid_sym - start.invalid, invalid_windows);
    expect_eq({name, ": anchor at the sync"}, seen_anchors - start.anchors, 1);
  endtask

  task automatic expect_held(input string name, input counts_t start, input longint sync_first);
    expect_eq({name, ": one report"}, seen_slips - start.slips, 1);
    expect_eq({name, ": held"}, seen_slip.held, 1);
    expect_eq({name, ": loss"}, seen_slip.loss, 0);
    expect_eq({name, ": first"}, seen_slip.first, 16'(bx_base + 16'(sync_first)));
    expect_eq({name, ": span"}, seen_slip.span, INTERVAL + 1);
    expect_eq({name, ": acted"}, seen_slip.acted, 5'b10000);
  endtask

  // One interval of IDLE in which the first nibble of symbol drop_at is lost
  // and the last nibble before symbol back_at is repeated, so the lock is back
  // in place at the next sync. With a trigger, symbol drop_at is the trigger
  // codeword A and its misaligned window acts.
  task automatic slip_and_back(input bit with_trigger);
    int          drop_at;
    int          back_at;
    logic [15:0] word;
    logic [15:0] trig_word;
    logic [15:0] acting;
    longint      sync_first;
    counts_t     start;
    int          invalid_windows;
    string       name;

    name = with_trigger ? "slip back with a trigger" : "slip back without a command";
    open_interval(name, sync_first);

    drop_at   = $urandom_range(2, 12);
    back_at   = drop_at + $urandom_range(3, 15);
    trig_word = IDLE;
    if (with_trigger) pick_shifted_trigger(trig_word);
    acting = {trig_word[11:0], IDLE[15:12]};
    if (kind_tab[{IDLE[11:0], IDLE[15:12]}] != K_INV || kind_tab[{IDLE[11:0], IDLE[3:0]}] != K_INV) begin
      fail($sformatf("%s: misaligned IDLE windows are codewords", name));
    end

    for (int k = 1; k < SYMBOLS_PER_SYNC; k++) begin
      word = (k == drop_at) ? trig_word : IDLE;
      if (k == back_at) begin
        tx_q.push_back('{value: IDLE[3:0], last: 0, symbol: sym_index});
        sent_nibbles++;
      end
      for (int n = (k == drop_at) ? 1 : 0; n < 4; n++) begin
        tx_q.push_back('{value: word[15-4*n-:4], last: (n == 3), symbol: sym_index});
        sent_nibbles++;
      end
      sym_index++;
    end
    invalid_windows = back_at - drop_at - (with_trigger ? 1 : 0);
    close_interval(name, SYNC, invalid_windows, start);

    expect_eq({name, ": triggers"}, seen_trigs - start.trigs, with_trigger ? 1 : 0);
    if (with_trigger) begin
      expect_eq({name, ": trigger pattern"}, seen_trig.pattern, acting[14:11]);
      expect_eq({name, ": trigger id"}, seen_trig.id, acting[10:5]);
      expect_held(name, start, sync_first);
    end else begin
      expect_eq({name, ": no report"}, seen_slips - start.slips, 0);
    end
    $display("%s: nibble lost at symbol %0d, repeated before symbol %0d, %0d invalid windows",
             name, drop_at, back_at, invalid_windows);
  endtask

  // An aligned interval with one trigger, closed by a sync with one bit
  // flipped or by an exact sync. The flipped slot window still keeps the
  // lock, and as an invalid symbol it marks the interval that it closes.
  task automatic interval_with_trigger(input bit flip_sync, output counts_t start, output longint sync_first);
    logic    [15:0] closing;
    int             trig_at;
    record_t        none;

    none = '{default: 0};
    open_interval("flipped sync", sync_first);
    trig_at = $urandom_range(1, SYMBOLS_PER_SYNC - 1);
    closing = flip_sync ? SYNC ^ (16'h1 << $urandom_range(0, 15)) : SYNC;
    for (int k = 1; k < SYMBOLS_PER_SYNC; k++) begin
      push_symbol((k == trig_at) ? encode({1'b1, 4'($urandom_range(1, 15)), 6'($urandom)}) : IDLE, 0, none);
    end
    close_interval("flipped sync", closing, flip_sync ? 1 : 0, start);
    expect_eq("flipped sync: triggers", seen_trigs - start.trigs, 1);
  endtask

  task automatic flipped_sync();
    counts_t start;
    longint  sync_first;

    interval_with_trigger(1'b1, start, sync_first);
    expect_held("flipped sync", start, sync_first);
    interval_with_trigger(1'b0, start, sync_first);
    expect_eq("flipped sync: no report for the next interval", seen_slips - start.slips, 0);
    $display("flipped sync: held report for the closed interval, none for the next");
  endtask

  initial begin
    int lead;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    checks = 0;
    cyc    = 0;
    running = 0;
    rst_n  = 1'b0;
    bx_stb = 1'b0;
    nibble = '0;
    cnt_clear = 1'b0;
    map_base  = '0;
    map_flip  = '0;
    map_weight = '0;
    map_on = 1'b0;
    bx_count = '0;

    check_map();

    // reset, then start the stream at a random nibble offset
    bx_base  = 16'($urandom);
    crossing = 0;
    model_reset();
    repeat (5) @(posedge clk);
    lead = $urandom_range(0, 3);
    for (int k = 0; k < lead; k++) tx_q.push_back('{value: 4'($urandom), last: 0, symbol: -1});
    sent_nibbles   = lead;
    stb_timer      = $urandom_range(0, BX_PERIOD - 1);
    sender_check   = 1;
    noisy          = 0;
    clear_at       = -1;
    clear_check_at = -1;
    @(negedge clk);
    rst_n   = 1'b1;
    running = 1;

    // clean stream with every command class and frame fault
    wait_symbols(CLEAN_SYMBOLS);
    wait_crossings(8);
    expect_eq("clean: locked", stat.locked, 1);
    expect_eq("clean: sender queue drained", expect_q.size(), 0);
    expect_eq("clean: invalid count", stat.invalid_sym, sent_invalid);
    expect_eq("clean: crc count", stat.crc_err, sent_crc);
    expect_eq("clean: malformed count", stat.malformed, sent_malformed);
    expect_eq("clean: lock loss count", stat.lock_loss, 0);
    $display("clean: %0d triggers, %0d register requests, %0d calibration crossings", n_trig,
             n_reg, n_cal);
    if (n_trig == 0 || n_reg == 0 || n_cal == 0) fail("clean phase produced no traffic");
    sender_check = 0;

    // counter clear in the cycle of the next invalid symbol's increment
    clear_with_invalid = 1;
    while (clear_with_invalid || cyc <= clear_check_at) @(posedge clk);

    // write frame cut by a lock loss, after the sender's own frame has ended
    while (frame_q.size() > 0) @(posedge clk);
    quiet = 1;
    wait_symbols(sym_index + 2);
    while (sym_index % SYMBOLS_PER_SYNC != 1) @(posedge clk);
    while (tx_q.size() > 0) @(posedge clk);
    begin
      int      loss_before;
      int      mal_before;
      record_t none;
      loss_before = stat.lock_loss;
      mal_before  = stat.malformed;
      none        = '{default: 0};
      open_frame(1'b1, 1'b0, 1'b0);
      push_symbol(encode(11'h060), 0, none);
      for (int k = 0; k < 3; k++) push_symbol(encode({3'b010, frame_q.pop_front()}), 0, none);
      frame_q.delete();
      wipe_syncs   = 1;
      wipe_left    = 2;
      in_cut       = 1;
      cut_reg_seen = 0;
      wait_symbols(sym_index + CUT_SYMBOLS);
      wait_crossings(8);
      expect_eq("cut: lock loss", stat.lock_loss - loss_before, 1);
      expect_eq("cut: malformed", stat.malformed - mal_before, 1);
      expect_eq("cut: no register request", cut_reg_seen, 0);
      expect_eq("cut: relocked", stat.locked, 1);
    end
    in_cut = 0;

    // four syncs wiped: the anchor ages out, so relock needs two good syncs
    while (sym_index % SYMBOLS_PER_SYNC != 1) @(posedge clk);
    begin
      int loss_before;
      int first_good;
      loss_before = stat.lock_loss;
      wipe_left   = 4;
      first_good  = (sym_index - 1) + 5 * SYMBOLS_PER_SYNC;
      wait_symbols(first_good + SYMBOLS_PER_SYNC / 2);
      wait_crossings(8);
      expect_eq("long wipe: unlocked after the first good sync", stat.locked, 0);
      wait_symbols(first_good + SYMBOLS_PER_SYNC + 2);
      wait_crossings(8);
      expect_eq("long wipe: locked at the second good sync", stat.locked, 1);
      expect_eq("long wipe: lock loss", stat.lock_loss - loss_before, 1);
    end
    wipe_syncs = 0;

    // syncs brought forward by whole symbols: the lock misses the first and
    // moves when the hunter of its own alignment confirms the second
    while (sym_index % SYMBOLS_PER_SYNC != 1) @(posedge clk);
    while (tx_q.size() > 0) @(posedge clk);
    if (sym_index % SYMBOLS_PER_SYNC != 1) fail("shift: sender passed the sync");
    begin
      int loss_before;
      int moves_before;
      int old_sync;
      int shift;
      loss_before  = stat.lock_loss;
      moves_before = m_confirm_moves;
      old_sync     = sym_index - 1;
      shift        = $urandom_range(1, 16);
      sym_index += shift;
      wait_symbols(old_sync + shift + SYMBOLS_PER_SYNC + 8);
      wait_crossings(8);
      expect_eq("shift: locked after the missed sync", stat.locked, 1);
      expect_eq("shift: no move before the second sync", stat.lock_loss - loss_before, 0);
      wait_symbols(old_sync + 2 * SYMBOLS_PER_SYNC + 2);
      wait_crossings(8);
      expect_eq("shift: moved by the hunter", m_confirm_moves - moves_before, 1);
      expect_eq("shift: one move counted", stat.lock_loss - loss_before, 1);
      expect_eq("shift: locked after the move", stat.locked, 1);
      $display("shift: syncs %0d symbols early, lock moved at the second", shift);
    end
    quiet = 0;

    // periphery reset in mid-traffic: the decoder must lock again from scratch
    wait_symbols(sym_index + $urandom_range(3, 40));
    @(negedge clk);
    rst_n       = 1'b0;
    in_reset    = 1;
    reset_edges = 0;
    repeat ($urandom_range(2, 30)) @(posedge clk);
    @(negedge clk);
    model_reset();
    due_q.delete();
    due_cycle.delete();
    m_invalid       = 0;
    m_crc_cnt       = 0;
    m_malformed     = 0;
    m_loss          = 0;
    m_drop          = 0;
    m_locked_reg    = 0;
    m_cal_reg       = 0;
    dut_locked_prev = 0;
    sampled_nibbles = 0;
    rst_n           = 1'b1;
    in_reset        = 0;
    wait_crossings(INTERVAL + 8);
    expect_eq("after reset: not locked within one interval", stat.locked, 0);
    wait_crossings(2 * INTERVAL);
    expect_eq("after reset: locked again", stat.locked, 1);

    // slip and slip back inside one interval, with and without an action
    slip_and_back(1'b1);
    slip_and_back(1'b0);
    flipped_sync();

    // noisy run with bursts and slips
    noisy      = 1;
    next_event = decoder_nibbles + 600;
    begin
      int start;
      start = sym_index;
      wait_symbols(start + NOISY_SYMBOLS);
      clear_at = cyc + 17;
    end
    noisy = 0;
    wait_crossings(INTERVAL * 3);
    if (slip_pending || loss_pending) fail("relock pending at the end");
    expect_eq("end: locked", stat.locked, 1);

    $display("noisy: %0d symbols, %0d bit errors, %0d bursts, %0d slips, %0d losses",
             NOISY_SYMBOLS, bit_errors, bursts, slips, losses);
    $display("relock: worst %0d crossings after a loss, %0d after a slip (limit %0d)",
             worst_loss_relock, worst_slip_relock, RELOCK_LIMIT);
    $display("misaligned lock outside slips: %0d crossings", misaligned_crossings);
    $display("slip reports: %0d, %0d of them losses, %0d with a trigger in the interval",
             slip_reports, slip_losses, slip_triggers);
    $display("held lock reports: %0d, %0d with a trigger in the interval", held_reports,
             held_triggers);
    if (slip_reports == slip_losses || slip_losses == 0 || slip_triggers == 0) begin
      fail("slip reports miss a move, a loss or a trigger in the interval");
    end
    if (held_triggers == 0) fail("no held lock report with a trigger in the interval");
    if (clear_checks != 1) fail("clear with increment was not exercised");
    if (checks == 0) fail("no checks");
    $display("PASS tb_cmd seed %0d: %0d checks, %0d commands", seed, checks, n_cmd);
    $finish;
  end

endmodule
