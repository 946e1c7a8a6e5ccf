// Release grant rate testbench
module tb_release_rate;
  import gfr_pkg::*;

  parameter int unsigned BUILD = BUILD_LARGE;

  localparam gfr_cfg_t CFG = build_cfg(BUILD);
  localparam int unsigned DB = CFG.data_bytes;
  localparam int unsigned FUNCS = CFG.funcs;
  localparam int unsigned STREAMS = CFG.streams;
  localparam int unsigned SLOTS = CFG.tags;

  // Reads of one quantum at weight one, so every turn at that weight is a single grant
  localparam int unsigned READ_BEATS = 4;
  localparam int unsigned READS_PER_STREAM = (SLOTS / 2 < 32) ? SLOTS / 2 : 32;
  localparam int unsigned STREAM_A = 0;
  localparam int unsigned STREAM_B = 1;

  // Clock and reset
  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Unit ports
  gfr_func_cfg_t   [       FUNCS-1:0]               func_cfg;
  gfr_stream_cfg_t [     STREAMS-1:0]               stream_cfg;
  logic            [       FUNCS-1:0]               func_quiesce;
  logic            [     STREAMS-1:0]               stream_halted;
  logic                                             issue_valid;
  gfr_issue_t                                       issue;
  logic                                             early_valid;
  gfr_early_t                                       early;
  logic                                             done_valid;
  gfr_done_t                                        done;
  logic                                             credit_valid;
  logic            [     TDEST_W-1:0]               credit_stream;
  logic            [CREDIT_RET_W-1:0]               credit_count;
  logic            [     STREAMS-1:0][CREDIT_W-1:0] stream_credits;
  logic                                             grant_valid;
  logic                                             grant_ready;
  gfr_grant_t                                       grant;
  logic                                             eg_done_valid;
  gfr_eg_done_t                                     eg_done;
  logic                                             slot_free_valid;
  gfr_slot_free_t                                   slot_free;
  logic                                             func_free_valid;
  logic            [  MAX_FUNC_W-1:0]               func_free_func;
  gfr_evt_t                                         evt;
  gfr_evt_func_t                                    evt_func;
  logic                                             init_done;
  logic            [     STREAMS-1:0]               stream_open;
  logic            [     STREAMS-1:0]               stream_reads_left;
  logic            [     STREAMS-1:0]               stream_closing;

  gfr_release_seq #(
      .CFG(CFG)
  ) u_release_seq (
      .clk              (clk),
      .rst_n            (rst_n),
      .init_done        (init_done),
      .func_cfg         (func_cfg),
      .stream_cfg       (stream_cfg),
      .func_quiesce     (func_quiesce),
      .stream_halted    (stream_halted),
      .issue_valid      (issue_valid),
      .issue            (issue),
      .early_valid      (early_valid),
      .early            (early),
      .done_valid       ({1'b0, done_valid}),
      .done             ({gfr_done_t'('0), done}),
      .credit_valid     (credit_valid),
      .credit_stream    (credit_stream),
      .credit_count     (credit_count),
      .stream_credits   (stream_credits),
      .grant_valid      (grant_valid),
      .grant_ready      (grant_ready),
      .grant            (grant),
      .eg_done_valid    (eg_done_valid),
      .eg_done          (eg_done),
      .slot_free_valid  (slot_free_valid),
      .slot_free        (slot_free),
      .func_free_valid  (func_free_valid),
      .func_free_func   (func_free_func),
      .evt              (evt),
      .evt_func         (evt_func),
      .stream_open      (stream_open),
      .stream_reads_left(stream_reads_left),
      .stream_closing   (stream_closing)
  );

  // Grant counts, kept on every taken grant. While both streams have reads, the second stream
  // must take its weight in grants at every turn.
  string test_name;
  int errors;
  longint cycle;
  int grants;
  int grants_of[2];
  longint first_grant;
  longint last_grant;
  int next_slot;
  int weight_b;
  int run_b;
  int last_stream;
  int turns_checked;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n && grant_valid && grant_ready) begin
      if (int'(grant.stream) == STREAM_B) begin
        run_b = (last_stream == STREAM_B) ? run_b + 1 : 1;
      end else if (last_stream == STREAM_B && grants_of[1] < READS_PER_STREAM) begin
        turns_checked++;
        if (run_b != weight_b) begin
          $display("ERROR cycle %0d: stream %0d took %0d grants in its turn, its weight is %0d",
                   cycle, STREAM_B, run_b, weight_b);
          errors++;
        end
      end
      last_stream = int'(grant.stream);
      if (grant.close || (grant.beats != OUT_BEATS_W'(READ_BEATS)) || !grant.read_last) begin
        $display("ERROR cycle %0d: grant of %0d beats on stream %0d, last %0d, close %0d", cycle,
                 grant.beats, grant.stream, grant.read_last, grant.close);
        errors++;
      end
      if (int'(grant.stream) == STREAM_A) begin
        grants_of[0]++;
      end else if (int'(grant.stream) == STREAM_B) begin
        grants_of[1]++;
      end else begin
        $display("ERROR cycle %0d: grant on stream %0d, which has no reads", cycle, grant.stream);
        errors++;
      end
      grants++;
      if (first_grant < 0) first_grant = cycle;
      last_grant = cycle;
    end
  end

  // Append one read of a stream, cut as a whole one-read descriptor
  task automatic issue_read(input int stream);
    issue = '0;
    issue.has_tag = 1'b1;
    issue.slot = MAX_SLOT_W'(next_slot);
    issue.stream = MAX_STREAM_W'(stream);
    issue.func = stream_cfg[stream].func;
    issue.length = READ_LEN_W'(READ_BEATS * DB);
    issue.out_beats = OUT_BEATS_W'(READ_BEATS);
    issue.desc_first = 1'b1;
    issue.desc_last = 1'b1;
    issue_valid = 1'b1;
    @(negedge clk);
    issue_valid = 1'b0;
    next_slot++;
  endtask

  // Return credits in steps the port can carry
  task automatic return_credits(input int stream, input int count);
    while (count > 0) begin
      int step;
      step = (count > 200) ? 200 : count;
      credit_valid = 1'b1;
      credit_stream = TDEST_W'(stream);
      credit_count = CREDIT_RET_W'(step);
      @(negedge clk);
      credit_valid = 1'b0;
      count -= step;
    end
  endtask

  // Load both streams with done reads while their functions are quiesced, then release them and
  // time the grants from the first to the last
  task automatic run_case(input string name, input int weight);
    int base_slot;
    int cycles;
    real rate;
    $display("phase %s: streams %0d and %0d, %0d reads of %0d beats each, weights 1 and %0d", name,
             STREAM_A, STREAM_B, READS_PER_STREAM, READ_BEATS, weight);
    func_cfg[stream_cfg[STREAM_B].func].weight = WEIGHT_W'(weight);
    func_quiesce = '1;
    next_slot = 0;
    base_slot = next_slot;
    for (int k = 0; k < READS_PER_STREAM; k++) begin
      issue_read(STREAM_A);
      issue_read(STREAM_B);
    end
    for (int k = base_slot; k < next_slot; k++) begin
      done = '0;
      done.slot = MAX_SLOT_W'(k);
      done_valid = 1'b1;
      @(negedge clk);
      done_valid = 1'b0;
    end
    return_credits(STREAM_A, READS_PER_STREAM * READ_BEATS);
    return_credits(STREAM_B, READS_PER_STREAM * READ_BEATS);
    repeat (5) @(negedge clk);
    if (grants != 0) begin
      $display("ERROR %s: %0d grants while the functions were quiesced", name, grants);
      errors++;
    end

    // Release the functions and wait for every read
    first_grant = -1;
    last_grant = -1;
    grants_of = '{0, 0};
    weight_b = weight;
    run_b = 0;
    last_stream = -1;
    turns_checked = 0;
    func_quiesce = '0;
    for (int waited = 0; grants < 2 * READS_PER_STREAM && waited < 10000; waited++) begin
      @(negedge clk);
    end
    repeat (5) @(negedge clk);
    cycles = int'(last_grant - first_grant + 1);
    rate = real'(grants) / real'(cycles);
    $display("%s: %0d grants in %0d cycles, %0.3f grants a cycle against 1", name, grants,
             cycles, rate);
    if (grants != 2 * READS_PER_STREAM) begin
      $display("ERROR %s: %0d grants of %0d reads", name, grants, 2 * READS_PER_STREAM);
      errors++;
    end else if (cycles != grants) begin
      $display("ERROR %s: grants took %0d cycles, one a cycle takes %0d", name, cycles, grants);
      errors++;
    end

    $display("%s: stream %0d took %0d grants, stream %0d took %0d, %0d turns of stream %0d checked",
             name, STREAM_A, grants_of[0], STREAM_B, grants_of[1], turns_checked, STREAM_B);
    if (turns_checked == 0) begin
      $display("ERROR %s: no turn of stream %0d was seen between two of stream %0d", name,
               STREAM_B, STREAM_A);
      errors++;
    end
    grants = 0;
    repeat (5) @(negedge clk);
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "tb_release_rate";
    errors = 0;
    cycle = 0;
    grants = 0;
    next_slot = 0;
    first_grant = -1;
    last_grant = -1;
    grants_of = '{0, 0};
    weight_b = 1;
    run_b = 0;
    last_stream = -1;
    turns_checked = 0;
    rst_n = 1'b0;
    func_cfg = '0;
    stream_cfg = '0;
    for (int f = 0; f < FUNCS; f++) begin
      func_cfg[f].weight = WEIGHT_W'(1);
    end
    for (int s = 0; s < STREAMS; s++) begin
      stream_cfg[s].enable = 1'b1;
      stream_cfg[s].func = MAX_FUNC_W'(s % FUNCS);
    end
    func_quiesce = '0;
    stream_halted = '0;
    issue_valid = 1'b0;
    issue = '0;
    early_valid = 1'b0;
    early = '0;
    done_valid = 1'b0;
    done = '0;
    credit_valid = 1'b0;
    credit_stream = '0;
    credit_count = '0;
    grant_ready = 1'b1;
    eg_done_valid = 1'b0;
    eg_done = '0;
    func_free_valid = 1'b0;
    func_free_func = '0;
    stream_open = '0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    while (!init_done) @(negedge clk);
    $display("%s: build %0d, %0d streams, %0d slots", test_name, BUILD, STREAMS, SLOTS);

    run_case("two streams", 1);
    run_case("two streams weighted", 3);

    if (errors != 0) begin
      $display("FAIL %s", test_name);
      $fatal(1, "%s: %0d errors", test_name, errors);
    end
    $display("PASS %s", test_name);
    $finish;
  end

endmodule
