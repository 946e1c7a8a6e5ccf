// Guardafui-ROB shared definitions

package gfr_pkg;

  // Build configuration
  typedef struct packed {
    int unsigned data_bytes;
    int unsigned tags;
    int unsigned buf_bytes;
    int unsigned block_bytes;
    int unsigned banks;
    int unsigned streams;
    int unsigned funcs;
    int unsigned desc_depth;
    int unsigned max_mrrs;
  } gfr_cfg_t;

  localparam gfr_cfg_t GFR_CFG_LARGE = '{
      data_bytes: 128,
      tags: 512,
      buf_bytes: 131072,
      block_bytes: 256,
      banks: 4,
      streams: 64,
      funcs: 16,
      desc_depth: 4,
      max_mrrs: 4096
  };

  localparam gfr_cfg_t GFR_CFG_SMALL = '{
      data_bytes: 32,
      tags: 128,
      buf_bytes: 32768,
      block_bytes: 256,
      banks: 4,
      streams: 16,
      funcs: 4,
      desc_depth: 4,
      max_mrrs: 4096
  };

  localparam gfr_cfg_t GFR_CFG_FORMAL = '{
      data_bytes: 32,
      tags: 8,
      buf_bytes: 2048,
      block_bytes: 256,
      banks: 2,
      streams: 2,
      funcs: 2,
      desc_depth: 2,
      max_mrrs: 512
  };

  // Build selection, 0 large, 1 small, 2 formal
  localparam int unsigned BUILD_LARGE = 0;
  localparam int unsigned BUILD_SMALL = 1;
  localparam int unsigned BUILD_FORMAL = 2;

  function automatic gfr_cfg_t build_cfg(int unsigned build);
    case (build)
      BUILD_SMALL: return GFR_CFG_SMALL;
      BUILD_FORMAL: return GFR_CFG_FORMAL;
      default: return GFR_CFG_LARGE;
    endcase
  endfunction

  // Fixed widths
  localparam int unsigned LANE_BYTES = 32;
  localparam int unsigned ADDR_W = 64;
  localparam int unsigned WIRE_TAG_W = 10;
  localparam int unsigned TAG_BASE = 256;
  localparam int unsigned REQ_ID_W = 16;
  localparam int unsigned READ_LEN_W = 13;
  localparam int unsigned DESC_LEN_W = 21;
  localparam int unsigned DESC_LEN_MAX = 1 << 20;
  localparam int unsigned USER_W = 8;
  localparam int unsigned BYTE_COUNT_W = 13;
  localparam int unsigned LOWER_ADDR_W = 7;
  localparam int unsigned LEN_DW_W = 11;
  localparam int unsigned NP_CREDIT_W = 8;
  localparam int unsigned CREDIT_RET_W = 8;
  localparam int unsigned CREDIT_W = 16;
  localparam int unsigned TICK_W = 17;
  localparam int unsigned TIMEOUT_W = 16;
  localparam int unsigned WEIGHT_W = 8;
  localparam int unsigned QUOTA_W = 10;
  localparam int unsigned MRRS_CODE_W = 3;
  localparam int unsigned ERR_W = 3;
  localparam int unsigned PAGE_BITS = 12;

  // Protection information
  localparam int unsigned PI_BYTES = 8;
  localparam int unsigned PI_SHORT_DATA = 512;
  localparam int unsigned PI_LONG_DATA = 4096;
  localparam int unsigned GUARD_W = 16;
  localparam logic [GUARD_W-1:0] GUARD_POLY = 16'h8BB7;
  localparam logic [GUARD_W-1:0] APP_TAG_ESCAPE = 16'hFFFF;
  localparam int unsigned PI_BLOCK_INDEX_W = 11;

  // Derived sizes
  function automatic int unsigned clog2_min1(int unsigned value);
    return (value <= 2) ? 1 : $clog2(value);
  endfunction

  function automatic int unsigned cfg_blocks(gfr_cfg_t cfg);
    return cfg.buf_bytes / cfg.block_bytes;
  endfunction

  function automatic int unsigned cfg_beats_per_block(gfr_cfg_t cfg);
    return cfg.block_bytes / cfg.data_bytes;
  endfunction

  function automatic int unsigned cfg_buf_beats(gfr_cfg_t cfg);
    return cfg.buf_bytes / cfg.data_bytes;
  endfunction

  function automatic int unsigned cfg_bank_beats(gfr_cfg_t cfg);
    return cfg.buf_bytes / cfg.data_bytes / cfg.banks;
  endfunction

  function automatic int unsigned cfg_lanes(gfr_cfg_t cfg);
    return cfg.data_bytes / LANE_BYTES;
  endfunction

  function automatic int unsigned cfg_read_blocks(gfr_cfg_t cfg);
    return cfg.max_mrrs / cfg.block_bytes;
  endfunction

  // Widest index of any build, used in messages between units
  localparam int unsigned MAX_TAG_IDX_W = 9;
  localparam int unsigned MAX_SLOT_W = 9;
  localparam int unsigned MAX_STREAM_W = 6;
  localparam int unsigned MAX_FUNC_W = 4;
  localparam int unsigned MAX_BLOCK_W = 9;
  localparam int unsigned MAX_READ_BLOCKS = 16;
  localparam int unsigned READ_BLOCKS_W = 5;
  localparam int unsigned OUT_BEATS_W = 8;
  localparam int unsigned HOST_BEATS_W = 8;
  localparam int unsigned MAX_BEAT_ADDR_W = 12;
  localparam int unsigned MAX_PLACE_W = 3;
  localparam int unsigned MAX_LANES = 4;

  // TDEST carries the stream
  localparam int unsigned TDEST_W = MAX_STREAM_W;

  // Completion status
  typedef enum logic [2:0] {
    CPL_SC  = 3'b000,
    CPL_UR  = 3'b001,
    CPL_CRS = 3'b010,
    CPL_CA  = 3'b100
  } gfr_cpl_status_e;

  // Error code in TUSER, larger value wins
  typedef enum logic [ERR_W-1:0] {
    ERR_NONE   = 3'd0,
    ERR_POISON = 3'd1,
    ERR_UR     = 3'd2,
    ERR_CA     = 3'd3,
    ERR_ABORT  = 3'd4,
    ERR_RESET  = 3'd5
  } gfr_err_e;

  // Largest read request size, 128 << code
  typedef enum logic [MRRS_CODE_W-1:0] {
    MRRS_128  = 3'd0,
    MRRS_256  = 3'd1,
    MRRS_512  = 3'd2,
    MRRS_1024 = 3'd3,
    MRRS_2048 = 3'd4,
    MRRS_4096 = 3'd5
  } gfr_mrrs_e;

  // Expiry policy of a stream
  typedef enum logic {
    POLICY_REISSUE = 1'b0,
    POLICY_ABORT   = 1'b1
  } gfr_policy_e;

  // Guard check of a descriptor
  typedef struct packed {
    logic long_interval;
    logic check;
  } gfr_pi_t;

  // Descriptor as it arrives on TDATA
  typedef struct packed {
    logic [USER_W-1:0] user;
    logic [4:0] flags_rsvd;
    gfr_pi_t pi;
    logic irq_on_done;
    logic [7:0] func;
    logic [7:0] stream;
    logic [31:0] length;
    logic [ADDR_W-1:0] addr;
  } gfr_desc_t;

  // Descriptor as kept in a stream queue
  typedef struct packed {
    logic [USER_W-1:0] user;
    gfr_pi_t pi;
    logic irq_on_done;
    logic [DESC_LEN_W-1:0] length;
    logic [ADDR_W-1:0] addr;
  } gfr_qdesc_t;

  // Read request to the controller
  typedef struct packed {
    logic [WIRE_TAG_W-1:0] tag;
    logic [ADDR_W-1:0] addr;
    logic [READ_LEN_W-1:0] length;
    logic [REQ_ID_W-1:0] req_id;
    logic [MAX_FUNC_W-1:0] func;
  } gfr_rd_req_t;

  // Decoded completion header, valid on the first beat
  typedef struct packed {
    logic [WIRE_TAG_W-1:0] tag;
    logic [REQ_ID_W-1:0] req_id;
    logic [2:0] status;
    logic poisoned;
    logic [BYTE_COUNT_W-1:0] byte_count;
    logic [LOWER_ADDR_W-1:0] lower_addr;
    logic [LEN_DW_W-1:0] length_dw;
  } gfr_cpl_hdr_t;

  // Egress TUSER
  typedef struct packed {
    logic              guard;
    logic [USER_W-1:0] user;
    logic [ERR_W-1:0]  err;
  } gfr_eg_user_t;

  localparam int unsigned TUSER_W = $bits(gfr_eg_user_t);

  // Live settings of one function
  typedef struct packed {
    logic enable;
    logic [REQ_ID_W-1:0] req_id;
    logic [QUOTA_W-1:0] tag_quota;
    logic [QUOTA_W-1:0] blk_quota;
    logic [MRRS_CODE_W-1:0] mrrs;
    logic [WEIGHT_W-1:0] weight;
    logic [TIMEOUT_W-1:0] timeout_us;
  } gfr_func_cfg_t;

  // Live settings of one stream
  typedef struct packed {
    logic enable;
    logic [MAX_FUNC_W-1:0] func;
    logic [QUOTA_W-1:0] blk_limit;
    logic policy;
  } gfr_stream_cfg_t;

  typedef logic [MAX_READ_BLOCKS-1:0][MAX_BLOCK_W-1:0] gfr_block_row_t;

  // Splitter broadcast at issue and reissue
  typedef struct packed {
    logic reissue;
    logic flush;
    logic has_tag;
    logic [MAX_TAG_IDX_W-1:0] tag;
    logic [MAX_SLOT_W-1:0] slot;
    logic [MAX_STREAM_W-1:0] stream;
    logic [MAX_FUNC_W-1:0] func;
    logic [PAGE_BITS-1:0] addr_lo;
    logic [READ_LEN_W-1:0] length;
    logic [HOST_BEATS_W-1:0] host_beats;
    logic [OUT_BEATS_W-1:0] out_beats;
    logic [READ_BLOCKS_W-1:0] nblocks;
    logic [MAX_PLACE_W-1:0] place;
    logic [6:0] desc_off;
    logic desc_first;
    logic desc_last;
    logic irq_on_done;
    logic [USER_W-1:0] user;
    gfr_pi_t pi;
    logic [TIMEOUT_W-1:0] timeout_us;
    gfr_block_row_t row;
  } gfr_issue_t;

  // Copies of the broadcast register, one for each unit that takes it
  localparam int unsigned ISSUE_TO_CHECK = 0;
  localparam int unsigned ISSUE_TO_WRITER = 1;
  localparam int unsigned ISSUE_TO_SCOREBOARD = 2;
  localparam int unsigned ISSUE_TO_RELEASE = 3;
  localparam int unsigned ISSUE_TO_EGRESS = 4;
  localparam int unsigned ISSUE_TO_TIMEOUT = 5;
  localparam int unsigned ISSUE_COPIES = 6;

  // Kind of an item on the checker to writer path
  typedef enum logic [1:0] {
    CW_DATA  = 2'd0,
    CW_END   = 2'd1,
    CW_RESET = 2'd2,
    CW_FENCE = 2'd3
  } gfr_cw_kind_e;

  // Checker to writer, one per bus beat; header fields hold on every beat
  typedef struct packed {
    logic [1:0] kind;
    logic [MAX_SLOT_W-1:0] slot;
    logic [MAX_FUNC_W-1:0] func;
    logic [READ_LEN_W-1:0] host_off;
    logic [READ_LEN_W-1:0] bytes;
    logic first;
    logic last;
    logic poisoned;
    logic [ERR_W-1:0] err;
  } gfr_cw_t;

  // Bank write after rotation, addressed by buffer beat
  typedef struct packed {
    logic [MAX_BEAT_ADDR_W-1:0] addr;
    logic [MAX_LANES-1:0] lanes;
    logic [MAX_LANES-1:0] poison;
  } gfr_bank_wr_t;

  // Writer to scoreboard
  typedef enum logic [1:0] {
    RPT_BYTES = 2'd0,
    RPT_END   = 2'd1,
    RPT_RESET = 2'd2,
    RPT_FENCE = 2'd3
  } gfr_rpt_kind_e;

  typedef struct packed {
    logic [1:0] kind;
    logic [MAX_SLOT_W-1:0] slot;
    logic [MAX_FUNC_W-1:0] func;
    logic [READ_LEN_W-1:0] bytes;
    logic poisoned;
    logic [ERR_W-1:0] err;
    logic [READ_LEN_W-1:0] err_off;
  } gfr_sb_rpt_t;

  // Read done
  typedef struct packed {
    logic [MAX_SLOT_W-1:0] slot;
    logic [ERR_W-1:0] err;
    logic [READ_LEN_W-1:0] err_off;
    logic poisoned;
  } gfr_done_t;

  // Early notice of the finishing completion
  typedef struct packed {
    logic [MAX_SLOT_W-1:0] slot;
    logic [MAX_TAG_IDX_W-1:0] tag;
  } gfr_early_t;

  // Release grant
  typedef struct packed {
    logic [MAX_STREAM_W-1:0] stream;
    logic [MAX_SLOT_W-1:0] slot;
    logic [MAX_FUNC_W-1:0] func;
    logic [OUT_BEATS_W-1:0] beats;
    logic read_first;
    logic read_last;
    logic close;
  } gfr_grant_t;

  // Egress finished with a read
  typedef struct packed {
    logic [MAX_SLOT_W-1:0] slot;
    logic [MAX_STREAM_W-1:0] stream;
    logic [MAX_FUNC_W-1:0] func;
    logic [READ_BLOCKS_W-1:0] nblocks;
    gfr_block_row_t row;
  } gfr_eg_done_t;

  // Slot free to the tag manager
  typedef struct packed {
    logic [MAX_SLOT_W-1:0] slot;
    logic [MAX_FUNC_W-1:0] func;
    logic [MAX_STREAM_W-1:0] stream;
    logic flush;
    logic free_tag;
  } gfr_slot_free_t;

  // Timer wheel event into the checker
  typedef enum logic [1:0] {
    TMO_EXPIRE   = 2'd0,
    TMO_QUAR_END = 2'd1
  } gfr_tmo_kind_e;

  typedef struct packed {
    logic [1:0] kind;
    logic [MAX_TAG_IDX_W-1:0] tag;
  } gfr_tmo_evt_t;

  // Checker to timer wheel
  typedef enum logic [1:0] {
    ARM_DISARM     = 2'd0,
    ARM_QUARANTINE = 2'd1
  } gfr_arm_kind_e;

  typedef struct packed {
    logic [1:0] kind;
    logic [MAX_TAG_IDX_W-1:0] tag;
    logic [TIMEOUT_W-1:0] timeout_us;
  } gfr_arm_t;

  // Checker to splitter, send a read again under a new tag. The same message goes back from
  // the splitter to the checker when a stream abort cancels a queued reissue.
  typedef struct packed {
    logic [MAX_SLOT_W-1:0]   slot;
    logic [MAX_FUNC_W-1:0]   func;
    logic [MAX_STREAM_W-1:0] stream;
  } gfr_reissue_t;

  // Event pulses counted by the statistics block, bit i is counter i
  typedef struct packed {
    logic desc_done;
    logic read_released;
    logic stream_abort;
    logic read_timeout;
    logic cpl_poisoned;
    logic cpl_ca;
    logic cpl_ur;
    logic cpl_late;
    logic cpl_missized;
    logic cpl_wrong_req;
    logic cpl_unexpected;
    logic cpl_accepted;
    logic read_reissued;
    logic read_issued;
    logic desc_malformed;
    logic desc_accepted;
  } gfr_evt_t;

  localparam int unsigned EVT_COUNT = $bits(gfr_evt_t);

  // Function a counted event belongs to, one field per event
  typedef logic [EVT_COUNT-1:0][MAX_FUNC_W-1:0] gfr_evt_func_t;

  // Counter index of each event
  localparam int unsigned EVT_DESC_ACCEPTED = 0;
  localparam int unsigned EVT_DESC_MALFORMED = 1;
  localparam int unsigned EVT_READ_ISSUED = 2;
  localparam int unsigned EVT_READ_REISSUED = 3;
  localparam int unsigned EVT_CPL_ACCEPTED = 4;
  localparam int unsigned EVT_CPL_UNEXPECTED = 5;
  localparam int unsigned EVT_CPL_WRONG_REQ = 6;
  localparam int unsigned EVT_CPL_MISSIZED = 7;
  localparam int unsigned EVT_CPL_LATE = 8;
  localparam int unsigned EVT_CPL_UR = 9;
  localparam int unsigned EVT_CPL_CA = 10;
  localparam int unsigned EVT_CPL_POISONED = 11;
  localparam int unsigned EVT_READ_TIMEOUT = 12;
  localparam int unsigned EVT_STREAM_ABORT = 13;
  localparam int unsigned EVT_READ_RELEASED = 14;
  localparam int unsigned EVT_DESC_DONE = 15;

  // Counter bank of the totals over all functions
  localparam int unsigned CNT_GLOBAL_BANK = 16;
  localparam int unsigned CNT_WORD_W = 5;
  localparam int unsigned CNT_INDEX_W = MAX_FUNC_W + 1 + CNT_WORD_W;

  // Counter word of the guard failures, after the event counters
  localparam int unsigned CNT_GUARD_WORD = 16;

  // Descriptor capture causes
  localparam logic [3:0] DCAP_LEN_ZERO = 4'd1;
  localparam logic [3:0] DCAP_LEN_LARGE = 4'd2;
  localparam logic [3:0] DCAP_ADDR_WRAP = 4'd3;
  localparam logic [3:0] DCAP_STREAM_RANGE = 4'd4;
  localparam logic [3:0] DCAP_FUNC_MISMATCH = 4'd5;
  localparam logic [3:0] DCAP_STREAM_DISABLED = 4'd6;
  localparam logic [3:0] DCAP_STREAM_RESET = 4'd7;
  localparam logic [3:0] DCAP_PI_LENGTH = 4'd8;

  // Completion capture causes
  localparam logic [3:0] CCAP_UNEXPECTED = 4'd1;
  localparam logic [3:0] CCAP_WRONG_REQ = 4'd2;
  localparam logic [3:0] CCAP_BYTE_COUNT = 4'd3;
  localparam logic [3:0] CCAP_LOWER_ADDR = 4'd4;
  localparam logic [3:0] CCAP_PAYLOAD = 4'd5;
  localparam logic [3:0] CCAP_LENGTH = 4'd6;
  localparam logic [3:0] CCAP_BOUNDARY = 4'd7;

  // Function interrupt status bits
  localparam int unsigned FIRQ_UR = 0;
  localparam int unsigned FIRQ_CA = 1;
  localparam int unsigned FIRQ_POISON = 2;
  localparam int unsigned FIRQ_TIMEOUT = 3;
  localparam int unsigned FIRQ_HALTED = 4;
  localparam int unsigned FIRQ_RESET_DONE = 5;
  localparam int unsigned FIRQ_DESC_DONE = 6;
  localparam int unsigned FIRQ_REQ_ID_REJECT = 7;
  localparam int unsigned FIRQ_GUARD = 8;
  localparam int unsigned IRQ_W = 9;

  // Global interrupt status bits
  localparam int unsigned GIRQ_UNEXPECTED = 0;
  localparam int unsigned GIRQ_WRONG_REQ = 1;
  localparam int unsigned GIRQ_MISSIZED = 2;
  localparam int unsigned GIRQ_MALFORMED = 3;

  // Captured malformed descriptor or rejected completion
  typedef struct packed {
    logic [3:0]   cause;
    logic [127:0] data;
  } gfr_capture_t;

  // Guard verdict of one output beat, kept with the beat until it leaves. The syndrome is zero
  // when the block's guard matches its data.
  localparam int unsigned MAX_PI_GROUP_W = 4;

  typedef struct packed {
    logic                        test;
    logic [GUARD_W-1:0]          syndrome;
    logic [GUARD_W-1:0]          received;
    logic [MAX_PI_GROUP_W-1:0]   group;
    logic [PI_BLOCK_INDEX_W-1:0] block;
  } gfr_guard_verdict_t;

  // Captured guard failure
  typedef struct packed {
    logic                        long_interval;
    logic [USER_W-1:0]           user;
    logic [MAX_FUNC_W-1:0]       func;
    logic [MAX_STREAM_W-1:0]     stream;
    logic [PI_BLOCK_INDEX_W-1:0] block;
    logic [GUARD_W-1:0]          expected;
    logic [GUARD_W-1:0]          received;
  } gfr_pi_cap_t;

  // Multiply a CRC residue by x^(8 x bytes), modulo the guard polynomial
  function automatic logic [GUARD_W-1:0] guard_shift(logic [GUARD_W-1:0] value, int unsigned bytes);
    logic [GUARD_W-1:0] result;
    result = value;
    for (int unsigned k = 0; k < 8 * bytes; k++) begin
      result = result[GUARD_W-1] ? ((result << 1) ^ GUARD_POLY) : (result << 1);
    end
    return result;
  endfunction

  // Multiply a CRC residue by x^-(8 x bytes). The polynomial has a constant term, so x has an
  // inverse and each step adds the polynomial to make the value even before the halving.
  function automatic logic [GUARD_W-1:0] guard_unshift(logic [GUARD_W-1:0] value,
                                                       int unsigned bytes);
    logic [GUARD_W:0] wide;
    wide = {1'b0, value};
    for (int unsigned k = 0; k < 8 * bytes; k++) begin
      wide = wide[0] ? ((wide ^ {1'b1, GUARD_POLY}) >> 1) : (wide >> 1);
    end
    return wide[GUARD_W-1:0];
  endfunction

  // Start beat of a read in its block list. The slack of a read is the unused beats of its last
  // block. The start beat is the spread value masked to the largest 2^k - 1 that fits in the
  // slack, so the read never needs another block.
  function automatic logic [MAX_PLACE_W-1:0] place_start(logic [MAX_PLACE_W-1:0] slack,
                                                         logic [MAX_PLACE_W-1:0] spread);
    logic [MAX_PLACE_W-1:0] mask;
    for (int unsigned k = 0; k < MAX_PLACE_W; k++) begin
      mask[k] = slack >= MAX_PLACE_W'((1 << (k + 1)) - 1);
    end
    return mask & spread;
  endfunction

  // MRRS code to bytes
  function automatic logic [READ_LEN_W-1:0] mrrs_bytes(logic [MRRS_CODE_W-1:0] code);
    return READ_LEN_W'(128) << code;
  endfunction

endpackage
