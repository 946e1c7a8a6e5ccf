// Descriptor intake around a function reset

module tb_intake;
  import gfr_pkg::*;

  parameter int unsigned BUILD = BUILD_SMALL;

  localparam gfr_cfg_t CFG = build_cfg(BUILD);
  localparam int unsigned FUNCS = CFG.funcs;
  localparam int unsigned STREAMS = CFG.streams;
  localparam int unsigned DEPTH = CFG.desc_depth;

  // Clock and reset
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int   cycle = 0;
  int   errors = 0;
  int   checks = 0;

  always #5 clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  // Design signals
  logic                            init_done;
  logic                            s_desc_tvalid = 1'b0;
  logic                            s_desc_tready;
  gfr_desc_t                       s_desc_tdata = '0;
  gfr_func_cfg_t   [  FUNCS-1:0]   func_cfg;
  gfr_stream_cfg_t [STREAMS-1:0]   stream_cfg;
  logic            [STREAMS-1:0]   stream_in_reset;
  logic                            func_free_valid = 1'b0;
  logic            [MAX_FUNC_W-1:0] func_free_func = '0;
  logic            [STREAMS-1:0]   q_nonempty;
  logic                            pop_valid = 1'b0;
  logic            [MAX_STREAM_W-1:0] pop_stream = '0;
  logic                            pop_rd_valid;
  logic            [MAX_STREAM_W-1:0] pop_rd_stream;
  gfr_qdesc_t                      pop_rd_desc;
  logic                            desc_ret_valid;
  logic            [TDEST_W-1:0]   desc_ret_stream;
  gfr_evt_t                        evt;
  gfr_evt_func_t                   evt_func;
  logic                            cap_valid;
  gfr_capture_t                    cap;

  // Settings as the reconfiguration would drive them
  logic [FUNCS-1:0] func_enable = '0;
  logic [STREAMS-1:0] stream_enable = '0;
  logic [FUNCS-1:0] func_in_reset = '0;

  always_comb begin
    for (int f = 0; f < FUNCS; f++) begin
      func_cfg[f] = '0;
      func_cfg[f].enable = func_enable[f];
    end
    for (int s = 0; s < STREAMS; s++) begin
      stream_cfg[s] = '0;
      stream_cfg[s].enable = stream_enable[s];
      stream_cfg[s].func = MAX_FUNC_W'(s % FUNCS);
      stream_in_reset[s] = func_in_reset[s%FUNCS];
    end
  end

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
      .pop_valid      (pop_valid),
      .pop_stream     (pop_stream),
      .pop_rd_valid   (pop_rd_valid),
      .pop_rd_stream  (pop_rd_stream),
      .pop_rd_desc    (pop_rd_desc),
      .desc_ret_valid (desc_ret_valid),
      .desc_ret_stream(desc_ret_stream),
      .evt            (evt),
      .evt_func       (evt_func),
      .cap_valid      (cap_valid),
      .cap            (cap)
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

  // Count what leaves the intake
  int returns[STREAMS];
  int accepted;
  int drops[$];
  int pops_seen[$];

  always @(posedge clk) begin
    if (rst_n) begin
      if (desc_ret_valid) begin
        returns[int'(desc_ret_stream)]++;
      end
      if (evt.desc_accepted) begin
        accepted++;
      end
      if (cap_valid) begin
        drops.push_back(int'(cap.cause));
      end
      if (pop_rd_valid) begin
        pops_seen.push_back(int'(pop_rd_desc.addr));
      end
    end
  end

  function automatic gfr_desc_t make_desc(int s, int tag);
    gfr_desc_t d;
    d = '0;
    d.addr = ADDR_W'(64'h1000 * 64'(tag + 1));
    d.length = 32'd512;
    d.stream = 8'(s);
    d.func = 8'(s % FUNCS);
    return d;
  endfunction

  // Send one descriptor, waiting for ready
  task automatic send(int s, int tag);
    s_desc_tvalid = 1'b1;
    s_desc_tdata  = make_desc(s, tag);
    #1;
    while (!s_desc_tready) begin
      @(negedge clk);
      #1;
    end
    @(negedge clk);
    s_desc_tvalid = 1'b0;
  endtask

  task automatic idle(int cycles);
    repeat (cycles) @(negedge clk);
  endtask

  task automatic clear_counts();
    for (int s = 0; s < STREAMS; s++) begin
      returns[s] = 0;
    end
    accepted = 0;
    drops.delete();
    pops_seen.delete();
  endtask

  // Queued descriptors of a reset function are discarded with one return each
  task automatic test_discard();
    int f;
    int a;
    int b;
    int c;
    int first_free;
    int last_return;
    $display("tb_intake: discard of a function's queued descriptors");
    f = 1;
    a = f;
    b = f + FUNCS;
    c = 0;
    if (b >= STREAMS) begin
      b = a;
    end
    func_enable = '1;
    stream_enable = '1;
    clear_counts();
    for (int i = 0; i < DEPTH; i++) begin
      send(a, i);
    end
    if (b != a) begin
      send(b, 10);
    end
    for (int i = 0; i < DEPTH - 1; i++) begin
      send(c, 20 + i);
    end
    idle(4);
    check(accepted == DEPTH + (b != a) + DEPTH - 1, $sformatf("%0d descriptors accepted", accepted));
    check(q_nonempty[a] && q_nonempty[c], "queues empty after the pushes");
    check(returns[a] == 0 && returns[c] == 0, "slot return without a pop");

    // Reset starts, the enables drop and a descriptor of the function is dropped with cause 7
    func_enable[f] = 1'b0;
    for (int s = 0; s < STREAMS; s++) begin
      if (s % FUNCS == f) begin
        stream_enable[s] = 1'b0;
      end
    end
    func_in_reset[f] = 1'b1;
    idle(2);
    if (b != a) begin
      send(b, 11);
      idle(8);
      check(drops.size() == 1 && drops[0] == int'(DCAP_STREAM_RESET), $sformatf(
            "descriptor of a stream in reset not dropped with cause 7 (%0d drops)", drops.size()));
      check(returns[b] == 1, "no slot return for the dropped descriptor");
    end

    // Free the function while the other stream pops one descriptor a cycle
    @(negedge clk);
    func_free_valid = 1'b1;
    func_free_func  = MAX_FUNC_W'(f);
    first_free = cycle;
    @(negedge clk);
    func_free_valid = 1'b0;
    for (int i = 0; i < DEPTH - 1; i++) begin
      pop_valid  = 1'b1;
      pop_stream = MAX_STREAM_W'(c);
      @(negedge clk);
    end
    pop_valid = 1'b0;
    last_return = cycle;
    while (cycle - first_free < 40) begin
      @(negedge clk);
      if (desc_ret_valid) begin
        last_return = cycle;
      end
    end
    check(returns[a] == DEPTH, $sformatf("stream %0d: %0d returns for %0d discarded", a,
                                         returns[a], DEPTH));
    if (b != a) begin
      check(returns[b] == 2, $sformatf("stream %0d: %0d returns, expected 2", b, returns[b]));
    end
    check(returns[c] == DEPTH - 1, $sformatf("stream %0d: %0d returns for %0d pops", c,
                                             returns[c], DEPTH - 1));
    check(!q_nonempty[a] && !q_nonempty[b] && !q_nonempty[c], "queues not empty after the free");
    check(last_return - first_free <= DEPTH + (b != a) + DEPTH + 4, $sformatf(
          "returns took %0d cycles", last_return - first_free));
    check(pops_seen.size() == DEPTH - 1, "pops of the other stream lost");
    foreach (pops_seen[i]) begin
      check(pops_seen[i] == 'h1000 * (21 + i), $sformatf(
            "pop %0d of the other stream returned address 0x%0h", i, pops_seen[i]));
    end
  endtask

  // Descriptors in the first cycle after the reset ends, then after enabling
  task automatic test_after_reset();
    int f;
    int a;
    $display("tb_intake: descriptors in the first cycle after a function reset");
    f = 1;
    a = f;
    clear_counts();

    // Present a descriptor in the cycle the reset ends, with the enables still clear
    @(negedge clk);
    func_in_reset[f] = 1'b0;
    send(a, 30);
    idle(8);
    check(drops.size() == 1 && drops[0] == int'(DCAP_STREAM_DISABLED), $sformatf(
          "first descriptor after the reset: %0d drops, cause %0d", drops.size(),
          (drops.size() != 0) ? drops[0] : 0));
    check(returns[a] == 1, "no slot return for the first descriptor after the reset");
    check(!q_nonempty[a], "descriptor queued while the stream is disabled");

    // Enabled again, the stream takes descriptors
    func_enable[f] = 1'b1;
    stream_enable[a] = 1'b1;
    @(negedge clk);
    send(a, 31);
    idle(4);
    check(accepted == 1 && drops.size() == 1, "descriptor not accepted after enabling");
    check(q_nonempty[a], "accepted descriptor not queued");
  endtask

  initial begin
    string name;
    if (!$value$plusargs("test=%s", name)) begin
      name = "unit_intake";
    end
    $display("tb_intake: build %0d, %0d functions, %0d streams", BUILD, FUNCS, STREAMS);
    idle(3);
    rst_n = 1'b1;
    while (!init_done) begin
      @(negedge clk);
    end
    test_discard();
    test_after_reset();
    $display("tb_intake: %0d checks, %0d errors", checks, errors);
    if (errors == 0) begin
      $display("PASS %s", name);
      $finish;
    end else begin
      $display("FAIL %s", name);
      $fatal(1, "tb_intake failed");
    end
  end

  initial begin
    #1ms;
    $display("FAIL tb_intake: timed out");
    $fatal(1, "tb_intake timed out");
  end

endmodule
