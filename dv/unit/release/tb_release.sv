// Release and egress unit testbench

module tb_release;
  import gfr_pkg::*;

  parameter int unsigned BUILD = BUILD_LARGE;
  parameter int unsigned RANDOM_CYCLES = 20000;
  // Pass null beats to an egress that sends them, check them on the output and take the open
  // streams from the egress
  parameter bit CLOSE_TO_EGRESS = 1'b0;
  // Read-done messages sent in one cycle, on either lane
  parameter int unsigned DONE_LANES = 2;

  localparam gfr_cfg_t CFG = build_cfg(BUILD);
  localparam int unsigned DB = CFG.data_bytes;
  localparam int unsigned DATA_BITS = DB * 8;
  localparam int unsigned BANKS = CFG.banks;
  localparam int unsigned LANES = cfg_lanes(CFG);
  localparam int unsigned BANK_ADDR_W = $clog2(cfg_bank_beats(CFG));
  localparam int unsigned FUNCS = CFG.funcs;
  localparam int unsigned STREAMS = CFG.streams;
  localparam int unsigned SLOTS = CFG.tags;
  localparam int unsigned BLOCKS = cfg_blocks(CFG);
  localparam int unsigned BPB = cfg_beats_per_block(CFG);
  localparam int unsigned BUF_BEATS = cfg_buf_beats(CFG);
  localparam int unsigned MAX_MRRS = CFG.max_mrrs;
  localparam longint NEVER = 64'h7fff_ffff_ffff_ffff;

  // Descriptors of another stream ahead of a null beat on a stalled output
  localparam int RECLOSE_AHEAD[7] = '{1, 3, 4, 5, 6, 7, 8};

  // Latency left for release and egress out of the 16-cycle budget
  localparam int unsigned LATENCY_LIMIT = 16 - 2 - 4 - 1;

  // One read as the splitter cut it, with its planned outcome
  typedef struct packed {
    int                stream;
    int                func;
    int                user;
    bit                irq;
    longint            addr;
    int                length;
    int                offset;
    int                desc_off;
    bit                first;
    bit                last;
    bit                flush;
    bit                has_tag;
    int                err;
    int                received;
    bit                poisoned;
    logic [127:0]      poison_chunks;
    bit                manual;
    bit                early_wanted;
    int                slot;
    int                nblocks;
    int                place;
    logic [15:0][15:0] blocks;
    int                host_beats;
    int                out_beats;
    longint            early_cycle;
    longint            done_cycle;
    bit                early_sent;
    bit                done_sent;
    bit                released;
  } read_t;

  // One expected output beat
  typedef struct packed {
    logic [1023:0] data;
    logic [127:0]  keep;
    bit            last;
    int            user;
    int            err;
    bit            irq;
    int            func;
    bit            null_beat;
  } beat_t;

  // Clock and reset
  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Unit ports
  gfr_func_cfg_t   [       FUNCS-1:0]                  func_cfg;
  gfr_stream_cfg_t [     STREAMS-1:0]                  stream_cfg;
  logic            [       FUNCS-1:0]                  func_quiesce;
  logic            [     STREAMS-1:0]                  stream_halted;
  logic                                                issue_valid;
  gfr_issue_t                                          issue;
  logic                                                early_valid;
  gfr_early_t                                          early;
  logic            [             1:0]                  done_valid;
  gfr_done_t       [             1:0]                  done;
  logic                                                credit_valid;
  logic            [     TDEST_W-1:0]                  credit_stream;
  logic            [CREDIT_RET_W-1:0]                  credit_count;
  logic            [     STREAMS-1:0][   CREDIT_W-1:0] stream_credits;
  logic                                                grant_valid;
  logic                                                grant_ready;
  gfr_grant_t                                          grant;
  logic                                                eg_done_valid;
  gfr_eg_done_t                                        eg_done;
  logic                                                slot_free_valid;
  gfr_slot_free_t                                      slot_free;
  logic                                                func_free_valid;
  logic            [  MAX_FUNC_W-1:0]                  func_free_func;
  logic            [       FUNCS-1:0]                  grant_func_queued;
  gfr_evt_t                                            rel_evt;
  gfr_evt_func_t                                       rel_evt_func;
  logic                                                rel_init_done;
  logic                                                eg_init_done;
  logic            [       BANKS-1:0]                  brd_valid;
  logic            [       BANKS-1:0][BANK_ADDR_W-1:0] brd_addr;
  logic            [       BANKS-1:0]                  brd_gnt;
  logic            [       BANKS-1:0]                  brd_rvalid;
  logic            [       BANKS-1:0][  DATA_BITS-1:0] brd_data;
  logic            [       BANKS-1:0][      LANES-1:0] brd_poison;
  logic                                                m_axis_tvalid;
  logic                                                m_axis_tready;
  logic            [   DATA_BITS-1:0]                  m_axis_tdata;
  logic            [          DB-1:0]                  m_axis_tkeep;
  logic                                                m_axis_tlast;
  logic            [     TDEST_W-1:0]                  m_axis_tdest;
  gfr_eg_user_t                                        m_axis_tuser;
  logic            [       FUNCS-1:0]                  func_busy;
  logic                                                desc_irq_valid;
  logic            [  MAX_FUNC_W-1:0]                  desc_irq_func;
  gfr_evt_t                                            eg_evt;
  gfr_evt_func_t                                       eg_evt_func;
  logic            [     STREAMS-1:0]                  stream_open;
  logic            [     STREAMS-1:0]                  eg_stream_open;
  logic            [     STREAMS-1:0]                  stream_reads_left;
  logic            [     STREAMS-1:0]                  stream_closing;
  logic                                                eg_grant_valid;
  logic                                                eg_grant_ready;

  gfr_release_seq #(
      .CFG(CFG)
  ) u_release_seq (
      .clk              (clk),
      .rst_n            (rst_n),
      .init_done        (rel_init_done),
      .func_cfg         (func_cfg),
      .stream_cfg       (stream_cfg),
      .func_quiesce     (func_quiesce),
      .stream_halted    (stream_halted),
      .issue_valid      (issue_valid),
      .issue            (issue),
      .early_valid      (early_valid),
      .early            (early),
      .done_valid       (done_valid),
      .done             (done),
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
      .grant_func_queued(grant_func_queued),
      .evt              (rel_evt),
      .evt_func         (rel_evt_func),
      .stream_open      (stream_open),
      .stream_reads_left(stream_reads_left),
      .stream_closing   (stream_closing)
  );

  // Take open descriptors from the model, or from the egress when it sends the null beats
  always_comb begin
    for (int s = 0; s < STREAMS; s++) begin
      stream_open[s] = CLOSE_TO_EGRESS ? eg_stream_open[s] : open_model[s];
    end
  end

  // Null beats stop at the testbench unless the egress takes them
  assign eg_grant_valid = grant_valid && (CLOSE_TO_EGRESS || !grant.close);
  assign grant_ready = (grant.close && !CLOSE_TO_EGRESS) ? 1'b1 : eg_grant_ready;

  gfr_egress #(
      .CFG      (CFG),
      .eg_user_t(gfr_eg_user_t)
  ) u_egress (
      .clk           (clk),
      .rst_n         (rst_n),
      .init_done     (eg_init_done),
      .issue_valid   (issue_valid),
      .issue         (issue),
      .early_valid   (early_valid),
      .early         (early),
      .done_valid    (done_valid),
      .done          (done),
      .grant_valid   (eg_grant_valid),
      .grant_ready   (eg_grant_ready),
      .grant         (grant),
      .brd_valid     (brd_valid),
      .brd_addr      (brd_addr),
      .brd_gnt       (brd_gnt),
      .brd_busy      (~brd_gnt),
      .brd_rvalid    (brd_rvalid),
      .brd_data      (brd_data),
      .brd_poison    (brd_poison),
      .m_axis_tvalid (m_axis_tvalid),
      .m_axis_tready (m_axis_tready),
      .m_axis_tdata  (m_axis_tdata),
      .m_axis_tkeep  (m_axis_tkeep),
      .m_axis_tlast  (m_axis_tlast),
      .m_axis_tdest  (m_axis_tdest),
      .m_axis_tuser  (m_axis_tuser),
      .eg_done_valid (eg_done_valid),
      .eg_done       (eg_done),
      .func_busy     (func_busy),
      .desc_irq_valid(desc_irq_valid),
      .desc_irq_func (desc_irq_func),
      .evt           (eg_evt),
      .evt_func      (eg_evt_func),
      .stream_open   (eg_stream_open)
  );

  // Model state
  longint cycle;
  int errors;
  read_t pend_q[STREAMS][$];
  read_t live[SLOTS];
  bit live_valid[SLOTS];
  bit dropped[SLOTS];
  int free_slots[$];
  int free_blocks[$];
  int owner[BUF_BEATS];
  beat_t exp_q[STREAMS][$];
  int stream_live[STREAMS];
  int stream_cap[STREAMS];
  int func_mrrs[FUNCS];
  int func_weight[FUNCS];
  int issue_pointer;
  read_t free_expect[$];
  int desc_done_expect[$];
  int irq_expect[$];

  // Open descriptors, owed null beats and reads left per stream
  bit open_model[STREAMS];
  bit closing_model[STREAMS];
  int normal_left[STREAMS];
  int flush_left[STREAMS];
  bit hold_returns[STREAMS];
  int closes_seen;
  int closes_of[STREAMS];
  int close_credits[STREAMS];
  int cov_close_in_egress;
  int cov_close_in_queue;
  int rate_stream;
  bit rate_all;
  int deficit_stream;
  int deficit_grants[$];
  int rate_grants;
  longint rate_first;
  longint rate_last;
  longint free_cycle;

  // Consumer credits
  longint returned[STREAMS];
  longint consumed[STREAMS];
  int window[STREAMS];
  int to_return[STREAMS];
  int credit_pointer;

  // Buffer model
  logic [DATA_BITS-1:0] bmem[BUF_BEATS];
  logic [LANES-1:0] bpois[BUF_BEATS];
  logic [BANKS-1:0] stage_valid;
  int stage_beat[BANKS];

  bit trace;
  string test_name;
  logic [FUNCS-1:0] quiesce_before;
  logic [STREAMS-1:0] halted_before;
  bit issued_now;
  // Knobs
  int knob_ready_pct;
  int knob_refuse_pct;
  int knob_credit_pct;
  int knob_max_delay;
  int knob_err_pct;
  int knob_poison_pct;
  int knob_flush_pct;
  int knob_early_pct;
  bit knob_issue;
  bit knob_noise;

  // Measurements and cover points
  longint beats_out[STREAMS];
  longint total_beats;
  longint granted_beats[STREAMS];
  longint granted_total;
  int latency_slot;
  longint latency_done_cycle;
  int latency_stream;
  int latency_result;
  longint quiet_grants;
  int cov_b2b_grants;
  int cov_cross_job_forward;
  int cov_pair;
  int cov_refused;
  int cov_zero_grant;
  int cov_partial_grant;
  int cov_ur_beats;
  int cov_ca_beats;
  int cov_abort_beats;
  int cov_poison_beats;
  int cov_backpressure;
  int cov_one_byte;
  int cov_reset_mid_read;
  int cov_unaligned_b2b;
  int cov_abort_end;
  int cov_converted;
  int cov_tagless;
  int cov_flush_only;
  int cov_two_dones;
  int last_grant_stream;
  longint last_grant_cycle;
  bit last_job_end;
  int last_job_stream;
  int reads_released;
  int descs_done;

  // Report a failure
  task automatic fail(input string message);
    errors++;
    if (errors <= 20) begin
      $display("ERROR cycle %0d: %s", cycle, message);
    end
  endtask

  function automatic bit chance(input int percent);
    return ($urandom % 100) < percent;
  endfunction

  // Host memory contents
  function automatic logic [7:0] mem_byte(input longint address);
    longint unsigned mixed;
    mixed = longint'(address) * 64'h9E37_79B9_7F4A_7C15;
    return mixed[63:56] ^ mixed[31:24];
  endfunction

  function automatic int host_beats_of(input longint address, input int length);
    return (int'(address % DB) + length + DB - 1) / DB;
  endfunction

  // Cut a descriptor into reads and queue its expected beats
  task automatic add_desc(input int stream, input longint address, input int length,
                          input bit flush, input bit manual, input bit irq, input int user);
    int func;
    int mrrs;
    int offset;
    longint at;
    logic [7:0] data_bytes[$];
    int codes[$];
    beat_t beat;
    logic [1023:0] beat_data;
    logic [127:0] beat_keep;
    int fill;
    func = stream % FUNCS;
    mrrs = func_mrrs[func];
    offset = 0;
    at = address;
    if (length == 1) begin
      cov_one_byte++;
    end
    while (offset < length) begin
      read_t read;
      longint boundary;
      int chunks;
      boundary = (at / mrrs + 1) * mrrs;
      read = '0;
      read.stream = stream;
      read.func = func;
      read.user = user;
      read.irq = irq;
      read.addr = at;
      read.length = int'(boundary - at);
      if (read.length > length - offset) begin
        read.length = length - offset;
      end
      read.offset = offset;
      read.desc_off = int'(address % DB);
      read.first = (offset == 0);
      read.last = (offset + read.length == length);
      read.flush = flush;
      read.has_tag = !flush || chance(40);
      read.manual = manual;
      read.early_wanted = chance(knob_early_pct);
      read.err = ERR_NONE;
      read.received = read.length;
      if (flush) begin
        read.err = ERR_ABORT;
        read.received = 0;
      end else if (chance(knob_err_pct)) begin
        longint cut;
        case ($urandom % 3)
          0: read.err = ERR_UR;
          1: read.err = ERR_CA;
          default: read.err = ERR_ABORT;
        endcase
        // Data stops at a 64-byte host boundary inside the read, or before its first byte
        cut = ((at / 64) + 1 + ($urandom % ((read.length / 64) + 1))) * 64;
        if (chance(20) || cut >= at + read.length) begin
          read.received = 0;
        end else begin
          read.received = int'(cut - at);
        end
      end
      if (!flush && (read.received > 0) && chance(knob_poison_pct)) begin
        logic [127:0] chunk_mask;
        read.poisoned = 1'b1;
        chunks = int'((at + read.received - 1) / 64 - at / 64) + 1;
        chunk_mask = '0;
        for (int k = 0; k < chunks; k++) begin
          chunk_mask[k] = chance(40);
        end
        chunk_mask[$urandom%chunks] = 1'b1;
        read.poison_chunks = chunk_mask;
      end

      // Expected bytes of the read
      for (int k = 0; k < read.length; k++) begin
        longint host;
        host = at + k;
        if (flush) begin
          data_bytes.push_back(8'h00);
          codes.push_back(ERR_ABORT);
        end else if (k >= read.received) begin
          data_bytes.push_back(8'h00);
          codes.push_back(read.err);
        end else begin
          data_bytes.push_back(mem_byte(host));
          codes.push_back(
              (read.poisoned && read.poison_chunks[int'(host/64-at/64)]) ? ERR_POISON : ERR_NONE);
        end
      end
      pend_q[stream].push_back(read);
      offset += read.length;
      at += read.length;
    end

    // Pack from lane zero
    beat = '0;
    beat_data = '0;
    beat_keep = '0;
    fill = 0;
    for (int k = 0; k < length; k++) begin
      beat_data[fill*8+:8] = data_bytes[k];
      beat_keep[fill] = 1'b1;
      if (codes[k] > beat.err) begin
        beat.err = codes[k];
      end
      fill++;
      if (fill == DB || k == length - 1) begin
        beat.data = beat_data;
        beat.keep = beat_keep;
        beat_data = '0;
        beat_keep = '0;
        beat.last = (k == length - 1);
        beat.user = user;
        beat.irq  = irq;
        beat.func = func;
        exp_q[stream].push_back(beat);
        beat = '0;
        fill = 0;
      end
    end
  endtask

  // Random descriptor for a stream
  task automatic add_random_desc(input int stream, input int max_length);
    longint address;
    int length;
    int kind;
    address = {$urandom, $urandom} & 64'h0000_0fff_ffff_ffff;
    kind = $urandom % 100;
    if (kind < 4) begin
      length = 1;
      if (chance(50)) begin
        address = address | 64'hfff;
      end
    end else if (kind < 20) begin
      length = 1 + ($urandom % DB);
    end else if (kind < 40) begin
      length = DB + ($urandom % (4 * DB));
    end else if (kind < 75) begin
      length = 1 + ($urandom % (2 * MAX_MRRS));
    end else begin
      length = 1 + ($urandom % max_length);
    end
    if (chance(15)) begin
      address = (address & ~64'hfff) | (64'h1000 - 64'(1 + ($urandom % 256)));
    end
    if (chance(10)) begin
      address = address & ~64'(DB - 1);
    end
    add_desc(stream, address, length, chance(knob_flush_pct), 1'b0, chance(30), $urandom % 256);
  endtask

  // Outstanding work
  function automatic bit idle();
    for (int s = 0; s < STREAMS; s++) begin
      if (pend_q[s].size() != 0 || exp_q[s].size() != 0 || closing_model[s]) begin
        return 1'b0;
      end
    end
    for (int t = 0; t < SLOTS; t++) begin
      if (live_valid[t]) begin
        return 1'b0;
      end
    end
    return free_expect.size() == 0 && !m_axis_tvalid;
  endfunction

  task automatic wait_idle(input string phase, input int limit);
    int waited;
    waited = 0;
    while (!idle() && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    if (idle()) begin
      check_credits(phase);
    end else begin
      fail($sformatf("%s did not drain in %0d cycles", phase, limit));
      for (int s = 0; s < STREAMS; s++) begin
        if (pend_q[s].size() != 0 || exp_q[s].size() != 0) begin
          $display("  stream %0d: %0d reads to issue, %0d beats expected, credits %0d", s,
                   pend_q[s].size(), exp_q[s].size(), stream_credits[s]);
          $display("    head slot %0d valid %0d done %0d, %0d live reads",
                   u_release_seq.head_slot[s], u_release_seq.head_valid[s],
                   u_release_seq.head_done[s], stream_live[s]);
        end
      end
    end
  endtask

  // Once every credit is back, each counter holds what the consumer returned and did not use
  task automatic check_credits(input string phase);
    int waited;
    bit pending;
    waited = 0;
    do begin
      @(negedge clk);
      pending = 1'b0;
      for (int s = 0; s < STREAMS; s++) begin
        if (to_return[s] > 0) pending = 1'b1;
      end
      waited++;
    end while (pending && waited < 20000);
    if (pending) begin
      fail($sformatf("%s: credits still owed after %0d cycles", phase, waited));
    end
    repeat (3) @(negedge clk);
    for (int s = 0; s < STREAMS; s++) begin
      longint held;
      held = returned[s] - consumed[s];
      if (longint'(stream_credits[s]) != held) begin
        fail($sformatf(
             "%s: stream %0d holds %0d credits, expected %0d", phase, s, stream_credits[s], held));
      end
    end
  endtask

  // Clear the model, as after a hardware reset
  task automatic clear_model();
    free_slots.delete();
    free_blocks.delete();
    free_expect.delete();
    desc_done_expect.delete();
    irq_expect.delete();
    for (int t = 0; t < SLOTS; t++) begin
      free_slots.push_back(t);
      live_valid[t] = 1'b0;
      dropped[t] = 1'b0;
    end
    for (int b = 0; b < BLOCKS; b++) begin
      free_blocks.push_back(b);
    end
    for (int a = 0; a < BUF_BEATS; a++) begin
      owner[a] = -1;
    end
    for (int s = 0; s < STREAMS; s++) begin
      pend_q[s].delete();
      exp_q[s].delete();
      stream_live[s] = 0;
      stream_cap[s] = SLOTS;
      normal_left[s] = 0;
      flush_left[s] = 0;
      open_model[s] = 1'b0;
      closing_model[s] = 1'b0;
      hold_returns[s] = 1'b0;
      returned[s] = 0;
      consumed[s] = 0;
      to_return[s] = window[s];
    end
    stage_valid = '0;
    last_grant_stream = -1;
    last_job_end = 1'b0;
  endtask

  // Issue the head read of a stream
  task automatic issue_read(input int stream);
    read_t read;
    int pick;
    int beat_count;
    int om;
    logic [15:0][15:0] block_list;
    read = pend_q[stream].pop_front();
    pick = $urandom % free_slots.size();
    read.slot = free_slots[pick];
    free_slots.delete(pick);
    read.host_beats = host_beats_of(read.addr, read.length);
    read.nblocks = (read.flush && !read.has_tag) ? 0 : (read.host_beats + BPB - 1) / BPB;
    block_list = '0;
    for (int k = 0; k < read.nblocks; k++) begin
      int block;
      pick = $urandom % free_blocks.size();
      block = free_blocks[pick];
      block_list[k] = 16'(block);
      free_blocks.delete(pick);
      for (int v = 0; v < BPB; v++) begin
        int address;
        address = block * BPB + v;
        owner[address] = read.slot;
        for (int w = 0; w < DATA_BITS / 32; w++) begin
          bmem[address][w*32+:32] = $urandom;
        end
        bpois[address] = LANES'($urandom);
      end
    end
    read.blocks = block_list;

    // Start beat anywhere in the slack of the last block
    read.place = (read.nblocks == 0) ? 0 : $urandom % (read.nblocks * BPB - read.host_beats + 1);
    om = read.offset % DB;
    beat_count = (om + read.length) / DB;
    if (read.last && ((om + read.length) % DB != 0)) begin
      beat_count++;
    end
    read.out_beats = beat_count;
    if (read.manual) begin
      read.early_cycle = NEVER;
      read.done_cycle  = NEVER;
    end else if (read.flush) begin
      read.early_cycle = NEVER;
      read.done_cycle  = cycle + 1 + ($urandom % 3);
    end else begin
      longint delay;
      delay = 1 + ($urandom % knob_max_delay);
      if (chance(3)) begin
        delay += $urandom % (10 * knob_max_delay);
      end
      read.early_cycle = read.early_wanted ? cycle + delay : NEVER;
      read.done_cycle  = cycle + delay + 3 + ($urandom % 4);
    end
    if (read.flush) begin
      flush_left[stream]++;
    end else begin
      normal_left[stream]++;
    end
    live[read.slot] = read;
    live_valid[read.slot] = 1'b1;
    dropped[read.slot] = 1'b0;
    stream_live[stream]++;

    issue_valid <= 1'b1;
    issue <= '{
        reissue: 1'b0,
        flush: read.flush,
        has_tag: read.has_tag,
        tag: MAX_TAG_IDX_W'(read.slot),
        slot: MAX_SLOT_W'(read.slot),
        stream: MAX_STREAM_W'(stream),
        func: MAX_FUNC_W'(read.func),
        addr_lo: PAGE_BITS'(read.addr),
        length: READ_LEN_W'(read.length),
        host_beats: HOST_BEATS_W'(read.host_beats),
        out_beats: OUT_BEATS_W'(read.out_beats),
        nblocks: READ_BLOCKS_W'(read.nblocks),
        place: MAX_PLACE_W'(read.place),
        desc_off: 7'(read.desc_off),
        desc_first: read.first,
        desc_last: read.last,
        irq_on_done: read.irq,
        user: USER_W'(read.user),
        pi: '0,
        timeout_us: '0,
        row: row_of(read)
    };
  endtask

  function automatic gfr_block_row_t row_of(input read_t read);
    gfr_block_row_t row;
    row = '0;
    for (int k = 0; k < read.nblocks; k++) begin
      row[k] = MAX_BLOCK_W'(read.blocks[k]);
    end
    return row;
  endfunction

  // Place the received bytes and poison bits of a finished read
  task automatic write_buffer(input read_t read);
    longint base;
    base = read.addr - (read.addr % DB);
    for (int v = 0; v < read.host_beats; v++) begin
      int address;
      address = int'(read.blocks[(v+read.place)/BPB]) * BPB + (v + read.place) % BPB;
      for (int j = 0; j < DB; j++) begin
        longint host;
        host = base + v * DB + j;
        if (host >= read.addr && host < read.addr + read.received) begin
          bmem[address][j*8+:8] = mem_byte(host);
        end
      end
      for (int q = 0; q < LANES; q++) begin
        bit any_received;
        bit any_poisoned;
        any_received = 1'b0;
        any_poisoned = 1'b0;
        for (int j = q * LANE_BYTES; j < (q + 1) * LANE_BYTES; j++) begin
          longint host;
          host = base + v * DB + j;
          if (host >= read.addr && host < read.addr + read.received) begin
            any_received = 1'b1;
            if (read.poisoned && read.poison_chunks[int'(host/64-read.addr/64)]) begin
              any_poisoned = 1'b1;
            end
          end
        end
        if (any_received) begin
          bpois[address][q] = any_poisoned;
        end
      end
    end
  endtask

  // Check one output beat against the model
  task automatic check_beat();
    int stream;
    beat_t expect_beat;
    stream = int'(m_axis_tdest);
    if (m_axis_tuser.err == ERR_UR) cov_ur_beats++;
    if (m_axis_tuser.err == ERR_CA) cov_ca_beats++;
    if (m_axis_tuser.err == ERR_ABORT) cov_abort_beats++;
    if (m_axis_tuser.err == ERR_POISON) cov_poison_beats++;
    if (stream >= STREAMS) begin
      fail($sformatf("beat for stream %0d out of range", stream));
      return;
    end
    if (exp_q[stream].size() == 0) begin
      fail($sformatf("unexpected beat on stream %0d", stream));
      return;
    end
    expect_beat = exp_q[stream].pop_front();
    for (int j = 0; j < DB; j++) begin
      logic [7:0] got;
      got = m_axis_tdata[j*8+:8];
      if (expect_beat.keep[j] && got != expect_beat.data[j*8+:8]) begin
        fail($sformatf(
             "stream %0d byte %0d is %02x, expected %02x", stream, j, got, expect_beat.data[j*8+:8]
             ));
        break;
      end
      if (!expect_beat.keep[j] && got != 8'h00) begin
        fail($sformatf("stream %0d byte %0d outside TKEEP is %02x", stream, j, got));
        break;
      end
    end
    if (m_axis_tkeep != expect_beat.keep[DB-1:0]) begin
      fail($sformatf(
           "stream %0d TKEEP %h, expected %h", stream, m_axis_tkeep, expect_beat.keep[DB-1:0]));
    end
    if (m_axis_tlast != expect_beat.last) begin
      fail($sformatf("stream %0d TLAST %0d, expected %0d", stream, m_axis_tlast, expect_beat.last));
    end
    if (int'(m_axis_tuser.user) != expect_beat.user || int'(m_axis_tuser.err) != expect_beat.err)
    begin
      fail($sformatf(
           "stream %0d TUSER user %0d err %0d, expected user %0d err %0d",
           stream,
           m_axis_tuser.user,
           m_axis_tuser.err,
           expect_beat.user,
           expect_beat.err
           ));
    end
    open_model[stream] = !m_axis_tlast;
    consumed[stream]++;
    if (consumed[stream] > returned[stream]) begin
      fail($sformatf("stream %0d sent more beats than credits", stream));
    end
    if (expect_beat.null_beat) begin
      close_credits[stream] = int'(returned[stream] - consumed[stream]);
    end
    to_return[stream]++;
    beats_out[stream]++;
    total_beats++;
    if (expect_beat.last && !expect_beat.null_beat) begin
      desc_done_expect.push_back(expect_beat.func);
      if (expect_beat.irq) begin
        irq_expect.push_back(expect_beat.func);
      end
    end
    if (stream == latency_stream && latency_done_cycle >= 0 && latency_result < 0) begin
      latency_result = int'(cycle - latency_done_cycle);
    end
  endtask

  // Sample the units and drive the next cycle
  always @(posedge clk) begin
    if (!rst_n) begin
      issue_valid  <= 1'b0;
      early_valid  <= 1'b0;
      done_valid   <= '0;
      credit_valid <= 1'b0;
      brd_rvalid   <= '0;
    end else begin
      cycle++;

      // Output stream
      if (m_axis_tvalid && !m_axis_tready) begin
        cov_backpressure++;
      end
      if (m_axis_tvalid && m_axis_tready) begin
        check_beat();
      end

      // Return buffer data two cycles after the grant
      for (int b = 0; b < BANKS; b++) begin
        brd_rvalid[b] <= stage_valid[b];
        if (stage_valid[b]) begin
          brd_data[b]   <= bmem[stage_beat[b]];
          brd_poison[b] <= bpois[stage_beat[b]];
        end else begin
          for (int w = 0; w < DATA_BITS / 32; w++) begin
            brd_data[b][w*32+:32] <= $urandom;
          end
          brd_poison[b] <= LANES'($urandom);
        end
        stage_valid[b] = brd_valid[b] && brd_gnt[b];
        if (brd_valid[b] && !brd_gnt[b]) begin
          cov_refused++;
        end
        if (stage_valid[b]) begin
          int address;
          int slot;
          address = int'(brd_addr[b]) * BANKS + b;
          stage_beat[b] = address;
          slot = owner[address];
          if (slot < 0 || !live_valid[slot]) begin
            fail($sformatf("bank read of beat %0d owned by no read", address));
          end else if (!live[slot].done_sent || live[slot].released) begin
            fail($sformatf("bank read of slot %0d before done or after release", slot));
          end
        end
      end

      // Reads released by the egress
      if (eg_done_valid) begin
        int slot;
        slot = int'(eg_done.slot);
        if (!live_valid[slot] || dropped[slot]) begin
          fail($sformatf("eg_done for slot %0d that holds no read", slot));
        end else if (live[slot].released) begin
          fail($sformatf("second eg_done for slot %0d", slot));
        end else if (!live[slot].done_sent) begin
          fail($sformatf("eg_done for slot %0d before done", slot));
        end else begin
          read_t read;
          read = live[slot];
          if (int'(eg_done.stream) != read.stream || int'(eg_done.func) != read.func ||
              int'(eg_done.nblocks) != read.nblocks || eg_done.row != row_of(
                  read
              )) begin
            fail($sformatf("eg_done for slot %0d carries wrong stream, function or blocks", slot));
          end
          live[slot].released = 1'b1;
          for (int k = 0; k < read.nblocks; k++) begin
            for (int v = 0; v < BPB; v++) begin
              owner[int'(read.blocks[k])*BPB+v] = -1;
            end
            free_blocks.push_back(int'(read.blocks[k]));
          end
          free_expect.push_back(read);
          reads_released++;
        end
      end

      // Slot and tag return
      if (slot_free_valid) begin
        if (free_expect.size() == 0) begin
          fail("slot_free without eg_done");
        end else begin
          read_t read;
          bit tag_expected;
          read = free_expect.pop_front();
          // The tag of a read ended by an abort stays quarantined, and a tagless flush read has none
          tag_expected = read.has_tag && !(read.err == ERR_ABORT && !read.flush);
          if (int'(slot_free.slot) != read.slot || int'(slot_free.func) != read.func ||
              int'(slot_free.stream) != read.stream || slot_free.flush != read.flush) begin
            fail($sformatf("slot_free %0d, expected slot %0d", slot_free.slot, read.slot));
          end
          if (slot_free.free_tag != tag_expected) begin
            fail($sformatf(
                 "slot_free of slot %0d has free_tag %0d, expected %0d",
                 read.slot,
                 slot_free.free_tag,
                 tag_expected
                 ));
          end
          if (read.flush && read.has_tag) cov_converted++;
          if (read.flush && !read.has_tag) cov_tagless++;
          if (!read.flush && read.err == ERR_ABORT) cov_abort_end++;
          if (!rel_evt.read_released || int'(rel_evt_func[EVT_READ_RELEASED]) != read.func) begin
            fail("read_released event missing or of the wrong function");
          end
          live_valid[read.slot] = 1'b0;
          stream_live[read.stream]--;
          free_slots.push_back(read.slot);
        end
      end else if (rel_evt.read_released) begin
        fail("read_released event without slot_free");
      end
      if ((rel_evt & ~(gfr_evt_t'(1) << EVT_READ_RELEASED)) != '0 ||
          (eg_evt & ~(gfr_evt_t'(1) << EVT_DESC_DONE)) != '0) begin
        fail("event bit owned by another unit is set");
      end

      // Descriptor events and interrupts
      if (eg_evt.desc_done) begin
        descs_done++;
        if (desc_done_expect.size() == 0) begin
          fail("desc_done without a last beat");
        end else if (int'(eg_evt_func[EVT_DESC_DONE]) != desc_done_expect.pop_front()) begin
          fail("desc_done of the wrong function");
        end
      end
      if (desc_irq_valid) begin
        if (irq_expect.size() == 0) begin
          fail("descriptor interrupt without irq_on_done");
        end else if (int'(desc_irq_func) != irq_expect.pop_front()) begin
          fail("descriptor interrupt of the wrong function");
        end
      end

      // Print the traffic with +trace
      if (trace) begin
        if (issue_valid) begin
          $display("%0d issue slot %0d stream %0d", cycle, issue.slot, issue.stream);
        end
        for (int lane = 0; lane < 2; lane++) begin
          if (done_valid[lane]) begin
            $display("%0d done slot %0d on lane %0d", cycle, done[lane].slot, lane);
          end
        end
        if (grant_valid && grant_ready) begin
          $display("%0d grant slot %0d beats %0d", cycle, grant.slot, grant.beats);
        end
        if (eg_done_valid) begin
          $display("%0d eg_done slot %0d", cycle, eg_done.slot);
        end
        if (m_axis_tvalid && m_axis_tready) begin
          $display("%0d beat stream %0d", cycle, m_axis_tdest);
        end
      end

      // Null beats, each owed by a reset of a stream part way through a descriptor
      if (grant_valid && grant_ready && grant.close) begin
        int stream;
        stream = int'(grant.stream);
        closes_seen++;
        closes_of[stream]++;
        if (!closing_model[stream]) begin
          fail($sformatf("null beat for stream %0d that owes none", stream));
        end
        if (grant.beats != 1) begin
          fail($sformatf("null beat of stream %0d has %0d beats", stream, grant.beats));
        end
        closing_model[stream] = 1'b0;
        if (CLOSE_TO_EGRESS) begin
          beat_t beat;
          open_model[stream] = 1'b0;
          beat = '0;
          beat.last = 1'b1;
          beat.err = ERR_RESET;
          beat.null_beat = 1'b1;
          exp_q[stream].push_back(beat);
        end else begin
          open_model[stream] = 1'b0;
          consumed[stream]++;
          if (consumed[stream] > returned[stream]) begin
            fail($sformatf("null beat of stream %0d sent without credit", stream));
          end
          close_credits[stream] = int'(returned[stream] - consumed[stream]);
          to_return[stream]++;
        end
      end else if (grant_valid && grant_ready && (rate_all || int'(grant.stream) == rate_stream)) begin
        rate_grants++;
        if (rate_first < 0) rate_first = cycle;
        rate_last = cycle;
      end
      if (grant_valid && grant_ready && !grant.close && int'(grant.stream) == deficit_stream) begin
        deficit_grants.push_back(int'(grant.beats));
      end
      if (grant_valid && grant_ready && !grant.close && grant.read_last) begin
        if (live_valid[grant.slot] && !live[grant.slot].flush) begin
          normal_left[live[grant.slot].stream]--;
        end else if (live_valid[grant.slot]) begin
          flush_left[live[grant.slot].stream]--;
        end
      end

      // Reads left and null beats owed, with the grant queue between the model and the unit
      for (int s = 0; s < STREAMS; s++) begin
        if (normal_left[s] == 0 && stream_reads_left[s] && cycle > free_cycle + 3) begin
          fail($sformatf("stream %0d shows reads left with none in its list", s));
        end
        if (normal_left[s] > 3 && !stream_reads_left[s] && cycle > free_cycle + 3) begin
          fail($sformatf("stream %0d shows no reads left with %0d in its list", s, normal_left[s]));
        end
        if (stream_closing[s] && !closing_model[s] &&
            !(grant_valid && grant_ready && grant.close && int'(grant.stream) == s)) begin
          fail($sformatf("stream %0d shows a null beat owed", s));
        end
        if (normal_left[s] == 0 && flush_left[s] > 1 && !stream_reads_left[s]) begin
          cov_flush_only++;
        end
      end

      // Count grant cover points and check quiesce
      if (grant_valid && grant_ready && !grant.close) begin
        granted_beats[grant.stream] += longint'(grant.beats);
        granted_total += longint'(grant.beats);
        if (grant.beats == 0) cov_zero_grant++;
        if (!grant.read_last) cov_partial_grant++;
        if (last_grant_cycle == cycle - 1 && last_grant_stream == int'(grant.stream)) begin
          cov_b2b_grants++;
          if (live[grant.slot].desc_off != 0) begin
            cov_unaligned_b2b++;
          end
        end
        last_grant_stream = int'(grant.stream);
        last_grant_cycle  = cycle;
      end
      if (u_release_seq.grant_fire && !u_release_seq.grant_close) begin
        int stream;
        stream = int'(u_release_seq.sel_stream);
        if (func_quiesce[stream%FUNCS] && quiesce_before[stream%FUNCS]) begin
          quiet_grants++;
          fail($sformatf("grant for quiesced stream %0d", stream));
        end
      end
      if (u_egress.token_take) begin
        if (last_job_end && u_egress.token.use_residue &&
            last_job_stream == int'(u_egress.token.stream)) begin
          cov_cross_job_forward++;
        end
        if (u_egress.take_pair) cov_pair++;
        last_job_end = u_egress.job_pop;
        last_job_stream = int'(u_egress.token.stream);
      end else begin
        last_job_end = 1'b0;
      end

      // Quiesce and halt take effect one cycle after they rise
      quiesce_before = func_quiesce;
      halted_before  = stream_halted;

      // Drive consumer and buffer availability
      m_axis_tready <= chance(knob_ready_pct);
      for (int b = 0; b < BANKS; b++) begin
        brd_gnt[b] <= !chance(knob_refuse_pct);
      end

      // Issue one read
      issue_valid <= 1'b0;
      issued_now = 1'b0;
      if (knob_issue && free_slots.size() > 0) begin
        for (int k = 0; k < STREAMS; k++) begin
          int s;
          s = (issue_pointer + k) % STREAMS;
          if (pend_q[s].size() != 0 && stream_live[s] < stream_cap[s]) begin
            int need;
            need = (pend_q[s][0].flush && !pend_q[s][0].has_tag) ?
                0 : (host_beats_of(pend_q[s][0].addr, pend_q[s][0].length) + BPB - 1) / BPB;
            if (free_blocks.size() >= need) begin
              issue_read(s);
              issued_now = 1'b1;
              issue_pointer = (s + 1) % STREAMS;
              break;
            end
          end
        end
      end

      // Broadcast a reissue now and then, which both units must ignore
      if (knob_noise && !issued_now && chance(5)) begin
        int slot;
        slot = $urandom % SLOTS;
        if (live_valid[slot] && !live[slot].flush && !live[slot].released) begin
          issue_valid <= 1'b1;
          issue <= '{
              reissue: 1'b1,
              flush: 1'($urandom),
              has_tag: 1'b1,
              tag: MAX_TAG_IDX_W'($urandom),
              slot: MAX_SLOT_W'(slot),
              stream: MAX_STREAM_W'(live[slot].stream),
              func: MAX_FUNC_W'(live[slot].func),
              addr_lo: PAGE_BITS'(live[slot].addr),
              length: READ_LEN_W'(live[slot].length),
              host_beats: HOST_BEATS_W'($urandom),
              out_beats: OUT_BEATS_W'($urandom),
              nblocks: READ_BLOCKS_W'($urandom),
              place: MAX_PLACE_W'($urandom),
              desc_off: 7'($urandom),
              desc_first: 1'($urandom),
              desc_last: 1'($urandom),
              irq_on_done: 1'($urandom),
              user: USER_W'($urandom),
              pi: '0,
              timeout_us: '0,
              row: '0
          };
        end
      end

      // Send one early notice and up to two dones. A lone done goes on either lane.
      early_valid <= 1'b0;
      done_valid  <= '0;
      begin
        int start;
        bit early_taken;
        int dones_taken;
        int lane;
        start = $urandom % SLOTS;
        early_taken = 1'b0;
        dones_taken = 0;
        lane = (DONE_LANES > 1) ? int'($urandom % 2) : 0;
        for (int k = 0; k < SLOTS; k++) begin
          int t;
          t = (start + k) % SLOTS;
          if (live_valid[t] && !dropped[t]) begin
            if (!early_taken && !live[t].early_sent && !live[t].done_sent &&
                live[t].early_cycle <= cycle) begin
              early_taken = 1'b1;
              live[t].early_sent = 1'b1;
              early_valid <= 1'b1;
              early <= '{slot: MAX_SLOT_W'(t), tag: MAX_TAG_IDX_W'(t)};
            end else if (dones_taken < DONE_LANES && !live[t].done_sent &&
                         live[t].done_cycle <= cycle) begin
              dones_taken++;
              live[t].done_sent = 1'b1;
              if (!live[t].flush) begin
                write_buffer(live[t]);
              end
              done_valid[lane] <= 1'b1;
              done[lane] <= '{
                  slot: MAX_SLOT_W'(t),
                  err: ERR_W'(live[t].err),
                  err_off: READ_LEN_W'(live[t].received),
                  poisoned: live[t].poisoned
              };
              if (dones_taken == 2) cov_two_dones++;
              lane = 1 - lane;
              if (t == latency_slot) begin
                latency_done_cycle = cycle + 1;
              end
            end
          end
        end
      end

      // Return credits
      credit_valid <= 1'b0;
      if (chance(knob_credit_pct)) begin
        for (int k = 0; k < STREAMS; k++) begin
          int s;
          s = (credit_pointer + k) % STREAMS;
          if (to_return[s] > 0 && !hold_returns[s]) begin
            int count;
            count = 1 + ($urandom % 255);
            if (count > to_return[s]) count = to_return[s];
            if (count > 255) count = 255;
            credit_valid  <= 1'b1;
            credit_stream <= TDEST_W'(s);
            credit_count  <= CREDIT_RET_W'(count);
            returned[s] += count;
            to_return[s] -= count;
            credit_pointer = (s + 1) % STREAMS;
            break;
          end
        end
      end
    end
  end

  // Keep every stream fed with random descriptors
  task automatic run_random(input string name, input int cycles, input int max_length);
    longint beats_before;
    longint start_cycle;
    beats_before = total_beats;
    start_cycle  = cycle;
    $display("phase %s: %0d cycles", name, cycles);
    for (int c = 0; c < cycles; c++) begin
      @(negedge clk);
      if (chance(30)) begin
        int s;
        s = $urandom % STREAMS;
        if (pend_q[s].size() < 8) begin
          add_random_desc(s, max_length);
        end
      end
    end
    wait_idle(name, 200000);
    $display("phase %s: %0d beats in %0d cycles, %0d reads released", name,
             total_beats - beats_before, cycle - start_cycle, reads_released);
  endtask

  task automatic set_windows(input int low, input int high);
    for (int s = 0; s < STREAMS; s++) begin
      int size;
      size = low + ($urandom % (high - low + 1));
      // A smaller window is reached by holding back returns until the debt is paid
      to_return[s] += size - window[s];
      window[s] = size;
    end
  endtask

  // First beat after done, with the egress idle
  task automatic measure_latency(input string name, input int stream, input longint address,
                                 input int length);
    int slot;
    add_desc(stream, address, length, 1'b0, 1'b1, 1'b0, 5);
    repeat (20) @(negedge clk);
    slot = -1;
    for (int t = 0; t < SLOTS; t++) begin
      if (live_valid[t] && live[t].stream == stream && live[t].first && live[t].manual) begin
        slot = t;
      end
    end
    if (slot < 0) begin
      fail($sformatf("latency read %s was not issued", name));
      return;
    end
    latency_slot = slot;
    latency_stream = stream;
    latency_done_cycle = -1;
    latency_result = -1;
    live[slot].manual = 1'b0;
    live[slot].early_cycle = cycle;
    live[slot].done_cycle = cycle + 5;
    for (int t = 0; t < SLOTS; t++) begin
      if (live_valid[t] && live[t].stream == stream && live[t].manual) begin
        live[t].manual = 1'b0;
        live[t].early_cycle = cycle + 20;
        live[t].done_cycle = cycle + 25;
      end
    end
    wait_idle(name, 2000);
    $display("latency %s: first beat %0d cycles after done (limit %0d)", name, latency_result,
             LATENCY_LIMIT);
    if (latency_result < 0 || latency_result > LATENCY_LIMIT) begin
      fail($sformatf("latency %s is %0d cycles", name, latency_result));
    end
    latency_slot   = -1;
    latency_stream = -1;
  endtask

  // Deficit round-robin shares with every stream backlogged
  task automatic measure_weights();
    int ways;
    int weights[4];
    int saved_mrrs[4];
    real shares[4];
    longint start[4];
    longint start_total;
    real expect_share;
    real got_share;
    real weight_sum;
    ways = (FUNCS < 4) ? FUNCS : 4;
    if (ways > STREAMS) ways = STREAMS;
    weights = '{1, 3, 2, 4};
    weight_sum = 0.0;
    // Cap each stream below the buffer so the splitter never rations blocks. The smallest
    // buffer holds only aligned reads.
    for (int i = 0; i < ways; i++) begin
      func_cfg[i].weight = WEIGHT_W'(weights[i]);
      weight_sum += weights[i];
      stream_cap[i] = (BLOCKS < 64) ? BLOCKS / (2 * ways) : BLOCKS / (3 * ways);
      if (stream_cap[i] > SLOTS / ways) stream_cap[i] = SLOTS / ways;
      saved_mrrs[i] = func_mrrs[i];
      func_mrrs[i]  = 512;
    end
    knob_ready_pct = 100;
    knob_refuse_pct = 0;
    knob_credit_pct = 100;
    knob_max_delay = 4;
    knob_err_pct = 0;
    knob_poison_pct = 0;
    knob_flush_pct = 0;
    $display("phase weights: %0d streams, weights 1 3 2 4", ways);

    // Throughput with a consumer that never stalls, then shares behind a slow one
    for (int c = 0; c < 16000; c++) begin
      @(negedge clk);
      if (c == 2000) begin
        start_total = total_beats;
      end
      if (c == 6000) begin
        $display("weights: %0.3f beats a cycle", real'(total_beats - start_total) / 4000.0);
        if (real'(total_beats - start_total) / 4000.0 < 0.9) begin
          fail("egress below 0.9 beats a cycle with every stream backlogged");
        end
        knob_ready_pct = (BLOCKS < 64) ? 10 : 30;
      end
      if (c == 8000) begin
        for (int i = 0; i < ways; i++) start[i] = beats_out[i];
        start_total = total_beats;
      end
      for (int i = 0; i < ways; i++) begin
        if (pend_q[i].size() < 16) begin
          add_desc(i,
                   {$urandom, $urandom} & 64'h0000_0fff_ffff_ff00 |
                   ((BLOCKS < 64) ? 64'h0 : 64'($urandom % DB)),
                   4096, 1'b0, 1'b0, 1'b0, i);
        end
      end
    end
    for (int i = 0; i < ways; i++) begin
      expect_share = weights[i] / weight_sum;
      got_share = real'(beats_out[i] - start[i]) / real'(total_beats - start_total);
      $display("weights: stream %0d weight %0d share %0.3f, expected %0.3f", i, weights[i],
               got_share, expect_share);
      shares[i] = got_share;
      if (BLOCKS >= 64 && (got_share < expect_share * 0.8 || got_share > expect_share * 1.2)) begin
        fail($sformatf("stream %0d share %0.3f is not near %0.3f", i, got_share, expect_share));
      end
    end

    // Eight blocks cannot keep a stream backlogged while its granted reads hold their slots,
    // so the smallest build checks only that the heavier stream gets more
    if (BLOCKS < 64) begin
      $display("weights: buffer too small for exact shares, checking order only");
      for (int i = 1; i < ways; i++) begin
        if ((weights[i] > weights[0]) != (shares[i] > shares[0])) begin
          fail($sformatf("stream %0d share %0.3f is out of weight order", i, shares[i]));
        end
      end
    end
    knob_ready_pct = 100;
    for (int i = 0; i < ways; i++) begin
      func_cfg[i].weight = WEIGHT_W'(1);
      stream_cap[i] = SLOTS;
      func_mrrs[i] = saved_mrrs[i];
    end
    wait_idle("weights", 200000);
  endtask

  // Streams spread unevenly over the groups of eight take equal turns, as in one rotation over
  // every stream. At weight one each stream is granted four beats a round, so over a window each
  // stays within two quanta of an equal part.
  task automatic spread_turns_case();
    int picks[7];
    int streams[$];
    int saved_mrrs[FUNCS];
    longint start[STREAMS];
    longint start_total;
    longint window_beats;
    real part;
    real error;
    string names;
    picks = '{0, 1, 2, 3, 4, STREAMS / 2 + 3, STREAMS - 1};
    foreach (picks[i]) begin
      bit seen;
      seen = 1'b0;
      foreach (streams[k]) seen |= (streams[k] == picks[i]);
      if (!seen) streams.push_back(picks[i]);
    end
    if (STREAMS <= 8) begin
      $display("phase spread turns: %0d streams fill one group, nothing to spread", STREAMS);
      return;
    end
    names = "";
    foreach (streams[i]) names = {names, (i == 0) ? "" : " ", $sformatf("%0d", streams[i])};
    $display("phase spread turns: streams %s at weight one", names);

    // Keep every stream backlogged behind a slow consumer
    for (int f = 0; f < FUNCS; f++) begin
      saved_mrrs[f] = func_mrrs[f];
      func_mrrs[f] = 512;
      func_cfg[f].weight = WEIGHT_W'(1);
    end
    foreach (streams[i]) begin
      stream_cap[streams[i]] = BLOCKS / (3 * streams.size());
      if (stream_cap[streams[i]] > SLOTS / streams.size()) begin
        stream_cap[streams[i]] = SLOTS / streams.size();
      end
    end
    knob_ready_pct  = 30;
    knob_refuse_pct = 0;
    knob_max_delay  = 4;
    for (int c = 0; c < 12000; c++) begin
      @(negedge clk);
      if (c == 4000) begin
        foreach (streams[i]) start[streams[i]] = granted_beats[streams[i]];
        start_total = granted_total;
      end
      foreach (streams[i]) begin
        if (pend_q[streams[i]].size() < 16) begin
          add_desc(streams[i], {$urandom, $urandom} & 64'h0000_0fff_ffff_ff00, 4096, 1'b0, 1'b0,
                   1'b0, streams[i]);
        end
      end
    end

    // Compare each stream with an equal part of the window
    window_beats = granted_total - start_total;
    part = real'(window_beats) / real'(streams.size());
    foreach (streams[i]) begin
      error = real'(granted_beats[streams[i]] - start[streams[i]]) - part;
      $display("spread turns: stream %0d granted %0d of %0d beats, equal part %0.1f", streams[i],
               granted_beats[streams[i]] - start[streams[i]], window_beats, part);
      if (error >= 8.0 || error <= -8.0) begin
        fail($sformatf(
             "stream %0d is %0.1f beats off an equal part, against two quanta of 4",
             streams[i],
             error
             ));
      end
    end

    knob_ready_pct = 100;
    for (int f = 0; f < FUNCS; f++) func_mrrs[f] = saved_mrrs[f];
    foreach (streams[i]) stream_cap[streams[i]] = SLOTS;
    wait_idle("spread turns", 200000);
  endtask

  // Review case: short unaligned first read then the rest of its descriptor
  task automatic review_residue_case();
    int stream;
    int grants_before;
    int first;
    int second;
    stream = (STREAMS > 2) ? 2 : STREAMS - 1;
    func_mrrs[stream%FUNCS] = 512;
    stream_cap[stream] = 2;
    grants_before = cov_b2b_grants;
    $display("phase review: descriptor at 0x4000_11F0 of 1000 bytes on stream %0d", stream);
    add_desc(stream, 64'h4000_11f0, 1000, 1'b0, 1'b1, 1'b1, 9);
    repeat (20) @(negedge clk);

    // Finish the second read before the first, so both are granted together
    first  = -1;
    second = -1;
    for (int t = 0; t < SLOTS; t++) begin
      if (live_valid[t] && live[t].stream == stream) begin
        if (live[t].first) first = t;
        else second = t;
      end
    end
    if (first < 0 || second < 0) begin
      fail("review case reads were not issued");
    end else begin
      live[second].manual = 1'b0;
      live[second].done_cycle = cycle;
      live[first].manual = 1'b0;
      live[first].early_cycle = cycle;
      live[first].done_cycle = cycle + 4;
    end
    for (int c = 0; c < 200; c++) begin
      @(negedge clk);
      for (int t = 0; t < SLOTS; t++) begin
        if (live_valid[t] && live[t].stream == stream && live[t].manual) begin
          live[t].manual = 1'b0;
          live[t].done_cycle = cycle + 2;
        end
      end
    end
    wait_idle("review", 5000);
    if (cov_b2b_grants == grants_before) begin
      fail("review case made no back-to-back grants of one stream");
    end
    stream_cap[stream] = SLOTS;
  endtask

  // Free a quiesced function as the reset's free step does: its lists go, its credits stay, and
  // each of its streams part way through a descriptor owes one null beat
  task automatic free_function(input int func);
    int credits_before[STREAMS];
    int closes_before[STREAMS];
    bit open_before[STREAMS];
    bit hold_before[STREAMS];
    for (int s = 0; s < STREAMS; s++) begin
      hold_before[s] = hold_returns[s];
      if (s % FUNCS == func) begin
        hold_returns[s] = 1'b1;
      end
    end
    repeat (4) @(negedge clk);
    for (int s = 0; s < STREAMS; s++) begin
      credits_before[s] = int'(stream_credits[s]);
      closes_before[s]  = closes_of[s];
      open_before[s]    = open_model[s];
    end
    func_free_valid = 1'b1;
    func_free_func = MAX_FUNC_W'(func);
    free_cycle = cycle;
    for (int t = 0; t < SLOTS; t++) begin
      if (live_valid[t] && live[t].func == func) begin
        read_t read;
        read = live[t];
        dropped[t] = 1'b1;
        live_valid[t] = 1'b0;
        stream_live[read.stream]--;
        for (int k = 0; k < read.nblocks; k++) begin
          for (int v = 0; v < BPB; v++) begin
            owner[int'(read.blocks[k])*BPB+v] = -1;
          end
          free_blocks.push_back(int'(read.blocks[k]));
        end
        free_slots.push_back(t);
      end
    end
    for (int s = 0; s < STREAMS; s++) begin
      if (s % FUNCS == func) begin
        pend_q[s].delete();

        // Null beats already granted still leave
        for (int k = exp_q[s].size() - 1; k >= 0; k--) begin
          if (!exp_q[s][k].null_beat) begin
            exp_q[s].delete(k);
          end
        end
        normal_left[s] = 0;
        flush_left[s] = 0;
        closing_model[s] = open_model[s];
        if (open_model[s]) begin
          cov_reset_mid_read++;
        end
      end
    end
    @(negedge clk);
    func_free_valid = 1'b0;

    // Let every null beat that has credit leave
    repeat (4) @(negedge clk);
    for (int s = 0; s < STREAMS; s++) begin
      int waited;
      waited = 0;
      while (s % FUNCS == func && closing_model[s] && credits_before[s] != 0 && waited < 500) begin
        @(negedge clk);
        waited++;
      end
    end
    repeat (4) @(negedge clk);

    // Credits are kept, less one for each null beat already sent
    for (int s = 0; s < STREAMS; s++) begin
      if (s % FUNCS == func) begin
        int expected;
        expected = credits_before[s] - (closes_of[s] - closes_before[s]);
        if (int'(stream_credits[s]) != expected) begin
          fail($sformatf(
               "stream %0d holds %0d credits after the free, expected %0d",
               s,
               stream_credits[s],
               expected
               ));
        end
        if (stream_reads_left[s]) begin
          fail($sformatf("stream %0d shows reads left after the free", s));
        end
        if (credits_before[s] == 0 && closing_model[s] && !stream_closing[s]) begin
          fail($sformatf("stream %0d owes a null beat but does not show it", s));
        end
        if (!open_before[s] && closes_of[s] != closes_before[s]) begin
          fail($sformatf("stream %0d sent a null beat without an open descriptor", s));
        end
        hold_returns[s] = hold_before[s];
      end
    end
  endtask

  // Reset a function, whose lists are dropped, then start clean reads on its streams
  task automatic function_reset_case();
    int func;
    int saved_window[STREAMS];
    int waited;
    func = FUNCS - 1;
    $display("phase function reset: function %0d", func);

    // Leave every stream of the function part way through a long read, on a two-beat window
    for (int s = 0; s < STREAMS; s++) begin
      if (s % FUNCS == func) begin
        saved_window[s] = window[s];
        to_return[s] += 2 - window[s];
        window[s] = 2;
        add_desc(s, ({$urandom, $urandom} & 64'h0000_0fff_ffff_ffff), 2500 + ($urandom % 1500),
                 1'b0, 1'b0, 1'b0, 2);
      end
    end
    repeat (300) @(negedge clk);
    func_quiesce[func] = 1'b1;

    // Queue more reads behind them
    for (int s = 0; s < STREAMS; s++) begin
      if (s % FUNCS == func) begin
        add_desc(s, ({$urandom, $urandom} & 64'h0000_0fff_ffff_ffff), 1 + ($urandom % 3000), 1'b0,
                 1'b1, 1'b0, 1);
      end
    end
    repeat (100) @(negedge clk);

    // Finish some of them while quiesced
    for (int t = 0; t < SLOTS; t++) begin
      if (live_valid[t] && live[t].func == func && chance(50)) begin
        live[t].manual = 1'b0;
        live[t].done_cycle = cycle;
      end
    end
    waited = 0;
    while (func_busy[func] && waited < 2000) begin
      @(negedge clk);
      waited++;
    end
    if (func_busy[func]) begin
      fail("egress still busy with a quiesced function");
    end

    // Let the beats already granted leave
    repeat (40) @(negedge clk);

    // Drop its reads as the reset does
    knob_issue = 1'b0;
    free_function(func);
    for (int s = 0; s < STREAMS; s++) begin
      if (s % FUNCS == func) begin
        to_return[s] += saved_window[s] - window[s];
        window[s] = saved_window[s];
      end
    end
    func_quiesce[func] = 1'b0;
    knob_issue = 1'b1;
    repeat (50) @(negedge clk);

    // New reads on the same streams, reusing the freed slots
    for (int s = 0; s < STREAMS; s++) begin
      if (s % FUNCS == func) begin
        add_random_desc(s, 6000);
      end
    end
    wait_idle("function reset", 20000);
  endtask

  // One stream of done one-beat reads, with ample credit, is granted one read a cycle
  task automatic grant_rate_case();
    int stream;
    int count;
    int cycles;
    stream = 0;
    count  = (SLOTS < BLOCKS) ? SLOTS : BLOCKS;
    if (count > 96) count = 96;
    $display("phase grant rate: %0d aligned %0d-byte reads on stream %0d", count, DB, stream);

    // Hold grants while every read becomes done
    func_quiesce[stream%FUNCS] = 1'b1;
    for (int k = 0; k < count; k++) begin
      add_desc(stream, 64'h3_0000_0000 + 64'(k * DB), DB, 1'b0, 1'b1, 1'b0, 4);
    end
    while (pend_q[stream].size() != 0) @(negedge clk);
    repeat (5) @(negedge clk);
    for (int t = 0; t < SLOTS; t++) begin
      if (live_valid[t] && live[t].stream == stream && live[t].manual) begin
        live[t].manual = 1'b0;
        live[t].done_cycle = cycle;
      end
    end
    for (int t = 0; t < SLOTS; t++) begin
      while (live_valid[t] && live[t].stream == stream && !live[t].done_sent) @(negedge clk);
    end
    repeat (5) @(negedge clk);

    // Count the grants from the first to the last
    rate_stream = stream;
    rate_grants = 0;
    rate_first = -1;
    rate_last = -1;
    func_quiesce[stream%FUNCS] = 1'b0;
    wait_idle("grant rate", 5000);
    rate_stream = -1;
    cycles = int'(rate_last - rate_first + 1);
    $display("grant rate: %0d reads granted in %0d cycles, %0.3f grants a cycle against 1",
             rate_grants, cycles, real'(rate_grants) / real'(cycles));
    if (rate_grants != count || cycles != count) begin
      fail($sformatf("%0d one-beat reads took %0d cycles of grants", count, cycles));
    end
  endtask

  // Done one-beat reads on all streams are granted and sent at one a cycle, across changes of
  // turn and descriptor ends
  task automatic grant_spread_case(input string name, input int reads_per_desc);
    int per_stream;
    int count;
    int cycles;
    int mrrs_before[FUNCS];
    longint beats_before;
    longint first_beat;
    longint last_beat;
    longint beats;
    per_stream = (((SLOTS < BLOCKS) ? SLOTS : BLOCKS) * 3 / 4) / STREAMS;
    per_stream = per_stream - per_stream % reads_per_desc;
    count = per_stream * STREAMS;
    $display("phase grant spread %s: %0d streams, %0d one-beat reads each, %0d a descriptor", name,
             STREAMS, per_stream, reads_per_desc);

    // Hold grants while every read becomes done
    for (int f = 0; f < FUNCS; f++) begin
      mrrs_before[f] = func_mrrs[f];
      func_mrrs[f] = DB;
      func_quiesce[f] = 1'b1;
    end
    for (int k = 0; k < per_stream / reads_per_desc; k++) begin
      for (int s = 0; s < STREAMS; s++) begin
        add_desc(s, 64'h7_0000_0000 + 64'(s) * 64'h10_0000 + 64'(k * reads_per_desc * DB),
                 reads_per_desc * DB, 1'b0, 1'b1, 1'b0, 5);
      end
    end
    for (int s = 0; s < STREAMS; s++) begin
      while (pend_q[s].size() != 0) @(negedge clk);
    end
    repeat (5) @(negedge clk);
    for (int t = 0; t < SLOTS; t++) begin
      if (live_valid[t] && live[t].manual) begin
        live[t].manual = 1'b0;
        live[t].done_cycle = cycle;
      end
    end
    for (int t = 0; t < SLOTS; t++) begin
      while (live_valid[t] && !live[t].done_sent) @(negedge clk);
    end
    repeat (5) @(negedge clk);

    // Count grants and output beats from the first to the last
    rate_all = 1'b1;
    rate_grants = 0;
    rate_first = -1;
    rate_last = -1;
    beats_before = total_beats;
    first_beat = -1;
    last_beat = -1;
    for (int f = 0; f < FUNCS; f++) begin
      func_quiesce[f] = 1'b0;
    end
    fork
      wait_idle("grant spread", 20000);
      for (
          int waited = 0; total_beats - beats_before < longint'(count) && waited < 20000; waited++
      ) begin
        @(posedge clk);
        #1;
        if (total_beats != beats_before && first_beat < 0) first_beat = cycle;
        last_beat = cycle;
      end
    join
    rate_all = 1'b0;
    for (int f = 0; f < FUNCS; f++) begin
      func_mrrs[f] = mrrs_before[f];
    end
    cycles = int'(rate_last - rate_first + 1);
    beats  = total_beats - beats_before;
    $display("grant spread %s: %0d reads granted in %0d cycles, %0.3f grants a cycle against 0.95",
             name, rate_grants, cycles, real'(rate_grants) / real'(cycles));
    $display("grant spread %s: %0d beats out in %0d cycles, %0.3f beats a cycle against 0.95", name,
             beats, last_beat - first_beat + 1, real'(beats) / real'(last_beat - first_beat + 1));
    if (rate_grants != count || real'(rate_grants) < 0.95 * real'(cycles)) begin
      fail($sformatf(
           "%0d one-beat reads of %0d streams took %0d cycles of grants", count, STREAMS, cycles));
    end
    if (beats != count || real'(beats) < 0.95 * real'(last_beat - first_beat + 1)) begin
      fail($sformatf(
           "%0d one-beat reads of %0d streams left in %0d cycles",
           count,
           STREAMS,
           last_beat - first_beat + 1
           ));
    end
  endtask

  // A stream that stops being ready loses the deficit it has left, so its next read starts on a
  // full quantum of four beats (weight one)
  task automatic deficit_case();
    int stream;
    int waited;
    int expected[$];
    stream = (STREAMS > 1) ? 1 : 0;
    $display("phase deficit: stream %0d, a two-beat read then an eight-beat read", stream);
    deficit_stream = stream;
    deficit_grants.delete();
    add_desc(stream, 64'h6_0000_0000, 2 * DB, 1'b0, 1'b0, 1'b0, 8);
    add_desc(stream, 64'h6_0001_0000, 8 * DB, 1'b0, 1'b1, 1'b0, 8);
    waited = 0;
    while ((pend_q[stream].size() != 0 || deficit_grants.size() == 0) && waited < 2000) begin
      @(negedge clk);
      waited++;
    end
    repeat (50) @(negedge clk);
    for (int t = 0; t < SLOTS; t++) begin
      if (live_valid[t] && live[t].stream == stream && live[t].manual) begin
        live[t].manual = 1'b0;
        live[t].done_cycle = cycle;
      end
    end
    wait_idle("deficit", 2000);
    deficit_stream = -1;
    expected = '{2, 4, 4};
    if (deficit_grants != expected) begin
      fail($sformatf("deficit case granted %p beats, expected %p", deficit_grants, expected));
    end
  endtask

  // A null beat waits for one credit of its own and never holds back another stream
  task automatic close_case();
    int func;
    int stream;
    int held;
    int owed;
    int closes_before;
    int waited;
    longint beats_before;
    stream = 0;
    func   = stream % FUNCS;
    $display("phase null beat: stream %0d", stream);

    // Run the stream out of credit part way through a descriptor
    hold_returns[stream] = 1'b1;
    repeat (4) @(negedge clk);
    held = int'(stream_credits[stream]);
    add_desc(stream, 64'h5_0000_0000, (held + 3) * DB, 1'b0, 1'b0, 1'b0, 6);
    waited = 0;
    while ((stream_credits[stream] != 0 || exp_q[stream].size() != 3) && waited < 5000) begin
      @(negedge clk);
      waited++;
    end
    if (!open_model[stream] || stream_credits[stream] != 0) begin
      fail("null beat case: stream did not stop part way through its descriptor");
    end

    // Quiesce and free the function
    func_quiesce[func] = 1'b1;
    waited = 0;
    while (func_busy[func] && waited < 2000) begin
      @(negedge clk);
      waited++;
    end
    repeat (10) @(negedge clk);
    closes_before = closes_of[stream];
    free_function(func);
    if (!stream_closing[stream]) begin
      fail("stream without credit does not show its null beat owed");
    end

    // Other streams carry on while the null beat waits
    beats_before = total_beats;
    for (int k = 0; k < 4 * STREAMS; k++) begin
      int other;
      other = $urandom % STREAMS;
      if (other % FUNCS != func) begin
        add_random_desc(other, 3000);
      end
    end
    repeat (3000) @(negedge clk);
    if (total_beats == beats_before) begin
      fail("other streams stalled behind a null beat without credit");
    end
    if (!stream_closing[stream] || closes_of[stream] != closes_before) begin
      fail("null beat left without credit");
    end

    // One credit is enough, and the quiesce does not hold the null beat
    owed = to_return[stream];
    to_return[stream] = 1;
    hold_returns[stream] = 1'b0;
    waited = 0;
    while ((closes_of[stream] == closes_before || exp_q[stream].size() != 0) && waited < 200) begin
      @(negedge clk);
      waited++;
    end
    repeat (4) @(negedge clk);
    if (closes_of[stream] != closes_before + 1 || stream_closing[stream]) begin
      fail("null beat did not leave on one credit");
    end
    if (close_credits[stream] != 0) begin
      fail($sformatf("null beat left %0d credits, expected 0", close_credits[stream]));
    end
    to_return[stream] += owed - 1;
    func_quiesce[func] = 1'b0;
    wait_idle("null beat", 20000);
  endtask

  // Reset a function again while its null beat waits behind a stalled output, taken by the egress
  // or still in the grant queue. The second reset must not owe the stream another null beat.
  task automatic reclose_case(input int others);
    int func;
    int stream;
    int other;
    int held;
    int owed;
    int closes_before;
    int waited;
    bit taken;
    bit queued;
    string place;
    stream = 0;
    func   = stream % FUNCS;
    other  = (stream + 1) % STREAMS;
    $display("phase second reset: stream %0d, %0d descriptors ahead of its null beat", stream,
             others);

    // Run the stream out of credit part way through a descriptor
    hold_returns[stream] = 1'b1;
    repeat (4) @(negedge clk);
    held = int'(stream_credits[stream]);
    add_desc(stream, 64'h6_0000_0000 + 64'(others * 'h1000), (held + 3) * DB, 1'b0, 1'b0, 1'b0, 7);
    waited = 0;
    while ((stream_credits[stream] != 0 || exp_q[stream].size() != 3) && waited < 5000) begin
      @(negedge clk);
      waited++;
    end
    if (!open_model[stream] || !stream_open[stream]) begin
      fail("second reset: stream did not stop part way through its descriptor");
    end

    // Reset the function, which owes a null beat
    func_quiesce[func] = 1'b1;
    waited = 0;
    while (func_busy[func] && waited < 2000) begin
      @(negedge clk);
      waited++;
    end
    repeat (10) @(negedge clk);
    closes_before = closes_of[stream];
    free_function(func);
    if (!stream_closing[stream]) begin
      fail("second reset: the first reset owes no null beat");
    end

    // Stall the output behind beats of another function
    knob_ready_pct = 0;
    repeat (4) @(negedge clk);
    for (int k = 0; k < others; k++) begin
      add_desc(other, 64'h7_0000_0000 + 64'(k * 'h1000), 2 * DB, 1'b0, 1'b0, 1'b0, 1);
    end
    repeat (200) @(negedge clk);

    // Return one credit, so the null beat is granted and waits
    owed = to_return[stream];
    to_return[stream] = 1;
    hold_returns[stream] = 1'b0;
    repeat (100) @(negedge clk);
    taken = closes_of[stream] != closes_before;
    queued = (grant_valid && grant.close && int'(grant.stream) == stream) ||
        (u_release_seq.spare_valid && u_release_seq.spare.close &&
         int'(u_release_seq.spare.stream) == stream);
    if (taken && exp_q[stream].size() == 0) begin
      fail("second reset: the null beat left although the output is stalled");
    end
    if (taken) begin
      place = "egress";
      cov_close_in_egress++;
    end else if (queued) begin
      place = "grant queue";
      cov_close_in_queue++;
    end else begin
      place = "arbiter, behind a full grant queue";
    end
    $display("phase second reset: null beat waits in the %s", place);

    // Reset the function again while the null beat waits. The stream shows closing until the
    // egress takes its null beat.
    free_function(func);
    if (stream_closing[stream] == taken) begin
      fail($sformatf(
           "second reset: stream closing %0d with its null beat taken %0d",
           stream_closing[stream],
           taken
           ));
    end

    // Release the output and let everything leave
    knob_ready_pct = 100;
    to_return[stream] += owed - 1;
    func_quiesce[func] = 1'b0;
    wait_idle("second reset", 20000);
    if (closes_of[stream] != closes_before + 1) begin
      fail($sformatf(
           "second reset: %0d null beats for one open descriptor", closes_of[stream] - closes_before
           ));
    end
  endtask

  // A halted stream keeps being granted. Once the read queued before the halt leaves, its list
  // holds only flush reads and must show no reads left, so software may clear the halt.
  task automatic flush_only_case();
    int stream;
    int func;
    int mrrs_before;
    int hits_before;
    int waited;
    stream = STREAMS - 1;
    func = stream % FUNCS;
    mrrs_before = func_mrrs[func];
    func_mrrs[func] = MAX_MRRS;
    hits_before = cov_flush_only;
    $display("phase flush-only list: stream %0d, one read ahead of three flush reads", stream);

    // Halt the stream behind a read that is not done, then queue a descriptor of flush reads
    stream_halted[stream] = 1'b1;
    add_desc(stream, 64'h8_0000_0000, 2 * DB, 1'b0, 1'b1, 1'b0, 10);
    add_desc(stream, 64'h8_0001_0000, 3 * MAX_MRRS, 1'b1, 1'b1, 1'b0, 11);
    waited = 0;
    while (pend_q[stream].size() != 0 && waited < 2000) begin
      @(negedge clk);
      waited++;
    end
    repeat (5) @(negedge clk);
    if (flush_left[stream] != 3 || normal_left[stream] != 1) begin
      fail($sformatf(
           "flush-only list: %0d flush and %0d other reads issued, expected 3 and 1",
           flush_left[stream],
           normal_left[stream]
           ));
    end
    if (!stream_reads_left[stream]) begin
      fail("flush-only list: no reads left shown with a read ahead of the flush reads");
    end

    // Finish the flush reads, then the read ahead of them
    for (int t = 0; t < SLOTS; t++) begin
      if (live_valid[t] && live[t].stream == stream && live[t].manual && live[t].flush) begin
        live[t].manual = 1'b0;
        live[t].done_cycle = cycle;
      end
    end
    repeat (10) @(negedge clk);
    for (int t = 0; t < SLOTS; t++) begin
      if (live_valid[t] && live[t].stream == stream && live[t].manual) begin
        live[t].manual = 1'b0;
        live[t].done_cycle = cycle;
      end
    end

    // Clear the halt once the stream shows no reads left
    waited = 0;
    while (stream_reads_left[stream] && waited < 2000) begin
      @(negedge clk);
      waited++;
    end
    stream_halted[stream] = 1'b0;
    wait_idle("flush-only list", 20000);
    func_mrrs[func] = mrrs_before;
    $display("phase flush-only list: %0d cycles of a list with only flush reads",
             cov_flush_only - hits_before);
    if (cov_flush_only == hits_before) begin
      fail("flush-only list: the list never held only flush reads");
    end
  endtask

  // Hardware reset in mid-traffic, then traffic from the first cycle after it
  task automatic reset_case();
    $display("phase reset: reset under traffic");
    for (int c = 0; c < 1500; c++) begin
      @(negedge clk);
      if (chance(40)) begin
        add_random_desc($urandom % STREAMS, 3000);
      end
    end
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    clear_model();
    add_desc(0, 64'h1000_0040 + 64'(DB / 2), 3 * DB, 1'b0, 1'b0, 1'b0, 3);
    rst_n = 1'b1;
    wait_idle("reset", 20000);
    run_random("after reset", 3000, 4000);
  endtask

  // Sequence of phases
  initial begin
    errors = 0;
    trace  = $test$plusargs("trace");
    if (!$value$plusargs("test=%s", test_name)) begin
      test_name = "unit_release";
    end
    cycle = 0;
    rst_n = 1'b0;
    issue_valid = 1'b0;
    early_valid = 1'b0;
    done_valid = '0;
    credit_valid = 1'b0;
    func_free_valid = 1'b0;
    func_free_func = '0;
    func_quiesce = '0;
    stream_halted = '0;
    m_axis_tready = 1'b1;
    brd_gnt = '1;
    brd_rvalid = '0;
    issue = '0;
    early = '0;
    done = '0;
    credit_stream = '0;
    credit_count = '0;
    issue_pointer = 0;
    credit_pointer = 0;
    latency_slot = -1;
    latency_stream = -1;
    latency_done_cycle = -1;
    last_grant_cycle = -10;
    rate_stream = -1;
    rate_all = 1'b0;
    deficit_stream = -1;
    free_cycle = -10;
    closes_seen = 0;
    granted_total = 0;
    for (int s = 0; s < STREAMS; s++) granted_beats[s] = 0;
    cov_close_in_egress = 0;
    cov_close_in_queue  = 0;
    cov_two_dones = 0;
    for (int f = 0; f < FUNCS; f++) begin
      func_cfg[f] = '0;
      func_cfg[f].enable = 1'b1;
      func_cfg[f].weight = WEIGHT_W'(1);
      func_mrrs[f] = (f % 3 == 0) ? MAX_MRRS : ((f % 3 == 1) ? 512 : 128 << (f % 4));
      if (func_mrrs[f] > MAX_MRRS) func_mrrs[f] = MAX_MRRS;
    end
    for (int s = 0; s < STREAMS; s++) begin
      stream_cfg[s] = '0;
      stream_cfg[s].enable = 1'b1;
      stream_cfg[s].func = MAX_FUNC_W'(s % FUNCS);
      window[s] = 64;
    end
    knob_ready_pct = 100;
    knob_refuse_pct = 0;
    knob_credit_pct = 100;
    knob_max_delay = 50;
    knob_err_pct = 0;
    knob_poison_pct = 0;
    knob_flush_pct = 0;
    knob_early_pct = 90;
    knob_issue = 1'b1;
    knob_noise = 1'b1;
    clear_model();
    $display("tb_release: build %0d, %0d-byte beats, %0d streams, %0d slots", BUILD, DB, STREAMS,
             SLOTS);
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    repeat (100) @(negedge clk);

    // Latency with the egress idle
    measure_latency("aligned", 1 % STREAMS, 64'h2_0000_1000, 4 * DB);
    measure_latency("unaligned", 1 % STREAMS, 64'h2_0000_2000 + 64'(DB / 2 + 3), 4 * DB);
    measure_latency("unaligned two reads", 0, 64'h2_0000_3000 - 64'(DB + 7), 3 * DB);
    measure_latency("one byte", 0, 64'h2_0000_4fff, 1);

    review_residue_case();

    // Plain traffic, one function with weight zero, which counts as one
    knob_max_delay = 60;
    func_cfg[FUNCS-1].weight = '0;
    run_random("plain", RANDOM_CYCLES / 2, 8192);

    // Errors, poison and flush reads
    func_cfg[FUNCS-1].weight = WEIGHT_W'(1);
    knob_err_pct = 15;
    knob_poison_pct = 15;
    knob_flush_pct = 5;
    run_random("errors", RANDOM_CYCLES / 2, 8192);

    // Backpressure, refusals and narrow credit windows
    knob_ready_pct  = 40;
    knob_refuse_pct = 40;
    knob_credit_pct = 60;
    set_windows(1, 4);
    run_random("pressure", RANDOM_CYCLES / 2, 6000);

    // Quiesced function and halted stream under traffic
    knob_ready_pct  = 80;
    knob_refuse_pct = 10;
    knob_credit_pct = 100;
    set_windows(8, 200);
    fork
      begin
        repeat (2000) @(negedge clk);
        func_quiesce[0] = 1'b1;
        stream_halted[STREAMS-1] = 1'b1;
        repeat (1500) @(negedge clk);
        func_quiesce[0] = 1'b0;
        stream_halted[STREAMS-1] = 1'b0;
      end
      run_random("quiesce", RANDOM_CYCLES / 4, 6000);
    join

    knob_err_pct = 0;
    knob_poison_pct = 0;
    knob_flush_pct = 0;
    knob_ready_pct = 100;
    knob_refuse_pct = 0;
    flush_only_case();
    close_case();
    if (CLOSE_TO_EGRESS) begin
      foreach (RECLOSE_AHEAD[i]) begin
        reclose_case(RECLOSE_AHEAD[i]);
      end
      if (cov_close_in_egress == 0 || cov_close_in_queue == 0) begin
        fail("second reset: null beat never waited in the egress or in the grant queue");
      end
    end
    set_windows(4096, 4096);
    grant_rate_case();
    grant_spread_case("descriptor end", 1);
    grant_spread_case("three-read descriptors", 3);
    deficit_case();
    measure_weights();
    spread_turns_case();

    function_reset_case();
    reset_case();

    // Final state
    repeat (20) @(negedge clk);
    for (int f = 0; f < FUNCS; f++) begin
      if (func_busy[f]) fail($sformatf("function %0d still busy", f));
    end
    check_credits("end");
    if (desc_done_expect.size() != 0 || irq_expect.size() != 0) begin
      fail("descriptor events missing");
    end

    // Cover points
    $display("cover: back-to-back grants %0d (unaligned %0d), residue forwarded across jobs %0d",
             cov_b2b_grants, cov_unaligned_b2b, cov_cross_job_forward);
    $display("cover: pairs %0d, refusals %0d, zero-beat grants %0d, partial grants %0d", cov_pair,
             cov_refused, cov_zero_grant, cov_partial_grant);
    $display("cover: beats UR %0d CA %0d abort %0d poison %0d, stalled %0d, 1-byte %0d",
             cov_ur_beats, cov_ca_beats, cov_abort_beats, cov_poison_beats, cov_backpressure,
             cov_one_byte);
    $display("cover: streams reset part way through a descriptor %0d, null beats %0d",
             cov_reset_mid_read, closes_seen);
    $display(
        "cover: abort ends %0d, converted cuts %0d, tagless flush reads %0d, flush-only lists %0d",
        cov_abort_end, cov_converted, cov_tagless, cov_flush_only);
    $display("cover: cycles with two dones %0d", cov_two_dones);
    if (cov_b2b_grants == 0 || cov_unaligned_b2b == 0 || cov_cross_job_forward == 0 ||
        cov_pair == 0 || cov_refused == 0 || cov_zero_grant == 0 || cov_partial_grant == 0 ||
        cov_ur_beats == 0 || cov_ca_beats == 0 || cov_abort_beats == 0 ||
        cov_poison_beats == 0 || cov_backpressure == 0 || cov_one_byte == 0 ||
        cov_reset_mid_read == 0 || closes_seen == 0 || cov_abort_end == 0 ||
        cov_converted == 0 || cov_tagless == 0 || cov_flush_only == 0 ||
        (DONE_LANES > 1 && cov_two_dones == 0)) begin
      fail("a cover point was never reached");
    end
    $display("%s: %0d reads released, %0d descriptors, %0d beats, %0d errors", test_name,
             reads_released, descs_done, total_beats, errors);
    if (errors != 0) begin
      $display("FAIL %s", test_name);
      $fatal(1, "%s: %0d errors", test_name, errors);
    end
    $display("PASS %s", test_name);
    $finish;
  end

endmodule
