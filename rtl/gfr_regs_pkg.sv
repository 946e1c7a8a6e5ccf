// Register map decode

package gfr_regs_pkg;

  import gfr_pkg::CNT_GLOBAL_BANK;
  import gfr_pkg::CNT_GUARD_WORD;

  localparam int unsigned WORD_W = 5;
  localparam int unsigned INDEX_W = 6;
  localparam int unsigned CAP_WORDS = 4;

  // Response codes
  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;

  // Address regions, selected by address bits 15:12
  localparam logic [3:0] BASE_GLOBAL = 4'h0;
  localparam logic [3:0] BASE_FUNC = 4'h1;
  localparam logic [3:0] BASE_COUNTER = 4'h2;
  localparam logic [3:0] BASE_STREAM = 4'h4;

  typedef enum logic [1:0] {
    REGION_GLOBAL  = 2'd0,
    REGION_FUNC    = 2'd1,
    REGION_COUNTER = 2'd2,
    REGION_STREAM  = 2'd3
  } region_e;

  // Global register words
  localparam logic [WORD_W-1:0] WORD_ID = 5'd0;
  localparam logic [WORD_W-1:0] WORD_VERSION = 5'd1;
  localparam logic [WORD_W-1:0] WORD_BUILD = 5'd2;
  localparam logic [WORD_W-1:0] WORD_STATUS = 5'd3;
  localparam logic [WORD_W-1:0] WORD_TICK_CYCLES = 5'd4;
  localparam logic [WORD_W-1:0] WORD_QUAR_TIME = 5'd5;
  localparam logic [WORD_W-1:0] WORD_GLB_IRQ_STATUS = 5'd6;
  localparam logic [WORD_W-1:0] WORD_GLB_IRQ_ENABLE = 5'd7;
  localparam logic [WORD_W-1:0] WORD_DESC_CAP_INFO = 5'd8;
  localparam logic [WORD_W-1:0] WORD_DESC_CAP_FIRST = 5'd9;
  localparam logic [WORD_W-1:0] WORD_DESC_CAP_LAST = WORD_DESC_CAP_FIRST + WORD_W'(CAP_WORDS - 1);
  localparam logic [WORD_W-1:0] WORD_CPL_CAP_INFO = 5'd16;
  localparam logic [WORD_W-1:0] WORD_CPL_CAP_FIRST = 5'd17;
  localparam logic [WORD_W-1:0] WORD_CPL_CAP_LAST = WORD_CPL_CAP_FIRST + WORD_W'(CAP_WORDS - 1);
  localparam logic [WORD_W-1:0] WORD_GUARD_CAP_INFO = 5'd24;
  localparam logic [WORD_W-1:0] WORD_GUARD_CAP_BLOCK = 5'd25;
  localparam logic [WORD_W-1:0] WORD_GUARD_CAP_GUARD = 5'd26;

  // Function register words
  localparam logic [WORD_W-1:0] WORD_FN_CTRL = 5'd0;
  localparam logic [WORD_W-1:0] WORD_FN_STATUS = 5'd1;
  localparam logic [WORD_W-1:0] WORD_FN_REQ_ID = 5'd2;
  localparam logic [WORD_W-1:0] WORD_FN_TAGS_USED = 5'd3;
  localparam logic [WORD_W-1:0] WORD_FN_BLKS_USED = 5'd4;
  localparam logic [WORD_W-1:0] WORD_FN_SH_TAG_QUOTA = 5'd5;
  localparam logic [WORD_W-1:0] WORD_FN_SH_BLK_QUOTA = 5'd6;
  localparam logic [WORD_W-1:0] WORD_FN_SH_MRRS = 5'd7;
  localparam logic [WORD_W-1:0] WORD_FN_SH_WEIGHT = 5'd8;
  localparam logic [WORD_W-1:0] WORD_FN_SH_TIMEOUT = 5'd9;
  localparam logic [WORD_W-1:0] WORD_FN_IRQ_STATUS = 5'd10;
  localparam logic [WORD_W-1:0] WORD_FN_IRQ_ENABLE = 5'd11;
  localparam logic [WORD_W-1:0] WORD_FN_LIVE_TAG_QUOTA = 5'd12;
  localparam logic [WORD_W-1:0] WORD_FN_LIVE_BLK_QUOTA = 5'd13;
  localparam logic [WORD_W-1:0] WORD_FN_LIVE_MRRS = 5'd14;
  localparam logic [WORD_W-1:0] WORD_FN_LIVE_WEIGHT = 5'd15;
  localparam logic [WORD_W-1:0] WORD_FN_LIVE_TIMEOUT = 5'd16;

  // Stream register words
  localparam logic [WORD_W-1:0] WORD_ST_CTRL = 5'd0;
  localparam logic [WORD_W-1:0] WORD_ST_FUNC = 5'd1;
  localparam logic [WORD_W-1:0] WORD_ST_SH_LIMIT = 5'd2;
  localparam logic [WORD_W-1:0] WORD_ST_SH_POLICY = 5'd3;
  localparam logic [WORD_W-1:0] WORD_ST_LIVE_LIMIT = 5'd4;
  localparam logic [WORD_W-1:0] WORD_ST_LIVE_POLICY = 5'd5;
  localparam logic [WORD_W-1:0] WORD_ST_STATUS = 5'd6;
  localparam logic [WORD_W-1:0] WORD_ST_CREDITS = 5'd7;

  // Decoded word address
  // The index is the function, the stream or the counter bank, and a counter's word is its
  // event.
  typedef struct packed {
    logic               mapped;
    region_e            region;
    logic [INDEX_W-1:0] index;
    logic [WORD_W-1:0]  word;
  } decode_t;

  function automatic decode_t decode_address(logic [15:2] address, int unsigned funcs,
                                             int unsigned streams);
    decode_t result;
    result = '0;
    case (address[15:12])
      BASE_GLOBAL: begin
        result.region = REGION_GLOBAL;
        result.word = address[6:2];
        result.mapped = address[11:7] == '0 && (address[6:2] <= WORD_DESC_CAP_LAST ||
            (address[6:2] >= WORD_CPL_CAP_INFO && address[6:2] <= WORD_CPL_CAP_LAST) ||
            (address[6:2] >= WORD_GUARD_CAP_INFO && address[6:2] <= WORD_GUARD_CAP_GUARD));
      end
      BASE_FUNC: begin
        result.region = REGION_FUNC;
        result.index = INDEX_W'(address[10:7]);
        result.word = address[6:2];
        result.mapped = !address[11] && 32'(address[10:7]) < funcs &&
            address[6:2] <= WORD_FN_LIVE_TIMEOUT;
      end
      BASE_COUNTER: begin
        result.region = REGION_COUNTER;
        if (address[11]) begin
          // Guard failure counters, one word a bank
          result.index = INDEX_W'(address[6:2]);
          result.word = WORD_W'(CNT_GUARD_WORD);
          result.mapped = address[10:7] == '0 &&
              (32'(address[6:2]) < funcs || 32'(address[6:2]) == CNT_GLOBAL_BANK);
        end else begin
          result.index  = INDEX_W'(address[10:6]);
          result.word   = WORD_W'(address[5:2]);
          result.mapped = 32'(address[10:6]) < funcs || 32'(address[10:6]) == CNT_GLOBAL_BANK;
        end
      end
      BASE_STREAM: begin
        result.region = REGION_STREAM;
        result.index  = address[10:5];
        result.word   = WORD_W'(address[4:2]);
        result.mapped = !address[11] && 32'(address[10:5]) < streams;
      end
      default: result.region = REGION_GLOBAL;
    endcase
    return result;
  endfunction

endpackage
