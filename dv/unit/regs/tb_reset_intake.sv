// Function reset as the descriptor intake sees it

module tb_reset_intake;
  import gfr_pkg::*;

  parameter int unsigned BUILD = BUILD_LARGE;

  localparam gfr_cfg_t CFG = build_cfg(BUILD);
  localparam int unsigned FUNCS = CFG.funcs;
  localparam int unsigned STREAMS = CFG.streams;

  // Descriptor offsets from the reset write's handshake, and from reset done
  localparam int unsigned WRITE_OFFSETS = 9;
  localparam int unsigned DONE_OFFSETS = 9;

  localparam int unsigned FN_BASE = 'h1000;
  localparam int unsigned FN_STRIDE = 'h80;
  localparam int unsigned FN_CTRL = 'h00;
  localparam int unsigned ST_BASE = 'h4000;
  localparam int unsigned ST_STRIDE = 'h20;
  localparam int unsigned ST_CTRL = 'h00;

  localparam int unsigned OUTCOME_ACCEPTED = 0;

  // Function and stream under test, and a stream of another function
  localparam int unsigned FUNC = 1;
  localparam int unsigned STREAM = 1;
  localparam int unsigned OTHER_STREAM = 0;

  // Clock and reset
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int   cycle = 0;
  int   errors = 0;
  int   checks = 0;

  always #5 clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  // Register port
  logic s_axil_awvalid = 1'b0;
  logic s_axil_awready;
  logic [15:0] s_axil_awaddr = '0;
  logic s_axil_wvalid = 1'b0;
  logic s_axil_wready;
  logic [31:0] s_axil_wdata = '0;
  logic [3:0] s_axil_wstrb = '0;
  logic s_axil_bvalid;
  logic [1:0] s_axil_bresp;
  logic s_axil_arready;
  logic s_axil_rvalid;
  logic [31:0] s_axil_rdata;
  logic [1:0] s_axil_rresp;

  // Descriptor port
  logic init_done;
  logic s_desc_tvalid = 1'b0;
  logic s_desc_tready;
  gfr_desc_t s_desc_tdata = '0;

  // Between the units
  gfr_func_cfg_t [FUNCS-1:0] sh_func_cfg;
  gfr_stream_cfg_t [STREAMS-1:0] sh_stream_cfg;
  gfr_func_cfg_t [FUNCS-1:0] func_cfg;
  gfr_stream_cfg_t [STREAMS-1:0] stream_cfg;
  logic [15:0] tick_cycles;
  logic [TIMEOUT_W-1:0] quar_time_us;
  logic [FUNCS-1:0] commit_req;
  logic [FUNCS-1:0] commit_pending;
  logic [FUNCS-1:0] func_hold;
  logic [FUNCS-1:0] reset_req;
  logic [FUNCS-1:0] reset_busy;
  logic [FUNCS-1:0] reset_done;
  logic [FUNCS-1:0] func_quiesce;
  logic [STREAMS-1:0] stream_in_reset;
  logic [STREAMS-1:0] halt_clear;
  logic [STREAMS-1:0] stream_halted;
  logic reset_evt_valid;
  logic [MAX_FUNC_W-1:0] reset_evt_func;
  logic fence_done_valid = 1'b0;
  logic [MAX_FUNC_W-1:0] fence_done_func = '0;
  logic func_free_valid;
  logic [MAX_FUNC_W-1:0] func_free_func;
  logic req_id_reject_valid;
  logic [MAX_FUNC_W-1:0] req_id_reject_func;
  logic cnt_rd_req;
  logic [CNT_INDEX_W-1:0] cnt_rd_index;
  logic [FUNCS-1:0][IRQ_W-1:0] irq_func_enable;
  logic [IRQ_W-1:0] irq_glb_enable;
  logic irq_func_w1c_valid;
  logic [MAX_FUNC_W-1:0] irq_func_w1c_func;
  logic [IRQ_W-1:0] irq_func_w1c_mask;
  logic irq_glb_w1c_valid;
  logic [IRQ_W-1:0] irq_glb_w1c_mask;
  logic [STREAMS-1:0] q_nonempty;
  logic pop_rd_valid;
  logic [MAX_STREAM_W-1:0] pop_rd_stream;
  gfr_qdesc_t pop_rd_desc;
  logic desc_ret_valid;
  logic [TDEST_W-1:0] desc_ret_stream;
  gfr_evt_t evt;
  gfr_evt_func_t evt_func;
  logic desc_cap_valid;
  gfr_capture_t desc_cap;

  gfr_regs #(
      .CFG(CFG)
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
      .s_axil_bready      (1'b1),
      .s_axil_bresp       (s_axil_bresp),
      .s_axil_arvalid     (1'b0),
      .s_axil_arready     (s_axil_arready),
      .s_axil_araddr      (16'h0000),
      .s_axil_rvalid      (s_axil_rvalid),
      .s_axil_rready      (1'b1),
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
      .func_tags_used     ('0),
      .func_blks_used     ('0),
      .stream_blks_used   ('0),
      .stream_credits     ('0),
      .desc_cap_valid     (desc_cap_valid),
      .desc_cap           (desc_cap),
      .cpl_cap_valid      (1'b0),
      .cpl_cap            ('0),
      .guard_cap_valid    (1'b0),
      .guard_cap          ('0),
      .req_id_reject_valid(req_id_reject_valid),
      .req_id_reject_func (req_id_reject_func),
      .cnt_rd_req         (cnt_rd_req),
      .cnt_rd_index       (cnt_rd_index),
      .cnt_rd_ack         (1'b0),
      .cnt_rd_data        (32'h0),
      .irq_func_status    ('0),
      .irq_func_enable    (irq_func_enable),
      .irq_glb_status     ('0),
      .irq_glb_enable     (irq_glb_enable),
      .irq_func_w1c_valid (irq_func_w1c_valid),
      .irq_func_w1c_func  (irq_func_w1c_func),
      .irq_func_w1c_mask  (irq_func_w1c_mask),
      .irq_glb_w1c_valid  (irq_glb_w1c_valid),
      .irq_glb_w1c_mask   (irq_glb_w1c_mask)
  );

  gfr_reconfig #(
      .CFG(CFG)
  ) u_reconfig (
      .clk              (clk),
      .rst_n            (rst_n),
      .sh_func_cfg      (sh_func_cfg),
      .sh_stream_cfg    (sh_stream_cfg),
      .commit_req       (commit_req),
      .commit_pending   (commit_pending),
      .func_hold        (func_hold),
      .split_func_busy  ('0),
      .issue_func_busy  ('0),
      .func_cfg         (func_cfg),
      .stream_cfg       (stream_cfg),
      .reset_req        (reset_req),
      .reset_busy       (reset_busy),
      .reset_done       (reset_done),
      .func_quiesce     (func_quiesce),
      .stream_in_reset  (stream_in_reset),
      .reset_evt_valid  (reset_evt_valid),
      .reset_evt_func   (reset_evt_func),
      .fence_done_valid (fence_done_valid),
      .fence_done_func  (fence_done_func),
      .eg_func_busy     ('0),
      .func_free_valid  (func_free_valid),
      .func_free_func   (func_free_func),
      .abort_valid      (1'b0),
      .abort_stream     ('0),
      .halt_clear       (halt_clear),
      .stream_halted    (stream_halted),
      .sweep_busy       ('0),
      .stream_reads_left('0),
      .stream_closing   ('0),
      .split_stream_busy('0),
      .stream_queued    ('0)
  );

  gfr_desc_intake #(
      .CFG(CFG)
  ) u_intake (
      .clk            (clk),
      .rst_n          (rst_n),
      .init_done      (init_done),
      .all_init_done  (init_done),
      .s_desc_tvalid  (s_desc_tvalid),
      .s_desc_tready  (s_desc_tready),
      .s_desc_tdata   (s_desc_tdata),
      .func_cfg       (func_cfg),
      .stream_cfg     (stream_cfg),
      .stream_in_reset(stream_in_reset),
      .func_free_valid(func_free_valid),
      .func_free_func (func_free_func),
      .q_nonempty     (q_nonempty),
      .pop_valid      (1'b0),
      .pop_stream     ('0),
      .pop_rd_valid   (pop_rd_valid),
      .pop_rd_stream  (pop_rd_stream),
      .pop_rd_desc    (pop_rd_desc),
      .desc_ret_valid (desc_ret_valid),
      .desc_ret_stream(desc_ret_stream),
      .evt            (evt),
      .evt_func       (evt_func),
      .cap_valid      (desc_cap_valid),
      .cap            (desc_cap)
  );

  function automatic void check(bit condition, string message);
    checks++;
    if (!condition) begin
      errors++;
      if (errors <= 40) begin
        $display("ERROR at cycle %0d: %s", cycle, message);
      end
    end
  endfunction

  // Record handshakes, outcomes and slot returns
  int write_handshake;
  int response_handshake;
  int desc_handshake;
  int outcomes[$];
  int returns;

  always @(posedge clk) begin
    if (rst_n) begin
      if (s_axil_awvalid && s_axil_awready && s_axil_wvalid && s_axil_wready) begin
        write_handshake = cycle;
      end
      if (s_axil_bvalid) begin
        response_handshake = cycle;
      end
      if (s_desc_tvalid && s_desc_tready) begin
        desc_handshake = cycle;
      end
      if (evt.desc_accepted) begin
        outcomes.push_back(OUTCOME_ACCEPTED);
      end
      if (desc_cap_valid) begin
        outcomes.push_back(int'(desc_cap.cause));
      end
      if (desc_ret_valid && int'(desc_ret_stream) == STREAM) begin
        returns++;
      end
    end
  end

  // Answer each reset event with the checker's fence three cycles later
  int fence_countdown = 0;
  logic [MAX_FUNC_W-1:0] fence_func = '0;

  always @(posedge clk) begin
    if (rst_n && reset_evt_valid) begin
      fence_countdown = 3;
      fence_func = reset_evt_func;
    end
  end

  always @(negedge clk) begin
    fence_done_valid = fence_countdown == 1;
    fence_done_func  = fence_func;
    if (fence_countdown != 0) begin
      fence_countdown--;
    end
  end

  task automatic idle(int cycles);
    repeat (cycles) @(negedge clk);
  endtask

  function automatic gfr_desc_t make_desc(int number);
    gfr_desc_t desc;
    desc = '0;
    desc.addr = ADDR_W'(64'h1000 * 64'(number + 1));
    desc.length = 32'd512;
    desc.stream = 8'(STREAM);
    desc.func = 8'(FUNC);
    return desc;
  endfunction

  // Write one register and wait for its response, starting and ending at a falling edge
  task automatic write_reg(int unsigned address, logic [31:0] data);
    s_axil_awvalid = 1'b1;
    s_axil_awaddr  = 16'(address);
    s_axil_wvalid  = 1'b1;
    s_axil_wdata   = data;
    s_axil_wstrb   = 4'hF;
    #1;
    while (!(s_axil_awready && s_axil_wready)) begin
      @(negedge clk);
      #1;
    end
    @(negedge clk);
    s_axil_awvalid = 1'b0;
    s_axil_wvalid  = 1'b0;
    while (!s_axil_bvalid) begin
      @(negedge clk);
    end
    check(s_axil_bresp == 2'b00, $sformatf("write 0x%04x refused", address));
    @(negedge clk);
  endtask

  task automatic enable_all();
    write_reg(FN_BASE + FN_STRIDE * FUNC, 32'h1);
    write_reg(ST_BASE + ST_STRIDE * STREAM, 32'h1);
  endtask

  // Wait for the outcome of the one descriptor in flight
  task automatic wait_outcome(output int outcome);
    int waited = 0;
    while (outcomes.size() == 0 && waited < 20) begin
      @(negedge clk);
      waited++;
    end
    if (outcomes.size() == 0) begin
      check(0, "descriptor neither accepted nor dropped");
      outcome = -1;
    end else begin
      outcome = outcomes.pop_front();
    end
  endtask

  // Wait for the function's reset done, which marks the end of its reset
  task automatic wait_reset_end();
    int waited = 0;
    while (!reset_done[FUNC] && waited < 200) begin
      @(negedge clk);
      waited++;
    end
    check(reset_done[FUNC] && !reset_busy[FUNC], "function reset did not end");
    idle(4);
  endtask

  // A descriptor taken k cycles after the reset write's handshake
  task automatic test_write_offsets();
    int outcome;
    int sent = 0;
    int first_reset = -1;
    $display("tb_reset_intake: descriptors 0 to %0d cycles after a reset write", WRITE_OFFSETS - 1);
    returns = 0;
    for (int offset = 0; offset < WRITE_OFFSETS; offset++) begin
      enable_all();
      check(s_desc_tready, "descriptor port not ready before the reset write");

      // Present the write now and the descriptor offset cycles later
      s_axil_awvalid = 1'b1;
      s_axil_awaddr  = 16'(FN_BASE + FN_STRIDE * FUNC + FN_CTRL);
      s_axil_wvalid  = 1'b1;
      s_axil_wdata   = 32'h4;
      s_axil_wstrb   = 4'hF;
      for (int step = 0; step <= offset; step++) begin
        if (step == offset) begin
          s_desc_tvalid = 1'b1;
          s_desc_tdata  = make_desc(offset);
        end
        @(negedge clk);
        s_axil_awvalid = 1'b0;
        s_axil_wvalid  = 1'b0;
      end
      s_desc_tvalid = 1'b0;
      sent++;
      check(desc_handshake - write_handshake == offset, $sformatf(
            "descriptor taken %0d cycles after the write, meant %0d",
            desc_handshake - write_handshake,
            offset
            ));

      wait_outcome(outcome);
      $display("tb_reset_intake: offset %0d, %s", offset,
               (outcome == OUTCOME_ACCEPTED) ? "accepted" : $sformatf("dropped with cause %0d",
                                                                      outcome));
      check(outcome == OUTCOME_ACCEPTED || outcome == int'(DCAP_STREAM_RESET), $sformatf(
            "descriptor %0d cycles after the reset write: cause %0d, expected accepted or 7",
            offset,
            outcome
            ));
      if (outcome == int'(DCAP_STREAM_RESET) && first_reset < 0) begin
        first_reset = offset;
      end
      if (first_reset >= 0) begin
        check(outcome == int'(DCAP_STREAM_RESET), $sformatf(
              "offset %0d accepted after offset %0d was dropped", offset, first_reset));
      end
      wait_reset_end();

      // Once the write has been answered, the function is in reset
      if (desc_handshake >= response_handshake) begin
        check(outcome == int'(DCAP_STREAM_RESET), $sformatf(
              "descriptor taken %0d cycles after the reset write's response: cause %0d",
              desc_handshake - response_handshake,
              outcome
              ));
      end
    end

    // The free discards what was queued, so every descriptor returns its slot
    idle(20);
    check(returns == sent, $sformatf("%0d slot returns for %0d descriptors", returns, sent));
    check(!q_nonempty[STREAM], "descriptors left queued after the resets");
  endtask

  // A descriptor taken k cycles after reset done, then after the enables are written again
  task automatic test_done_offsets();
    int outcome;
    $display("tb_reset_intake: descriptors around the end of a function reset");
    enable_all();
    for (int offset = 0; offset < DONE_OFFSETS; offset++) begin
      write_reg(FN_BASE + FN_STRIDE * FUNC + FN_CTRL, 32'h4);
      while (!reset_done[FUNC]) begin
        @(negedge clk);
      end
      idle(offset);
      s_desc_tvalid = 1'b1;
      s_desc_tdata  = make_desc(100 + offset);
      @(negedge clk);
      s_desc_tvalid = 1'b0;
      wait_outcome(outcome);
      check(outcome == int'(DCAP_STREAM_DISABLED), $sformatf(
            "descriptor %0d cycles after reset done: cause %0d, expected 6", offset, outcome));
    end

    // The stream takes descriptors once both enables are written again
    write_reg(FN_BASE + FN_STRIDE * FUNC + FN_CTRL, 32'h1);
    s_desc_tvalid = 1'b1;
    s_desc_tdata  = make_desc(200);
    @(negedge clk);
    s_desc_tvalid = 1'b0;
    wait_outcome(outcome);
    check(outcome == int'(DCAP_STREAM_DISABLED), $sformatf(
          "descriptor with only its function enabled: cause %0d, expected 6", outcome));
    write_reg(ST_BASE + ST_STRIDE * STREAM + ST_CTRL, 32'h1);
    s_desc_tvalid = 1'b1;
    s_desc_tdata  = make_desc(201);
    @(negedge clk);
    s_desc_tvalid = 1'b0;
    wait_outcome(outcome);
    check(outcome == OUTCOME_ACCEPTED, $sformatf(
          "descriptor after the enables were written again: cause %0d", outcome));
  endtask

  initial begin
    string name;
    if (!$value$plusargs("test=%s", name)) begin
      name = "unit_reset_intake";
    end
    $display("tb_reset_intake: build %0d, %0d functions, %0d streams", BUILD, FUNCS, STREAMS);
    idle(3);
    rst_n = 1'b1;
    while (!init_done) begin
      @(negedge clk);
    end
    idle(2);
    write_reg(ST_BASE + ST_STRIDE * OTHER_STREAM + ST_CTRL, 32'h1);
    test_write_offsets();
    test_done_offsets();
    $display("tb_reset_intake: %0d checks, %0d errors", checks, errors);
    if (errors == 0) begin
      $display("PASS %s", name);
      $finish;
    end else begin
      $display("FAIL %s", name);
      $fatal(1, "tb_reset_intake failed");
    end
  end

  initial begin
    #1ms;
    $display("FAIL tb_reset_intake: timed out");
    $fatal(1, "tb_reset_intake timed out");
  end

endmodule
