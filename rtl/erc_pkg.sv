// =============================================================================
// erc_pkg.sv : shared types, widths and register map
// =============================================================================

package erc_pkg;

  // ---------------------------------------------------------------------------
  // Geometry
  // ---------------------------------------------------------------------------
  localparam int unsigned PIX_PER_REGION = 4;
  localparam int unsigned REGIONS_PER_CORE = 16;
  localparam int unsigned CORE_PIX = 8;
  localparam int unsigned DC_PER_CORE = 4;
  localparam int unsigned ROWS_PER_CORE = 4;
  localparam int unsigned MAX_CCOL = 50;
  localparam int unsigned MAX_CROW = 48;

  localparam int unsigned CCOL_W = 6;
  localparam int unsigned CROW_W = 6;
  localparam int unsigned DC_W = 8;
  localparam int unsigned ROW_W = 8;
  localparam int unsigned RIDX_W = 4;

  // ---------------------------------------------------------------------------
  // Time base and buffers
  // ---------------------------------------------------------------------------
  localparam int unsigned TS_W = 9;
  localparam int unsigned BX_W = 16;
  localparam int unsigned BCID_W = 12;
  localparam int unsigned TOT_W = 4;
  localparam logic [TOT_W-1:0] TOT_SAT = 4'hF;

  // Fine-time fields hold FT_MAX bits per pixel. A build with FT_BITS below
  // FT_MAX keeps the upper bits of each field at zero, so synthesis drops them.
  localparam int unsigned FT_MAX = 3;
  localparam int unsigned FT_FIELD_W = PIX_PER_REGION * FT_MAX;
  localparam int unsigned CORE_WORD_W = TS_W + PIX_PER_REGION * (TOT_W + 1) + FT_FIELD_W;
  localparam int unsigned REGION_ENTRIES = 8;
  localparam int unsigned POOL_ENTRIES = 4;
  localparam int unsigned NREAD_W = 3;
  localparam int unsigned WIN_MAX = 8;
  localparam int unsigned WIN_W = 4;
  localparam int unsigned TAG_W = 6;
  localparam int unsigned TAGS_MAX = 64;
  localparam int unsigned EVQ_DEPTH = 128;
  localparam int unsigned SEQ_W = 8;
  localparam int unsigned EOC_DEPTH = 16;
  localparam int unsigned EOC_FREE_W = $clog2(EOC_DEPTH + 1);

  // ---------------------------------------------------------------------------
  // STREAM build
  // ---------------------------------------------------------------------------
  // Region output buffer, and the age at which an unread entry is freed. The
  // age stays well below 512 so that the foot can extend the 9-bit timestamp.
  localparam int unsigned STR_ENTRIES = 4;
  localparam int unsigned STR_AGE_MAX = 384;

  // erc_sort calendar
  localparam int unsigned SORT_SLOTS = 128;
  localparam int unsigned SORT_RELEASE = 64;
  localparam int unsigned SORT_AGE_DROP = 480;
  localparam int unsigned SORT_ENTRIES = 512;
  localparam int unsigned SORT_GROUP = 16;
  localparam int unsigned BCID_TABLE = 512;

  // Frame header compression in erc_enc
  localparam int unsigned FRAME_FULL_PERIOD = 32;
  localparam int unsigned FRAME_DELTA_MAX = 255;

  // Crossings from the command input to the decision broadcast. The trigger
  // latency seen at i_cmd is the LATENCY register minus this value.
  localparam int unsigned DEC_PIPE = 8;

  // Crossings added by the clk_bx registers at the matrix edge. erc_trig
  // issues every broadcast this many crossings early, so DEC_PIPE holds.
  localparam int unsigned EDGE_PIPE = 1;
  localparam int unsigned LATENCY_MIN = 16 + DEC_PIPE;
  localparam int unsigned LATENCY_MAX = 511;

  // Crossings from the leading-edge sample to the DC foot status word.
  localparam int unsigned STATUS_LAT = 6;

  // ---------------------------------------------------------------------------
  // Counter widths
  // ---------------------------------------------------------------------------
  localparam int unsigned DC_CNT_W = 14;
  localparam int unsigned CHIP_CNT_W = 20;
  localparam int unsigned RATE_W = 8;
  localparam int unsigned EV_CNT_W = 16;

  // ---------------------------------------------------------------------------
  // Per-pixel region configuration
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [PIX_PER_REGION-1:0] mask;
    logic [PIX_PER_REGION-1:0] inj;
  } pix_cfg_t;

  typedef enum logic [1:0] {
    PCFG_WRITE    = 2'd0,
    PCFG_READ     = 2'd1,
    PCFG_CLR_AUTO = 2'd2,
    PCFG_NOP      = 2'd3
  } pcfg_op_e;

  typedef struct packed {
    logic                valid;
    pcfg_op_e            op;
    logic                dc_all;
    logic [DC_W-1:0]     dc;
    logic                row_all;
    logic [ROW_W-1:0]    row;
    pix_cfg_t            data;
  } pcfg_req_t;

  typedef struct packed {
    logic                      valid;
    pix_cfg_t                  cfg;
    logic [PIX_PER_REGION-1:0] automask;
    logic                      hot;
    logic                      stuck;
  } pcfg_rsp_t;

  typedef enum logic [1:0] {
    FLAG_NONE  = 2'd0,
    FLAG_HOT   = 2'd1,
    FLAG_STUCK = 2'd2,
    FLAG_BOTH  = 2'd3
  } flag_kind_e;

  // ---------------------------------------------------------------------------
  // Periphery to matrix broadcast, one value per crossing
  // ---------------------------------------------------------------------------
  typedef struct packed {
    // expiry decision
    logic                dec_valid;
    logic [TS_W-1:0]     dec_ts;
    logic                dec_keep;
    logic [NREAD_W-1:0]  dec_nm1;
    logic [TS_W-1:0]     dec_key;
    logic                dec_storm;
    // sweep
    logic                sw_start;
    logic                sw_en;
    logic                sw_abort;
    logic [TS_W-1:0]     sw_key;
    logic [SEQ_W-1:0]    sw_seq;
    logic                purge;
    // flush
    logic                flush_wait;
    logic                flush_all;
  } bc_trig_t;

  typedef struct packed {
    logic                win_stb;
    logic                win_restart;
    logic [RATE_W-1:0]   rate_thr;
    logic                automask_en;
    logic                flag_clr;
    logic [DC_W-1:0]     flag_clr_dc;
    logic [ROW_W-1:0]    flag_clr_row;
  } bc_guard_t;

  typedef struct packed {
    bc_trig_t            trig;
    bc_guard_t           guard;
  } bcast_t;

  localparam bc_trig_t BC_TRIG_RESET = '{
    flush_wait: 1'b1,
    flush_all:  1'b1,
    default:    '0
  };

  // ---------------------------------------------------------------------------
  // DC foot, matrix to periphery, one value per crossing
  // ---------------------------------------------------------------------------
  // ts is the entry's matrix timestamp in STREAM and 0 in TRIG. ft carries
  // the raw Gray codes of the front ends, decoded at the end of column.
  typedef struct packed {
    logic                       valid;
    logic [ROW_W-1:0]           row;
    logic [TS_W-1:0]            ts;
    logic [PIX_PER_REGION-1:0]  hitmap;
    logic [PIX_PER_REGION*TOT_W-1:0] tot;
    logic [FT_FIELD_W-1:0]      ft;
  } bus_word_t;

  typedef struct packed {
    logic [TS_W-1:0]      ts;
    logic [DC_CNT_W-1:0]  accepted;
    logic [DC_CNT_W-1:0]  drop_full;
    logic [DC_CNT_W-1:0]  drop_alias;
    logic [DC_CNT_W-1:0]  drop_purge;
    logic [DC_CNT_W-1:0]  drop_flush;
    logic                 flag_valid;
    logic [ROW_W-1:0]     flag_row;
    flag_kind_e           flag_kind;
  } dc_status_t;

  typedef struct packed {
    bus_word_t          word;
    logic [SEQ_W-1:0]   done_seq;
    dc_status_t         status;
    pcfg_rsp_t          cfg_rsp;
  } dc_foot_t;

  // ---------------------------------------------------------------------------
  // Core to DC slice: counts of one clk_bx cycle, per DC slice of a core
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [4:0]  accepted;
    logic [4:0]  drop_full;
    logic [4:0]  drop_alias;
    logic [4:0]  drop_purge;
    logic [7:0]  drop_flush;
  } core_st_t;

  // ---------------------------------------------------------------------------
  // Guard to trigger table: matrix flags of one crossing
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic             valid;
    logic [TS_W-1:0]  ts;
    logic             storm;
    logic             drop;
  } xflags_t;

  // ---------------------------------------------------------------------------
  // Sweep descriptor to the end-of-column buffers (clk_per)
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic               start;
    logic [SEQ_W-1:0]   seq;
    logic [TAG_W-1:0]   tag;
    logic               first;
    logic               drain;
  } sweep_desc_t;

  // ---------------------------------------------------------------------------
  // End-of-column buffer to event builder
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic                            marker;
    logic [SEQ_W-1:0]                seq;
    logic [ROW_W-1:0]                row;
    logic [PIX_PER_REGION-1:0]       hitmap;
    logic [PIX_PER_REGION*TOT_W-1:0] tot;
    logic [DC_CNT_W-1:0]             dropped;
    logic                            col_ovf;
    logic [FT_FIELD_W-1:0]           ft;
  } eoc_item_t;

  // ---------------------------------------------------------------------------
  // STREAM end-of-column buffer to erc_sort: one entry with its full crossing
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [BX_W-1:0]                 bx;
    logic [ROW_W-1:0]                row;
    logic [PIX_PER_REGION-1:0]       hitmap;
    logic [PIX_PER_REGION*TOT_W-1:0] tot;
    logic [FT_FIELD_W-1:0]           ft;
  } str_item_t;

  // ---------------------------------------------------------------------------
  // Event flags and event builder to encoder items
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic bcid_err;
    logic cmd_slip;
    logic rej_spacing;
    logic rej_capacity;
    logic hist_lost;
    logic hits_lost;
    logic storm;
    logic evq_ovf;
    logic col_ovf;
    logic trunc;
    logic timeout;
  } evt_flags_t;

  typedef enum logic [1:0] {
    ITEM_START = 2'd0,
    ITEM_FRAME = 2'd1,
    ITEM_HIT   = 2'd2,
    ITEM_END   = 2'd3
  } item_kind_e;

  typedef struct packed {
    item_kind_e                      kind;
    // ITEM_START
    logic [TAG_W+1:0]                label;
    logic [BCID_W-1:0]               bcid;
    logic [EV_CNT_W-1:0]             trig_cnt;
    // ITEM_FRAME
    logic [WIN_W-2:0]                frame;
    // ITEM_HIT
    logic [CCOL_W-1:0]               ccol;
    logic [CROW_W-1:0]               crow;
    logic [1:0]                      dc_in_core;
    logic [1:0]                      row_in_core;
    logic [PIX_PER_REGION-1:0]       hitmap;
    logic [PIX_PER_REGION*TOT_W-1:0] tot;
    logic [FT_FIELD_W-1:0]           ft;
    // ITEM_END
    logic [EV_CNT_W-1:0]             hits;
    logic [EV_CNT_W-1:0]             dropped;
    logic [EV_CNT_W-1:0]             evq_lost;
    // ITEM_START and ITEM_END
    evt_flags_t                      flags;
    // ITEM_START of a STREAM frame: crossing count and late flag
    logic [BX_W-1:0]                 bx;
    logic                            late;
  } evb_item_t;

  // ---------------------------------------------------------------------------
  // Trigger table to event builder
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic                 accepted;
    logic                 rej_spacing;
    logic                 rej_capacity;
    logic [TAG_W-1:0]     tag;
    logic [TAG_W+1:0]     label;
    logic [BCID_W-1:0]    bcid;
    logic                 bcid_err;
    logic [EV_CNT_W-1:0]  trig_cnt;
    logic [WIN_W-1:0]     window;
    logic [EV_CNT_W-1:0]  evq_lost;
  } evq_entry_t;

  typedef struct packed {
    logic  cmd_slip;
    logic  hist_lost;
    logic  hits_lost;
    logic  storm;
  } tag_flags_t;

  // ---------------------------------------------------------------------------
  // BCID table walk of erc_trig, held in three copies
  // ---------------------------------------------------------------------------
  localparam int unsigned BCR_PEND   = 4;
  localparam int unsigned BCR_PEND_W = 2;

  typedef struct packed {
    logic                          started;
    logic [BX_W-1:0]               target;
    logic [BX_W-1:0]               w_nxt;
    logic [TS_W:0]                 span;
    logic [BX_W-1:0]               line_end;
    logic [TS_W:0]                 valid;
    logic [BX_W-1:0]               bcr_bx;
    logic [BCR_PEND-1:0][BX_W-1:0] pend_bx;
    logic [BCR_PEND_W-1:0]         pend_wr;
    logic [BCR_PEND_W-1:0]         pend_rd;
    logic [BCR_PEND_W:0]           pend_cnt;
  } bcid_walk_t;

  // ---------------------------------------------------------------------------
  // BCID table line code
  // ---------------------------------------------------------------------------
  // A line of four BCIDs carries an extended Hamming code that corrects one
  // flipped bit and detects two. Data bit d takes the d-th code position from
  // 3 up that is not a power of two, and check bit j takes position 2^j. The
  // top check bit is the overall parity, so each data column gets it set when
  // its position has even weight, and every column has odd weight.
  localparam int unsigned BCID_PER_LINE = 4;
  localparam int unsigned BCID_SLOT_W   = 2;
  localparam int unsigned BCID_DATA_W   = BCID_PER_LINE * BCID_W;
  localparam int unsigned BCID_POS_W    = 6;
  localparam int unsigned BCID_CHECK_W  = BCID_POS_W + 1;
  localparam int unsigned BCID_LINE_W   = BCID_DATA_W + BCID_CHECK_W;

  typedef logic [BCID_DATA_W-1:0][BCID_CHECK_W-1:0] line_code_t;

  function automatic line_code_t line_code_positions();
    line_code_t                  positions;
    int unsigned                 position;
    logic       [BCID_POS_W-1:0] bits;
    position = 3;
    for (int unsigned d = 0; d < BCID_DATA_W; d++) begin
      if ((position & (position - 1)) == 0) begin
        position++;
      end
      bits         = BCID_POS_W'(position);
      positions[d] = {~^bits, bits};
      position++;
    end
    return positions;
  endfunction

  localparam line_code_t BCID_LINE_CODE = line_code_positions();

  // Check bits of one BCID at its slot of the line
  function automatic logic [BCID_CHECK_W-1:0] line_slot_check(input logic [BCID_SLOT_W-1:0] slot,
                                                              input logic [BCID_W-1:0] value);
    logic [BCID_CHECK_W-1:0] check;
    check = '0;
    for (int unsigned i = 0; i < BCID_W; i++) begin
      check = check ^ (value[i] ? BCID_LINE_CODE[slot*BCID_W+i] : '0);
    end
    return check;
  endfunction

  // Zero for a line that agrees with its code, else the column of one bad bit
  // (odd weight) or the sum of two columns (even weight)
  function automatic logic [BCID_CHECK_W-1:0] line_syndrome(input logic [BCID_LINE_W-1:0] line);
    logic [BCID_CHECK_W-1:0] syndrome;
    syndrome = line[BCID_LINE_W-1:BCID_DATA_W];
    for (int unsigned d = 0; d < BCID_DATA_W; d++) begin
      syndrome = syndrome ^ (line[d] ? BCID_LINE_CODE[d] : '0);
    end
    return syndrome;
  endfunction

  // ---------------------------------------------------------------------------
  // Encoder to link: left-aligned bit chunks, first bit in bit 63
  // ---------------------------------------------------------------------------
  localparam int unsigned CHUNK_W = 64;

  typedef struct packed {
    logic [CHUNK_W-1:0] data;
    logic [6:0]         nbits;
  } enc_chunk_t;

  // ---------------------------------------------------------------------------
  // Control blocks
  // ---------------------------------------------------------------------------
  localparam int unsigned LANES = 4;
  localparam int unsigned LANE_W = 32;
  localparam int unsigned CTRL_PAYLOAD_W = 56;

  localparam logic [7:0] BLK_IDLE  = 8'h1E;
  localparam logic [7:0] BLK_ALIGN = 8'h78;
  localparam logic [7:0] BLK_RDBK  = 8'h33;
  localparam logic [7:0] BLK_STAT  = 8'h4B;
  localparam logic [7:0] BLK_ERR   = 8'h55;

  typedef struct packed {
    logic [15:0] addr;
    logic [31:0] data;
  } rdbk_t;

  typedef enum logic [3:0] {
    ERR_HOT        = 4'd1,
    ERR_STUCK      = 4'd2,
    ERR_BUDGET     = 4'd3,
    ERR_BCID       = 4'd4,
    ERR_EVQ_OVF    = 4'd5,
    ERR_STORM      = 4'd6,
    ERR_ERRQ_OVF   = 4'd7,
    ERR_CMD_SLIP   = 4'd8
  } err_kind_e;

  typedef struct packed {
    logic [7:0]                 btype;
    logic [CTRL_PAYLOAD_W-1:0]  payload;
  } ctrl_blk_t;

  // ---------------------------------------------------------------------------
  // Command decoder outputs
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic              valid;
    logic [3:0]        pattern;
    logic [TAG_W-1:0]  id;
    logic [BX_W-1:0]   bx;
  } trig_cmd_t;

  typedef struct packed {
    logic              valid;
    logic [BX_W-1:0]   bx;
  } bx_cmd_t;

  typedef struct packed {
    logic              valid;
    logic              write;
    logic [15:0]       addr;
    logic [31:0]       data;
  } reg_req_t;

  // Move, loss or held lock of the command decoder, with the interval since
  // the last good sync and the kinds of command that acted in it
  localparam int unsigned SLIP_SPAN_W = 9;

  typedef struct packed {
    logic                    trig;
    logic                    cal;
    logic                    bcr;
    logic                    ecr;
    logic                    reg_frame;
  } cmd_acted_t;

  typedef struct packed {
    logic                    valid;
    logic                    loss;
    logic                    held;
    logic [BX_W-1:0]         first;
    logic [SLIP_SPAN_W-1:0]  span;
    cmd_acted_t              acted;
  } cmd_slip_t;

  // ---------------------------------------------------------------------------
  // Global configuration, majority outputs of erc_cfg
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic                 tot_drop;
    logic                 ft_en;
    logic [TS_W-1:0]      latency;
    logic [WIN_W-1:0]     window;
    logic [7:0]           spacing;
    logic [EV_CNT_W-1:0]  hit_limit;
    logic [DC_CNT_W-1:0]  col_limit;
    logic [15:0]          evb_timeout;
    logic [15:0]          storm_thr;
    logic [7:0]           storm_holdoff;
    logic [RATE_W-1:0]    rate_thr;
    logic [15:0]          guard_window;
    logic [7:0]           automask_budget;
    logic [7:0]           flush_timeout;
    logic [3:0]           ctrl_cap;
    logic [15:0]          align_period;
    logic [15:0]          status_period;
  } cfg_t;

  // ---------------------------------------------------------------------------
  // Register map
  // ---------------------------------------------------------------------------
  localparam logic [15:0] REG_CTRL            = 16'h0000;
  localparam logic [15:0] REG_LATENCY         = 16'h0001;
  localparam logic [15:0] REG_WINDOW          = 16'h0002;
  localparam logic [15:0] REG_SPACING         = 16'h0003;
  localparam logic [15:0] REG_HIT_LIMIT       = 16'h0004;
  localparam logic [15:0] REG_COL_LIMIT       = 16'h0005;
  localparam logic [15:0] REG_EVB_TIMEOUT     = 16'h0006;
  localparam logic [15:0] REG_STORM_THR       = 16'h0007;
  localparam logic [15:0] REG_STORM_HOLDOFF   = 16'h0008;
  localparam logic [15:0] REG_RATE_THR        = 16'h0009;
  localparam logic [15:0] REG_GUARD_WINDOW    = 16'h000A;
  localparam logic [15:0] REG_AUTOMASK_BUDGET = 16'h000B;
  localparam logic [15:0] REG_FLUSH_TIMEOUT   = 16'h000C;
  localparam logic [15:0] REG_CTRL_CAP        = 16'h000D;
  localparam logic [15:0] REG_ALIGN_PERIOD    = 16'h000E;
  localparam logic [15:0] REG_STATUS_PERIOD   = 16'h000F;
  localparam logic [15:0] REG_PIXCFG          = 16'h0010;
  localparam logic [15:0] REG_PIXCFG_RDATA    = 16'h0011;
  localparam logic [15:0] REG_CNT_CLEAR       = 16'h0012;
  localparam logic [15:0] REG_VERSION         = 16'h00FE;
  localparam logic [15:0] REG_CHIP_ID         = 16'h00FF;

  localparam logic [15:0] REG_CMD_STATUS      = 16'h0100;
  localparam logic [15:0] REG_CMD_INVALID     = 16'h0101;
  localparam logic [15:0] REG_CMD_CRC         = 16'h0102;
  localparam logic [15:0] REG_CMD_MALFORMED   = 16'h0103;
  localparam logic [15:0] REG_CMD_LOCK_LOSS   = 16'h0104;
  localparam logic [15:0] REG_CMD_UNLOCKED    = 16'h0105;

  localparam logic [15:0] REG_TRIG_RECEIVED   = 16'h0110;
  localparam logic [15:0] REG_TRIG_ACCEPTED   = 16'h0111;
  localparam logic [15:0] REG_TRIG_REJ_SPACE  = 16'h0112;
  localparam logic [15:0] REG_TRIG_REJ_CAP    = 16'h0113;
  localparam logic [15:0] REG_TRIG_EVQ_OVF    = 16'h0114;

  localparam logic [15:0] REG_HITS_ACCEPTED   = 16'h0120;
  localparam logic [15:0] REG_DROP_FULL       = 16'h0121;
  localparam logic [15:0] REG_DROP_ALIAS      = 16'h0122;
  localparam logic [15:0] REG_DROP_PURGE      = 16'h0123;
  localparam logic [15:0] REG_DROP_FLUSH      = 16'h0124;
  localparam logic [15:0] REG_STORMS          = 16'h0125;
  localparam logic [15:0] REG_HOT_REGIONS     = 16'h0126;
  localparam logic [15:0] REG_STUCK_REGIONS   = 16'h0127;
  localparam logic [15:0] REG_BUDGET_USED     = 16'h0128;
  localparam logic [15:0] REG_BCID_ERR        = 16'h0129;
  localparam logic [15:0] REG_ERRQ_OVF        = 16'h012A;

  localparam logic [15:0] REG_EVENTS          = 16'h0130;
  localparam logic [15:0] REG_TRUNCATED       = 16'h0131;
  localparam logic [15:0] REG_TIMEOUTS        = 16'h0132;

  localparam logic [15:0] REG_SORT_FRAMES     = 16'h0150;
  localparam logic [15:0] REG_SORT_LATE       = 16'h0151;
  localparam logic [15:0] REG_SORT_DROP_AGE   = 16'h0152;
  localparam logic [15:0] REG_EOC_OVF         = 16'h0153;
  localparam logic [15:0] REG_SORT_STALLS     = 16'h0154;

  localparam logic [15:0] REG_SEU_CORR        = 16'h0140;
  localparam logic [15:0] REG_RDBK_DROP       = 16'h0141;
  localparam logic [15:0] REG_BCID_DERR       = 16'h0142;

  localparam logic [31:0] CHIP_ID_VALUE       = 32'hE7C0_0001;
  localparam logic [31:0] VERSION_VALUE       = 32'h0000_0102;

  // ---------------------------------------------------------------------------
  // Counters reported by the units, read through erc_cfg
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic                  locked;
    logic [15:0]           invalid_sym;
    logic [15:0]           crc_err;
    logic [15:0]           malformed;
    logic [15:0]           lock_loss;
    logic [15:0]           unlocked_drop;
  } cmd_stat_t;

  typedef struct packed {
    logic [31:0]           received;
    logic [31:0]           accepted;
    logic [15:0]           rej_spacing;
    logic [15:0]           rej_capacity;
    logic [15:0]           evq_ovf;
    logic                  seu_corr;
    logic                  bcid_derr;
  } trig_stat_t;

  typedef struct packed {
    logic [31:0]           hits_accepted;
    logic [31:0]           drop_full;
    logic [31:0]           drop_alias;
    logic [31:0]           drop_purge;
    logic [31:0]           drop_flush;
    logic [15:0]           storms;
    logic [15:0]           hot_regions;
    logic [15:0]           stuck_regions;
    logic [7:0]            budget_used;
    logic [15:0]           bcid_err;
    logic [15:0]           errq_ovf;
  } guard_stat_t;

  typedef struct packed {
    logic [31:0]           events;
    logic [15:0]           truncated;
    logic [15:0]           timeouts;
  } evb_stat_t;

  typedef struct packed {
    logic [31:0]           frames;
    logic [31:0]           late;
    logic [31:0]           drop_age;
    logic [15:0]           eoc_ovf;
    logic [15:0]           stalls;
    logic                  seu_corr;
    logic                  bcid_derr;
  } sort_stat_t;

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------
  function automatic logic [2:0] popcount4(input logic [3:0] bits);
    return 3'(bits[0]) + 3'(bits[1]) + 3'(bits[2]) + 3'(bits[3]);
  endfunction

  // Binary value of one pixel's Gray-coded fine time
  function automatic logic [FT_MAX-1:0] gray_to_bin(input logic [FT_MAX-1:0] gray);
    logic [FT_MAX-1:0] value;
    value[FT_MAX-1] = gray[FT_MAX-1];
    for (int i = FT_MAX - 2; i >= 0; i--) begin
      value[i] = value[i+1] ^ gray[i];
    end
    return value;
  endfunction

endpackage
