// Guard check unit testbench

module tb_guard;
  import gfr_pkg::*;

  parameter int unsigned BUILD = BUILD_LARGE;
  parameter int unsigned DESCRIPTORS = 400;

  localparam gfr_cfg_t CFG = build_cfg(BUILD);
  localparam int unsigned DB = CFG.data_bytes;
  localparam int unsigned DATA_BITS = DB * 8;
  localparam int unsigned GROUPS = DB / PI_BYTES;
  localparam int unsigned STREAMS = CFG.streams;
  localparam int unsigned STREAM_W = clog2_min1(STREAMS);
  localparam int unsigned FUNC_W = clog2_min1(CFG.funcs);
  localparam int unsigned ACTIVE = (STREAMS < 4) ? STREAMS : 4;

  // Kinds of block
  localparam int BLOCK_GOOD = 0;
  localparam int BLOCK_DATA_BAD = 1;
  localparam int BLOCK_GUARD_BAD = 2;
  localparam int BLOCK_ESCAPE = 3;
  localparam int BLOCK_MARKED = 4;
  localparam int BLOCK_MARKED_PI = 5;
  localparam int BLOCK_KINDS = 6;

  logic                               clk;
  logic                               rst_n;

  logic               [  STREAMS-1:0] next_select;
  logic                               next_same;
  logic                               next_long;
  logic                               beat_valid;
  logic               [ STREAM_W-1:0] beat_stream;
  gfr_pi_t                            beat_pi;
  logic                               beat_last;
  logic               [DATA_BITS-1:0] beat_data;
  logic               [   GROUPS-1:0] beat_marked;
  gfr_guard_verdict_t                 verdict;
  logic                               fail_valid;
  gfr_guard_verdict_t                 fail_verdict;
  logic               [ STREAM_W-1:0] fail_stream;
  logic               [   FUNC_W-1:0] fail_func;
  logic               [   USER_W-1:0] fail_user;
  logic                               fail_long;
  logic                               guard_cap_valid;
  gfr_pi_cap_t                        guard_cap;

  gfr_eg_guard #(
      .CFG(CFG)
  ) dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .next_select    (next_select),
      .next_same      (next_same),
      .next_long      (next_long),
      .beat_valid     (beat_valid),
      .beat_stream    (beat_stream),
      .beat_pi        (beat_pi),
      .beat_last      (beat_last),
      .beat_data      (beat_data),
      .beat_marked    (beat_marked),
      .verdict        (verdict),
      .fail_valid     (fail_valid),
      .fail_verdict   (fail_verdict),
      .fail_stream    (fail_stream),
      .fail_func      (fail_func),
      .fail_user      (fail_user),
      .fail_long      (fail_long),
      .guard_cap_valid(guard_cap_valid),
      .guard_cap      (guard_cap)
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // Bytewise CRC-16/T10-DIF, from its definition
  function automatic logic [15:0] crc16(input byte unsigned data[$], input int first,
                                        input int count);
    logic [15:0] crc;
    crc = '0;
    for (int i = first; i < first + count; i++) begin
      crc ^= {data[i], 8'h00};
      for (int b = 0; b < 8; b++) begin
        crc = crc[15] ? ((crc << 1) ^ 16'h8BB7) : (crc << 1);
      end
    end
    return crc;
  endfunction

  // One descriptor of one stream, as its bytes leave
  class desc_c;
    int                  stream;
    bit                  check;
    bit                  long_interval;
    int                  block_bytes;
    int                  blocks;
    byte unsigned        data          [$];
    bit                  marked        [$];
    int                  kinds         [$];
    logic         [15:0] expected      [$];
    int                  next_beat;
    int                  beats;
  endclass

  desc_c        streams_q       [     ACTIVE];
  bit           busy            [     ACTIVE];
  string        test_name;
  int           errors;
  int           beats_sent;
  int           failures_seen;
  int           tested_blocks;
  int           skipped_blocks;
  int           checked_descs;
  int           kind_seen       [BLOCK_KINDS];
  bit           pi_position_seen[          2] [GROUPS];

  // Failure waiting for its capture
  logic  [15:0] cap_expected;
  logic  [15:0] cap_received;
  int           cap_block;
  int           cap_stream;
  bit           cap_pending;

  task automatic fail(input string message);
    errors++;
    if (errors <= 20) begin
      $display("ERROR: %s", message);
    end
  endtask

  function automatic bit chance(input int percent);
    return ($urandom % 100) < percent;
  endfunction

  // Build a descriptor of whole extended blocks, with planned faults
  function automatic desc_c make_desc(input int stream);
    desc_c desc;
    int data_bytes;
    desc = new;
    desc.stream = stream;
    desc.check = !chance(10);
    desc.long_interval = chance(40);
    data_bytes = desc.long_interval ? PI_LONG_DATA : PI_SHORT_DATA;
    desc.block_bytes = data_bytes + PI_BYTES;
    desc.blocks = desc.long_interval ? 1 + $urandom % 17 : 1 + $urandom % 20;
    for (int m = 0; m < desc.blocks; m++) begin
      int kind;
      int start;
      logic [15:0] guard;
      logic [15:0] app_tag;
      kind  = chance(50) ? BLOCK_GOOD : $urandom % BLOCK_KINDS;
      start = desc.data.size();
      for (int i = 0; i < data_bytes; i++) begin
        desc.data.push_back(chance(3) ? 8'hFF : byte'($urandom));
        desc.marked.push_back(1'b0);
      end
      guard = crc16(desc.data, start, data_bytes);
      desc.expected.push_back(guard);
      app_tag = 16'($urandom);
      if (app_tag == APP_TAG_ESCAPE) app_tag = 16'h1234;
      case (kind)
        BLOCK_DATA_BAD: begin
          int at;
          at = start + $urandom % data_bytes;
          desc.data[at] = desc.data[at] ^ (8'h01 << ($urandom % 8));
          desc.expected[m] = crc16(desc.data, start, data_bytes);
        end
        BLOCK_GUARD_BAD: guard = guard ^ (16'h0001 << ($urandom % 16));
        BLOCK_ESCAPE: begin
          app_tag = APP_TAG_ESCAPE;
          if (chance(50)) guard = ~guard;
        end
        BLOCK_MARKED: begin
          desc.marked[start+$urandom%data_bytes] = 1'b1;
          if (chance(50)) guard = ~guard;
        end
        default: ;
      endcase
      desc.data.push_back(guard[15:8]);
      desc.data.push_back(guard[7:0]);
      desc.data.push_back(app_tag[15:8]);
      desc.data.push_back(app_tag[7:0]);
      for (int i = 0; i < 4; i++) begin
        desc.data.push_back(byte'($urandom));
      end
      for (int i = 0; i < PI_BYTES; i++) begin
        desc.marked.push_back(kind == BLOCK_MARKED_PI && i == 5);
      end
      if (kind == BLOCK_MARKED_PI && chance(50)) begin
        desc.data[start+data_bytes] = ~desc.data[start+data_bytes];
      end
      desc.kinds.push_back(kind);
    end
    desc.next_beat = 0;
    desc.beats = (desc.data.size() + DB - 1) / DB;
    return desc;
  endfunction

  // Drive one beat and check its verdict against the bytewise model
  task automatic send_beat(input int slot);
    int base;
    int pi_block;
    int pi_group;
    bit expect_test;
    bit expect_fail;
    logic [15:0] received;

    base = streams_q[slot].next_beat * DB;
    beat_valid = 1'b1;
    beat_stream = STREAM_W'(streams_q[slot].stream);
    beat_pi.check = streams_q[slot].check;
    beat_pi.long_interval = streams_q[slot].long_interval;
    beat_last = streams_q[slot].next_beat == streams_q[slot].beats - 1;
    beat_marked = '0;
    for (int j = 0; j < DB; j++) begin
      if (base + j < streams_q[slot].data.size()) begin
        beat_data[j*8+:8] = streams_q[slot].data[base+j];
        if (streams_q[slot].marked[base+j]) beat_marked[j/PI_BYTES] = 1'b1;
      end else begin
        beat_data[j*8+:8] = byte'($urandom);
        beat_marked[j/PI_BYTES] = chance(20);
      end
    end

    // Find the PI field in the beat, if any
    pi_block = -1;
    pi_group = 0;
    for (int m = 0; m < streams_q[slot].blocks; m++) begin
      int pi_at;
      pi_at = m * streams_q[slot].block_bytes + streams_q[slot].block_bytes - PI_BYTES;
      if (pi_at >= base && pi_at < base + DB) begin
        pi_block = m;
        pi_group = (pi_at - base) / PI_BYTES;
      end
    end

    expect_test = 1'b0;
    expect_fail = 1'b0;
    received = '0;
    if (pi_block >= 0 && streams_q[slot].check) begin
      int first;
      int kind;
      bit marked;
      first  = pi_block * streams_q[slot].block_bytes;
      kind   = streams_q[slot].kinds[pi_block];
      marked = 1'b0;
      for (int i = 0; i < streams_q[slot].block_bytes; i++) begin
        marked |= streams_q[slot].marked[first+i];
      end
      received = {
        streams_q[slot].data[first+streams_q[slot].block_bytes-8],
        streams_q[slot].data[first+streams_q[slot].block_bytes-7]
      };
      expect_test = !marked && ({
        streams_q[slot].data[first+streams_q[slot].block_bytes-6],
        streams_q[slot].data[first+streams_q[slot].block_bytes-5]
      } != APP_TAG_ESCAPE);
      expect_fail = expect_test && (received != streams_q[slot].expected[pi_block]);
      kind_seen[kind]++;
      pi_position_seen[streams_q[slot].long_interval][pi_group] = 1'b1;
      if (expect_test) tested_blocks++;
      else skipped_blocks++;
    end

    #0.5;
    if (verdict.test != expect_test) begin
      fail($sformatf(
           "stream %0d beat %0d: test %0b, expected %0b",
           streams_q[slot].stream,
           streams_q[slot].next_beat,
           verdict.test,
           expect_test
           ));
    end else if (expect_test) begin
      if ((verdict.syndrome != '0) != expect_fail) begin
        fail($sformatf(
             "stream %0d block %0d: failure %0b, expected %0b (guard %04h, crc %04h)",
             streams_q[slot].stream,
             pi_block,
             verdict.syndrome != '0,
             expect_fail,
             received,
             streams_q[slot].expected[pi_block]
             ));
      end
      if (verdict.received != received) begin
        fail($sformatf(
             "block %0d: received guard %04h, expected %04h", pi_block, verdict.received, received
             ));
      end
      if (int'(verdict.block) != pi_block || int'(verdict.group) != pi_group) begin
        fail($sformatf(
             "block %0d group %0d: verdict gives block %0d group %0d",
             pi_block,
             pi_group,
             verdict.block,
             verdict.group
             ));
      end
    end

    // Pass a failure to the capture stage, as the output does when the beat leaves
    fail_valid   = expect_test && (verdict.syndrome != '0);
    fail_verdict = verdict;
    fail_stream  = beat_stream;
    fail_func    = FUNC_W'(streams_q[slot].stream);
    fail_user    = USER_W'(pi_block);
    fail_long    = streams_q[slot].long_interval;
    if (fail_valid) begin
      failures_seen++;
      cap_pending  = 1'b1;
      cap_expected = streams_q[slot].expected[pi_block];
      cap_received = received;
      cap_block    = pi_block;
      cap_stream   = streams_q[slot].stream;
    end

    streams_q[slot].next_beat++;
    beats_sent++;
  endtask

  // Check the capture one cycle after the failure
  always @(posedge clk) begin
    #0.25;
    if (cap_pending) begin
      cap_pending = 1'b0;
      if (!guard_cap_valid) begin
        fail("no capture after a failure");
      end else if (guard_cap.expected != cap_expected || guard_cap.received != cap_received ||
                   int'(guard_cap.block) != cap_block || int'(guard_cap.stream) != cap_stream) begin
        fail($sformatf(
             "capture: expected %04h received %04h block %0d, model %04h %04h %0d",
             guard_cap.expected,
             guard_cap.received,
             guard_cap.block,
             cap_expected,
             cap_received,
             cap_block
             ));
      end
    end else if (guard_cap_valid) begin
      fail("capture without a failure");
    end
  end

  initial begin
    int started;
    int finished;
    int pending;
    rst_n = 1'b0;
    next_select = '0;
    next_same = 1'b0;
    next_long = 1'b0;
    beat_valid = 1'b0;
    fail_valid = 1'b0;
    cap_pending = 1'b0;
    beat_stream = '0;
    beat_pi = '0;
    beat_last = 1'b0;
    beat_data = '0;
    beat_marked = '0;
    fail_verdict = '0;
    fail_stream = '0;
    fail_func = '0;
    fail_user = '0;
    fail_long = 1'b0;
    errors = 0;
    beats_sent = 0;
    failures_seen = 0;
    tested_blocks = 0;
    skipped_blocks = 0;
    checked_descs = 0;
    busy = '{default: 1'b0};
    kind_seen = '{default: 0};
    pi_position_seen = '{default: '0};

    if (!$value$plusargs("test=%s", test_name)) begin
      test_name = "unit_guard";
    end

    // Check the reference CRC first
    begin
      byte unsigned check_bytes[$];
      check_bytes = {"1", "2", "3", "4", "5", "6", "7", "8", "9"};
      if (crc16(check_bytes, 0, 9) != 16'hD0DB) fail("bytewise CRC check value is not 0xD0DB");
    end

    repeat (3) @(posedge clk);
    #0.5 rst_n = 1'b1;
    $display("guard unit: build %0d, %0d bytes a beat, %0d descriptors on %0d streams", BUILD, DB,
             DESCRIPTORS, ACTIVE);

    // Interleave descriptors of several streams beat by beat, with idle cycles. Each beat is
    // chosen a cycle before it is sent, because the guard selects the stream's state then.
    started  = 0;
    finished = 0;
    pending  = -1;
    while (finished < DESCRIPTORS) begin
      int slot;
      @(negedge clk);
      beat_valid = 1'b0;
      fail_valid = 1'b0;

      // Send the beat chosen last cycle
      if (pending >= 0) begin
        send_beat(pending);
        if (streams_q[pending].next_beat == streams_q[pending].beats) begin
          busy[pending] = 1'b0;
          finished++;
          if (finished % 100 == 0) begin
            $display(
                "guard unit: %0d descriptors done, %0d blocks tested, %0d skipped, %0d failures",
                finished, tested_blocks, skipped_blocks, failures_seen);
          end
        end
      end

      // Start descriptors on free slots
      for (int s = 0; s < ACTIVE; s++) begin
        if (!busy[s] && started < DESCRIPTORS) begin
          streams_q[s] = make_desc(s * (STREAMS / ACTIVE) + $urandom % (STREAMS / ACTIVE));
          busy[s] = 1'b1;
          started++;
          if (streams_q[s].check) checked_descs++;
        end
      end

      // Choose the next beat, or leave an idle cycle with a random stream ahead
      pending = -1;
      slot = $urandom % ACTIVE;
      if (!chance(15) && busy[slot]) pending = slot;
      next_select = '0;
      if (pending >= 0) begin
        next_select[streams_q[pending].stream] = 1'b1;
        next_same = beat_valid && (beat_stream == STREAM_W'(streams_q[pending].stream));
        next_long = streams_q[pending].long_interval;
      end else begin
        next_select[$urandom%STREAMS] = chance(50);
        next_same = beat_valid && chance(50);
        next_long = chance(50);
      end
    end
    @(negedge clk);
    beat_valid = 1'b0;
    fail_valid = 1'b0;
    repeat (3) @(posedge clk);

    // Every PI lane position, both intervals and every kind of block must have been seen
    for (int l = 0; l < 2; l++) begin
      for (int g = 0; g < GROUPS; g++) begin
        if (!pi_position_seen[l][g]) begin
          fail($sformatf(
               "PI field never seen in group %0d with the %0s interval", g, l ? "long" : "short"));
        end
      end
    end
    for (int k = 0; k < BLOCK_KINDS; k++) begin
      if (kind_seen[k] == 0) fail($sformatf("block kind %0d never checked", k));
    end
    if (failures_seen == 0 || tested_blocks == 0 || skipped_blocks == 0) begin
      fail("no failure, tested block or skipped block seen");
    end

    $display(
        "guard unit: %0d beats, %0d checked descriptors, %0d blocks tested, %0d skipped, %0d failures",
        beats_sent, checked_descs, tested_blocks, skipped_blocks, failures_seen);
    if (errors == 0) begin
      $display("PASS %s", test_name);
      $finish;
    end else begin
      $display("FAIL %s: %0d errors", test_name, errors);
      $fatal(1, "%s failed", test_name);
    end
  end

endmodule
