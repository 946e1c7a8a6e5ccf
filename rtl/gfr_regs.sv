// Register file

module gfr_regs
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

    // AXI4-Lite slave
    input  logic                   s_axil_awvalid,
    output logic                   s_axil_awready,
    // verilator lint_off UNUSEDSIGNAL
    // Every register is a word, so address bits 1:0 are ignored.
    input  logic [AXIL_ADDR_W-1:0] s_axil_awaddr,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                   s_axil_wvalid,
    output logic                   s_axil_wready,
    input  logic [           31:0] s_axil_wdata,
    input  logic [            3:0] s_axil_wstrb,
    output logic                   s_axil_bvalid,
    input  logic                   s_axil_bready,
    output logic [            1:0] s_axil_bresp,
    input  logic                   s_axil_arvalid,
    output logic                   s_axil_arready,
    input  logic [AXIL_ADDR_W-1:0] s_axil_araddr,
    output logic                   s_axil_rvalid,
    input  logic                   s_axil_rready,
    output logic [           31:0] s_axil_rdata,
    output logic [            1:0] s_axil_rresp,

    // Settings
    output gfr_func_cfg_t   [    FUNCS-1:0] sh_func_cfg,
    output gfr_stream_cfg_t [  STREAMS-1:0] sh_stream_cfg,
    output logic            [         15:0] tick_cycles,
    output logic            [TIMEOUT_W-1:0] quar_time_us,
    output logic            [    FUNCS-1:0] commit_req,
    output logic            [    FUNCS-1:0] reset_req,
    output logic            [  STREAMS-1:0] halt_clear,

    // Live state
    input gfr_func_cfg_t   [  FUNCS-1:0]               func_cfg,
    input gfr_stream_cfg_t [STREAMS-1:0]               stream_cfg,
    input logic            [  FUNCS-1:0]               commit_pending,
    input logic            [  FUNCS-1:0]               reset_busy,
    input logic            [STREAMS-1:0]               stream_halted,
    input logic            [  FUNCS-1:0][ QUOTA_W-1:0] func_tags_used,
    input logic            [  FUNCS-1:0][ QUOTA_W-1:0] func_blks_used,
    input logic            [STREAMS-1:0][ QUOTA_W-1:0] stream_blks_used,
    input logic            [STREAMS-1:0][CREDIT_W-1:0] stream_credits,

    // Error captures
    input logic         desc_cap_valid,
    input gfr_capture_t desc_cap,
    input logic         cpl_cap_valid,
    input gfr_capture_t cpl_cap,
    input logic         guard_cap_valid,
    input gfr_pi_cap_t  guard_cap,

    // Requester ID refusal
    output logic                  req_id_reject_valid,
    output logic [MAX_FUNC_W-1:0] req_id_reject_func,

    // Counter read
    output logic                   cnt_rd_req,
    output logic [CNT_INDEX_W-1:0] cnt_rd_index,
    input  logic                   cnt_rd_ack,
    input  logic [           31:0] cnt_rd_data,

    // Interrupt status, enables and clears
    input  logic [     FUNCS-1:0][IRQ_W-1:0] irq_func_status,
    output logic [     FUNCS-1:0][IRQ_W-1:0] irq_func_enable,
    input  logic [     IRQ_W-1:0]            irq_glb_status,
    output logic [     IRQ_W-1:0]            irq_glb_enable,
    output logic                             irq_func_w1c_valid,
    output logic [MAX_FUNC_W-1:0]            irq_func_w1c_func,
    output logic [     IRQ_W-1:0]            irq_func_w1c_mask,
    output logic                             irq_glb_w1c_valid,
    output logic [     IRQ_W-1:0]            irq_glb_w1c_mask
);

  localparam int unsigned FUNC_W = clog2_min1(FUNCS);
  localparam int unsigned STREAM_W = clog2_min1(STREAMS);
  localparam int unsigned TAGS = CFG.tags;
  localparam int unsigned BLOCKS = cfg_blocks(CFG);
  localparam int unsigned MRRS_MAX_CODE = $clog2(CFG.max_mrrs / 128);
  localparam int unsigned GIRQ_BITS = 4;

  if (AXIL_ADDR_W != 16) begin : g_address_width_check
    $error("gfr_regs decodes a 16-bit address");
  end

  // Reset values
  localparam logic [15:0] TICK_RESET = 16'd575;
  localparam logic [TIMEOUT_W-1:0] QUAR_RESET = TIMEOUT_W'(64000);
  localparam logic [REQ_ID_W-1:0] REQ_ID_BASE = REQ_ID_W'('h0100);
  localparam logic [QUOTA_W-1:0] TAG_QUOTA_RESET = QUOTA_W'(TAGS);
  localparam logic [QUOTA_W-1:0] BLK_QUOTA_RESET = QUOTA_W'(BLOCKS);
  localparam logic [MRRS_CODE_W-1:0] MRRS_RESET =
      MRRS_CODE_W'((MRRS_MAX_CODE < MRRS_512) ? MRRS_MAX_CODE : MRRS_512);
  localparam logic [WEIGHT_W-1:0] WEIGHT_RESET = WEIGHT_W'(1);
  localparam logic [TIMEOUT_W-1:0] TIMEOUT_RESET = TIMEOUT_W'(1000);
  localparam logic [QUOTA_W-1:0] LIMIT_RESET = QUOTA_W'(BLOCKS);

  // Clamp bounds
  localparam logic [31:0] TIMEOUT_MIN = 32'd10;
  localparam logic [31:0] TIMEOUT_MAX = 32'd64000;
  localparam logic [31:0] WEIGHT_MAX = (1 << WEIGHT_W) - 1;

  // Control bits
  localparam int unsigned CTRL_ENABLE = 0;
  localparam int unsigned CTRL_COMMIT = 1;
  localparam int unsigned CTRL_RESET = 2;
  localparam int unsigned CTRL_HALT_CLEAR = 1;
  localparam int unsigned CAP_REARM = 31;

  // Byte-lane merge and clamp
  function automatic logic [31:0] merge_bytes(logic [31:0] current, logic [31:0] data,
                                              logic [3:0] strobe);
    logic [31:0] result;
    for (int i = 0; i < 4; i++) begin
      result[8*i+:8] = strobe[i] ? data[8*i+:8] : current[8*i+:8];
    end
    return result;
  endfunction

  function automatic logic [31:0] clamp_range(logic [31:0] value, logic [31:0] low,
                                              logic [31:0] high);
    if (value < low) begin
      return low;
    end else if (value > high) begin
      return high;
    end
    return value;
  endfunction

  // Write address and data
  typedef enum logic [1:0] {
    WRITE_IDLE     = 2'd0,
    WRITE_PREPARE  = 2'd1,
    WRITE_EXECUTE  = 2'd2,
    WRITE_RESPONSE = 2'd3
  } write_state_e;

  write_state_e                   write_state_q;
  logic                           aw_held_q;
  logic                           w_held_q;
  logic         [AXIL_ADDR_W-1:2] write_addr_q;
  logic         [           31:0] write_data_q;
  logic         [            3:0] write_strb_q;
  decode_t                        write_decode_q;
  logic                           bvalid_q;
  logic         [            1:0] bresp_q;

  assign s_axil_awready = init_done && write_state_q == WRITE_IDLE && !aw_held_q;
  assign s_axil_wready  = init_done && write_state_q == WRITE_IDLE && !w_held_q;
  assign s_axil_bvalid  = bvalid_q;
  assign s_axil_bresp   = bresp_q;

  always_ff @(posedge clk) begin
    if (s_axil_awvalid && s_axil_awready) begin
      write_addr_q <= s_axil_awaddr[AXIL_ADDR_W-1:2];
    end
    if (s_axil_wvalid && s_axil_wready) begin
      write_data_q <= s_axil_wdata;
      write_strb_q <= s_axil_wstrb;
    end
  end

  // Decode, prepare, execute and respond, one write at a time
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_state_q  <= WRITE_IDLE;
      aw_held_q      <= 1'b0;
      w_held_q       <= 1'b0;
      write_decode_q <= '0;
      bvalid_q       <= 1'b0;
      bresp_q        <= RESP_OKAY;
    end else begin
      case (write_state_q)
        WRITE_IDLE: begin
          if (s_axil_awvalid && s_axil_awready) begin
            aw_held_q <= 1'b1;
          end
          if (s_axil_wvalid && s_axil_wready) begin
            w_held_q <= 1'b1;
          end
          if (aw_held_q && w_held_q) begin
            write_decode_q <= decode_address(write_addr_q, FUNCS, STREAMS);
            write_state_q  <= WRITE_PREPARE;
          end
        end
        WRITE_PREPARE: write_state_q <= WRITE_EXECUTE;
        WRITE_EXECUTE: begin
          aw_held_q     <= 1'b0;
          w_held_q      <= 1'b0;
          bvalid_q      <= 1'b1;
          bresp_q       <= write_decode_q.mapped ? RESP_OKAY : RESP_SLVERR;
          write_state_q <= WRITE_RESPONSE;
        end
        default: begin
          if (s_axil_bready) begin
            bvalid_q      <= 1'b0;
            write_state_q <= WRITE_IDLE;
          end
        end
      endcase
    end
  end

  // Write targets
  logic                write_go;
  logic                write_global;
  logic                write_function;
  logic                write_stream;
  logic [  FUNC_W-1:0] write_func;
  logic [STREAM_W-1:0] write_stream_index;
  logic [  WORD_W-1:0] write_word;

  assign write_go = write_state_q == WRITE_EXECUTE && write_decode_q.mapped;
  assign write_global = write_go && write_decode_q.region == REGION_GLOBAL;
  assign write_function = write_go && write_decode_q.region == REGION_FUNC;
  assign write_stream = write_go && write_decode_q.region == REGION_STREAM;
  assign write_func = write_decode_q.index[FUNC_W-1:0];
  assign write_stream_index = write_decode_q.index[STREAM_W-1:0];
  assign write_word = write_decode_q.word;

  // Stored registers
  logic [         15:0]                  tick_q;
  logic [TIMEOUT_W-1:0]                  quar_q;
  logic [GIRQ_BITS-1:0]                  glb_enable_q;
  logic [    FUNCS-1:0]                  fn_enable_q;
  logic [    FUNCS-1:0][   REQ_ID_W-1:0] fn_req_id_q;
  logic [    FUNCS-1:0][    QUOTA_W-1:0] sh_tag_quota_q;
  logic [    FUNCS-1:0][    QUOTA_W-1:0] sh_blk_quota_q;
  logic [    FUNCS-1:0][MRRS_CODE_W-1:0] sh_mrrs_q;
  logic [    FUNCS-1:0][   WEIGHT_W-1:0] sh_weight_q;
  logic [    FUNCS-1:0][  TIMEOUT_W-1:0] sh_timeout_q;
  logic [    FUNCS-1:0][      IRQ_W-1:0] fn_irq_enable_q;
  logic [  STREAMS-1:0]                  st_enable_q;
  logic [  STREAMS-1:0][ MAX_FUNC_W-1:0] st_func_q;
  logic [  STREAMS-1:0][    QUOTA_W-1:0] sh_limit_q;
  logic [  STREAMS-1:0]                  sh_policy_q;

  // Merged and clamped write values
  // They are registered before the write is performed, so the index mux, the byte merge and
  // the clamp compare do not share a cycle with the write enables.
  typedef struct packed {
    logic [15:0]            tick;
    logic [TIMEOUT_W-1:0]   quar;
    logic [REQ_ID_W-1:0]    req_id;
    logic [QUOTA_W-1:0]     tag_quota;
    logic [QUOTA_W-1:0]     blk_quota;
    logic [MRRS_CODE_W-1:0] mrrs;
    logic [WEIGHT_W-1:0]    weight;
    logic [TIMEOUT_W-1:0]   timeout;
    logic [MAX_FUNC_W-1:0]  func;
    logic                   func_valid;
    logic [QUOTA_W-1:0]     limit;
    logic                   policy;
  } write_value_t;

  write_value_t write_value;
  write_value_t write_value_q;
  logic [31:0] func_word;

  always_comb begin
    func_word = merge_bytes(32'(st_func_q[write_stream_index]), write_data_q, write_strb_q);
    write_value.tick = 16'(merge_bytes(32'(tick_q), write_data_q, write_strb_q));
    write_value.quar = TIMEOUT_W'(merge_bytes(32'(quar_q), write_data_q, write_strb_q));
    write_value.req_id =
        REQ_ID_W'(merge_bytes(32'(fn_req_id_q[write_func]), write_data_q, write_strb_q));
    write_value.tag_quota = QUOTA_W
        '(clamp_range(merge_bytes(32'(sh_tag_quota_q[write_func]), write_data_q, write_strb_q),
                      32'd1, TAGS));
    write_value.blk_quota = QUOTA_W
        '(clamp_range(merge_bytes(32'(sh_blk_quota_q[write_func]), write_data_q, write_strb_q),
                      32'd1, BLOCKS));
    write_value.mrrs = MRRS_CODE_W
        '(clamp_range(merge_bytes(32'(sh_mrrs_q[write_func]), write_data_q, write_strb_q), 32'd0,
                      MRRS_MAX_CODE));
    write_value.weight =
        WEIGHT_W'(clamp_range(merge_bytes(32'(sh_weight_q[write_func]), write_data_q, write_strb_q),
                              32'd1, WEIGHT_MAX));
    write_value.timeout = TIMEOUT_W'(clamp_range(
      merge_bytes(
        32'(sh_timeout_q[write_func]), write_data_q, write_strb_q
      ),
      TIMEOUT_MIN,
      TIMEOUT_MAX
    ));
    write_value.func = MAX_FUNC_W'(func_word);
    write_value.func_valid = func_word < FUNCS;
    write_value.limit = QUOTA_W
        '(clamp_range(merge_bytes(32'(sh_limit_q[write_stream_index]), write_data_q, write_strb_q),
                      32'd1, BLOCKS));
    write_value.policy = 1'(clamp_range(
      merge_bytes(
        32'(sh_policy_q[write_stream_index]), write_data_q, write_strb_q
      ),
      32'(POLICY_REISSUE),
      32'(POLICY_ABORT)
    ));
  end

  always_ff @(posedge clk) begin
    if (write_state_q == WRITE_PREPARE) begin
      write_value_q <= write_value;
    end
  end

  // Requester ID and stream function write rules
  logic req_id_accept;
  logic func_accept;
  logic reset_write;
  logic reset_prepare;

  assign reset_write = write_function && write_word == WORD_FN_CTRL && write_strb_q[0] &&
      write_data_q[CTRL_RESET];

  // Decode the reset a cycle early, so that reset busy rises with the cleared enables. The intake
  // ranks the reset above a disabled stream and must never see the enables clear first.
  assign reset_prepare = write_state_q == WRITE_PREPARE && write_decode_q.mapped &&
      write_decode_q.region == REGION_FUNC && write_word == WORD_FN_CTRL && write_strb_q[0] &&
      write_data_q[CTRL_RESET];

  always_comb begin
    req_id_accept = !fn_enable_q[write_func] && func_tags_used[write_func] == '0;
    func_accept = !st_enable_q[write_stream_index] && write_value_q.func_valid &&
        !reset_busy[st_func_q[write_stream_index][FUNC_W-1:0]] &&
        !reset_busy[write_value_q.func[FUNC_W-1:0]];
  end

  // Global registers
  logic desc_rearm;
  logic cpl_rearm;
  logic guard_rearm;

  assign desc_rearm = write_global && write_word == WORD_DESC_CAP_INFO && write_strb_q[3] &&
      write_data_q[CAP_REARM];
  assign cpl_rearm = write_global && write_word == WORD_CPL_CAP_INFO && write_strb_q[3] &&
      write_data_q[CAP_REARM];
  assign guard_rearm = write_global && write_word == WORD_GUARD_CAP_INFO && write_strb_q[3] &&
      write_data_q[CAP_REARM];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tick_q       <= TICK_RESET;
      quar_q       <= QUAR_RESET;
      glb_enable_q <= '0;
    end else if (write_global) begin
      case (write_word)
        WORD_TICK_CYCLES: tick_q <= write_value_q.tick;
        WORD_QUAR_TIME: quar_q <= write_value_q.quar;
        WORD_GLB_IRQ_ENABLE: begin
          if (write_strb_q[0]) begin
            glb_enable_q <= write_data_q[GIRQ_BITS-1:0];
          end
        end
        default: ;
      endcase
    end
  end

  // Captures hold the first error until re-armed
  // A capture in the same cycle as the re-arm is taken, because it arrived after the clear.
  logic         desc_cap_held_q;
  gfr_capture_t desc_cap_q;
  logic         cpl_cap_held_q;
  gfr_capture_t cpl_cap_q;
  logic         pi_cap_held_q;
  gfr_pi_cap_t  pi_cap_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      desc_cap_held_q <= 1'b0;
      desc_cap_q      <= '0;
      cpl_cap_held_q  <= 1'b0;
      cpl_cap_q       <= '0;
      pi_cap_held_q   <= 1'b0;
      pi_cap_q        <= '0;
    end else begin
      if (desc_cap_valid && (!desc_cap_held_q || desc_rearm)) begin
        desc_cap_held_q <= 1'b1;
        desc_cap_q      <= desc_cap;
      end else if (desc_rearm) begin
        desc_cap_held_q <= 1'b0;
      end
      if (cpl_cap_valid && (!cpl_cap_held_q || cpl_rearm)) begin
        cpl_cap_held_q <= 1'b1;
        cpl_cap_q      <= cpl_cap;
      end else if (cpl_rearm) begin
        cpl_cap_held_q <= 1'b0;
      end
      if (guard_cap_valid && (!pi_cap_held_q || guard_rearm)) begin
        pi_cap_held_q <= 1'b1;
        pi_cap_q      <= guard_cap;
      end else if (guard_rearm) begin
        pi_cap_held_q <= 1'b0;
      end
    end
  end

  // Function registers
  // The reset write clears the function's enable and those of its streams at once, and a
  // function in reset keeps them clear, so software enables them again only after reset done.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int f = 0; f < FUNCS; f++) begin
        fn_enable_q[f]     <= 1'b0;
        fn_req_id_q[f]     <= REQ_ID_BASE + REQ_ID_W'(f);
        sh_tag_quota_q[f]  <= TAG_QUOTA_RESET;
        sh_blk_quota_q[f]  <= BLK_QUOTA_RESET;
        sh_mrrs_q[f]       <= MRRS_RESET;
        sh_weight_q[f]     <= WEIGHT_RESET;
        sh_timeout_q[f]    <= TIMEOUT_RESET;
        fn_irq_enable_q[f] <= '0;
      end
    end else begin
      for (int f = 0; f < FUNCS; f++) begin
        if (write_function && write_func == FUNC_W'(f)) begin
          case (write_word)
            WORD_FN_CTRL: begin
              if (write_strb_q[0]) begin
                fn_enable_q[f] <= write_data_q[CTRL_ENABLE] && !write_data_q[CTRL_RESET];
              end
            end
            WORD_FN_REQ_ID: begin
              if (req_id_accept) begin
                fn_req_id_q[f] <= write_value_q.req_id;
              end
            end
            WORD_FN_SH_TAG_QUOTA: sh_tag_quota_q[f] <= write_value_q.tag_quota;
            WORD_FN_SH_BLK_QUOTA: sh_blk_quota_q[f] <= write_value_q.blk_quota;
            WORD_FN_SH_MRRS: sh_mrrs_q[f] <= write_value_q.mrrs;
            WORD_FN_SH_WEIGHT: sh_weight_q[f] <= write_value_q.weight;
            WORD_FN_SH_TIMEOUT: sh_timeout_q[f] <= write_value_q.timeout;
            WORD_FN_IRQ_ENABLE: begin
              if (write_strb_q[0]) begin
                fn_irq_enable_q[f][7:0] <= write_data_q[7:0];
              end
              if (write_strb_q[1]) begin
                fn_irq_enable_q[f][IRQ_W-1:8] <= write_data_q[IRQ_W-1:8];
              end
            end
            default: ;
          endcase
        end
        if (reset_busy[f]) begin
          fn_enable_q[f] <= 1'b0;
        end
      end
    end
  end

  // Stream registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int s = 0; s < STREAMS; s++) begin
        st_enable_q[s] <= 1'b0;
        st_func_q[s]   <= MAX_FUNC_W'(s % FUNCS);
        sh_limit_q[s]  <= LIMIT_RESET;
        sh_policy_q[s] <= POLICY_REISSUE;
      end
    end else begin
      for (int s = 0; s < STREAMS; s++) begin
        if (write_stream && write_stream_index == STREAM_W'(s)) begin
          case (write_word)
            WORD_ST_CTRL: begin
              if (write_strb_q[0]) begin
                st_enable_q[s] <= write_data_q[CTRL_ENABLE];
              end
            end
            WORD_ST_FUNC: begin
              if (func_accept) begin
                st_func_q[s] <= write_value_q.func;
              end
            end
            WORD_ST_SH_LIMIT: sh_limit_q[s] <= write_value_q.limit;
            WORD_ST_SH_POLICY: sh_policy_q[s] <= write_value_q.policy;
            default: ;
          endcase
        end
        if (reset_busy[st_func_q[s][FUNC_W-1:0]] ||
            (reset_write && write_func == st_func_q[s][FUNC_W-1:0])) begin
          st_enable_q[s] <= 1'b0;
        end
      end
    end
  end

  // Pulses to the reconfiguration, interrupt and stream logic
  logic                  commit_req_q;
  logic                  reset_req_q;
  logic [MAX_FUNC_W-1:0] pulse_func_q;
  logic [   STREAMS-1:0] halt_clear_q;
  logic                  func_w1c_q;
  logic                  glb_w1c_q;
  logic [     IRQ_W-1:0] w1c_mask_q;
  logic                  reject_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      commit_req_q   <= 1'b0;
      reset_req_q    <= 1'b0;
      pulse_func_q   <= '0;
      halt_clear_q   <= '0;
      func_w1c_q     <= 1'b0;
      glb_w1c_q      <= 1'b0;
      w1c_mask_q     <= '0;
      reject_q       <= 1'b0;
    end else begin
      commit_req_q <= write_function && write_word == WORD_FN_CTRL && write_strb_q[0] &&
          write_data_q[CTRL_COMMIT];
      reset_req_q <= reset_prepare;
      reject_q <= write_function && write_word == WORD_FN_REQ_ID && !req_id_accept;
      func_w1c_q <= write_function && write_word == WORD_FN_IRQ_STATUS && (|write_strb_q[1:0]);
      glb_w1c_q <= write_global && write_word == WORD_GLB_IRQ_STATUS && write_strb_q[0];
      for (int s = 0; s < STREAMS; s++) begin
        halt_clear_q[s] <= write_stream && write_word == WORD_ST_CTRL && write_strb_q[0] &&
            write_data_q[CTRL_HALT_CLEAR] && write_stream_index == STREAM_W'(s);
      end
      pulse_func_q <= write_decode_q.index[MAX_FUNC_W-1:0];
      w1c_mask_q <= write_data_q[IRQ_W-1:0] &
          {{(IRQ_W - 8) {write_strb_q[1]}}, {8{write_strb_q[0]}}};
    end
  end

  always_comb begin
    commit_req = '0;
    reset_req  = '0;
    for (int f = 0; f < FUNCS; f++) begin
      commit_req[f] = commit_req_q && pulse_func_q == MAX_FUNC_W'(f);
      reset_req[f]  = reset_req_q && pulse_func_q == MAX_FUNC_W'(f);
    end
  end

  // Decode the stream of a halt clear in its own cycle, so every bit leaves a register
  assign halt_clear = halt_clear_q;

  assign req_id_reject_valid = reject_q;
  assign req_id_reject_func  = pulse_func_q;
  assign irq_func_w1c_valid  = func_w1c_q;
  assign irq_func_w1c_func   = pulse_func_q;
  assign irq_func_w1c_mask   = w1c_mask_q;
  assign irq_glb_w1c_valid   = glb_w1c_q;
  assign irq_glb_w1c_mask    = w1c_mask_q;

  // Settings out
  always_comb begin
    for (int f = 0; f < FUNCS; f++) begin
      sh_func_cfg[f].enable     = fn_enable_q[f];
      sh_func_cfg[f].req_id     = fn_req_id_q[f];
      sh_func_cfg[f].tag_quota  = sh_tag_quota_q[f];
      sh_func_cfg[f].blk_quota  = sh_blk_quota_q[f];
      sh_func_cfg[f].mrrs       = sh_mrrs_q[f];
      sh_func_cfg[f].weight     = sh_weight_q[f];
      sh_func_cfg[f].timeout_us = sh_timeout_q[f];
    end
    for (int s = 0; s < STREAMS; s++) begin
      sh_stream_cfg[s].enable    = st_enable_q[s];
      sh_stream_cfg[s].func      = st_func_q[s];
      sh_stream_cfg[s].blk_limit = sh_limit_q[s];
      sh_stream_cfg[s].policy    = sh_policy_q[s];
    end
  end

  assign tick_cycles     = tick_q;
  assign quar_time_us    = quar_q;
  assign irq_func_enable = fn_irq_enable_q;
  assign irq_glb_enable  = IRQ_W'(glb_enable_q);

  // Read pipeline
  gfr_regs_read #(
      .CFG        (CFG),
      .AXIL_ADDR_W(AXIL_ADDR_W)
  ) u_read (
      .clk             (clk),
      .rst_n           (rst_n),
      .init_done       (init_done),
      .s_axil_arvalid  (s_axil_arvalid),
      .s_axil_arready  (s_axil_arready),
      .s_axil_araddr   (s_axil_araddr),
      .s_axil_rvalid   (s_axil_rvalid),
      .s_axil_rready   (s_axil_rready),
      .s_axil_rdata    (s_axil_rdata),
      .s_axil_rresp    (s_axil_rresp),
      .sh_func_cfg     (sh_func_cfg),
      .sh_stream_cfg   (sh_stream_cfg),
      .tick_cycles     (tick_cycles),
      .quar_time_us    (quar_time_us),
      .irq_func_enable (irq_func_enable),
      .irq_glb_enable  (irq_glb_enable),
      .desc_cap_held   (desc_cap_held_q),
      .desc_cap        (desc_cap_q),
      .cpl_cap_held    (cpl_cap_held_q),
      .cpl_cap         (cpl_cap_q),
      .guard_cap_held  (pi_cap_held_q),
      .guard_cap       (pi_cap_q),
      .func_cfg        (func_cfg),
      .stream_cfg      (stream_cfg),
      .commit_pending  (commit_pending),
      .reset_busy      (reset_busy),
      .stream_halted   (stream_halted),
      .func_tags_used  (func_tags_used),
      .func_blks_used  (func_blks_used),
      .stream_blks_used(stream_blks_used),
      .stream_credits  (stream_credits),
      .irq_func_status (irq_func_status),
      .irq_glb_status  (irq_glb_status),
      .cnt_rd_req      (cnt_rd_req),
      .cnt_rd_index    (cnt_rd_index),
      .cnt_rd_ack      (cnt_rd_ack),
      .cnt_rd_data     (cnt_rd_data)
  );

`ifndef SYNTHESIS
  // A held guard capture keeps the first failure until it is re-armed
  assert property (@(posedge clk) disable iff (!rst_n)
      pi_cap_held_q && !guard_rearm |=> pi_cap_held_q && $stable(
      pi_cap_q
  ));

  // Master holds address and data until ready
  a_aw_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_awvalid && !s_axil_awready |=> s_axil_awvalid && $stable(
      s_axil_awaddr
  ));
  a_w_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_wvalid && !s_axil_wready |=> s_axil_wvalid && $stable(
      s_axil_wdata
  ));
  a_w_strobe_held :
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_wvalid && !s_axil_wready |=> $stable(
      s_axil_wstrb
  ));

  // Slave holds the response until ready
  a_b_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid && $stable(
      s_axil_bresp
  ));

  // One write outstanding
  logic aw_open_q;
  logic w_open_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_open_q <= 1'b0;
      w_open_q  <= 1'b0;
    end else begin
      if (s_axil_awvalid && s_axil_awready) begin
        aw_open_q <= 1'b1;
      end else if (s_axil_bvalid && s_axil_bready) begin
        aw_open_q <= 1'b0;
      end
      if (s_axil_wvalid && s_axil_wready) begin
        w_open_q <= 1'b1;
      end else if (s_axil_bvalid && s_axil_bready) begin
        w_open_q <= 1'b0;
      end
    end
  end

  a_one_address :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_awvalid && s_axil_awready |-> !aw_open_q);
  a_one_data :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_wvalid && s_axil_wready |-> !w_open_q);
  a_write_answers :
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_bvalid |-> aw_open_q && w_open_q);

  // No transfer before initialization ends
  a_write_after_init :
  assert property (@(posedge clk) disable iff (!rst_n)
      !init_done |-> !s_axil_awready && !s_axil_wready);

  // Shadow values stay inside their clamp ranges
  for (genvar f = 0; f < FUNCS; f++) begin : g_func_check
    a_func_clamped :
    assert property (@(posedge clk) disable iff (!rst_n)
        sh_tag_quota_q[f] >= 1 && 32'(sh_tag_quota_q[f]) <= TAGS &&
        sh_blk_quota_q[f] >= 1 && 32'(sh_blk_quota_q[f]) <= BLOCKS &&
        32'(sh_mrrs_q[f]) <= MRRS_MAX_CODE && sh_weight_q[f] != '0 &&
        32'(sh_timeout_q[f]) >= TIMEOUT_MIN && 32'(sh_timeout_q[f]) <= TIMEOUT_MAX);

    // The enables of a function in reset and of its streams stay clear
    a_reset_disables :
    assert property (@(posedge clk) disable iff (!rst_n)
        reset_write && write_func == FUNC_W'(f) || reset_busy[f] |=> !fn_enable_q[f]);

    // The reset is requested in the cycle that clears the enables
    a_reset_with_clear :
    assert property (@(posedge clk) disable iff (!rst_n)
        reset_write && write_func == FUNC_W'(f) |-> reset_req[f]);

    // The requester ID never changes while the function is enabled or holds tags
    a_req_id_rule :
    assert property (@(posedge clk) disable iff (!rst_n)
        fn_enable_q[f] || func_tags_used[f] != '0 |=> $stable(
        fn_req_id_q[f]
    ));
  end

  for (genvar s = 0; s < STREAMS; s++) begin : g_stream_check
    a_stream_clamped :
    assert property (@(posedge clk) disable iff (!rst_n)
        sh_limit_q[s] >= 1 && 32'(sh_limit_q[s]) <= BLOCKS && 32'(st_func_q[s]) < FUNCS);

    a_reset_disables_stream :
    assert property (@(posedge clk) disable iff (!rst_n)
        (reset_write && write_func == st_func_q[s][FUNC_W-1:0]) ||
        reset_busy[st_func_q[s][FUNC_W-1:0]] |=> !st_enable_q[s]);

    // The function of an enabled stream never changes
    a_stream_func_rule :
    assert property (@(posedge clk) disable iff (!rst_n) st_enable_q[s] |=> $stable(st_func_q[s]));
  end
`endif

endmodule
