// Control unit testbench

module tb_regs;
  import gfr_pkg::*;

  parameter int unsigned BUILD = BUILD_LARGE;

  localparam gfr_cfg_t CFG = build_cfg(BUILD);
  localparam int unsigned FUNCS = CFG.funcs;
  localparam int unsigned STREAMS = CFG.streams;
  localparam int unsigned TAGS = CFG.tags;
  localparam int unsigned BLOCKS = CFG.buf_bytes / CFG.block_bytes;
  localparam int unsigned MRRS_LARGEST = $clog2(CFG.max_mrrs) - 7;
  localparam int unsigned COUNTER_BANKS = 17;
  localparam int unsigned EVENTS = 16;
  localparam int unsigned SOURCES = 5;

  // Cycles from a function reset write's response to its reset event with no other reset
  // running. The checker dooms the tags two cycles later, far inside the 64 cycles after the
  // response in which a completion may still be accepted.
  localparam int unsigned RESET_EVENT_CYCLES = 4;

  // Register map as software sees it
  localparam int unsigned REG_ID = 'h0000;
  localparam int unsigned REG_VERSION = 'h0004;
  localparam int unsigned REG_BUILD = 'h0008;
  localparam int unsigned REG_STATUS = 'h000C;
  localparam int unsigned REG_TICK_CYCLES = 'h0010;
  localparam int unsigned REG_QUAR_TIME_US = 'h0014;
  localparam int unsigned REG_GLB_IRQ_STATUS = 'h0018;
  localparam int unsigned REG_GLB_IRQ_ENABLE = 'h001C;
  localparam int unsigned REG_DESC_CAP_INFO = 'h0020;
  localparam int unsigned REG_DESC_CAP_DATA = 'h0024;
  localparam int unsigned REG_CPL_CAP_INFO = 'h0040;
  localparam int unsigned REG_CPL_CAP_DATA = 'h0044;
  localparam int unsigned REG_GUARD_CAP_INFO = 'h0060;
  localparam int unsigned REG_GUARD_CAP_BLOCK = 'h0064;
  localparam int unsigned REG_GUARD_CAP_GUARD = 'h0068;

  localparam int unsigned FN_BASE = 'h1000;
  localparam int unsigned FN_STRIDE = 'h80;
  localparam int unsigned FN_CTRL = 'h00;
  localparam int unsigned FN_STATUS = 'h04;
  localparam int unsigned FN_REQ_ID = 'h08;
  localparam int unsigned FN_TAGS_USED = 'h0C;
  localparam int unsigned FN_BLKS_USED = 'h10;
  localparam int unsigned FN_SH_TAG_QUOTA = 'h14;
  localparam int unsigned FN_SH_BLK_QUOTA = 'h18;
  localparam int unsigned FN_SH_MRRS = 'h1C;
  localparam int unsigned FN_SH_WEIGHT = 'h20;
  localparam int unsigned FN_SH_TIMEOUT_US = 'h24;
  localparam int unsigned FN_IRQ_STATUS = 'h28;
  localparam int unsigned FN_IRQ_ENABLE = 'h2C;
  localparam int unsigned FN_LIVE_TAG_QUOTA = 'h30;
  localparam int unsigned FN_LIVE_BLK_QUOTA = 'h34;
  localparam int unsigned FN_LIVE_MRRS = 'h38;
  localparam int unsigned FN_LIVE_WEIGHT = 'h3C;
  localparam int unsigned FN_LIVE_TIMEOUT_US = 'h40;
  localparam int unsigned FN_WORDS = 17;

  localparam int unsigned CNT_BASE = 'h2000;
  localparam int unsigned CNT_STRIDE = 'h40;
  localparam int unsigned CNT_TOTAL_BANK = 16;
  localparam int unsigned GUARD_CNT_BASE = 'h2800;

  localparam int unsigned ST_BASE = 'h4000;
  localparam int unsigned ST_STRIDE = 'h20;
  localparam int unsigned ST_CTRL = 'h00;
  localparam int unsigned ST_FUNC = 'h04;
  localparam int unsigned ST_SH_LIMIT = 'h08;
  localparam int unsigned ST_SH_POLICY = 'h0C;
  localparam int unsigned ST_LIVE_LIMIT = 'h10;
  localparam int unsigned ST_LIVE_POLICY = 'h14;
  localparam int unsigned ST_STATUS = 'h18;
  localparam int unsigned ST_CREDITS = 'h1C;
  localparam int unsigned ST_WORDS = 8;

  localparam logic [1:0] OKAY = 2'b00;
  localparam logic [1:0] SLVERR = 2'b10;

  // Event sources, in the order of the stimulus arrays
  localparam int unsigned SRC_INTAKE = 0;
  localparam int unsigned SRC_SPLIT = 1;
  localparam int unsigned SRC_CHECK = 2;
  localparam int unsigned SRC_RELEASE = 3;
  localparam int unsigned SRC_EGRESS = 4;

  function automatic int unsigned fn_reg(int unsigned f, int unsigned offset);
    return FN_BASE + FN_STRIDE * f + offset;
  endfunction

  function automatic int unsigned st_reg(int unsigned s, int unsigned offset);
    return ST_BASE + ST_STRIDE * s + offset;
  endfunction

  function automatic int unsigned cnt_reg(int unsigned bank, int unsigned evt);
    return CNT_BASE + CNT_STRIDE * bank + 4 * evt;
  endfunction

  // Owner of each event bit
  function automatic int unsigned owner(int unsigned evt);
    case (evt)
      0, 1: return SRC_INTAKE;
      2, 3: return SRC_SPLIT;
      14: return SRC_RELEASE;
      15: return SRC_EGRESS;
      default: return SRC_CHECK;
    endcase
  endfunction

  // Clock and reset
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic init_done = 1'b0;
  longint unsigned cycle = 0;

  always #5 clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  // Design signals
  logic s_axil_awvalid = 1'b0;
  logic s_axil_awready;
  logic [15:0] s_axil_awaddr = '0;
  logic s_axil_wvalid = 1'b0;
  logic s_axil_wready;
  logic [31:0] s_axil_wdata = '0;
  logic [3:0] s_axil_wstrb = '0;
  logic s_axil_bvalid;
  logic s_axil_bready = 1'b0;
  logic [1:0] s_axil_bresp;
  logic s_axil_arvalid = 1'b0;
  logic s_axil_arready;
  logic [15:0] s_axil_araddr = '0;
  logic s_axil_rvalid;
  logic s_axil_rready = 1'b0;
  logic [31:0] s_axil_rdata;
  logic [1:0] s_axil_rresp;

  gfr_func_cfg_t [FUNCS-1:0] sh_func_cfg;
  gfr_stream_cfg_t [STREAMS-1:0] sh_stream_cfg;
  gfr_func_cfg_t [FUNCS-1:0] func_cfg;
  gfr_stream_cfg_t [STREAMS-1:0] stream_cfg;
  logic [15:0] tick_cycles;
  logic [TIMEOUT_W-1:0] quar_time_us;
  logic [FUNCS-1:0] commit_req;
  logic [FUNCS-1:0] commit_pending;
  logic [FUNCS-1:0] reset_req;
  logic [FUNCS-1:0] reset_busy;
  logic [FUNCS-1:0] reset_done;
  logic [FUNCS-1:0] func_quiesce;
  logic [FUNCS-1:0] func_hold;
  logic [FUNCS-1:0] split_func_busy;
  logic [FUNCS-1:0] busy_forced = '0;
  logic [FUNCS-1:0] eg_func_busy = '0;
  logic [STREAMS-1:0] halt_clear;
  logic [STREAMS-1:0] stream_halted;
  logic [FUNCS-1:0] sweep_busy = '0;
  logic [STREAMS-1:0] stream_reads_left = '0;
  logic [STREAMS-1:0] stream_closing = '0;
  logic [STREAMS-1:0] split_stream_busy = '0;
  logic [STREAMS-1:0] stream_queued = '0;
  logic [STREAMS-1:0] stream_in_reset;
  logic reset_evt_valid;
  logic [MAX_FUNC_W-1:0] reset_evt_func;
  logic fence_done_valid = 1'b0;
  logic [MAX_FUNC_W-1:0] fence_done_func = '0;
  logic func_free_valid;
  logic [MAX_FUNC_W-1:0] func_free_func;
  logic abort_valid = 1'b0;
  logic [MAX_STREAM_W-1:0] abort_stream = '0;
  logic [FUNCS-1:0][QUOTA_W-1:0] func_tags_used = '0;
  logic [FUNCS-1:0][QUOTA_W-1:0] func_blks_used = '0;
  logic [STREAMS-1:0][QUOTA_W-1:0] stream_blks_used = '0;
  logic [STREAMS-1:0][CREDIT_W-1:0] stream_credits = '0;
  logic desc_cap_valid = 1'b0;
  gfr_capture_t desc_cap = '0;
  logic cpl_cap_valid = 1'b0;
  gfr_capture_t cpl_cap = '0;
  logic req_id_reject_valid;
  logic [MAX_FUNC_W-1:0] req_id_reject_func;
  logic cnt_rd_req;
  logic [CNT_INDEX_W-1:0] cnt_rd_index;
  logic cnt_rd_ack;
  logic [31:0] cnt_rd_data;
  logic [FUNCS-1:0][IRQ_W-1:0] irq_func_status;
  logic [FUNCS-1:0][IRQ_W-1:0] irq_func_enable;
  logic [IRQ_W-1:0] irq_glb_status;
  logic [IRQ_W-1:0] irq_glb_enable;
  logic irq_func_w1c_valid;
  logic [MAX_FUNC_W-1:0] irq_func_w1c_func;
  logic [IRQ_W-1:0] irq_func_w1c_mask;
  logic irq_glb_w1c_valid;
  logic [IRQ_W-1:0] irq_glb_w1c_mask;
  logic guard_evt_valid = 1'b0;
  logic [MAX_FUNC_W-1:0] guard_evt_func = '0;
  logic guard_cap_valid = 1'b0;
  gfr_pi_cap_t guard_cap = '0;
  logic [FUNCS-1:0] irq_func;
  logic irq_global;
  gfr_evt_t intake_evt = '0;
  gfr_evt_func_t intake_evt_func = '0;
  gfr_evt_t split_evt = '0;
  gfr_evt_func_t split_evt_func = '0;
  gfr_evt_t check_evt = '0;
  gfr_evt_func_t check_evt_func = '0;
  gfr_evt_t rel_evt = '0;
  gfr_evt_func_t rel_evt_func = '0;
  gfr_evt_t eg_evt = '0;
  gfr_evt_func_t eg_evt_func = '0;
  logic desc_irq_valid = 1'b0;
  logic [MAX_FUNC_W-1:0] desc_irq_func = '0;

  // Units under test
  gfr_regs #(
      .CFG(CFG),
      .AXIL_ADDR_W(16)
  ) u_regs (
      .clk                (clk),
      .rst_n              (rst_n),
      .init_done          (init_done),
      .s_axil_awvalid     (s_axil_awvalid),
      .s_axil_awready     (s_axil_awready),
      .s_axil_awaddr      (s_axil_awaddr),
      .s_axil_wvalid      (s_axil_wvalid),
      .s_axil_wready      (s_axil_wready),
      .s_axil_wdata       (s_axil_wdata),
      .s_axil_wstrb       (s_axil_wstrb),
      .s_axil_bvalid      (s_axil_bvalid),
      .s_axil_bready      (s_axil_bready),
      .s_axil_bresp       (s_axil_bresp),
      .s_axil_arvalid     (s_axil_arvalid),
      .s_axil_arready     (s_axil_arready),
      .s_axil_araddr      (s_axil_araddr),
      .s_axil_rvalid      (s_axil_rvalid),
      .s_axil_rready      (s_axil_rready),
      .s_axil_rdata       (s_axil_rdata),
      .s_axil_rresp       (s_axil_rresp),
      .sh_func_cfg        (sh_func_cfg),
      .sh_stream_cfg      (sh_stream_cfg),
      .tick_cycles        (tick_cycles),
      .quar_time_us       (quar_time_us),
      .commit_req         (commit_req),
      .reset_req          (reset_req),
      .halt_clear         (halt_clear),
      .func_cfg           (func_cfg),
      .stream_cfg         (stream_cfg),
      .commit_pending     (commit_pending),
      .reset_busy         (reset_busy),
      .stream_halted      (stream_halted),
      .func_tags_used     (func_tags_used),
      .func_blks_used     (func_blks_used),
      .stream_blks_used   (stream_blks_used),
      .stream_credits     (stream_credits),
      .desc_cap_valid     (desc_cap_valid),
      .desc_cap           (desc_cap),
      .cpl_cap_valid      (cpl_cap_valid),
      .cpl_cap            (cpl_cap),
      .guard_cap_valid    (guard_cap_valid),
      .guard_cap          (guard_cap),
      .req_id_reject_valid(req_id_reject_valid),
      .req_id_reject_func (req_id_reject_func),
      .cnt_rd_req         (cnt_rd_req),
      .cnt_rd_index       (cnt_rd_index),
      .cnt_rd_ack         (cnt_rd_ack),
      .cnt_rd_data        (cnt_rd_data),
      .irq_func_status    (irq_func_status),
      .irq_func_enable    (irq_func_enable),
      .irq_glb_status     (irq_glb_status),
      .irq_glb_enable     (irq_glb_enable),
      .irq_func_w1c_valid (irq_func_w1c_valid),
      .irq_func_w1c_func  (irq_func_w1c_func),
      .irq_func_w1c_mask  (irq_func_w1c_mask),
      .irq_glb_w1c_valid  (irq_glb_w1c_valid),
      .irq_glb_w1c_mask   (irq_glb_w1c_mask)
  );

  gfr_stats #(
      .CFG(CFG)
  ) u_stats (
      .clk            (clk),
      .rst_n          (rst_n),
      .intake_evt     (intake_evt),
      .intake_evt_func(intake_evt_func),
      .split_evt      (split_evt),
      .split_evt_func (split_evt_func),
      .check_evt      (check_evt),
      .check_evt_func (check_evt_func),
      .rel_evt        (rel_evt),
      .rel_evt_func   (rel_evt_func),
      .eg_evt         (eg_evt),
      .eg_evt_func    (eg_evt_func),
      .guard_evt_valid(guard_evt_valid),
      .guard_evt_func (guard_evt_func),
      .cnt_rd_req     (cnt_rd_req),
      .cnt_rd_index   (cnt_rd_index),
      .cnt_rd_ack     (cnt_rd_ack),
      .cnt_rd_data    (cnt_rd_data)
  );

  gfr_irq #(
      .CFG(CFG)
  ) u_irq (
      .clk                (clk),
      .rst_n              (rst_n),
      .intake_evt         (intake_evt),
      .intake_evt_func    (intake_evt_func),
      .check_evt          (check_evt),
      .check_evt_func     (check_evt_func),
      .desc_irq_valid     (desc_irq_valid),
      .desc_irq_func      (desc_irq_func),
      .reset_done         (reset_done),
      .abort_valid        (abort_valid),
      .abort_stream       (abort_stream),
      .stream_cfg         (stream_cfg),
      .req_id_reject_valid(req_id_reject_valid),
      .req_id_reject_func (req_id_reject_func),
      .guard_evt_valid    (guard_evt_valid),
      .guard_evt_func     (guard_evt_func),
      .irq_func_status    (irq_func_status),
      .irq_func_enable    (irq_func_enable),
      .irq_glb_status     (irq_glb_status),
      .irq_glb_enable     (irq_glb_enable),
      .irq_func_w1c_valid (irq_func_w1c_valid),
      .irq_func_w1c_func  (irq_func_w1c_func),
      .irq_func_w1c_mask  (irq_func_w1c_mask),
      .irq_glb_w1c_valid  (irq_glb_w1c_valid),
      .irq_glb_w1c_mask   (irq_glb_w1c_mask),
      .irq_func           (irq_func),
      .irq_global         (irq_global)
  );

  gfr_reconfig #(
      .CFG(CFG)
  ) u_reconfig (
      .clk             (clk),
      .rst_n           (rst_n),
      .sh_func_cfg     (sh_func_cfg),
      .sh_stream_cfg   (sh_stream_cfg),
      .commit_req      (commit_req),
      .commit_pending  (commit_pending),
      .func_hold       (func_hold),
      .split_func_busy (split_func_busy),
      .issue_func_busy (split_func_busy),
      .func_cfg        (func_cfg),
      .stream_cfg      (stream_cfg),
      .reset_req       (reset_req),
      .reset_busy      (reset_busy),
      .reset_done      (reset_done),
      .func_quiesce    (func_quiesce),
      .stream_in_reset (stream_in_reset),
      .reset_evt_valid (reset_evt_valid),
      .reset_evt_func  (reset_evt_func),
      .fence_done_valid(fence_done_valid),
      .fence_done_func (fence_done_func),
      .eg_func_busy    (eg_func_busy),
      .func_free_valid (func_free_valid),
      .func_free_func  (func_free_func),
      .abort_valid     (abort_valid),
      .abort_stream    (abort_stream),
      .halt_clear      (halt_clear),
      .stream_halted   (stream_halted),
      .sweep_busy       (sweep_busy),
      .stream_reads_left(stream_reads_left),
      .stream_closing   (stream_closing),
      .split_stream_busy(split_stream_busy),
      .stream_queued    (stream_queued)
  );

  // Splitter stand-in
  // A function under steady traffic always has a read in the splitter. Once the hold is seen,
  // its reads already picked drain and busy falls after a fixed time.
  localparam int unsigned STANDIN_DRAIN = 40;
  logic [FUNCS-1:0] standin_on = '0;
  logic [FUNCS-1:0] standin_busy;
  int unsigned hold_cycles[FUNCS] = '{default: 0};

  always @(posedge clk) begin
    for (int f = 0; f < FUNCS; f++) begin
      hold_cycles[f] <= func_hold[f] ? hold_cycles[f] + 1 : 0;
    end
  end

  always_comb begin
    for (int f = 0; f < FUNCS; f++) begin
      standin_busy[f] = standin_on[f] && (hold_cycles[f] < STANDIN_DRAIN);
    end
  end

  assign split_func_busy = busy_forced | standin_busy;

  // Checks
  int unsigned errors = 0;
  int unsigned checks = 0;

  function automatic void check(bit condition, string message);
    checks++;
    if (!condition) begin
      errors++;
      if (errors <= 40) begin
        $display("ERROR at cycle %0d: %s", cycle, message);
      end
    end
  endfunction

  // Reference model of the register file
  bit [15:0] m_tick;
  bit [15:0] m_quar;
  bit [3:0] m_glb_enable;
  bit [7:0] m_glb_irq;
  bit m_fn_enable[FUNCS];
  bit [15:0] m_req_id[FUNCS];
  int unsigned m_sh_tag_quota[FUNCS];
  int unsigned m_sh_blk_quota[FUNCS];
  int unsigned m_sh_mrrs[FUNCS];
  int unsigned m_sh_weight[FUNCS];
  int unsigned m_sh_timeout[FUNCS];
  int unsigned m_live_tag_quota[FUNCS];
  int unsigned m_live_blk_quota[FUNCS];
  int unsigned m_live_mrrs[FUNCS];
  int unsigned m_live_weight[FUNCS];
  int unsigned m_live_timeout[FUNCS];
  bit [IRQ_W-1:0] m_fn_irq[FUNCS];
  bit [IRQ_W-1:0] m_fn_irq_enable[FUNCS];
  bit m_commit_pending[FUNCS];
  bit m_reset_busy[FUNCS];
  bit m_st_enable[STREAMS];
  int unsigned m_st_func[STREAMS];
  int unsigned m_sh_limit[STREAMS];
  bit m_sh_policy[STREAMS];
  int unsigned m_live_limit[STREAMS];
  bit m_live_policy[STREAMS];
  bit m_halted[STREAMS];
  bit m_clear_pending[STREAMS];
  bit m_desc_cap_held;
  bit [3:0] m_desc_cap_cause;
  bit [127:0] m_desc_cap_data;
  bit m_cpl_cap_held;
  bit [3:0] m_cpl_cap_cause;
  bit [127:0] m_cpl_cap_data;
  bit [31:0] m_count[COUNTER_BANKS][EVENTS];
  bit [31:0] m_guard_count[COUNTER_BANKS];
  bit m_guard_cap_held;
  gfr_pi_cap_t m_guard_cap;

  function automatic void model_reset();
    m_tick = 575;
    m_quar = 64000;
    m_glb_enable = 0;
    m_glb_irq = 0;
    for (int f = 0; f < FUNCS; f++) begin
      m_fn_enable[f] = 0;
      m_req_id[f] = 16'h0100 + 16'(f);
      m_sh_tag_quota[f] = TAGS;
      m_sh_blk_quota[f] = BLOCKS;
      m_sh_mrrs[f] = 2;
      m_sh_weight[f] = 1;
      m_sh_timeout[f] = 1000;
      m_live_tag_quota[f] = TAGS;
      m_live_blk_quota[f] = BLOCKS;
      m_live_mrrs[f] = 2;
      m_live_weight[f] = 1;
      m_live_timeout[f] = 1000;
      m_fn_irq[f] = 0;
      m_fn_irq_enable[f] = 0;
      m_commit_pending[f] = 0;
      m_reset_busy[f] = 0;
    end
    for (int s = 0; s < STREAMS; s++) begin
      m_st_enable[s] = 0;
      m_st_func[s] = s % FUNCS;
      m_sh_limit[s] = BLOCKS;
      m_sh_policy[s] = 0;
      m_live_limit[s] = BLOCKS;
      m_live_policy[s] = 0;
      m_halted[s] = 0;
      m_clear_pending[s] = 0;
    end
    m_desc_cap_held  = 0;
    m_desc_cap_cause = 0;
    m_desc_cap_data  = 0;
    m_cpl_cap_held   = 0;
    m_cpl_cap_cause  = 0;
    m_cpl_cap_data   = 0;
    for (int b = 0; b < COUNTER_BANKS; b++) begin
      for (int e = 0; e < EVENTS; e++) begin
        m_count[b][e] = 0;
      end
      m_guard_count[b] = 0;
    end
    m_guard_cap_held = 0;
    m_guard_cap = '0;
  endfunction

  function automatic bit [31:0] merge(bit [31:0] current, bit [31:0] data, bit [3:0] strobe);
    bit [31:0] result = current;
    for (int i = 0; i < 4; i++) begin
      if (strobe[i]) begin
        result[8*i+:8] = data[8*i+:8];
      end
    end
    return result;
  endfunction

  function automatic int unsigned clamp(bit [31:0] value, int unsigned low, int unsigned high);
    if (value < low) begin
      return low;
    end
    if (value > high) begin
      return high;
    end
    return value;
  endfunction

  // Copy a function's shadow bank and its streams' settings into the live copy
  function automatic void model_commit(int unsigned f);
    m_live_tag_quota[f] = m_sh_tag_quota[f];
    m_live_blk_quota[f] = m_sh_blk_quota[f];
    m_live_mrrs[f] = m_sh_mrrs[f];
    m_live_weight[f] = m_sh_weight[f];
    m_live_timeout[f] = m_sh_timeout[f];
    for (int s = 0; s < STREAMS; s++) begin
      if (m_st_func[s] == f) begin
        m_live_limit[s]  = m_sh_limit[s];
        m_live_policy[s] = m_sh_policy[s];
      end
    end
    m_commit_pending[f] = 0;
  endfunction

  // Expected read data, 0 for an unmapped address
  function automatic bit model_read(int unsigned address, output bit [31:0] data);
    int unsigned f;
    int unsigned s;
    int unsigned offset;
    int unsigned bank;
    data = 0;
    if (address < FN_BASE) begin
      case (address)
        REG_ID: data = 32'h4746_5242;
        REG_VERSION: data = 32'h0001_0000;
        REG_BUILD: data = {8'($clog2(TAGS)), 8'(FUNCS), 8'(STREAMS), 8'(CFG.data_bytes)};
        REG_STATUS: data = 32'(init_done);
        REG_TICK_CYCLES: data = 32'(m_tick);
        REG_QUAR_TIME_US: data = 32'(m_quar);
        REG_GLB_IRQ_STATUS: data = 32'(m_glb_irq);
        REG_GLB_IRQ_ENABLE: data = 32'(m_glb_enable);
        REG_DESC_CAP_INFO: data = {m_desc_cap_held, 27'd0, m_desc_cap_cause};
        REG_CPL_CAP_INFO: data = {m_cpl_cap_held, 27'd0, m_cpl_cap_cause};
        REG_GUARD_CAP_INFO: begin
          data = {m_guard_cap_held, 6'd0, m_guard_cap.long_interval, m_guard_cap.user, 4'd0,
                  m_guard_cap.func, 2'd0, m_guard_cap.stream};
        end
        REG_GUARD_CAP_BLOCK: data = 32'(m_guard_cap.block);
        REG_GUARD_CAP_GUARD: data = {m_guard_cap.expected, m_guard_cap.received};
        default: begin
          if (address >= REG_DESC_CAP_DATA && address < REG_DESC_CAP_DATA + 16) begin
            data = m_desc_cap_data[32*((address-REG_DESC_CAP_DATA)/4)+:32];
          end else if (address >= REG_CPL_CAP_DATA && address < REG_CPL_CAP_DATA + 16) begin
            data = m_cpl_cap_data[32*((address-REG_CPL_CAP_DATA)/4)+:32];
          end else begin
            return 0;
          end
        end
      endcase
      return 1;
    end
    if (address < FN_BASE + FN_STRIDE * FUNCS) begin
      f = (address - FN_BASE) / FN_STRIDE;
      offset = (address - FN_BASE) % FN_STRIDE;
      case (offset)
        FN_CTRL: data = {29'd0, m_reset_busy[f], m_commit_pending[f], m_fn_enable[f]};
        FN_STATUS: data = {30'd0, m_reset_busy[f], m_commit_pending[f]};
        FN_REQ_ID: data = 32'(m_req_id[f]);
        FN_TAGS_USED: data = 32'(func_tags_used[f]);
        FN_BLKS_USED: data = 32'(func_blks_used[f]);
        FN_SH_TAG_QUOTA: data = m_sh_tag_quota[f];
        FN_SH_BLK_QUOTA: data = m_sh_blk_quota[f];
        FN_SH_MRRS: data = m_sh_mrrs[f];
        FN_SH_WEIGHT: data = m_sh_weight[f];
        FN_SH_TIMEOUT_US: data = m_sh_timeout[f];
        FN_IRQ_STATUS: data = 32'(m_fn_irq[f]);
        FN_IRQ_ENABLE: data = 32'(m_fn_irq_enable[f]);
        FN_LIVE_TAG_QUOTA: data = m_live_tag_quota[f];
        FN_LIVE_BLK_QUOTA: data = m_live_blk_quota[f];
        FN_LIVE_MRRS: data = m_live_mrrs[f];
        FN_LIVE_WEIGHT: data = m_live_weight[f];
        FN_LIVE_TIMEOUT_US: data = m_live_timeout[f];
        default: return 0;
      endcase
      return 1;
    end
    if (address >= GUARD_CNT_BASE && address < GUARD_CNT_BASE + 4 * COUNTER_BANKS) begin
      bank = (address - GUARD_CNT_BASE) / 4;
      if (bank < FUNCS || bank == CNT_TOTAL_BANK) begin
        data = m_guard_count[bank];
        return 1;
      end
      return 0;
    end
    if (address >= CNT_BASE && address < CNT_BASE + CNT_STRIDE * COUNTER_BANKS) begin
      bank = (address - CNT_BASE) / CNT_STRIDE;
      if (bank < FUNCS || bank == CNT_TOTAL_BANK) begin
        data = m_count[bank][((address-CNT_BASE)%CNT_STRIDE)/4];
        return 1;
      end
      return 0;
    end
    if (address >= ST_BASE && address < ST_BASE + ST_STRIDE * STREAMS) begin
      s = (address - ST_BASE) / ST_STRIDE;
      offset = (address - ST_BASE) % ST_STRIDE;
      case (offset)
        ST_CTRL: data = 32'(m_st_enable[s]);
        ST_FUNC: data = m_st_func[s];
        ST_SH_LIMIT: data = m_sh_limit[s];
        ST_SH_POLICY: data = 32'(m_sh_policy[s]);
        ST_LIVE_LIMIT: data = m_live_limit[s];
        ST_LIVE_POLICY: data = 32'(m_live_policy[s]);
        ST_STATUS: data = (32'(stream_blks_used[s]) << 16) | 32'(m_halted[s]);
        default: data = 32'(stream_credits[s]);
      endcase
      return 1;
    end
    return 0;
  endfunction

  // Apply a write, returns 0 for an unmapped address
  function automatic bit model_write(int unsigned address, bit [31:0] data, bit [3:0] strobe);
    bit [31:0] scratch;
    int unsigned f;
    int unsigned s;
    int unsigned offset;
    bit mapped = model_read(address, scratch);
    if (!mapped) begin
      return 0;
    end
    if (address < FN_BASE) begin
      case (address)
        REG_TICK_CYCLES: m_tick = 16'(merge(32'(m_tick), data, strobe));
        REG_QUAR_TIME_US: m_quar = 16'(merge(32'(m_quar), data, strobe));
        REG_GLB_IRQ_STATUS: if (strobe[0]) m_glb_irq &= ~data[7:0];
        REG_GLB_IRQ_ENABLE: if (strobe[0]) m_glb_enable = data[3:0];
        REG_DESC_CAP_INFO: if (strobe[3] && data[31]) m_desc_cap_held = 0;
        REG_CPL_CAP_INFO: if (strobe[3] && data[31]) m_cpl_cap_held = 0;
        REG_GUARD_CAP_INFO: if (strobe[3] && data[31]) m_guard_cap_held = 0;
        default: ;
      endcase
    end else if (address < CNT_BASE) begin
      f = (address - FN_BASE) / FN_STRIDE;
      offset = (address - FN_BASE) % FN_STRIDE;
      case (offset)
        FN_CTRL: begin
          if (strobe[0]) begin
            if (!m_reset_busy[f]) begin
              m_fn_enable[f] = data[0] && !data[2];
            end
            if (data[1]) begin
              m_commit_pending[f] = 1;
              if (!split_func_busy[f]) begin
                model_commit(f);
              end
            end
            if (data[2] && !m_reset_busy[f]) begin
              m_reset_busy[f] = 1;
              m_fn_enable[f]  = 0;
              for (int i = 0; i < STREAMS; i++) begin
                if (m_st_func[i] == f) begin
                  m_st_enable[i] = 0;
                end
              end
            end
          end
        end
        FN_REQ_ID: begin
          if (!m_fn_enable[f] && func_tags_used[f] == 0) begin
            m_req_id[f] = 16'(merge(32'(m_req_id[f]), data, strobe));
          end else begin
            m_fn_irq[f][7] = 1;
          end
        end
        FN_SH_TAG_QUOTA: m_sh_tag_quota[f] = clamp(merge(m_sh_tag_quota[f], data, strobe), 1, TAGS);
        FN_SH_BLK_QUOTA:
        m_sh_blk_quota[f] = clamp(merge(m_sh_blk_quota[f], data, strobe), 1, BLOCKS);
        FN_SH_MRRS: m_sh_mrrs[f] = clamp(merge(m_sh_mrrs[f], data, strobe), 0, MRRS_LARGEST);
        FN_SH_WEIGHT: m_sh_weight[f] = clamp(merge(m_sh_weight[f], data, strobe), 1, 255);
        FN_SH_TIMEOUT_US: m_sh_timeout[f] = clamp(merge(m_sh_timeout[f], data, strobe), 10, 64000);
        FN_IRQ_STATUS: begin
          if (strobe[0]) m_fn_irq[f][7:0] &= ~data[7:0];
          if (strobe[1]) m_fn_irq[f][IRQ_W-1:8] &= ~data[IRQ_W-1:8];
        end
        FN_IRQ_ENABLE: begin
          if (strobe[0]) m_fn_irq_enable[f][7:0] = data[7:0];
          if (strobe[1]) m_fn_irq_enable[f][IRQ_W-1:8] = data[IRQ_W-1:8];
        end
        default: ;
      endcase
    end else if (address >= ST_BASE) begin
      s = (address - ST_BASE) / ST_STRIDE;
      offset = (address - ST_BASE) % ST_STRIDE;
      case (offset)
        ST_CTRL: begin
          if (strobe[0]) begin
            if (!m_reset_busy[m_st_func[s]]) begin
              m_st_enable[s] = data[0];
            end
            if (data[1] && m_halted[s]) begin
              m_clear_pending[s] = 1;
            end
          end
        end
        ST_FUNC: begin
          scratch = merge(m_st_func[s], data, strobe);
          if (!m_st_enable[s] && scratch < FUNCS && !m_reset_busy[m_st_func[s]] &&
              !m_reset_busy[scratch]) begin
            m_st_func[s] = scratch;
          end
        end
        ST_SH_LIMIT: m_sh_limit[s] = clamp(merge(m_sh_limit[s], data, strobe), 1, BLOCKS);
        ST_SH_POLICY: m_sh_policy[s] = clamp(merge(m_sh_policy[s], data, strobe), 0, 1) != 0;
        default: ;
      endcase
    end
    return 1;
  endfunction

  // Event stimulus for one cycle
  typedef struct {
    gfr_evt_t evt[SOURCES];
    gfr_evt_func_t func[SOURCES];
    bit desc_irq;
    bit [3:0] desc_irq_func;
    bit abort;
    bit [5:0] abort_stream;
    bit desc_cap;
    gfr_capture_t desc_cap_value;
    bit cpl_cap;
    gfr_capture_t cpl_cap_value;
    bit fence;
    bit [3:0] fence_func;
    bit guard;
    bit [3:0] guard_func;
    bit guard_cap;
    gfr_pi_cap_t guard_cap_value;
  } stimulus_t;

  stimulus_t directed[$];
  bit random_events = 0;
  int unsigned random_density = 50;
  bit collide_func = 0;
  bit collide_glb = 0;
  int unsigned collide_function = 0;
  int unsigned collisions = 0;
  bit hold_event = 0;
  int unsigned hold_source = SRC_RELEASE;
  int unsigned hold_index = 14;
  int unsigned hold_func = 0;

  function automatic stimulus_t empty_stimulus();
    stimulus_t result;
    for (int i = 0; i < SOURCES; i++) begin
      result.evt[i]  = '0;
      result.func[i] = '0;
    end
    result.desc_irq = 0;
    result.desc_irq_func = 0;
    result.abort = 0;
    result.abort_stream = 0;
    result.desc_cap = 0;
    result.desc_cap_value = '0;
    result.cpl_cap = 0;
    result.cpl_cap_value = '0;
    result.fence = 0;
    result.fence_func = 0;
    result.guard = 0;
    result.guard_func = 0;
    result.guard_cap = 0;
    result.guard_cap_value = '0;
    return result;
  endfunction

  function automatic stimulus_t random_stimulus(int unsigned density);
    stimulus_t result = empty_stimulus();
    for (int i = 0; i < SOURCES; i++) begin
      for (int e = 0; e < EVENTS; e++) begin
        result.evt[i][e]  = $urandom_range(99) < density;
        result.func[i][e] = 4'($urandom);
      end
    end
    result.desc_irq = $urandom_range(3) == 0;
    result.desc_irq_func = 4'($urandom_range(FUNCS - 1));
    result.abort = $urandom_range(15) == 0;
    result.abort_stream = 6'($urandom_range(STREAMS - 1));
    result.desc_cap = $urandom_range(7) == 0;
    result.desc_cap_value = {4'($urandom), $urandom, $urandom, $urandom, $urandom};
    result.cpl_cap = $urandom_range(7) == 0;
    result.cpl_cap_value = {4'($urandom), $urandom, $urandom, $urandom, $urandom};
    result.guard = $urandom_range(99) < density;
    result.guard_func = 4'($urandom);
    result.guard_cap = $urandom_range(7) == 0;
    result.guard_cap_value = {$urandom, $urandom};
    return result;
  endfunction

  // Record the effect of one cycle of events in the model
  function automatic void model_events(stimulus_t stimulus);
    int unsigned f;
    for (int e = 0; e < EVENTS; e++) begin
      if (stimulus.evt[owner(e)][e]) begin
        f = stimulus.func[owner(e)][e];
        m_count[CNT_TOTAL_BANK][e]++;
        if (f < FUNCS && e != EVT_DESC_MALFORMED && e != EVT_CPL_UNEXPECTED) begin
          m_count[f][e]++;
        end
        if (f < FUNCS) begin
          case (e)
            EVT_CPL_UR: m_fn_irq[f][FIRQ_UR] = 1;
            EVT_CPL_CA: m_fn_irq[f][FIRQ_CA] = 1;
            EVT_CPL_POISONED: m_fn_irq[f][FIRQ_POISON] = 1;
            EVT_READ_TIMEOUT: m_fn_irq[f][FIRQ_TIMEOUT] = 1;
            default: ;
          endcase
        end
        case (e)
          EVT_CPL_UNEXPECTED: m_glb_irq[GIRQ_UNEXPECTED] = 1;
          EVT_CPL_WRONG_REQ: m_glb_irq[GIRQ_WRONG_REQ] = 1;
          EVT_CPL_MISSIZED: m_glb_irq[GIRQ_MISSIZED] = 1;
          EVT_DESC_MALFORMED: m_glb_irq[GIRQ_MALFORMED] = 1;
          default: ;
        endcase
      end
    end
    if (stimulus.desc_irq) begin
      m_fn_irq[stimulus.desc_irq_func][FIRQ_DESC_DONE] = 1;
    end
    if (stimulus.abort) begin
      m_halted[stimulus.abort_stream] = 1;
      m_clear_pending[stimulus.abort_stream] = 0;
      m_fn_irq[m_st_func[stimulus.abort_stream]][FIRQ_HALTED] = 1;
    end
    if (stimulus.desc_cap && !m_desc_cap_held) begin
      m_desc_cap_held  = 1;
      m_desc_cap_cause = stimulus.desc_cap_value.cause;
      m_desc_cap_data  = stimulus.desc_cap_value.data;
    end
    if (stimulus.cpl_cap && !m_cpl_cap_held) begin
      m_cpl_cap_held  = 1;
      m_cpl_cap_cause = stimulus.cpl_cap_value.cause;
      m_cpl_cap_data  = stimulus.cpl_cap_value.data;
    end
    if (stimulus.guard) begin
      m_guard_count[CNT_TOTAL_BANK]++;
      if (stimulus.guard_func < FUNCS) begin
        m_guard_count[stimulus.guard_func]++;
        m_fn_irq[stimulus.guard_func][FIRQ_GUARD] = 1;
      end
    end
    if (stimulus.guard_cap && !m_guard_cap_held) begin
      m_guard_cap_held = 1;
      m_guard_cap = stimulus.guard_cap_value;
    end
  endfunction

  // Drive the event inputs, one cycle at a time
  // The collider fires an event in the cycle that carries a W1C of the same bit.
  bit fence_seen[FUNCS];

  always @(negedge clk) begin
    stimulus_t now;
    if (directed.size() != 0) begin
      now = directed.pop_front();
    end else if (random_events) begin
      now = random_stimulus(random_density);
    end else begin
      now = empty_stimulus();
    end
    if (hold_event) begin
      now.evt[hold_source][hold_index]  = 1'b1;
      now.func[hold_source][hold_index] = 4'(hold_func);
    end
    if (collide_func && irq_func_w1c_valid && 32'(irq_func_w1c_func) == collide_function) begin
      now.evt[SRC_CHECK][EVT_CPL_UR] = 1'b1;
      now.func[SRC_CHECK][EVT_CPL_UR] = 4'(collide_function);
      collide_func = 0;
      collisions++;
    end
    if (collide_glb && irq_glb_w1c_valid) begin
      now.evt[SRC_CHECK][EVT_CPL_UNEXPECTED] = 1'b1;
      collide_glb = 0;
      collisions++;
    end
    if (!rst_n) begin
      now = empty_stimulus();
    end

    intake_evt = now.evt[SRC_INTAKE];
    intake_evt_func = now.func[SRC_INTAKE];
    split_evt = now.evt[SRC_SPLIT];
    split_evt_func = now.func[SRC_SPLIT];
    check_evt = now.evt[SRC_CHECK];
    check_evt_func = now.func[SRC_CHECK];
    rel_evt = now.evt[SRC_RELEASE];
    rel_evt_func = now.func[SRC_RELEASE];
    eg_evt = now.evt[SRC_EGRESS];
    eg_evt_func = now.func[SRC_EGRESS];
    desc_irq_valid = now.desc_irq;
    desc_irq_func = now.desc_irq_func;
    abort_valid = now.abort;
    abort_stream = now.abort_stream;
    desc_cap_valid = now.desc_cap;
    desc_cap = now.desc_cap_value;
    cpl_cap_valid = now.cpl_cap;
    cpl_cap = now.cpl_cap_value;
    fence_done_valid = now.fence;
    fence_done_func = now.fence_func;
    guard_evt_valid = now.guard;
    guard_evt_func = now.guard_func;
    guard_cap_valid = now.guard_cap;
    guard_cap = now.guard_cap_value;
    if (now.fence && now.fence_func < FUNCS) begin
      fence_seen[now.fence_func] = 1;
    end
    if (rst_n) begin
      model_events(now);
    end
  end

  // Watch the reset messages, sampled at the clock edge
  int unsigned reset_evt_seen[FUNCS];
  int unsigned func_free_seen[FUNCS];
  int unsigned reset_done_seen[FUNCS];
  longint unsigned reset_evt_cycle[FUNCS];
  longint unsigned func_free_cycle[FUNCS];
  longint unsigned reset_done_cycle[FUNCS];
  longint unsigned fence_cycle[FUNCS];

  always @(posedge clk) begin
    if (rst_n) begin
      if (fence_done_valid && fence_done_func < FUNCS) begin
        fence_cycle[fence_done_func] = cycle;
      end
      if (reset_evt_valid) begin
        reset_evt_seen[reset_evt_func]++;
        reset_evt_cycle[reset_evt_func] = cycle;
        check(func_quiesce[reset_evt_func], "reset event without quiesce");
      end
      if (func_free_valid) begin
        func_free_seen[func_free_func]++;
        func_free_cycle[func_free_func] = cycle;
        check(!eg_func_busy[func_free_func], "function freed while the egress is busy");
        check(!split_func_busy[func_free_func], "function freed while the splitter holds its reads");
        check(!sweep_busy[func_free_func], "function freed while its sweep is busy");
        check(fence_seen[func_free_func], "function freed before its fence");
        for (int s = 0; s < STREAMS; s++) begin
          if (m_st_func[s] == func_free_func) begin
            m_halted[s] = 0;
            m_clear_pending[s] = 0;
          end
        end
      end

      // A halt clear acts once the stream has no old read left
      for (int s = 0; s < STREAMS; s++) begin
        if (m_clear_pending[s] && !stream_reads_left[s] && !split_stream_busy[s] &&
            !stream_queued[s]) begin
          m_halted[s] = 0;
          m_clear_pending[s] = 0;
        end
      end
      for (int f = 0; f < FUNCS; f++) begin
        if (reset_done[f]) begin
          reset_done_seen[f]++;
          reset_done_cycle[f] = cycle;
          m_reset_busy[f] = 0;
          m_fn_irq[f][FIRQ_RESET_DONE] = 1;
        end
      end
    end
  end

  // AXI4-Lite driver, every call starts and ends at a falling edge
  // Ready is sampled just after the edge, once every process has driven its inputs.
  bit no_delay = 0;

  task automatic send_address(input bit is_read, input bit [15:0] address);
    bit accepted;
    repeat (no_delay ? 0 : $urandom_range(2)) @(negedge clk);
    if (is_read) begin
      s_axil_arvalid = 1'b1;
      s_axil_araddr  = address;
    end else begin
      s_axil_awvalid = 1'b1;
      s_axil_awaddr  = address;
    end
    do begin
      #1;
      accepted = is_read ? s_axil_arready : s_axil_awready;
      @(negedge clk);
    end while (!accepted);
    if (is_read) begin
      s_axil_arvalid = 1'b0;
      s_axil_araddr  = 16'($urandom);
    end else begin
      s_axil_awvalid = 1'b0;
      s_axil_awaddr  = 16'($urandom);
    end
  endtask

  task automatic send_data(input bit [31:0] data, input bit [3:0] strobe);
    bit accepted;
    repeat ($urandom_range(2)) @(negedge clk);
    s_axil_wvalid = 1'b1;
    s_axil_wdata  = data;
    s_axil_wstrb  = strobe;
    do begin
      #1;
      accepted = s_axil_wready;
      @(negedge clk);
    end while (!accepted);
    s_axil_wvalid = 1'b0;
    s_axil_wdata  = $urandom;
  endtask

  task automatic axi_write(input int unsigned address, input bit [31:0] data,
                           input bit [3:0] strobe, output bit [1:0] response);
    bit done;
    fork
      send_address(0, 16'(address));
      send_data(data, strobe);
    join
    do begin
      s_axil_bready = $urandom_range(3) != 0;
      done = s_axil_bvalid && s_axil_bready;
      response = s_axil_bresp;
      @(negedge clk);
    end while (!done);
    s_axil_bready = 1'b0;
  endtask

  task automatic axi_read(input int unsigned address, output bit [31:0] data,
                          output bit [1:0] response);
    bit done;
    send_address(1, 16'(address));
    do begin
      s_axil_rready = $urandom_range(3) != 0;
      done = s_axil_rvalid && s_axil_rready;
      data = s_axil_rdata;
      response = s_axil_rresp;
      @(negedge clk);
    end while (!done);
    s_axil_rready = 1'b0;
  endtask

  // Write through the model and check the response
  task automatic do_write(input int unsigned address, input bit [31:0] data,
                          input bit [3:0] strobe);
    bit [1:0] response;
    bit mapped = model_write(address, data, strobe);
    axi_write(address, data, strobe, response);
    check(response == (mapped ? OKAY : SLVERR), $sformatf(
          "write 0x%04x response %0d, expected %0d", address, response, mapped ? OKAY : SLVERR));
  endtask

  // Read and compare with the model
  task automatic do_read_check(input int unsigned address);
    bit [31:0] data;
    bit [31:0] expected;
    bit [1:0] response;
    bit mapped;
    axi_read(address, data, response);
    mapped = model_read(address, expected);
    check(response == (mapped ? OKAY : SLVERR), $sformatf(
          "read 0x%04x response %0d, expected %0d", address, response, mapped ? OKAY : SLVERR));
    check(data == expected, $sformatf(
          "read 0x%04x returned 0x%08x, expected 0x%08x", address, data, expected));
  endtask

  task automatic do_read_value(input int unsigned address, output bit [31:0] data);
    bit [1:0] response;
    axi_read(address, data, response);
    check(response == OKAY, $sformatf("read 0x%04x refused", address));
  endtask

  task automatic idle(input int unsigned cycles);
    repeat (cycles) @(negedge clk);
  endtask

  // Every mapped address of the build
  int unsigned mapped_addresses[$];

  function automatic void list_addresses();
    bit [31:0] scratch;
    mapped_addresses.delete();
    for (int unsigned a = 0; a < 'h10000; a += 4) begin
      if (model_read(a, scratch)) begin
        mapped_addresses.push_back(a);
      end
    end
  endfunction

  task automatic do_check_all_registers();
    foreach (mapped_addresses[i]) begin
      do_read_check(mapped_addresses[i]);
    end
  endtask

  // Compare the settings outputs and the interrupt lines with the model
  task automatic do_check_outputs();
    idle(4);
    check(tick_cycles == m_tick, "tick_cycles output");
    check(quar_time_us == m_quar, "quar_time_us output");
    for (int f = 0; f < FUNCS; f++) begin
      check(sh_func_cfg[f].enable == m_fn_enable[f], $sformatf("shadow enable of function %0d", f));
      check(func_cfg[f].enable == m_fn_enable[f], $sformatf("live enable of function %0d", f));
      check(func_cfg[f].req_id == m_req_id[f], $sformatf("live requester ID of function %0d", f));
      check(
          sh_func_cfg[f].tag_quota == m_sh_tag_quota[f] &&
                sh_func_cfg[f].blk_quota == m_sh_blk_quota[f] &&
                sh_func_cfg[f].mrrs == m_sh_mrrs[f] && sh_func_cfg[f].weight == m_sh_weight[f] &&
                sh_func_cfg[f].timeout_us == m_sh_timeout[f],
          $sformatf("shadow bank of function %0d", f));
      check(
          func_cfg[f].tag_quota == m_live_tag_quota[f] &&
                func_cfg[f].blk_quota == m_live_blk_quota[f] &&
                func_cfg[f].mrrs == m_live_mrrs[f] && func_cfg[f].weight == m_live_weight[f] &&
                func_cfg[f].timeout_us == m_live_timeout[f],
          $sformatf("live bank of function %0d", f));
      check(irq_func[f] == |(m_fn_irq[f] & m_fn_irq_enable[f]), $sformatf(
            "interrupt line of function %0d", f));
      check(func_quiesce[f] == m_reset_busy[f], $sformatf("quiesce of function %0d", f));
    end
    for (int s = 0; s < STREAMS; s++) begin
      check(
          stream_cfg[s].enable == (m_st_enable[s] && !stream_closing[s]) &&
                stream_cfg[s].func == m_st_func[s] &&
                stream_cfg[s].blk_limit == m_live_limit[s] &&
                stream_cfg[s].policy == m_live_policy[s],
          $sformatf("live settings of stream %0d", s));
      check(
          sh_stream_cfg[s].blk_limit == m_sh_limit[s] && sh_stream_cfg[s].policy == m_sh_policy[s],
          $sformatf("shadow settings of stream %0d", s));
      check(stream_in_reset[s] == m_reset_busy[m_st_func[s]], $sformatf("stream %0d in reset", s));
      check(stream_halted[s] == m_halted[s], $sformatf("halt of stream %0d", s));
    end
    check(irq_global == |(m_glb_irq &{4'd0, m_glb_enable}), "global interrupt line");
  endtask

  // Register accesses and output checks run in one process
  // Every test step goes through this queue, so each access and check is elaborated once.
  typedef enum {
    STEP_WRITE,
    STEP_READ_CHECK,
    STEP_READ_VALUE,
    STEP_CHECK_ALL,
    STEP_CHECK_OUTPUTS
  } step_e;

  typedef struct {
    step_e kind;
    int unsigned address;
    bit [31:0] data;
    bit [3:0] strobe;
  } step_t;

  step_t steps[$];
  int unsigned steps_issued = 0;
  int unsigned steps_done = 0;
  bit [31:0] step_data;

  initial begin
    step_t step;
    forever begin
      @(negedge clk);
      while (steps.size() != 0) begin
        step = steps.pop_front();
        case (step.kind)
          STEP_WRITE: do_write(step.address, step.data, step.strobe);
          STEP_READ_CHECK: do_read_check(step.address);
          STEP_READ_VALUE: do_read_value(step.address, step_data);
          STEP_CHECK_ALL: do_check_all_registers();
          default: do_check_outputs();
        endcase
        steps_done++;
      end
    end
  end

  task automatic run_step(input step_e kind, input int unsigned address, input bit [31:0] data,
                          input bit [3:0] strobe);
    steps.push_back('{kind, address, data, strobe});
    steps_issued++;
    wait (steps_done == steps_issued);
  endtask

  task automatic write_reg(input int unsigned address, input bit [31:0] data,
                           input bit [3:0] strobe = 4'hF);
    run_step(STEP_WRITE, address, data, strobe);
  endtask

  task automatic read_check(input int unsigned address);
    run_step(STEP_READ_CHECK, address, 0, 0);
  endtask

  task automatic read_value(input int unsigned address, output bit [31:0] data);
    run_step(STEP_READ_VALUE, address, 0, 0);
    data = step_data;
  endtask

  task automatic check_all_registers();
    run_step(STEP_CHECK_ALL, 0, 0, 0);
  endtask

  task automatic check_outputs();
    run_step(STEP_CHECK_OUTPUTS, 0, 0, 0);
  endtask

  // Fill the live inputs with fresh values
  task automatic randomize_inputs();
    for (int f = 0; f < FUNCS; f++) begin
      func_tags_used[f] = ($urandom_range(2) == 0) ? QUOTA_W'($urandom_range(TAGS)) : '0;
      func_blks_used[f] = QUOTA_W'($urandom_range(BLOCKS));
    end
    for (int s = 0; s < STREAMS; s++) begin
      stream_blks_used[s] = QUOTA_W'($urandom_range(BLOCKS));
      stream_credits[s]   = CREDIT_W'($urandom);
    end
  endtask

  task automatic apply_reset();
    rst_n = 1'b0;
    init_done = 1'b0;
    model_reset();
    for (int f = 0; f < FUNCS; f++) begin
      fence_seen[f] = 0;
    end
    idle(3);
    rst_n = 1'b1;
  endtask

  // Tests
  task automatic test_reset_values();
    $display("tb_regs: reset values of %0d registers", mapped_addresses.size());
    check_all_registers();
    check_outputs();
  endtask

  task automatic test_unmapped();
    int unsigned addresses[$];
    $display("tb_regs: unmapped addresses");
    addresses = '{
        'h0034,
        'h0038,
        'h003C,
        'h0054,
        'h007C,
        'h0080,
        'h0FFC,
        'h1044,
        'h107C,
        'h1800,
        'h1FFC,
        'h2440,
        'h2800,
        'h3000,
        'h3FFC,
        'h4800,
        'h5000,
        'h8000,
        'hFFFC
    };
    if (FUNCS < 16) begin
      addresses.push_back(fn_reg(FUNCS, FN_CTRL));
      addresses.push_back(fn_reg(15, FN_LIVE_TIMEOUT_US));
      addresses.push_back(cnt_reg(FUNCS, 0));
      addresses.push_back(cnt_reg(15, 15));
    end
    if (STREAMS < 64) begin
      addresses.push_back(st_reg(STREAMS, ST_CTRL));
      addresses.push_back(st_reg(63, ST_CREDITS));
    end
    addresses.push_back(cnt_reg(17, 0));
    foreach (addresses[i]) begin
      read_check(addresses[i]);
      write_reg(addresses[i], $urandom, 4'hF);
    end
    check_all_registers();
  endtask

  task automatic test_random_access(input int unsigned count);
    int unsigned address;
    bit [31:0] data;
    bit [3:0] strobe;
    $display("tb_regs: %0d random accesses", count);
    for (int i = 0; i < count; i++) begin
      if (i % 50 == 0) begin
        randomize_inputs();
      end
      if ($urandom_range(9) == 0) begin
        address = 4 * $urandom_range('h3FFF);
      end else begin
        address = mapped_addresses[$urandom_range(mapped_addresses.size()-1)];
      end
      case ($urandom_range(
          5
      ))
        0: data = 0;
        1: data = $urandom_range(3);
        2: data = $urandom_range(BLOCKS + 2);
        3: data = $urandom_range(70000);
        4: data = $urandom | 32'h8000_0000;
        default: data = $urandom;
      endcase
      strobe = ($urandom_range(2) == 0) ? 4'($urandom) : 4'hF;
      // Commit and reset have their own tests
      if (address >= FN_BASE && address < CNT_BASE && (address - FN_BASE) % FN_STRIDE == FN_CTRL)
      begin
        data[2:1] = 2'b00;
      end
      if ($urandom_range(1) == 0) begin
        write_reg(address, data, strobe);
        if ($urandom_range(1) == 0) begin
          read_check(address);
        end
      end else begin
        read_check(address);
      end
    end
    check_outputs();
  endtask

  task automatic test_req_id();
    int unsigned f = FUNCS - 1;
    $display("tb_regs: requester ID write rule");
    func_tags_used[f] = '0;
    write_reg(fn_reg(f, FN_IRQ_STATUS), 32'hFF);
    write_reg(fn_reg(f, FN_CTRL), 1);
    write_reg(fn_reg(f, FN_REQ_ID), 32'h1234);
    read_check(fn_reg(f, FN_REQ_ID));
    read_check(fn_reg(f, FN_IRQ_STATUS));
    check(m_fn_irq[f][FIRQ_REQ_ID_REJECT], "refusal while enabled sets its interrupt bit");

    write_reg(fn_reg(f, FN_IRQ_STATUS), 32'hFF);
    write_reg(fn_reg(f, FN_CTRL), 0);
    func_tags_used[f] = QUOTA_W'(1);
    write_reg(fn_reg(f, FN_REQ_ID), 32'h2345);
    read_check(fn_reg(f, FN_REQ_ID));
    read_check(fn_reg(f, FN_IRQ_STATUS));
    check(m_req_id[f] != 16'h2345, "requester ID taken while tags are in use");

    write_reg(fn_reg(f, FN_IRQ_STATUS), 32'hFF);
    func_tags_used[f] = '0;
    write_reg(fn_reg(f, FN_REQ_ID), 32'h3456);
    read_check(fn_reg(f, FN_REQ_ID));
    read_check(fn_reg(f, FN_IRQ_STATUS));
    check(m_req_id[f] == 16'h3456 && m_fn_irq[f] == 0, "requester ID accepted when idle");
    check_outputs();
  endtask

  task automatic test_clamps();
    int unsigned f = 0;
    int unsigned s = STREAMS - 1;
    bit [31:0] policy_writes[4] = '{32'h2, 32'h3, 32'h100, 32'hFFFF_FFFE};
    bit [31:0] value;
    $display("tb_regs: clamping");
    write_reg(fn_reg(f, FN_SH_TAG_QUOTA), 0);
    read_check(fn_reg(f, FN_SH_TAG_QUOTA));
    write_reg(fn_reg(f, FN_SH_TAG_QUOTA), TAGS + 1);
    read_check(fn_reg(f, FN_SH_TAG_QUOTA));
    write_reg(fn_reg(f, FN_SH_BLK_QUOTA), 32'hFFFF_FFFF);
    read_check(fn_reg(f, FN_SH_BLK_QUOTA));
    write_reg(fn_reg(f, FN_SH_MRRS), 7);
    read_check(fn_reg(f, FN_SH_MRRS));
    write_reg(fn_reg(f, FN_SH_WEIGHT), 0);
    read_check(fn_reg(f, FN_SH_WEIGHT));
    write_reg(fn_reg(f, FN_SH_WEIGHT), 256);
    read_check(fn_reg(f, FN_SH_WEIGHT));
    write_reg(fn_reg(f, FN_SH_TIMEOUT_US), 9);
    read_check(fn_reg(f, FN_SH_TIMEOUT_US));
    write_reg(fn_reg(f, FN_SH_TIMEOUT_US), 64001);
    read_check(fn_reg(f, FN_SH_TIMEOUT_US));
    write_reg(fn_reg(f, FN_SH_TIMEOUT_US), 32'h0001_0000, 4'b0100);
    read_check(fn_reg(f, FN_SH_TIMEOUT_US));
    write_reg(st_reg(s, ST_SH_LIMIT), 0);
    read_check(st_reg(s, ST_SH_LIMIT));
    write_reg(st_reg(s, ST_SH_LIMIT), BLOCKS + 5);
    read_check(st_reg(s, ST_SH_LIMIT));
    check(m_sh_timeout[f] == 64000 && m_sh_weight[f] == 255 && m_sh_limit[s] == BLOCKS,
          "clamped values in the model");

    // Any policy above 1 is clamped to abort, whatever its bit 0
    foreach (policy_writes[i]) begin
      write_reg(st_reg(s, ST_SH_POLICY), 0);
      write_reg(st_reg(s, ST_SH_POLICY), policy_writes[i]);
      read_value(st_reg(s, ST_SH_POLICY), value);
      check(value == 1, $sformatf("policy write of 0x%08x read back as %0d, expected 1",
                                  policy_writes[i], value));
      check(sh_stream_cfg[s].policy == POLICY_ABORT, $sformatf(
            "policy write of 0x%08x gives shadow policy %0d", policy_writes[i],
            sh_stream_cfg[s].policy));
    end
    write_reg(st_reg(s, ST_SH_POLICY), 32'h0000_0100, 4'b0001);
    read_check(st_reg(s, ST_SH_POLICY));
    write_reg(st_reg(s, ST_SH_POLICY), 32'h0000_0100, 4'b0010);
    read_check(st_reg(s, ST_SH_POLICY));
    write_reg(st_reg(s, ST_SH_POLICY), 0);
    read_check(st_reg(s, ST_SH_POLICY));
  endtask

  task automatic test_commit();
    int unsigned busy_func = 0;
    int unsigned free_func = 1;
    bit [31:0] value;
    $display("tb_regs: commit waits for its own function only");
    for (int f = 0; f < FUNCS; f++) begin
      write_reg(fn_reg(f, FN_SH_TAG_QUOTA), 1 + $urandom_range(TAGS - 1));
      write_reg(fn_reg(f, FN_SH_BLK_QUOTA), 1 + $urandom_range(BLOCKS - 1));
      write_reg(fn_reg(f, FN_SH_MRRS), $urandom_range(MRRS_LARGEST));
      write_reg(fn_reg(f, FN_SH_WEIGHT), 1 + $urandom_range(254));
      write_reg(fn_reg(f, FN_SH_TIMEOUT_US), 10 + $urandom_range(60000));
    end
    for (int s = 0; s < STREAMS; s++) begin
      write_reg(st_reg(s, ST_SH_LIMIT), 1 + $urandom_range(BLOCKS - 1));
      write_reg(st_reg(s, ST_SH_POLICY), $urandom_range(1));
    end

    // Hold the splitter busy for one function and commit two
    busy_forced[busy_func] = 1'b1;
    write_reg(fn_reg(busy_func, FN_CTRL), 32'h2);
    write_reg(fn_reg(free_func, FN_CTRL), 32'h2);
    idle(30);
    check_outputs();
    read_check(fn_reg(busy_func, FN_STATUS));
    read_check(fn_reg(busy_func, FN_LIVE_TIMEOUT_US));
    read_check(fn_reg(free_func, FN_STATUS));
    read_check(fn_reg(free_func, FN_LIVE_TIMEOUT_US));
    read_value(fn_reg(busy_func, FN_STATUS), value);
    check(value[0], "commit pending while the splitter is busy");
    for (int f = 2; f < FUNCS; f++) begin
      read_check(fn_reg(f, FN_LIVE_TAG_QUOTA));
      check(m_live_tag_quota[f] == TAGS, "uncommitted function changed");
    end
    for (int s = 0; s < STREAMS; s++) begin
      read_check(st_reg(s, ST_LIVE_LIMIT));
      read_check(st_reg(s, ST_LIVE_POLICY));
    end

    // A shadow write while pending is taken by the late commit
    write_reg(fn_reg(busy_func, FN_SH_WEIGHT), 77);
    busy_forced[busy_func] = 1'b0;
    model_commit(busy_func);
    idle(3);
    check_outputs();
    for (int w = 0; w < FN_WORDS; w++) begin
      read_check(fn_reg(busy_func, 4 * w));
    end
    for (int s = 0; s < STREAMS; s++) begin
      read_check(st_reg(s, ST_LIVE_LIMIT));
    end

    // Busy flickering, commit lands in the first idle cycle
    busy_forced[free_func] = 1'b1;
    write_reg(fn_reg(free_func, FN_SH_MRRS), 0);
    write_reg(fn_reg(free_func, FN_CTRL), 32'h2);
    for (int i = 0; i < 20; i++) begin
      check(func_cfg[free_func].mrrs == m_live_mrrs[free_func], "live MRRS moved while busy");
      idle(1);
    end
    busy_forced[free_func] = 1'b0;
    @(negedge clk);
    busy_forced[free_func] = 1'b1;
    model_commit(free_func);
    idle(4);
    busy_forced[free_func] = 1'b0;
    check_outputs();
    read_check(fn_reg(free_func, FN_STATUS));
  endtask

  // Shadowed fields only, because enable and requester ID pass straight through
  function automatic bit same_bank(gfr_func_cfg_t a, gfr_func_cfg_t b);
    return (a.tag_quota == b.tag_quota) && (a.blk_quota == b.blk_quota) && (a.mrrs == b.mrrs) &&
        (a.weight == b.weight) && (a.timeout_us == b.timeout_us);
  endfunction

  // Watch one function's commit cycle by cycle
  bit watch_commit = 0;
  int unsigned watch_func = 0;
  gfr_func_cfg_t watch_cfg;
  longint unsigned hold_seen_at;
  longint unsigned busy_fell_at;
  longint unsigned live_changed_at;
  int unsigned other_held;

  always @(posedge clk) begin
    if (watch_commit) begin
      if (func_hold[watch_func] && (hold_seen_at == 0)) hold_seen_at = cycle;
      if ((hold_seen_at != 0) && !split_func_busy[watch_func] && (busy_fell_at == 0)) begin
        busy_fell_at = cycle;
      end
      if (!same_bank(func_cfg[watch_func], watch_cfg) && (live_changed_at == 0)) begin
        live_changed_at = cycle;
      end
      for (int f = 0; f < FUNCS; f++) begin
        if ((f != watch_func) && func_hold[f]) other_held++;
      end
    end
  end

  task automatic test_commit_traffic();
    int unsigned f = FUNCS - 1;
    longint unsigned start;
    $display("tb_regs: commit under steady traffic holds only its own function");

    // Every function keeps the splitter busy
    standin_on = '1;
    write_reg(fn_reg(f, FN_SH_TAG_QUOTA), (m_live_tag_quota[f] == 2) ? 3 : 2);
    write_reg(fn_reg(f, FN_SH_BLK_QUOTA), 8);
    write_reg(fn_reg(f, FN_SH_WEIGHT), 1 + m_sh_weight[f] % 200);
    write_reg(fn_reg(f, FN_SH_TIMEOUT_US), 10 + m_sh_timeout[f] % 30000);
    idle(5);

    // Commit and wait for the copy
    watch_func = f;
    watch_cfg = func_cfg[f];
    hold_seen_at = 0;
    busy_fell_at = 0;
    live_changed_at = 0;
    other_held = 0;
    watch_commit = 1;
    start = cycle;
    write_reg(fn_reg(f, FN_CTRL), 32'h2);
    while (commit_pending[f] && (cycle - start < STANDIN_DRAIN + 40)) idle(1);
    idle(2);
    watch_commit = 0;
    $display("tb_regs: hold at %0d, splitter idle at %0d, live settings at %0d (write at %0d)",
             hold_seen_at, busy_fell_at, live_changed_at, start);
    check(!commit_pending[f], "commit under steady traffic did not complete");
    check(hold_seen_at != 0, "commit did not hold its function");
    check(busy_fell_at != 0 && live_changed_at == busy_fell_at + 1,
          "live settings not copied in the first cycle the splitter was idle");
    check(!func_hold[f], "hold kept after the commit");
    check(other_held == 0, "a commit held another function");
    model_commit(f);
    check_outputs();
    read_check(fn_reg(f, FN_STATUS));
    read_check(fn_reg(f, FN_LIVE_TAG_QUOTA));
    read_check(fn_reg(f, FN_LIVE_BLK_QUOTA));
    read_check(fn_reg(f, FN_LIVE_TIMEOUT_US));
    standin_on = '0;
  endtask

  task automatic test_counters();
    bit [31:0] value;
    bit [31:0] previous;
    bit [31:0] low;
    bit [31:0] high;
    stimulus_t all_events;
    $display("tb_regs: counters under simultaneous events");

    // Every event of every source in one cycle, spread over the functions
    for (int r = 0; r < 3; r++) begin
      all_events = empty_stimulus();
      for (int i = 0; i < SOURCES; i++) begin
        all_events.evt[i] = '1;
        for (int e = 0; e < EVENTS; e++) begin
          all_events.func[i][e] = 4'((e + i + r) % FUNCS);
        end
      end
      directed.push_back(all_events);
    end
    random_density = 60;
    random_events  = 1;
    idle(3000);
    random_events = 0;
    idle(5);
    for (int b = 0; b < COUNTER_BANKS; b++) begin
      for (int e = 0; e < EVENTS; e++) begin
        read_check(cnt_reg(b, e));
      end
    end
    check(m_count[CNT_TOTAL_BANK][EVT_CPL_UR] > 1000, "random events too sparse");
    for (int f = 0; f < FUNCS; f++) begin
      check(m_count[f][EVT_DESC_MALFORMED] == 0 && m_count[f][EVT_CPL_UNEXPECTED] == 0,
            "a totals-only event reached a function bank");
    end
    check_all_registers();
    check_outputs();

    // One event every cycle across the 16-bit boundary, read while it counts
    $display("tb_regs: counter carry under continuous reads");
    hold_source = SRC_RELEASE;
    hold_index = EVT_READ_RELEASED;
    hold_func = FUNCS - 1;
    hold_event = 1;
    previous = 0;
    for (int i = 0; i < 20000; i++) begin
      low = m_count[(i%2==0)?FUNCS-1 : CNT_TOTAL_BANK][EVT_READ_RELEASED];
      read_value(cnt_reg((i % 2 == 0) ? FUNCS - 1 : CNT_TOTAL_BANK, EVT_READ_RELEASED), value);
      high = m_count[(i%2==0)?FUNCS-1 : CNT_TOTAL_BANK][EVT_READ_RELEASED];
      check(value >= low && value <= high, $sformatf("count %0d outside %0d..%0d", value, low, high
            ));
      if (i % 2 == 0) begin
        check(value >= previous, "count went backwards");
        previous = value;
      end
      if (m_count[FUNCS-1][EVT_READ_RELEASED] > 32'h0001_0100) begin
        break;
      end
    end
    hold_event = 0;
    idle(5);
    check(m_count[FUNCS-1][EVT_READ_RELEASED] > 32'h0001_0000, "carry not reached");
    read_check(cnt_reg(FUNCS - 1, EVT_READ_RELEASED));
    read_check(cnt_reg(CNT_TOTAL_BANK, EVT_READ_RELEASED));
  endtask

  task automatic test_interrupts();
    int unsigned f = FUNCS - 1;
    stimulus_t   one;
    $display("tb_regs: interrupt status, set over clear and lines");
    write_reg(REG_GLB_IRQ_ENABLE, 0);
    write_reg(REG_GLB_IRQ_STATUS, 32'hFF);
    for (int i = 0; i < FUNCS; i++) begin
      write_reg(fn_reg(i, FN_IRQ_ENABLE), 0);
      write_reg(fn_reg(i, FN_IRQ_STATUS), 32'hFF);
    end
    check_outputs();

    // Each source alone
    one = empty_stimulus();
    one.evt[SRC_CHECK].cpl_ca = 1'b1;
    one.func[SRC_CHECK][EVT_CPL_CA] = 4'(f);
    directed.push_back(one);
    one = empty_stimulus();
    one.evt[SRC_CHECK].read_timeout = 1'b1;
    one.func[SRC_CHECK][EVT_READ_TIMEOUT] = 4'(f);
    one.desc_irq = 1;
    one.desc_irq_func = 4'(f);
    directed.push_back(one);
    one = empty_stimulus();
    one.evt[SRC_INTAKE].desc_malformed = 1'b1;
    one.evt[SRC_CHECK].cpl_missized = 1'b1;
    directed.push_back(one);
    idle(6);
    read_check(fn_reg(f, FN_IRQ_STATUS));
    read_check(REG_GLB_IRQ_STATUS);
    check(m_fn_irq[f] == 8'h4A, "function sources");
    check(irq_func == '0 && !irq_global, "lines with every enable clear");

    // Enables drive the lines
    write_reg(fn_reg(f, FN_IRQ_ENABLE), 32'h02);
    write_reg(REG_GLB_IRQ_ENABLE, 32'h08);
    check_outputs();
    check(irq_func[f] && irq_global, "lines with enabled bits set");
    write_reg(fn_reg(f, FN_IRQ_STATUS), 32'h02, 4'b0010);
    check_outputs();
    check(irq_func[f], "a clear without strobe took effect");
    write_reg(fn_reg(f, FN_IRQ_STATUS), 32'h02);
    write_reg(REG_GLB_IRQ_STATUS, 32'h08);
    check_outputs();
    check(!irq_func[f] && !irq_global, "lines after clear");

    // Set and clear of the same bit in the same cycle
    one = empty_stimulus();
    one.evt[SRC_CHECK].cpl_ur = 1'b1;
    one.func[SRC_CHECK][EVT_CPL_UR] = 4'(f);
    directed.push_back(one);
    idle(4);
    write_reg(fn_reg(f, FN_IRQ_ENABLE), 32'h01);
    write_reg(REG_GLB_IRQ_ENABLE, 32'h01);
    collide_function = f;
    collide_func = 1;
    write_reg(fn_reg(f, FN_IRQ_STATUS), 32'h01);
    collide_glb = 1;
    one = empty_stimulus();
    one.evt[SRC_CHECK].cpl_unexpected = 1'b1;
    directed.push_back(one);
    idle(3);
    write_reg(REG_GLB_IRQ_STATUS, 32'h01);
    check(collisions == 2, "collisions did not happen");
    read_check(fn_reg(f, FN_IRQ_STATUS));
    read_check(REG_GLB_IRQ_STATUS);
    check(m_fn_irq[f][FIRQ_UR] && m_glb_irq[GIRQ_UNEXPECTED], "set lost to a clear");
    check_outputs();
    check(irq_func[f] && irq_global, "lines after a set that raced its clear");

    // A plain clear now takes effect
    write_reg(fn_reg(f, FN_IRQ_STATUS), 32'h01);
    write_reg(REG_GLB_IRQ_STATUS, 32'h0F);
    read_check(fn_reg(f, FN_IRQ_STATUS));
    read_check(REG_GLB_IRQ_STATUS);
    check_outputs();
    check(!irq_func[f] && !irq_global, "lines after the final clear");
  endtask

  task automatic test_captures();
    stimulus_t one;
    gfr_capture_t first;
    gfr_capture_t second;
    $display("tb_regs: capture registers");
    write_reg(REG_DESC_CAP_INFO, 32'h8000_0000);
    write_reg(REG_CPL_CAP_INFO, 32'h8000_0000);
    first = {4'd3, $urandom, $urandom, $urandom, $urandom};
    second = {4'd5, $urandom, $urandom, $urandom, $urandom};
    one = empty_stimulus();
    one.desc_cap = 1;
    one.desc_cap_value = first;
    directed.push_back(one);
    one.desc_cap_value = second;
    one.cpl_cap = 1;
    one.cpl_cap_value = second;
    directed.push_back(one);
    one = empty_stimulus();
    one.cpl_cap = 1;
    one.cpl_cap_value = first;
    directed.push_back(one);
    idle(5);
    for (int w = 0; w < 5; w++) begin
      read_check(REG_DESC_CAP_INFO + 4 * w);
      read_check(REG_CPL_CAP_INFO + 4 * w);
    end
    check(m_desc_cap_cause == 3 && m_cpl_cap_cause == 5, "captures hold the first error");

    // Re-arm needs bit 31 with its strobe
    write_reg(REG_DESC_CAP_INFO, 32'h8000_0000, 4'b0111);
    write_reg(REG_DESC_CAP_INFO, 32'h7FFF_FFFF);
    read_check(REG_DESC_CAP_INFO);
    write_reg(REG_DESC_CAP_INFO, 32'h8000_0000, 4'b1000);
    read_check(REG_DESC_CAP_INFO);
    one = empty_stimulus();
    one.desc_cap = 1;
    one.desc_cap_value = second;
    directed.push_back(one);
    idle(4);
    for (int w = 0; w < 5; w++) begin
      read_check(REG_DESC_CAP_INFO + 4 * w);
    end
  endtask

  task automatic test_halt();
    int unsigned s = STREAMS - 1;
    stimulus_t   one;
    $display("tb_regs: stream halt");
    one = empty_stimulus();
    one.abort = 1;
    one.abort_stream = 6'(s);
    directed.push_back(one);
    idle(4);
    read_check(st_reg(s, ST_STATUS));
    read_check(fn_reg(m_st_func[s], FN_IRQ_STATUS));
    check(m_halted[s], "abort did not halt");
    write_reg(st_reg(s, ST_CTRL), 32'h2);
    idle(2);
    read_check(st_reg(s, ST_STATUS));
    check_outputs();
  endtask

  // A halt clear waits for the stream's old reads
  task automatic test_halt_clear();
    int unsigned s = STREAMS - 1;
    stimulus_t   one;
    $display("tb_regs: halt clear waits for old reads");
    one = empty_stimulus();
    one.abort = 1;
    one.abort_stream = 6'(s);

    // Old reads in the list, then a cut or reissue in the splitter
    directed.push_back(one);
    idle(4);
    stream_reads_left[s] = 1'b1;
    write_reg(st_reg(s, ST_CTRL), 32'h2);
    idle(20);
    read_check(st_reg(s, ST_STATUS));
    check(m_halted[s] && stream_halted[s], "halt cleared with reads left");
    split_stream_busy[s] = 1'b1;
    stream_reads_left[s] = 1'b0;
    idle(20);
    read_check(st_reg(s, ST_STATUS));
    check(m_halted[s] && stream_halted[s], "halt cleared with the splitter busy");
    stream_queued[s] = 1'b1;
    split_stream_busy[s] = 1'b0;
    idle(20);
    read_check(st_reg(s, ST_STATUS));
    check(m_halted[s] && stream_halted[s], "halt cleared with a descriptor queued");
    stream_queued[s] = 1'b0;
    idle(3);
    read_check(st_reg(s, ST_STATUS));
    check(!m_halted[s] && !stream_halted[s], "halt kept once the old reads were gone");

    // A clear of a stream that is not halted is not kept for a later abort
    stream_reads_left[s] = 1'b1;
    write_reg(st_reg(s, ST_CTRL), 32'h2);
    directed.push_back(one);
    idle(4);
    stream_reads_left[s] = 1'b0;
    idle(10);
    read_check(st_reg(s, ST_STATUS));
    check(m_halted[s] && stream_halted[s], "clear written before the abort ended it");

    // An abort in the cycle the waiting clear would act wins and ends the clear
    stream_reads_left[s] = 1'b1;
    write_reg(st_reg(s, ST_CTRL), 32'h2);
    idle(4);
    directed.push_back(one);
    @(negedge clk);
    stream_reads_left[s] = 1'b0;
    idle(10);
    read_check(st_reg(s, ST_STATUS));
    check(m_halted[s] && stream_halted[s], "abort in the cycle of the clear lost");
    write_reg(st_reg(s, ST_CTRL), 32'h2);
    idle(3);
    read_check(st_reg(s, ST_STATUS));
    check(!m_halted[s] && !stream_halted[s], "second clear not taken");
    read_check(fn_reg(m_st_func[s], FN_IRQ_STATUS));
    write_reg(fn_reg(m_st_func[s], FN_IRQ_STATUS), 32'hFF);
    check_outputs();
  endtask

  // A stream waiting for its null beat stays disabled
  task automatic test_stream_closing();
    int unsigned s = 0;
    $display("tb_regs: stream enable held off while the stream closes");
    write_reg(fn_reg(m_st_func[s], FN_CTRL), 1);
    write_reg(st_reg(s, ST_CTRL), 1);
    stream_closing[s] = 1'b1;
    check_outputs();
    check(!stream_cfg[s].enable, "closing stream enabled");
    read_check(st_reg(s, ST_CTRL));
    stream_closing[s] = 1'b0;
    check_outputs();
    check(stream_cfg[s].enable, "stream not enabled after its null beat");
    write_reg(st_reg(s, ST_CTRL), 0);
    write_reg(fn_reg(m_st_func[s], FN_CTRL), 0);
  endtask

  // Enable a function in the first cycle after its reset ends
  task automatic test_access_after_function_reset();
    int unsigned f = 0;
    stimulus_t one;
    bit accepted;
    bit [1:0] response;
    $display("tb_regs: register write in the first cycle after a function reset");
    sweep_busy[f] = 1'b1;
    write_reg(fn_reg(f, FN_CTRL), 32'h5);
    idle(10);
    one = empty_stimulus();
    one.fence = 1;
    one.fence_func = 4'(f);
    directed.push_back(one);
    idle(20);
    check(m_reset_busy[f] && reset_busy[f], "reset not held by the sweep");
    sweep_busy[f] = 1'b0;
    while (!reset_done[f]) begin
      @(negedge clk);
    end
    check(!reset_busy[f], "reset busy in the cycle of reset done");

    // Present address and data in this cycle
    s_axil_awvalid = 1'b1;
    s_axil_awaddr  = 16'(fn_reg(f, FN_CTRL));
    s_axil_wvalid  = 1'b1;
    s_axil_wdata   = 32'h1;
    s_axil_wstrb   = 4'hF;
    s_axil_bready  = 1'b1;
    #1;
    accepted = s_axil_awready && s_axil_wready;
    @(negedge clk);
    check(accepted, "write not accepted in the first cycle after the reset");
    s_axil_awvalid = 1'b0;
    s_axil_wvalid  = 1'b0;
    while (!s_axil_bvalid) begin
      @(negedge clk);
    end
    response = s_axil_bresp;
    @(negedge clk);
    s_axil_bready = 1'b0;
    check(response == OKAY, "write after the reset refused");
    void'(model_write(fn_reg(f, FN_CTRL), 32'h1, 4'hF));
    read_check(fn_reg(f, FN_CTRL));
    read_check(fn_reg(f, FN_IRQ_STATUS));
    check(m_fn_enable[f] && func_cfg[f].enable, "enable written after the reset not taken");
    write_reg(fn_reg(f, FN_IRQ_STATUS), 32'hFF);
    write_reg(fn_reg(f, FN_CTRL), 0);
    check_outputs();
  endtask

  task automatic test_stream_func();
    int unsigned s = 0;
    $display("tb_regs: stream function write rule");
    write_reg(st_reg(s, ST_CTRL), 1);
    write_reg(st_reg(s, ST_FUNC), 1);
    read_check(st_reg(s, ST_FUNC));
    write_reg(st_reg(s, ST_CTRL), 0);
    write_reg(st_reg(s, ST_FUNC), FUNCS);
    read_check(st_reg(s, ST_FUNC));
    write_reg(st_reg(s, ST_FUNC), FUNCS - 1);
    read_check(st_reg(s, ST_FUNC));
    check(m_st_func[s] == FUNCS - 1, "stream function not taken while disabled");
    write_reg(st_reg(s, ST_FUNC), 0);
    check_outputs();
  endtask

  task automatic test_function_reset();
    int unsigned f = 1;
    int unsigned other = 0;
    int unsigned f_stream = 1;
    int unsigned other_stream = 0;
    stimulus_t one;
    longint unsigned start;
    longint unsigned answer_cycle;
    $display("tb_regs: function reset sequence");
    for (int s = 0; s < STREAMS; s++) begin
      write_reg(st_reg(s, ST_CTRL), 0);
    end
    for (int i = 0; i < FUNCS; i++) begin
      reset_evt_seen[i] = 0;
      func_free_seen[i] = 0;
      reset_done_seen[i] = 0;
      fence_seen[i] = 0;
    end
    write_reg(st_reg(f_stream, ST_FUNC), f);
    write_reg(st_reg(other_stream, ST_FUNC), other);
    write_reg(fn_reg(f, FN_CTRL), 1);
    write_reg(fn_reg(other, FN_CTRL), 1);
    for (int s = 0; s < STREAMS; s++) begin
      write_reg(st_reg(s, ST_CTRL), 1);
    end
    write_reg(fn_reg(f, FN_IRQ_ENABLE), 32'h20);

    // Halt one stream of each function
    one = empty_stimulus();
    one.abort = 1;
    one.abort_stream = 6'(f_stream);
    directed.push_back(one);
    one.abort_stream = 6'(other_stream);
    directed.push_back(one);

    // Start with the splitter busy. The enables are clear when the write is answered.
    busy_forced[f] = 1'b1;
    start = cycle;
    fork
      begin
        @(posedge s_axil_bvalid);
        answer_cycle = cycle;
        #1;
        check(!func_cfg[f].enable, "function enabled when its reset write is answered");
        for (int s = 0; s < STREAMS; s++) begin
          if (m_st_func[s] == f) begin
            check(!stream_cfg[s].enable, $sformatf(
                  "stream %0d enabled when its function's reset write is answered", s));
          end
        end
      end
    join_none
    write_reg(fn_reg(f, FN_CTRL), 32'h5);
    idle(10);
    check_outputs();
    read_check(fn_reg(f, FN_CTRL));
    read_check(fn_reg(f, FN_STATUS));
    check(m_reset_busy[f] && !m_fn_enable[f], "reset busy with the function disabled");
    for (int s = 0; s < STREAMS; s++) begin
      read_check(st_reg(s, ST_CTRL));
    end

    // The reset event does not wait for the splitter
    check(reset_evt_seen[f] == 1 && reset_evt_seen[other] == 0, "one reset event");
    check(reset_evt_cycle[f] <= answer_cycle + RESET_EVENT_CYCLES, $sformatf(
          "reset event %0d cycles after the write's response", reset_evt_cycle[f] - answer_cycle));

    // Enables and stream moves are refused during the reset
    write_reg(fn_reg(f, FN_CTRL), 1);
    write_reg(st_reg(f_stream, ST_CTRL), 1);
    write_reg(st_reg(f_stream, ST_FUNC), other);
    write_reg(st_reg(other_stream, ST_CTRL), 0);
    write_reg(st_reg(other_stream, ST_FUNC), f);
    read_check(fn_reg(f, FN_CTRL));
    read_check(st_reg(f_stream, ST_CTRL));
    read_check(st_reg(f_stream, ST_FUNC));
    read_check(st_reg(other_stream, ST_FUNC));
    write_reg(st_reg(other_stream, ST_CTRL), 1);

    // A fence of another function does not count
    one = empty_stimulus();
    one.fence = 1;
    one.fence_func = 4'(other);
    directed.push_back(one);
    idle(10);
    check(func_free_seen[f] == 0, "free after the fence of another function");

    // The splitter holds reads of the function past the fence, the egress holds a grant past
    // the splitter, and the sweep outlasts the egress
    eg_func_busy[f] = 1'b1;
    sweep_busy[f] = 1'b1;
    one.fence_func  = 4'(f);
    directed.push_back(one);
    idle(20);
    check(func_free_seen[f] == 0, "free while the splitter holds reads of the function");
    busy_forced[f] = 1'b0;
    idle(20);
    check(func_free_seen[f] == 0, "free while the egress holds a grant");
    check_outputs();
    eg_func_busy[f] = 1'b0;
    idle(20);
    check(func_free_seen[f] == 0, "free while the sweep is busy");
    sweep_busy[f] = 1'b0;
    idle(6);
    check(func_free_seen[f] == 1 && reset_done_seen[f] == 1, "free and done once");
    check(reset_evt_cycle[f] < func_free_cycle[f] && func_free_cycle[f] < reset_done_cycle[f],
          "reset steps out of order");
    check(func_free_seen[other] == 0 && reset_done_seen[other] == 0, "other function touched");
    check(cycle - start < 1000, "reset took too long");
    check_outputs();
    read_check(fn_reg(f, FN_STATUS));
    read_check(fn_reg(f, FN_IRQ_STATUS));
    read_check(st_reg(f_stream, ST_STATUS));
    read_check(st_reg(other_stream, ST_STATUS));
    check(irq_func[f], "reset done interrupt line");

    // Two functions at once share the reset event and free ports. With the egress idle, the
    // free still waits for the egress step and four cycles of drain after the fence.
    write_reg(fn_reg(other, FN_CTRL), 32'h4);
    write_reg(fn_reg(f, FN_CTRL), 32'h4);
    idle(8);
    check(reset_evt_seen[other] == 1 && reset_evt_seen[f] == 2, "both reset events sent");
    one = empty_stimulus();
    one.fence = 1;
    one.fence_func = 4'(f);
    directed.push_back(one);
    one.fence_func = 4'(other);
    directed.push_back(one);
    idle(16);
    check(reset_done_seen[other] == 1 && reset_done_seen[f] == 2, "both resets done");
    check(func_free_cycle[f] >= fence_cycle[f] + 5 && func_free_cycle[other] >= fence_cycle[other] + 5,
          $sformatf("free %0d and %0d cycles after the fences, drain is 4 cycles",
                    func_free_cycle[f] - fence_cycle[f], func_free_cycle[other] - fence_cycle[other]));
    check_outputs();
    for (int s = 0; s < STREAMS; s++) begin
      read_check(st_reg(s, ST_CTRL));
    end
    write_reg(fn_reg(f, FN_IRQ_STATUS), 32'hFF);
    write_reg(fn_reg(other, FN_IRQ_STATUS), 32'hFF);
    write_reg(REG_GLB_IRQ_STATUS, 32'hFF);
  endtask

  // Reset in the middle of traffic, then an access in the first cycle after it
  task automatic test_reset_mid_traffic();
    bit [31:0] value;
    bit [ 1:0] response;
    $display("tb_regs: reset under traffic");
    random_density = 30;
    random_events  = 1;
    idle(20);
    s_axil_awvalid = 1'b1;
    s_axil_awaddr  = 16'(fn_reg(0, FN_SH_WEIGHT));
    s_axil_wvalid  = 1'b1;
    s_axil_wdata   = 5;
    s_axil_wstrb   = 4'hF;
    s_axil_arvalid = 1'b1;
    s_axil_araddr  = 16'(cnt_reg(CNT_TOTAL_BANK, 4));
    s_axil_rready  = 1'b0;
    s_axil_bready  = 1'b0;
    idle(2);
    rst_n = 1'b0;
    random_events = 0;
    s_axil_awvalid = 1'b0;
    s_axil_wvalid = 1'b0;
    s_axil_arvalid = 1'b0;
    idle(1);
    check(!s_axil_bvalid && !s_axil_rvalid, "responses survive the reset");
    apply_reset();
    no_delay = 1;
    axi_read(REG_ID, value, response);
    no_delay = 0;
    check(value == 32'h4746_5242 && response == OKAY, "first read after reset");
    check_all_registers();
    check_outputs();
  endtask

  // Release initialization a few cycles after each reset
  initial begin
    forever begin
      @(posedge rst_n);
      idle(12);
      init_done = 1'b1;
    end
  end

  initial begin
    bit [31:0] value;
    bit [1:0] response;
    string name;
    if (!$value$plusargs("test=%s", name)) begin
      name = "unit_regs";
    end
    $display("tb_regs: build %0d, %0d functions, %0d streams", BUILD, FUNCS, STREAMS);
    list_addresses();
    $display("tb_regs: %0d mapped registers", mapped_addresses.size());
    apply_reset();
    $display("tb_regs: reset released at cycle %0d", cycle);

    // An access from the first cycle waits for initialization
    no_delay = 1;
    axi_read(REG_STATUS, value, response);
    no_delay = 0;
    check(init_done && value == 1 && response == OKAY, "status after initialization");

    test_reset_values();
    test_unmapped();
    test_req_id();
    test_clamps();
    test_stream_func();
    test_random_access(1500);
    test_commit();
    test_commit_traffic();
    test_interrupts();
    test_captures();
    test_halt();
    test_halt_clear();
    test_stream_closing();
    test_function_reset();
    test_access_after_function_reset();
    test_counters();
    test_random_access(500);
    test_reset_mid_traffic();

    $display("tb_regs: %0d checks, %0d errors", checks, errors);
    if (errors == 0) begin
      $display("PASS %s", name);
      $finish;
    end else begin
      $display("FAIL %s", name);
      $fatal(1, "tb_regs failed");
    end
  end

  // Give up on a hang
  initial begin
    #5ms;
    $display("FAIL tb_regs: timed out");
    $fatal(1, "tb_regs timed out");
  end

endmodule
