// Register read pipeline

module gfr_regs_read
  import gfr_pkg::*;
  import gfr_regs_pkg::*;
#(
    parameter gfr_cfg_t CFG = GFR_CFG_LARGE,
    parameter int unsigned AXIL_ADDR_W = 16,
    localparam int unsigned FUNCS = CFG.funcs,
    localparam int unsigned STREAMS = CFG.streams
) (
    input logic clk,
    input logic rst_n,
    input logic init_done,

    // AXI4-Lite read channels
    input  logic                   s_axil_arvalid,
    output logic                   s_axil_arready,
    // verilator lint_off UNUSEDSIGNAL
    // Every register is a word, so address bits 1:0 are ignored.
    input  logic [AXIL_ADDR_W-1:0] s_axil_araddr,
    // verilator lint_on UNUSEDSIGNAL
    output logic                   s_axil_rvalid,
    input  logic                   s_axil_rready,
    output logic [           31:0] s_axil_rdata,
    output logic [            1:0] s_axil_rresp,

    // Stored registers
    input gfr_func_cfg_t   [    FUNCS-1:0]            sh_func_cfg,
    input gfr_stream_cfg_t [  STREAMS-1:0]            sh_stream_cfg,
    input logic            [         15:0]            tick_cycles,
    input logic            [TIMEOUT_W-1:0]            quar_time_us,
    input logic            [    FUNCS-1:0][IRQ_W-1:0] irq_func_enable,
    input logic            [    IRQ_W-1:0]            irq_glb_enable,
    input logic                                       desc_cap_held,
    input gfr_capture_t                               desc_cap,
    input logic                                       cpl_cap_held,
    input gfr_capture_t                               cpl_cap,
    input logic                                       guard_cap_held,
    input gfr_pi_cap_t                                guard_cap,

    // Live state
    // verilator lint_off UNUSEDSIGNAL
    // The direct fields of the live settings are read from the stored copies instead.
    input gfr_func_cfg_t   [  FUNCS-1:0]               func_cfg,
    input gfr_stream_cfg_t [STREAMS-1:0]               stream_cfg,
    // verilator lint_on UNUSEDSIGNAL
    input logic            [  FUNCS-1:0]               commit_pending,
    input logic            [  FUNCS-1:0]               reset_busy,
    input logic            [STREAMS-1:0]               stream_halted,
    input logic            [  FUNCS-1:0][ QUOTA_W-1:0] func_tags_used,
    input logic            [  FUNCS-1:0][ QUOTA_W-1:0] func_blks_used,
    input logic            [STREAMS-1:0][ QUOTA_W-1:0] stream_blks_used,
    input logic            [STREAMS-1:0][CREDIT_W-1:0] stream_credits,
    input logic            [  FUNCS-1:0][   IRQ_W-1:0] irq_func_status,
    input logic            [  IRQ_W-1:0]               irq_glb_status,

    // Counter read
    output logic                   cnt_rd_req,
    output logic [CNT_INDEX_W-1:0] cnt_rd_index,
    input  logic                   cnt_rd_ack,
    input  logic [           31:0] cnt_rd_data
);

  localparam int unsigned FUNC_W = clog2_min1(FUNCS);
  localparam int unsigned STREAM_W = clog2_min1(STREAMS);
  localparam int unsigned BANK_W = CNT_INDEX_W - CNT_WORD_W;

  // Identification
  localparam logic [31:0] ID_VALUE = 32'h4746_5242;
  localparam logic [31:0] VERSION_VALUE = 32'h0001_0000;
  localparam logic [31:0] BUILD_VALUE = {
    8'($clog2(CFG.tags)), 8'(FUNCS), 8'(STREAMS), 8'(CFG.data_bytes)
  };

  // Read pipeline
  // The address is decoded in one cycle, the function or stream is selected in the next and
  // the word in the third, so no stage holds the whole map as one mux.
  typedef enum logic [2:0] {
    READ_IDLE     = 3'd0,
    READ_DECODE   = 3'd1,
    READ_SELECT   = 3'd2,
    READ_WORD     = 3'd3,
    READ_COUNTER  = 3'd4,
    READ_RESPONSE = 3'd5
  } read_state_e;

  typedef struct packed {
    logic                   enable;
    logic                   commit_pending;
    logic                   reset_busy;
    logic [REQ_ID_W-1:0]    req_id;
    logic [QUOTA_W-1:0]     tags_used;
    logic [QUOTA_W-1:0]     blks_used;
    logic [QUOTA_W-1:0]     sh_tag_quota;
    logic [QUOTA_W-1:0]     sh_blk_quota;
    logic [MRRS_CODE_W-1:0] sh_mrrs;
    logic [WEIGHT_W-1:0]    sh_weight;
    logic [TIMEOUT_W-1:0]   sh_timeout;
    logic [IRQ_W-1:0]       irq_status;
    logic [IRQ_W-1:0]       irq_enable;
    logic [QUOTA_W-1:0]     live_tag_quota;
    logic [QUOTA_W-1:0]     live_blk_quota;
    logic [MRRS_CODE_W-1:0] live_mrrs;
    logic [WEIGHT_W-1:0]    live_weight;
    logic [TIMEOUT_W-1:0]   live_timeout;
  } func_view_t;

  typedef struct packed {
    logic                  enable;
    logic [MAX_FUNC_W-1:0] func;
    logic [QUOTA_W-1:0]    sh_limit;
    logic                  sh_policy;
    logic [QUOTA_W-1:0]    live_limit;
    logic                  live_policy;
    logic                  halted;
    logic [QUOTA_W-1:0]    blks_used;
    logic [CREDIT_W-1:0]   credits;
  } stream_view_t;

  read_state_e                    read_state_q;
  logic         [AXIL_ADDR_W-1:2] read_addr_q;
  decode_t                        read_decode;
  decode_t                        read_decode_q;
  logic                           cnt_rd_req_q;
  logic         [CNT_INDEX_W-1:0] cnt_rd_index_q;
  logic                           rvalid_q;
  logic         [           31:0] rdata_q;
  logic         [            1:0] rresp_q;
  logic         [           31:0] global_word_q;
  func_view_t                     func_view_q;
  stream_view_t                   stream_view_q;
  logic         [           31:0] read_word;

  assign s_axil_arready = init_done && read_state_q == READ_IDLE;
  assign s_axil_rvalid  = rvalid_q;
  assign s_axil_rdata   = rdata_q;
  assign s_axil_rresp   = rresp_q;
  assign cnt_rd_req     = cnt_rd_req_q;
  assign cnt_rd_index   = cnt_rd_index_q;
  assign read_decode    = decode_address(read_addr_q, FUNCS, STREAMS);

  always_ff @(posedge clk) begin
    if (s_axil_arvalid && s_axil_arready) begin
      read_addr_q <= s_axil_araddr[AXIL_ADDR_W-1:2];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_state_q   <= READ_IDLE;
      read_decode_q  <= '0;
      cnt_rd_req_q   <= 1'b0;
      cnt_rd_index_q <= '0;
      rvalid_q       <= 1'b0;
      rdata_q        <= '0;
      rresp_q        <= RESP_OKAY;
    end else begin
      cnt_rd_req_q <= 1'b0;
      case (read_state_q)
        READ_IDLE: begin
          if (s_axil_arvalid && s_axil_arready) begin
            read_state_q <= READ_DECODE;
          end
        end
        READ_DECODE: begin
          read_decode_q <= read_decode;
          if (read_decode.mapped && read_decode.region == REGION_COUNTER) begin
            cnt_rd_req_q   <= 1'b1;
            cnt_rd_index_q <= {BANK_W'(read_decode.index), read_decode.word[CNT_WORD_W-1:0]};
            read_state_q   <= READ_COUNTER;
          end else begin
            read_state_q <= READ_SELECT;
          end
        end
        READ_SELECT: read_state_q <= READ_WORD;
        READ_WORD: begin
          rvalid_q     <= 1'b1;
          rdata_q      <= read_word;
          rresp_q      <= read_decode_q.mapped ? RESP_OKAY : RESP_SLVERR;
          read_state_q <= READ_RESPONSE;
        end
        READ_COUNTER: begin
          if (cnt_rd_ack) begin
            rvalid_q     <= 1'b1;
            rdata_q      <= cnt_rd_data;
            rresp_q      <= RESP_OKAY;
            read_state_q <= READ_RESPONSE;
          end
        end
        default: begin
          if (s_axil_rready) begin
            rvalid_q     <= 1'b0;
            read_state_q <= READ_IDLE;
          end
        end
      endcase
    end
  end

  // First level, select the global word, the function and the stream
  localparam int unsigned CAP_INDEX_W = $clog2(CAP_WORDS);

  logic [     FUNC_W-1:0]       read_func;
  logic [   STREAM_W-1:0]       read_stream;
  logic [CAP_INDEX_W-1:0]       desc_cap_index;
  logic [CAP_INDEX_W-1:0]       cpl_cap_index;
  logic [  CAP_WORDS-1:0][31:0] desc_cap_words;
  logic [  CAP_WORDS-1:0][31:0] cpl_cap_words;
  logic [           31:0]       global_word;

  assign read_func      = read_decode_q.index[FUNC_W-1:0];
  assign read_stream    = read_decode_q.index[STREAM_W-1:0];
  assign desc_cap_index = CAP_INDEX_W'(read_decode_q.word - WORD_DESC_CAP_FIRST);
  assign cpl_cap_index  = CAP_INDEX_W'(read_decode_q.word - WORD_CPL_CAP_FIRST);
  assign desc_cap_words = desc_cap.data;
  assign cpl_cap_words  = cpl_cap.data;

  always_comb begin
    case (read_decode_q.word)
      WORD_ID: global_word = ID_VALUE;
      WORD_VERSION: global_word = VERSION_VALUE;
      WORD_BUILD: global_word = BUILD_VALUE;
      WORD_STATUS: global_word = 32'(init_done);
      WORD_TICK_CYCLES: global_word = 32'(tick_cycles);
      WORD_QUAR_TIME: global_word = 32'(quar_time_us);
      WORD_GLB_IRQ_STATUS: global_word = 32'(irq_glb_status);
      WORD_GLB_IRQ_ENABLE: global_word = 32'(irq_glb_enable);
      WORD_DESC_CAP_INFO: global_word = {desc_cap_held, 27'd0, desc_cap.cause};
      WORD_CPL_CAP_INFO: global_word = {cpl_cap_held, 27'd0, cpl_cap.cause};
      WORD_GUARD_CAP_INFO: begin
        global_word = '0;
        global_word[31] = guard_cap_held;
        global_word[24] = guard_cap.long_interval;
        global_word[23:16] = guard_cap.user;
        global_word[11:8] = guard_cap.func;
        global_word[5:0] = guard_cap.stream;
      end
      WORD_GUARD_CAP_BLOCK: global_word = 32'(guard_cap.block);
      WORD_GUARD_CAP_GUARD: global_word = {guard_cap.expected, guard_cap.received};
      default: begin
        if (read_decode_q.word >= WORD_DESC_CAP_FIRST &&
            read_decode_q.word <= WORD_DESC_CAP_LAST) begin
          global_word = desc_cap_words[desc_cap_index];
        end else if (read_decode_q.word >= WORD_CPL_CAP_FIRST &&
                     read_decode_q.word <= WORD_CPL_CAP_LAST) begin
          global_word = cpl_cap_words[cpl_cap_index];
        end else begin
          global_word = '0;
        end
      end
    endcase
  end

  always_ff @(posedge clk) begin
    if (read_state_q == READ_SELECT) begin
      global_word_q              <= global_word;

      func_view_q.enable         <= sh_func_cfg[read_func].enable;
      func_view_q.commit_pending <= commit_pending[read_func];
      func_view_q.reset_busy     <= reset_busy[read_func];
      func_view_q.req_id         <= sh_func_cfg[read_func].req_id;
      func_view_q.tags_used      <= func_tags_used[read_func];
      func_view_q.blks_used      <= func_blks_used[read_func];
      func_view_q.sh_tag_quota   <= sh_func_cfg[read_func].tag_quota;
      func_view_q.sh_blk_quota   <= sh_func_cfg[read_func].blk_quota;
      func_view_q.sh_mrrs        <= sh_func_cfg[read_func].mrrs;
      func_view_q.sh_weight      <= sh_func_cfg[read_func].weight;
      func_view_q.sh_timeout     <= sh_func_cfg[read_func].timeout_us;
      func_view_q.irq_status     <= irq_func_status[read_func];
      func_view_q.irq_enable     <= irq_func_enable[read_func];
      func_view_q.live_tag_quota <= func_cfg[read_func].tag_quota;
      func_view_q.live_blk_quota <= func_cfg[read_func].blk_quota;
      func_view_q.live_mrrs      <= func_cfg[read_func].mrrs;
      func_view_q.live_weight    <= func_cfg[read_func].weight;
      func_view_q.live_timeout   <= func_cfg[read_func].timeout_us;

      stream_view_q.enable       <= sh_stream_cfg[read_stream].enable;
      stream_view_q.func         <= sh_stream_cfg[read_stream].func;
      stream_view_q.sh_limit     <= sh_stream_cfg[read_stream].blk_limit;
      stream_view_q.sh_policy    <= sh_stream_cfg[read_stream].policy;
      stream_view_q.live_limit   <= stream_cfg[read_stream].blk_limit;
      stream_view_q.live_policy  <= stream_cfg[read_stream].policy;
      stream_view_q.halted       <= stream_halted[read_stream];
      stream_view_q.blks_used    <= stream_blks_used[read_stream];
      stream_view_q.credits      <= stream_credits[read_stream];
    end
  end

  // Second level, select the word
  always_comb begin
    read_word = '0;
    if (read_decode_q.mapped) begin
      case (read_decode_q.region)
        REGION_GLOBAL: read_word = global_word_q;
        REGION_FUNC: begin
          case (read_decode_q.word)
            WORD_FN_CTRL: begin
              read_word = {
                29'd0, func_view_q.reset_busy, func_view_q.commit_pending, func_view_q.enable
              };
            end
            WORD_FN_STATUS: read_word = {30'd0, func_view_q.reset_busy, func_view_q.commit_pending};
            WORD_FN_REQ_ID: read_word = 32'(func_view_q.req_id);
            WORD_FN_TAGS_USED: read_word = 32'(func_view_q.tags_used);
            WORD_FN_BLKS_USED: read_word = 32'(func_view_q.blks_used);
            WORD_FN_SH_TAG_QUOTA: read_word = 32'(func_view_q.sh_tag_quota);
            WORD_FN_SH_BLK_QUOTA: read_word = 32'(func_view_q.sh_blk_quota);
            WORD_FN_SH_MRRS: read_word = 32'(func_view_q.sh_mrrs);
            WORD_FN_SH_WEIGHT: read_word = 32'(func_view_q.sh_weight);
            WORD_FN_SH_TIMEOUT: read_word = 32'(func_view_q.sh_timeout);
            WORD_FN_IRQ_STATUS: read_word = 32'(func_view_q.irq_status);
            WORD_FN_IRQ_ENABLE: read_word = 32'(func_view_q.irq_enable);
            WORD_FN_LIVE_TAG_QUOTA: read_word = 32'(func_view_q.live_tag_quota);
            WORD_FN_LIVE_BLK_QUOTA: read_word = 32'(func_view_q.live_blk_quota);
            WORD_FN_LIVE_MRRS: read_word = 32'(func_view_q.live_mrrs);
            WORD_FN_LIVE_WEIGHT: read_word = 32'(func_view_q.live_weight);
            WORD_FN_LIVE_TIMEOUT: read_word = 32'(func_view_q.live_timeout);
            default: read_word = '0;
          endcase
        end
        REGION_STREAM: begin
          case (read_decode_q.word)
            WORD_ST_CTRL: read_word = 32'(stream_view_q.enable);
            WORD_ST_FUNC: read_word = 32'(stream_view_q.func);
            WORD_ST_SH_LIMIT: read_word = 32'(stream_view_q.sh_limit);
            WORD_ST_SH_POLICY: read_word = 32'(stream_view_q.sh_policy);
            WORD_ST_LIVE_LIMIT: read_word = 32'(stream_view_q.live_limit);
            WORD_ST_LIVE_POLICY: read_word = 32'(stream_view_q.live_policy);
            WORD_ST_STATUS:
            read_word = {6'd0, stream_view_q.blks_used, 15'd0, stream_view_q.halted};
            WORD_ST_CREDITS: read_word = 32'(stream_view_q.credits);
            default: read_word = '0;
          endcase
        end
        default: read_word = '0;
      endcase
    end
  end

`ifndef SYNTHESIS
  // Master holds the address until ready
  a_ar_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_arvalid && !s_axil_arready |=> s_axil_arvalid && $stable(
      s_axil_araddr
  ));

  // Slave holds the response until ready
  a_r_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_rvalid && !s_axil_rready |=> s_axil_rvalid && $stable(
      s_axil_rdata
  ));
  a_r_resp_held :
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_rvalid && !s_axil_rready |=> $stable(
      s_axil_rresp
  ));

  // One read outstanding
  logic read_open_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_open_q <= 1'b0;
    end else if (s_axil_arvalid && s_axil_arready) begin
      read_open_q <= 1'b1;
    end else if (s_axil_rvalid && s_axil_rready) begin
      read_open_q <= 1'b0;
    end
  end

  a_one_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_arvalid && s_axil_arready |-> !read_open_q);
  a_read_answers :
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_rvalid |-> read_open_q);

  // No transfer before initialization ends
  a_read_after_init :
  assert property (@(posedge clk) disable iff (!rst_n) !init_done |-> !s_axil_arready);

  // Unmapped reads return zero
  a_slverr_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_rvalid && s_axil_rresp == RESP_SLVERR |-> s_axil_rdata == '0);

  // Counter reads are answered only when asked
  a_counter_asked :
  assert property (@(posedge clk) disable iff (!rst_n) cnt_rd_ack |-> read_state_q == READ_COUNTER);
`endif

endmodule
