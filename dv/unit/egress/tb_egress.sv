// Egress unit testbench

module tb_egress;
  import gfr_pkg::*;

  parameter int unsigned BUILD = BUILD_LARGE;
  parameter int unsigned RANDOM_DESCS = 2000;
  parameter longint WATCHDOG_CYCLES = 400000;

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
  localparam int unsigned MRRS = (MAX_MRRS < 512) ? MAX_MRRS : 512;
  localparam int unsigned ACTIVE_STREAMS = (STREAMS < 6) ? STREAMS : 6;

  // Cycles from a taken grant to its first beat on an idle egress, one for each register stage
  // from take to output (lookup, sequence, mask, mix, queue, output)
  localparam int EGRESS_FIRST_BEAT = 6;

  // Kinds of read
  localparam int KIND_DATA = 0;
  localparam int KIND_ERROR = 1;
  localparam int KIND_FLUSH = 2;
  localparam int KIND_CUT = 3;

  // One read as the splitter cut it, with its planned outcome
  typedef struct packed {
    int                stream;
    int                func;
    int                desc;
    longint            addr;
    int                length;
    int                offset;
    int                desc_off;
    bit                first;
    bit                last;
    int                kind;
    int                err;
    int                received;
    bit                poisoned;
    int                user;
    bit                irq;
    bit                stop_here;
    int                slot;
    int                nblocks;
    int                place;
    logic [15:0][15:0] blocks;
    int                host_beats;
    int                out_beats;
    int                beats_left;
    bit                granted_any;
    bit                done_sent;
    longint            done_cycle;
    longint            grant_cycle;
    bit                dropped;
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
    longint        grant_seq;
  } beat_t;

  // Clock and reset
  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Unit ports
  logic                                            init_done;
  logic                                            issue_valid;
  gfr_issue_t                                      issue;
  logic                                            early_valid;
  gfr_early_t                                      early;
  logic          [           1:0]                  done_valid;
  gfr_done_t     [           1:0]                  done;
  logic                                            grant_valid;
  logic                                            grant_ready;
  gfr_grant_t                                      grant;
  logic          [     BANKS-1:0]                  brd_valid;
  logic          [     BANKS-1:0][BANK_ADDR_W-1:0] brd_addr;
  logic          [     BANKS-1:0]                  brd_gnt;
  logic          [     BANKS-1:0]                  brd_rvalid;
  logic          [     BANKS-1:0][  DATA_BITS-1:0] brd_data;
  logic          [     BANKS-1:0][      LANES-1:0] brd_poison;
  logic                                            m_axis_tvalid;
  logic                                            m_axis_tready;
  logic          [ DATA_BITS-1:0]                  m_axis_tdata;
  logic          [        DB-1:0]                  m_axis_tkeep;
  logic                                            m_axis_tlast;
  logic          [   TDEST_W-1:0]                  m_axis_tdest;
  gfr_eg_user_t                                    m_axis_tuser;
  logic                                            eg_done_valid;
  gfr_eg_done_t                                    eg_done;
  logic          [     FUNCS-1:0]                  func_busy;
  logic                                            desc_irq_valid;
  logic          [MAX_FUNC_W-1:0]                  desc_irq_func;
  gfr_evt_t                                        evt;
  gfr_evt_func_t                                   evt_func;
  logic          [   STREAMS-1:0]                  stream_open;

  gfr_egress #(
      .CFG      (CFG),
      .eg_user_t(gfr_eg_user_t)
  ) u_egress (
      .clk           (clk),
      .rst_n         (rst_n),
      .init_done     (init_done),
      .issue_valid   (issue_valid),
      .issue         (issue),
      .early_valid   (early_valid),
      .early         (early),
      .done_valid    (done_valid),
      .done          (done),
      .grant_valid   (grant_valid),
      .grant_ready   (grant_ready),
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
      .evt           (evt),
      .evt_func      (evt_func),
      .stream_open   (stream_open)
  );

  // Model state
  longint cycle;
  int errors;
  string test_name;
  int desc_count;
  read_t pend_q[STREAMS][$];
  int list_q[STREAMS][$];
  beat_t desc_beats[STREAMS][$];
  beat_t exp_q[STREAMS][$];
  read_t live[SLOTS];
  bit live_valid[SLOTS];
  int free_slots[$];
  int free_blocks[$];
  int parked_slots[$];
  int owner[BUF_BEATS];
  read_t free_expect[$];
  bit open_model[STREAMS];
  bit open_out[STREAMS];
  bit open_seen[STREAMS];
  int open_rise_beats[STREAMS];
  int open_fall_beats[STREAMS];
  bit close_taken_now[STREAMS];
  int idle_close_stream;
  bit close_pending[STREAMS];
  int close_inflight[STREAMS];
  longint grant_seq;
  int grant_pointer;
  int issue_pointer;
  bit grant_hold;
  bit grant_is_close;
  int grant_stream;
  int desc_done_expect[$];
  int irq_expect[$];
  bit time_first;
  longint first_grant_cycle[STREAMS];
  bit first_pending[STREAMS];
  int first_latency[STREAMS][$];
  bit hold_first;
  int held_slot;

  // Buffer model
  logic [DATA_BITS-1:0] bmem[BUF_BEATS];
  logic [LANES-1:0] bpois[BUF_BEATS];
  logic [BANKS-1:0] stage_valid;
  int stage_beat[BANKS];
  int first_slot_read;
  int second_slot_read;

  // Knobs
  int knob_ready_pct;
  int knob_refuse_pct;
  int knob_partial_pct;
  int knob_max_delay;
  int knob_two_done_pct;
  int knob_lane1_pct;
  bit knob_hold_dones;
  int knob_outstanding;
  bit knob_grants;
  bit knob_full_place;
  bit knob_idle_noise;
  int cut_mrrs;

  // Cover points
  int cov_null_beats;
  int cov_null_open;
  int cov_flush_reads;
  int cov_cut_reads;
  int cov_abort_beats;
  int cov_abort_mid;
  int cov_merge_abort;
  int cov_poison_beats;
  int cov_backpressure;
  int cov_open_checks;
  int cov_open_held;
  int cov_open_rises;
  int cov_open_falls;
  int cov_close_stalled;
  int cov_idle_close;
  int cov_crossing_reads;
  int cov_crossing_pairs;
  int cov_done_passed;
  int cov_early_lag;
  int cov_early_join;
  int cov_late_same_bank;
  int cov_early_blocked;
  int cov_next_forward;
  int cov_lag_forward;
  int cov_two_dones;
  int cov_lane1_dones;
  int cov_two_errors;
  int beats_out;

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

  // Buffer beat of host beat v, at position v + start beat of the read's block list
  function automatic int beat_of(input read_t read, input int v);
    int position;
    position = v + read.place;
    return int'(read.blocks[position/BPB]) * BPB + position % BPB;
  endfunction

  // Lane poison bit of a read's host beat, fixed per read and beat
  function automatic bit lane_poisoned(input read_t read, input int beat, input int lane);
    longint unsigned mixed;
    if (!read.poisoned) begin
      return 1'b0;
    end
    mixed = (longint'(read.addr) + 64'(beat * 8 + lane)) * 64'hC2B2_AE3D_27D4_EB4F;
    return mixed[40+:2] == 2'b00;
  endfunction

  // Cut a descriptor into reads and queue its expected beats. A halted descriptor keeps its
  // first normal_reads reads and makes the rest flush reads, the first of them a converted cut
  // when cut_first is set. A stop point ends the descriptor early at a function reset.
  task automatic add_desc(input int stream, input longint address, input int length,
                          input int normal_reads, input bit cut_first, input int err_pct,
                          input int poison_pct, input int stop_read);
    int offset;
    int index;
    longint at;
    logic [7:0] data_bytes[$];
    int codes[$];
    beat_t beat;
    int fill;
    int user;
    bit irq;
    user = $urandom % 256;
    irq = chance(30);
    offset = 0;
    index = 0;
    at = address;
    while (offset < length) begin
      read_t  read;
      longint boundary;
      boundary = (at / cut_mrrs + 1) * cut_mrrs;
      read = '0;
      read.stream = stream;
      read.func = stream % FUNCS;
      read.desc = desc_count;
      read.addr = at;
      read.length = int'(boundary - at);
      if (read.length > length - offset) begin
        read.length = length - offset;
      end
      read.offset = offset;
      read.desc_off = int'(address % DB);
      read.first = (offset == 0);
      read.last = (offset + read.length == length);
      read.user = user;
      read.irq = irq;
      read.stop_here = (index == stop_read);
      read.err = ERR_NONE;
      read.received = read.length;
      if (index >= normal_reads) begin
        read.kind = (cut_first && index == normal_reads) ? KIND_CUT : KIND_FLUSH;
        read.err = ERR_ABORT;
        read.received = 0;
      end else if (chance(err_pct)) begin
        int pick;
        read.kind = KIND_ERROR;
        pick = $urandom % 3;
        read.err = (pick == 0) ? ERR_UR : ((pick == 1) ? ERR_CA : ERR_ABORT);
        read.received = $urandom % read.length;
        if (chance(30)) begin
          read.received = 0;
        end
      end else begin
        read.kind = KIND_DATA;
      end
      if (read.received > 0 && chance(poison_pct)) begin
        read.poisoned = 1'b1;
      end
      read.host_beats = host_beats_of(read.addr, read.length);

      // Expected bytes of the read
      for (int k = 0; k < read.length; k++) begin
        longint host;
        int beat_index;
        int lane;
        host = at + k;
        beat_index = int'(host / DB - at / DB);
        lane = int'(host % DB) / LANE_BYTES;
        if (k >= read.received) begin
          data_bytes.push_back(8'h00);
          codes.push_back(read.err);
        end else begin
          data_bytes.push_back(mem_byte(host));
          codes.push_back(lane_poisoned(read, beat_index, lane) ? ERR_POISON : ERR_NONE);
        end
      end
      begin
        int om;
        om = read.offset % DB;
        read.out_beats = (om + read.length) / DB;
        if (read.last && ((om + read.length) % DB != 0)) begin
          read.out_beats++;
        end
        read.beats_left = read.out_beats;
      end
      pend_q[stream].push_back(read);
      offset += read.length;
      at += read.length;
      index++;
    end

    // Pack from lane zero
    beat = '0;
    fill = 0;
    for (int k = 0; k < length; k++) begin
      beat.data[fill*8+:8] = data_bytes[k];
      beat.keep[fill] = 1'b1;
      if (codes[k] > beat.err) begin
        beat.err = codes[k];
      end
      fill++;
      if (fill == DB || k == length - 1) begin
        beat.last = (k == length - 1);
        beat.user = user;
        beat.irq  = irq;
        beat.func = stream % FUNCS;
        desc_beats[stream].push_back(beat);
        beat = '0;
        fill = 0;
      end
    end
    desc_count++;
  endtask

  function automatic gfr_block_row_t row_of(input read_t read);
    gfr_block_row_t row;
    row = '0;
    for (int k = 0; k < read.nblocks; k++) begin
      row[k] = MAX_BLOCK_W'(read.blocks[k]);
    end
    return row;
  endfunction

  // Issue the head read of a stream and place its bytes in the buffer
  task automatic issue_read(input int stream);
    read_t read;
    int pick;
    longint base;
    read = pend_q[stream].pop_front();
    pick = $urandom % free_slots.size();
    read.slot = free_slots[pick];
    free_slots.delete(pick);
    read.nblocks = (read.kind == KIND_FLUSH) ? 0 : (read.host_beats + BPB - 1) / BPB;
    read.blocks  = '0;

    // Start beat anywhere in the slack of the last block, often the whole slack
    if (read.nblocks == 0) begin
      read.place = 0;
    end else if (knob_full_place || chance(25)) begin
      read.place = read.nblocks * BPB - read.host_beats;
    end else begin
      read.place = $urandom % (read.nblocks * BPB - read.host_beats + 1);
    end
    if (read.nblocks != 0 && read.host_beats >= 2 && (read.place + 1) / BPB != read.place / BPB)
    begin
      cov_crossing_reads++;
    end
    base = read.addr - (read.addr % DB);
    for (int k = 0; k < read.nblocks; k++) begin
      int block;
      pick = $urandom % free_blocks.size();
      block = free_blocks[pick];
      read.blocks[k] = 16'(block);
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
    for (int v = 0; v < read.host_beats && read.nblocks > 0; v++) begin
      int address;
      address = beat_of(read, v);
      for (int j = 0; j < DB; j++) begin
        longint host;
        host = base + v * DB + j;
        if (host >= read.addr && host < read.addr + read.received) begin
          bmem[address][j*8+:8] = mem_byte(host);
        end
      end
      for (int q = 0; q < LANES; q++) begin
        longint lane_start;
        lane_start = base + v * DB + q * LANE_BYTES;
        if (lane_start + LANE_BYTES > read.addr && lane_start < read.addr + read.received) begin
          bpois[address][q] = lane_poisoned(read, v, q);
        end
      end
    end
    read.done_cycle = cycle + 1 + ($urandom % knob_max_delay);
    if (hold_first && read.first) begin
      read.done_cycle = cycle + WATCHDOG_CYCLES;
      held_slot = read.slot;
    end
    live[read.slot] = read;
    live_valid[read.slot] = 1'b1;
    list_q[stream].push_back(read.slot);
    if (read.kind == KIND_FLUSH) cov_flush_reads++;
    if (read.kind == KIND_CUT) cov_cut_reads++;

    issue_valid <= 1'b1;
    issue <= '{
        reissue: 1'b0,
        flush: (read.kind == KIND_FLUSH) || (read.kind == KIND_CUT),
        has_tag: read.kind != KIND_FLUSH,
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

  // Drop what is left of a stream's current descriptor, as a function reset does
  task automatic stop_descriptor(input int stream, input int desc, input int beats_dropped);
    while (list_q[stream].size() != 0 && live[list_q[stream][0]].desc == desc) begin
      int slot;
      slot = list_q[stream].pop_front();
      beats_dropped += live[slot].beats_left;
      live[slot].dropped = 1'b1;
      parked_slots.push_back(slot);
    end
    while (pend_q[stream].size() != 0 && pend_q[stream][0].desc == desc) begin
      read_t read;
      read = pend_q[stream].pop_front();
      beats_dropped += read.beats_left;
    end
    repeat (beats_dropped) void'(desc_beats[stream].pop_front());
    close_pending[stream] = open_model[stream];
  endtask

  // Return the reads dropped by a stop once the egress holds none of them. A read that was
  // granted is safe once its function is idle, which is at least three cycles after its grant.
  task automatic reclaim_parked(input bit all);
    int keep[$];
    foreach (parked_slots[i]) begin
      read_t read;
      read = live[parked_slots[i]];
      if (!all && read.granted_any && (cycle <= read.grant_cycle + 3 || func_busy[read.func])) begin
        keep.push_back(read.slot);
        continue;
      end
      for (int k = 0; k < read.nblocks; k++) begin
        for (int v = 0; v < BPB; v++) begin
          owner[int'(read.blocks[k])*BPB+v] = -1;
        end
        free_blocks.push_back(int'(read.blocks[k]));
      end
      live_valid[read.slot] = 1'b0;
      free_slots.push_back(read.slot);
    end
    parked_slots = keep;
  endtask

  // Expected null beat
  function automatic beat_t null_beat_of(input longint seq);
    beat_t beat;
    beat = '0;
    beat.last = 1'b1;
    beat.err = ERR_RESET;
    beat.null_beat = 1'b1;
    beat.grant_seq = seq;
    return beat;
  endfunction

  // Fields of an idle grant port, which the release sequencer loads with whatever it would
  // grant next
  function automatic gfr_grant_t idle_grant();
    gfr_grant_t fields;
    int open_streams[$];
    fields = '{
        stream: MAX_STREAM_W'($urandom % STREAMS),
        slot: MAX_SLOT_W'($urandom % SLOTS),
        func: MAX_FUNC_W'($urandom % FUNCS),
        beats: OUT_BEATS_W'($urandom),
        read_first: 1'($urandom),
        read_last: 1'($urandom),
        close: 1'($urandom)
    };

    // Name an open stream half of the time
    for (int s = 0; s < STREAMS; s++) begin
      if (open_model[s]) open_streams.push_back(s);
    end
    if (open_streams.size() != 0 && chance(50)) begin
      fields.stream = MAX_STREAM_W'(open_streams[$urandom%open_streams.size()]);
    end
    if (idle_close_stream >= 0) begin
      fields.stream = MAX_STREAM_W'(idle_close_stream);
      fields.close  = 1'b1;
    end
    return fields;
  endfunction

  // Pick the next grant: a close first, then a done head read
  task automatic drive_grant();
    if (grant_hold) begin
      return;
    end
    grant_valid <= 1'b0;
    if (knob_idle_noise) begin
      grant <= idle_grant();
    end
    if (!knob_grants) begin
      return;
    end
    for (int k = 0; k < STREAMS; k++) begin
      int s;
      s = (grant_pointer + k) % STREAMS;
      if (close_pending[s]) begin
        grant_valid <= 1'b1;
        grant <= '{
            stream: MAX_STREAM_W'(s),
            slot: MAX_SLOT_W'($urandom),
            func: MAX_FUNC_W'(s % FUNCS),
            beats: OUT_BEATS_W'(1),
            read_first: 1'($urandom),
            read_last: 1'($urandom),
            close: 1'b1
        };
        grant_hold = 1'b1;
        grant_is_close = 1'b1;
        grant_stream = s;
        grant_pointer = (s + 1) % STREAMS;
        return;
      end
    end
    for (int k = 0; k < STREAMS; k++) begin
      int s;
      s = (grant_pointer + k) % STREAMS;
      if (list_q[s].size() != 0) begin
        int slot;
        slot = list_q[s][0];
        if (live[slot].done_sent && cycle >= live[slot].done_cycle + 2) begin
          int beats;
          beats = live[slot].beats_left;
          if (beats > 1 && chance(knob_partial_pct)) begin
            beats = 1 + ($urandom % (beats - 1));
          end
          if (live[slot].stop_here && live[slot].beats_left > 1) begin
            beats = 1 + ($urandom % (live[slot].beats_left - 1));
          end
          grant_valid <= 1'b1;
          grant <= '{
              stream: MAX_STREAM_W'(s),
              slot: MAX_SLOT_W'(slot),
              func: MAX_FUNC_W'(live[slot].func),
              beats: OUT_BEATS_W'(beats),
              read_first: !live[slot].granted_any,
              read_last: beats == live[slot].beats_left,
              close: 1'b0
          };
          grant_hold = 1'b1;
          grant_is_close = 1'b0;
          grant_stream = s;
          grant_pointer = (s + 1) % STREAMS;
          return;
        end
      end
    end
  endtask

  // Account for a grant the egress took
  task automatic take_grant();
    int s;
    s = grant_stream;
    grant_seq++;
    if (grant_is_close) begin
      exp_q[s].push_back(null_beat_of(grant_seq));
      close_pending[s] = 1'b0;
      close_inflight[s]++;
      close_taken_now[s] = 1'b1;
      open_model[s] = 1'b0;
      cov_null_beats++;
    end else begin
      int slot;
      int beats;
      slot  = list_q[s][0];
      beats = int'(grant.beats);
      for (int b = 0; b < beats; b++) begin
        beat_t beat;
        beat = desc_beats[s].pop_front();
        beat.grant_seq = grant_seq;
        exp_q[s].push_back(beat);
        open_model[s] = !beat.last;
      end
      if (time_first && !live[slot].granted_any && beats != 0 && !first_pending[s]) begin
        first_grant_cycle[s] = cycle;
        first_pending[s] = 1'b1;
      end
      if (hold_first && slot == held_slot && !live[slot].granted_any) begin
        first_grant_cycle[s] = cycle;
        first_pending[s] = 1'b1;
      end
      live[slot].granted_any = 1'b1;
      live[slot].beats_left -= beats;
      live[slot].grant_cycle = cycle;
      if (live[slot].beats_left == 0) begin
        void'(list_q[s].pop_front());
        free_expect.push_back(live[slot]);
        if (live[slot].stop_here) begin
          stop_descriptor(s, live[slot].desc, 0);
        end
      end else if (live[slot].stop_here) begin
        stop_descriptor(s, live[slot].desc, 0);
      end
    end
  endtask

  // Check one output beat against the model
  task automatic check_beat();
    int stream;
    beat_t expect_beat;
    stream = int'(m_axis_tdest);
    if (stream >= STREAMS) begin
      fail($sformatf("beat for stream %0d out of range", stream));
      return;
    end
    if (exp_q[stream].size() == 0) begin
      fail($sformatf("unexpected beat on stream %0d", stream));
      return;
    end
    expect_beat = exp_q[stream].pop_front();
    beats_out++;
    if (expect_beat.last && open_fall_beats[stream] > 0) begin
      open_fall_beats[stream]--;
    end else if (!expect_beat.last && open_rise_beats[stream] > 0) begin
      open_rise_beats[stream]--;
    end
    if (first_pending[stream] && !expect_beat.null_beat) begin
      first_latency[stream].push_back(int'(cycle - first_grant_cycle[stream]));
      first_pending[stream] = 1'b0;
    end
    if (m_axis_tuser.err == ERR_ABORT) cov_abort_beats++;
    if (m_axis_tuser.err == ERR_POISON) cov_poison_beats++;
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

    // A null beat leaves behind every beat granted before it
    if (expect_beat.null_beat) begin
      close_inflight[stream]--;
      for (int s = 0; s < STREAMS; s++) begin
        if (exp_q[s].size() != 0 && exp_q[s][0].grant_seq < expect_beat.grant_seq) begin
          fail($sformatf("null beat of stream %0d overtook a beat of stream %0d", stream, s));
        end
      end
    end else if (expect_beat.last) begin
      desc_done_expect.push_back(expect_beat.func);
      if (expect_beat.irq) begin
        irq_expect.push_back(expect_beat.func);
      end
    end
    open_out[stream] = !m_axis_tlast;
  endtask

  // Sample the unit and drive the next cycle
  always @(posedge clk) begin
    if (!rst_n) begin
      issue_valid <= 1'b0;
      done_valid  <= '0;
      grant_valid <= 1'b0;
      brd_rvalid  <= '0;
      grant_hold = 1'b0;
      for (int s = 0; s < STREAMS; s++) begin
        open_seen[s] = 1'b0;
        open_rise_beats[s] = 0;
        open_fall_beats[s] = 0;
        close_taken_now[s] = 1'b0;
      end
    end else begin
      cycle++;
      if (cycle > WATCHDOG_CYCLES) begin
        fail($sformatf("watchdog: still running after %0d cycles", WATCHDOG_CYCLES));
        $display("FAIL %s", test_name);
        $fatal(1, "%s: watchdog", test_name);
      end

      // Open flags move only as the granted beats allow. Beats of a stream enter the datapath
      // in grant order, one a cycle, each between its grant and its transfer. A rise is the
      // entry of a middle beat and a fall the entry of a last beat or null beat, or a taken
      // close. Each such beat explains at most one move, so the moves are matched to the oldest
      // unmatched beats that are granted and not yet sent.
      for (int s = 0; s < STREAMS; s++) begin
        int middles;
        int lasts;
        middles = 0;
        lasts   = 0;
        foreach (exp_q[s][i]) begin
          if (exp_q[s][i].last) begin
            lasts++;
          end else begin
            middles++;
          end
        end
        if (stream_open[s] && !open_seen[s]) begin
          cov_open_rises++;
          if (middles > open_rise_beats[s]) begin
            open_rise_beats[s]++;
          end else begin
            fail($sformatf("stream_open[%0d] rose with no middle beat of the stream to enter", s));
          end
        end
        if (!stream_open[s] && open_seen[s] && !close_taken_now[s]) begin
          cov_open_falls++;
          if (lasts > open_fall_beats[s]) begin
            open_fall_beats[s]++;
          end else begin
            fail($sformatf(
                 "stream_open[%0d] fell with no close taken and no last beat of the stream to enter",
                 s
                 ));
          end
        end
        open_seen[s] = stream_open[s];
        close_taken_now[s] = 1'b0;
      end

      // First tokens taken in the lookup cycle
      if (u_egress.take_early) begin
        if (u_egress.early_lag) cov_early_lag++;
        if (u_egress.early_join) cov_early_join++;
      end else if (u_egress.early_lag || u_egress.lookup_valid && u_egress.job_empty &&
                   u_egress.join_valid && u_egress.new_job.stream == u_egress.join_stream) begin
        cov_early_blocked++;
      end

      // Grants that take the next host beat from the lookup of the same cycle
      if (u_egress.grant_take && !grant.read_first && u_egress.u_intake.grant_same &&
          !u_egress.u_intake.next_clear) begin
        cov_next_forward++;
        if (u_egress.u_intake.lag_start) cov_lag_forward++;
      end

      // Output stream
      if (m_axis_tvalid && !m_axis_tready) begin
        cov_backpressure++;
      end
      if (m_axis_tvalid && m_axis_tready) begin
        check_beat();
      end
      if (evt.desc_done) begin
        if (desc_done_expect.size() == 0) begin
          fail("desc_done without a last beat of a descriptor");
        end else if (int'(evt_func[EVT_DESC_DONE]) != desc_done_expect.pop_front()) begin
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
      if ((evt & ~(gfr_evt_t'(1) << EVT_DESC_DONE)) != '0) begin
        fail("event bit owned by another unit is set");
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
        if (b == 0) begin
          first_slot_read  = -1;
          second_slot_read = -1;
        end
        stage_valid[b] = brd_valid[b] && brd_gnt[b];
        if (stage_valid[b]) begin
          int address;
          int slot;
          address = int'(brd_addr[b]) * BANKS + b;
          stage_beat[b] = address;
          slot = owner[address];
          if (slot < 0 || !live_valid[slot]) begin
            fail($sformatf("bank read of beat %0d owned by no read", address));
          end else begin
            read_t read;
            int beat_index;
            read = live[slot];
            beat_index = -1;
            for (int v = 0; v < read.host_beats; v++) begin
              if (beat_of(read, v) == address) beat_index = v;
            end
            if (beat_index == 0) first_slot_read = slot;
            if (beat_index == 1) second_slot_read = slot;
            if (!read.done_sent) begin
              fail($sformatf("bank read of slot %0d before its done", slot));
            end else if (beat_index < 0 ||
                         beat_index * DB >= int'(read.addr % DB) + read.received) begin
              fail($sformatf(
                   "bank read of beat %0d of slot %0d, which holds no received byte",
                   beat_index,
                   slot
                   ));
            end
          end
        end
      end

      // Count pair reads whose two host beats sit in different blocks
      if (first_slot_read >= 0 && first_slot_read == second_slot_read && beat_of(
              live[first_slot_read], 0
          ) / BPB != beat_of(
              live[first_slot_read], 1
          ) / BPB) begin
        cov_crossing_pairs++;
      end

      // Reads released by the egress, in grant order within each stream. A one-beat read of
      // another stream may be released ahead of the oldest read.
      if (eg_done_valid) begin
        int index;
        index = -1;
        foreach (free_expect[i]) begin
          if (index < 0 && int'(eg_done.stream) == free_expect[i].stream) index = i;
        end
        if (index < 0) begin
          fail($sformatf("eg_done for slot %0d that was not fully granted", eg_done.slot));
        end else begin
          read_t read;
          read = free_expect[index];
          free_expect.delete(index);
          if (index > 0) cov_done_passed++;
          if (int'(eg_done.slot) != read.slot || int'(eg_done.stream) != read.stream ||
              int'(eg_done.func) != read.func || int'(eg_done.nblocks) != read.nblocks ||
              eg_done.row != row_of(
                  read
              )) begin
            fail($sformatf(
                 "eg_done slot %0d, expected slot %0d with %0d blocks",
                 eg_done.slot,
                 read.slot,
                 read.nblocks
                 ));
          end
          for (int k = 0; k < read.nblocks; k++) begin
            for (int v = 0; v < BPB; v++) begin
              owner[int'(read.blocks[k])*BPB+v] = -1;
            end
            free_blocks.push_back(int'(read.blocks[k]));
          end
          live_valid[read.slot] = 1'b0;
          free_slots.push_back(read.slot);
        end
      end

      // Open flags are exact once a function's grants have finished
      for (int s = 0; s < STREAMS; s++) begin
        int f;
        f = s % FUNCS;
        if (!func_busy[f] && close_inflight[s] == 0 &&
            !(grant_valid && grant_ready && int'(grant.func) == f)) begin
          cov_open_checks++;
          if (open_model[s] && m_axis_tvalid && !m_axis_tready) cov_open_held++;
          if (stream_open[s] != open_model[s]) begin
            fail($sformatf(
                 "stream_open[%0d] is %0d with function %0d idle, expected %0d",
                 s,
                 stream_open[s],
                 f,
                 open_model[s]
                 ));
          end
        end
      end

      // Closes that wait at the port of a full job queue, and idle port fields of a close
      if (grant_valid && !grant_ready && grant_is_close && stream_open[grant_stream]) begin
        cov_close_stalled++;
      end
      if (!grant_valid && grant.close && int'(grant.stream) < STREAMS &&
          stream_open[int'(grant.stream)]) begin
        cov_idle_close++;
      end

      reclaim_parked(1'b0);

      // Grant handshake
      if (grant_valid && grant_ready) begin
        take_grant();
        grant_hold = 1'b0;
      end
      drive_grant();

      // Drive consumer and buffer availability
      m_axis_tready <= chance(knob_ready_pct);
      for (int b = 0; b < BANKS; b++) begin
        brd_gnt[b] <= !chance(knob_refuse_pct);
      end

      // Issue one read
      issue_valid <= 1'b0;
      if (free_slots.size() > 0) begin
        for (int k = 0; k < STREAMS; k++) begin
          int s;
          s = (issue_pointer + k) % STREAMS;
          if (pend_q[s].size() != 0 && list_q[s].size() < knob_outstanding) begin
            int need;
            need = (pend_q[s][0].kind == KIND_FLUSH) ?
                0 : (pend_q[s][0].host_beats + BPB - 1) / BPB;
            if (free_blocks.size() >= need) begin
              issue_read(s);
              issue_pointer = (s + 1) % STREAMS;
              break;
            end
          end
        end
      end

      // Send up to two dones, the first on a lane picked at random and the second on the other
      done_valid <= '0;
      begin
        int start;
        int sent;
        int first_lane;
        int codes[2];
        int offsets[2];
        sent = 0;
        first_lane = chance(knob_lane1_pct) ? 1 : 0;
        start = $urandom % SLOTS;
        for (int k = 0; k < SLOTS && sent < 2 && !knob_hold_dones; k++) begin
          int t;
          int lane;
          t = (start + k) % SLOTS;
          if (live_valid[t] && !live[t].dropped && !live[t].done_sent &&
              live[t].done_cycle <= cycle) begin
            if (sent == 1 && !chance(knob_two_done_pct)) break;
            lane = (sent == 0) ? first_lane : 1 - first_lane;
            live[t].done_sent  = 1'b1;
            live[t].done_cycle = cycle;
            done_valid[lane] <= 1'b1;
            done[lane] <= '{
                slot: MAX_SLOT_W'(t),
                err: ERR_W'(live[t].err),
                err_off: READ_LEN_W'(live[t].received),
                poisoned: live[t].poisoned
            };
            codes[sent] = live[t].err;
            offsets[sent] = live[t].received;
            if (lane == 1) cov_lane1_dones++;
            sent++;
          end
        end
        if (sent == 2) begin
          cov_two_dones++;
          if (codes[0] != ERR_NONE && codes[1] != ERR_NONE && codes[0] != codes[1] &&
              offsets[0] != 0 && offsets[1] != 0) begin
            cov_two_errors++;
          end
        end
      end
    end
  end

  // Outstanding work
  function automatic bit idle();
    for (int s = 0; s < STREAMS; s++) begin
      if (pend_q[s].size() != 0 || list_q[s].size() != 0 || exp_q[s].size() != 0 ||
          close_pending[s]) begin
        return 1'b0;
      end
    end
    return free_expect.size() == 0 && !m_axis_tvalid && !grant_hold;
  endfunction

  task automatic wait_idle(input string phase, input int limit);
    int waited;
    waited = 0;
    while (!idle() && waited < limit) begin
      @(negedge clk);
      waited++;
    end
    repeat (8) @(negedge clk);
    if (!idle()) begin
      fail($sformatf("%s did not drain in %0d cycles", phase, limit));
      for (int s = 0; s < STREAMS; s++) begin
        if (pend_q[s].size() != 0 || list_q[s].size() != 0 || exp_q[s].size() != 0) begin
          $display("  stream %0d: %0d to issue, %0d to grant, %0d beats expected", s,
                   pend_q[s].size(), list_q[s].size(), exp_q[s].size());
        end
      end
      return;
    end
    reclaim_parked(1'b1);

    // Once every beat has left, the open flags follow the last beat of each stream
    for (int s = 0; s < STREAMS; s++) begin
      if (stream_open[s] != open_out[s]) begin
        fail($sformatf(
             "%s: stream_open[%0d] is %0d after the last beat, expected %0d",
             phase,
             s,
             stream_open[s],
             open_out[s]
             ));
      end
    end
    for (int f = 0; f < FUNCS; f++) begin
      if (func_busy[f]) fail($sformatf("%s: function %0d busy when idle", phase, f));
    end
    if (desc_done_expect.size() != 0 || irq_expect.size() != 0) begin
      fail($sformatf("%s: descriptor events missing", phase));
    end
  endtask

  // Null beat on an idle stream, then on a stream part way through a descriptor
  task automatic null_beat_case();
    int stream;
    int func;
    bit busy_seen;
    stream = STREAMS - 1;
    func   = stream % FUNCS;
    $display("phase null beat: stream %0d", stream);

    // A close on a stream at a descriptor boundary still sends its beat, uncounted
    close_pending[stream] = 1'b1;
    busy_seen = 1'b0;
    for (int c = 0; c < 40; c++) begin
      @(negedge clk);
      if (func_busy[func]) busy_seen = 1'b1;
      if (eg_done_valid) fail("eg_done for a null beat");
      if (brd_valid != '0) fail("bank read for a null beat");
    end
    if (busy_seen) fail("a null beat counted in func_busy");
    wait_idle("null idle", 2000);

    // Two reads of an unaligned descriptor, the second granted in part, then a close
    add_desc(stream, 64'h7_0000_1000 - 64'(MRRS) + 64'(DB / 2 + 5), 3 * MRRS, 99, 1'b0, 0, 0, 1);
    knob_partial_pct = 0;
    wait_idle("null part way", 4000);
    cov_null_open++;

    // The next descriptor, unaligned and then aligned, starts clean
    add_desc(stream, 64'h7_0000_8000 + 64'(DB - 3), 2 * MRRS + 7, 99, 1'b0, 0, 0, -1);
    add_desc(stream, 64'h7_0001_0000, MRRS + DB, 99, 1'b0, 0, 0, -1);
    wait_idle("null next", 4000);

    // A close right behind a grant of another stream
    add_desc(0, 64'h7_0002_0000 + 64'(DB / 4), 2 * MRRS, 99, 1'b0, 0, 0, -1);
    add_desc(stream, 64'h7_0003_0000 + 64'(DB / 4), 2 * MRRS, 99, 1'b0, 0, 0, 0);
    wait_idle("null behind", 4000);
  endtask

  // A close offered while the job queue is full. The output is stopped, so the stream's tokens
  // fill the output room and its partial grants fill the job queue ahead of the close.
  task automatic close_stall_case();
    int stream;
    int stalled_before;
    int waited;
    stream = 2 % STREAMS;
    $display("phase close stall: a close waits at a full job queue");
    stalled_before   = cov_close_stalled;
    knob_ready_pct   = 0;
    knob_partial_pct = 100;
    add_desc(stream, 64'h7_1000_0000 + 64'(DB / 2 + 1), 8 * MRRS, 99, 1'b0, 0, 0, 6);
    waited = 0;
    while (waited < 4000 && !(grant_valid && grant_is_close && !grant_ready)) begin
      @(negedge clk);
      waited++;
    end
    repeat (50) @(negedge clk);
    knob_ready_pct   = 100;
    knob_partial_pct = 0;
    wait_idle("close stall", 8000);
    $display("close stall: %0d cycles with a close of an open stream refused",
             cov_close_stalled - stalled_before);
    if (cov_close_stalled == stalled_before) begin
      fail("no close of an open stream waited at a full job queue");
    end
  endtask

  // Close fields on the idle grant port of a stream part way through a descriptor, whose next
  // read waits for its done
  task automatic idle_close_case();
    int stream;
    int idle_before;
    int first_slot;
    stream = 3 % STREAMS;
    $display("phase idle close: close fields on the idle grant port of an open stream");
    idle_before = cov_idle_close;
    knob_hold_dones = 1'b1;
    add_desc(stream, 64'h7_2000_0000, 3 * MRRS, 99, 1'b0, 0, 0, -1);
    while (pend_q[stream].size() != 0) begin
      @(negedge clk);
    end
    first_slot = list_q[stream][0];
    for (int k = 1; k < list_q[stream].size(); k++) begin
      live[list_q[stream][k]].done_cycle = cycle + WATCHDOG_CYCLES;
    end
    knob_hold_dones = 1'b0;
    while (!live[first_slot].granted_any || exp_q[stream].size() != 0) begin
      @(negedge clk);
    end
    idle_close_stream = stream;
    repeat (40) @(negedge clk);
    idle_close_stream = -1;
    for (int k = 0; k < list_q[stream].size(); k++) begin
      live[list_q[stream][k]].done_cycle = cycle;
    end
    wait_idle("idle close", 4000);
    $display("idle close: %0d cycles with close fields of an open stream on the idle port",
             cov_idle_close - idle_before);
    if (cov_idle_close - idle_before < 20) begin
      fail("the idle grant port did not hold a close of an open stream");
    end
  endtask

  // Unaligned first reads whose host beats 0 and 1 sit in different blocks, because the start
  // beat is the whole slack: 3 and 5 host beats on a 128-byte bus, 9 on a 32-byte bus
  task automatic place_case();
    int stream;
    int pairs_before;
    int expected_pairs;
    stream = 3 % STREAMS;
    $display("phase start beat: pair reads across a block boundary");
    pairs_before = cov_crossing_pairs;
    knob_full_place = 1'b1;
    expected_pairs = 0;
    if (DB == 128) begin
      add_desc(stream, 64'hA_0000_0040, 256, 99, 1'b0, 0, 0, -1);
      add_desc(stream, 64'hA_0001_00C0, 320 + 4 * DB, 99, 1'b0, 0, 0, -1);
      cut_mrrs = 1024;
      add_desc(stream, 64'hA_0002_0040, 512, 99, 1'b0, 0, 0, -1);
      add_desc(stream, 64'hA_0003_0040, 512 + 2 * DB + 5, 99, 1'b0, 0, 0, -1);
      expected_pairs = 4;
    end else begin
      add_desc(stream, 64'hA_0000_0010, 256, 99, 1'b0, 0, 0, -1);
      add_desc(stream, 64'hA_0001_00F0, 272 + 3 * DB + 1, 99, 1'b0, 0, 0, -1);
      expected_pairs = 2;
    end
    wait_idle("start beat", 8000);
    cut_mrrs = MRRS;
    knob_full_place = 1'b0;
    $display("start beat: %0d pair reads across two blocks, %0d expected",
             cov_crossing_pairs - pairs_before, expected_pairs);
    if (cov_crossing_pairs - pairs_before < expected_pairs) begin
      fail("a pair read across two blocks was not made");
    end
  endtask

  // Flush reads without a tag, of aligned and unaligned descriptors over several reads
  task automatic flush_case();
    int stream;
    stream = 1 % STREAMS;
    $display("phase flush: stream %0d", stream);
    add_desc(stream, 64'h8_0000_0000, 3 * MRRS, 0, 1'b0, 0, 0, -1);
    add_desc(stream, 64'h8_0000_1000 + 64'(DB / 2 + 1), 3 * MRRS - 9, 0, 1'b0, 0, 0, -1);
    add_desc(stream, 64'h8_0000_2000 - 64'(DB / 2), DB, 0, 1'b0, 0, 0, -1);
    add_desc(stream, 64'h8_0000_3fff, 1, 0, 1'b0, 0, 0, -1);
    add_desc(stream, 64'h8_0000_5000 + 64'(DB - 1), 2 * MRRS + 2, 0, 1'b1, 0, 0, -1);
    wait_idle("flush", 8000);

    // Halted part way: the first reads were done before the abort and leave unmarked
    $display("phase halt: normal reads then flush reads in one descriptor");
    add_desc(stream, 64'h8_0001_0000 + 64'(DB / 2 + 3), 4 * MRRS, 1, 1'b0, 0, 30, -1);
    add_desc(stream, 64'h8_0002_0000 + 64'(DB - 8), 4 * MRRS, 2, 1'b1, 0, 30, -1);
    add_desc(stream, 64'h8_0003_0000, 4 * MRRS, 2, 1'b0, 0, 0, -1);
    cov_merge_abort++;
    wait_idle("halt", 8000);
  endtask

  // Reads ended by the abort code from an error offset, after a poisoned or failed read
  task automatic abort_case();
    int stream;
    stream = 2 % STREAMS;
    $display("phase abort: reads ending at an offset");
    for (int i = 0; i < 12; i++) begin
      add_desc(stream, 64'h9_0000_0000 + 64'(i * 64'h1_0000) + 64'($urandom % (2 * DB)),
               MRRS + ($urandom % (3 * MRRS)), 99, 1'b0, 70, 50, -1);
    end
    cov_abort_mid++;
    wait_idle("abort", 20000);
  endtask

  // Time the first beat of a descriptor from the grant of its first read with a beat, one
  // descriptor at a time on an idle egress. Reads of one host beat at a nonzero offset must be
  // as quick as aligned ones, whether the beat ends the descriptor or not.
  task automatic first_beat_case();
    int stream;
    int lengths[$];
    int offsets[$];
    int worst;
    int shapes;
    stream = 4 % STREAMS;
    $display("phase first beat: latency from the grant on an idle egress");
    lengths = '{1, 5, 16, 31, DB / 2};
    offsets = '{0, 1, 2, 3, 8, DB / 2};
    worst = 0;
    shapes = 0;
    time_first = 1'b1;
    foreach (offsets[o]) begin
      foreach (lengths[l]) begin
        if (offsets[o] + lengths[l] <= DB) begin
          first_beat_time(stream, 64'hB_0000_0000 + 64'(shapes * 64'h1000 + offsets[o]),
                          lengths[l], worst);
          shapes++;
        end
      end
    end

    // Shapes that span two host beats, and a first read of one host beat that ends short of
    // the descriptor, so that its bytes leave with the next read
    first_beat_time(stream, 64'hB_0010_0004, 128, worst);
    first_beat_time(stream, 64'hB_0011_0013, 400, worst);
    first_beat_time(stream, 64'hB_0012_0000 + 64'(MRRS - DB / 4), DB, worst);
    first_beat_time(stream, 64'hB_0013_0000 + 64'(MRRS - 3), 2 * DB, worst);
    time_first = 1'b0;
    $display("first beat: %0d shapes, worst %0d cycles from the grant, at most %0d allowed",
             shapes + 4, worst, EGRESS_FIRST_BEAT);
  endtask

  task automatic first_beat_time(input int stream, input longint address, input int length,
                                 inout int worst);
    int latency;
    add_desc(stream, address, length, 99, 1'b0, 0, 0, -1);
    wait_idle("first beat", 2000);
    if (first_latency[stream].size() != 1) begin
      fail($sformatf("first beat of %0d bytes at 0x%0h: %0d timings, expected one", length,
                     address, first_latency[stream].size()));
      first_latency[stream].delete();
      return;
    end
    latency = first_latency[stream].pop_front();
    if (latency > worst) worst = latency;
    if (latency > EGRESS_FIRST_BEAT) begin
      fail($sformatf("first beat of %0d bytes at 0x%0h (offset %0d) after %0d cycles, limit %0d",
                     length, address, int'(address % DB), latency, EGRESS_FIRST_BEAT));
    end
  endtask

  // Time the first beat of a descriptor whose first read holds only its first host beat, at an
  // offset, and finishes after the next read. The two grants come back to back, and the beat must
  // leave as soon after the first grant as an aligned read's beat after its own.
  task automatic late_first_case();
    int stream;
    int offsets[$];
    int lengths[$];
    int worst;
    int shapes;
    stream = 5 % STREAMS;
    $display("phase late first read: latency from the grant of a first read done last");
    offsets = '{MRRS - DB + 1, MRRS - DB + 1, MRRS - DB + 1, MRRS - DB / 2, MRRS - DB / 2,
                MRRS - DB / 2, 12'h3f6, 12'h5ca};
    lengths = '{DB, DB + 17, 600, DB / 2 + 1, DB, DB + DB / 2 + 1, 16, 289};
    worst = 0;
    shapes = 0;
    foreach (offsets[i]) begin
      for (int round = 0; round < 8; round++) begin
        late_first_time(stream, 64'hC_0000_0000 + 64'(shapes * 64'h1000 + offsets[i]), lengths[i],
                        worst);
        shapes++;
      end
    end
    $display("late first read: %0d descriptors, worst %0d cycles from the first grant, %0d allowed",
             shapes, worst, EGRESS_FIRST_BEAT);
    $display("late first read: %0d early lag tokens, %0d joined, %0d with both beats in one bank",
             cov_early_lag, cov_early_join, cov_late_same_bank);

    // The same shapes with errors, poison, flush reads, refused bank reads and a slow consumer.
    // The output checks judge these, not the latency.
    $display("phase late first read under pressure");
    knob_refuse_pct = 30;
    knob_ready_pct  = 60;
    for (int i = 0; i < 96; i++) begin
      int pick;
      pick = $urandom % offsets.size();
      late_first_send(stream, 64'hC_1000_0000 + 64'(i * 64'h1000 + offsets[pick]), lengths[pick],
                      chance(15) ? 0 : 99, 40, 20);
      first_latency[stream].delete();
    end
    knob_refuse_pct = 0;
    knob_ready_pct  = 100;
    $display("late first read: %0d early tokens taken, %0d held back by a busy bank or output",
             cov_early_lag + cov_early_join, cov_early_blocked);
  endtask

  // Send a descriptor and hold its first read's done until the second read's done has been sent
  task automatic late_first_send(input int stream, input longint address, input int length,
                                 input int normal_reads, input int err_pct, input int poison_pct);
    int second;
    bit same_bank;
    hold_first = 1'b1;
    add_desc(stream, address, length, normal_reads, 1'b0, err_pct, poison_pct, -1);
    while (list_q[stream].size() < 2 || !live[list_q[stream][1]].done_sent) begin
      @(negedge clk);
    end
    second = list_q[stream][1];
    same_bank = beat_of(live[held_slot], 0) % BANKS == beat_of(live[second], 0) % BANKS;
    if (live[held_slot].host_beats == 1 && live[second].nblocks != 0 && same_bank) begin
      cov_late_same_bank++;
    end
    repeat (10) @(negedge clk);
    live[held_slot].done_cycle = cycle;
    wait_idle("late first", 4000);
    hold_first = 1'b0;
  endtask

  task automatic late_first_time(input int stream, input longint address, input int length,
                                 inout int worst);
    int latency;
    late_first_send(stream, address, length, 99, 0, 0);
    if (first_latency[stream].size() != 1) begin
      fail($sformatf("late first read, %0d bytes at 0x%0h: %0d timings, expected one", length,
                     address, first_latency[stream].size()));
      first_latency[stream].delete();
      return;
    end
    latency = first_latency[stream].pop_front();
    if (latency > worst) worst = latency;
    if (latency > EGRESS_FIRST_BEAT) begin
      fail($sformatf("late first read, %0d bytes at 0x%0h (offset %0d): %0d cycles, limit %0d",
                     length, address, int'(address % DB), latency, EGRESS_FIRST_BEAT));
    end
  endtask

  // Dones on both lanes in one cycle, with errors at offsets on either lane. Dones are held until
  // the round's reads are issued, so most cycles of the release carry two.
  task automatic two_done_case();
    int pairs;
    int error_pairs;
    int rounds;
    $display("phase two dones: both done lanes in one cycle");
    pairs = cov_two_dones;
    error_pairs = cov_two_errors;
    knob_two_done_pct = 100;
    knob_outstanding  = 8;
    rounds = (SLOTS < 16) ? 60 : 12;
    for (int round = 0; round < rounds; round++) begin
      int waited;
      knob_hold_dones = 1'b1;
      for (int i = 0; i < 2 * ACTIVE_STREAMS; i++) begin
        add_desc(i % ACTIVE_STREAMS, 64'hD_0000_0000 + 64'((round * 16 + i) * 64'h1000) +
                 64'($urandom % (2 * DB)), 1 + ($urandom % (2 * MRRS)), chance(10) ? 0 : 99, 1'b0,
                 60, 20, -1);
      end
      waited = 0;
      while (waited < 400 && free_slots.size() != 0 && !pend_empty()) begin
        @(negedge clk);
        waited++;
      end
      knob_hold_dones = 1'b0;
      wait_idle("two dones", 20000);
    end
    knob_two_done_pct = 50;
    knob_outstanding  = 4;
    pairs = cov_two_dones - pairs;
    error_pairs = cov_two_errors - error_pairs;
    $display("two dones: %0d cycles with two dones, %0d with two error codes at offsets", pairs,
             error_pairs);
    if (pairs < 40 || error_pairs == 0) begin
      fail("too few cycles with a done on each lane");
    end
  endtask

  function automatic bit pend_empty();
    for (int s = 0; s < STREAMS; s++) begin
      if (pend_q[s].size() != 0) return 1'b0;
    end
    return 1'b1;
  endfunction

  // Random traffic with errors, flush reads, halts and resets on several streams
  task automatic random_case(input string name, input int descs);
    $display("phase %s: %0d descriptors", name, descs);
    for (int i = 0; i < descs; i++) begin
      int s;
      int length;
      int reads;
      int kind;
      int normal_reads;
      longint address;
      s = $urandom % ACTIVE_STREAMS;
      while (pend_q[s].size() > 12) begin
        @(negedge clk);
      end
      address = {$urandom, $urandom} & 64'h0000_0fff_ffff_ffff;
      kind = $urandom % 100;
      if (kind < 10) begin
        length = 1 + ($urandom % DB);
      end else if (kind < 60) begin
        length = 1 + ($urandom % (2 * MRRS));
      end else begin
        length = 1 + ($urandom % (5 * MRRS));
      end
      if (chance(15)) address = address & ~64'(DB - 1);
      reads = int'(((address % MRRS) + length + MRRS - 1) / MRRS);
      kind  = $urandom % 100;
      if (kind < 15) begin
        normal_reads = 0;
      end else if (kind < 30) begin
        normal_reads = $urandom % reads;
      end else begin
        normal_reads = 99;
      end
      add_desc(s, address, length, normal_reads, chance(30), 15, 15, chance(10
               ) ? int'($urandom % reads) : -1);
      @(negedge clk);
    end
    wait_idle(name, 40000);
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test_name)) begin
      test_name = "unit_egress";
    end
    rst_n = 1'b0;
    cycle = 0;
    errors = 0;
    time_first = 1'b0;
    hold_first = 1'b0;
    held_slot = -1;
    cov_early_lag = 0;
    cov_early_join = 0;
    cov_late_same_bank = 0;
    cov_early_blocked = 0;
    cov_next_forward = 0;
    cov_lag_forward = 0;
    cov_two_dones = 0;
    cov_lane1_dones = 0;
    cov_two_errors = 0;
    issue = '0;
    early = '0;
    early_valid = 1'b0;
    done = '0;
    grant = '0;
    m_axis_tready = 1'b1;
    brd_gnt = '1;
    brd_rvalid = '0;
    stage_valid = '0;
    grant_seq = 0;
    grant_pointer = 0;
    issue_pointer = 0;
    desc_count = 0;
    knob_ready_pct = 100;
    knob_refuse_pct = 0;
    knob_partial_pct = 0;
    knob_max_delay = 6;
    knob_two_done_pct = 50;
    knob_lane1_pct = 50;
    knob_hold_dones = 1'b0;
    knob_outstanding = 4;
    knob_grants = 1'b1;
    knob_full_place = 1'b0;
    knob_idle_noise = 1'b1;
    idle_close_stream = -1;
    cut_mrrs = MRRS;
    cov_open_rises = 0;
    cov_open_falls = 0;
    cov_close_stalled = 0;
    cov_idle_close = 0;
    cov_crossing_reads = 0;
    cov_crossing_pairs = 0;
    cov_done_passed = 0;
    for (int t = 0; t < SLOTS; t++) begin
      free_slots.push_back(t);
      live_valid[t] = 1'b0;
    end
    for (int b = 0; b < BLOCKS; b++) begin
      free_blocks.push_back(b);
    end
    for (int a = 0; a < BUF_BEATS; a++) begin
      owner[a] = -1;
    end
    for (int s = 0; s < STREAMS; s++) begin
      open_model[s] = 1'b0;
      open_out[s] = 1'b0;
      close_pending[s] = 1'b0;
      close_inflight[s] = 0;
      first_pending[s] = 1'b0;
    end
    $display("tb_egress: build %0d, %0d-byte beats, %0d streams, %0d slots, MRRS %0d", BUILD, DB,
             STREAMS, SLOTS, MRRS);
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    repeat (10) @(negedge clk);
    if (!init_done) fail("init_done low after reset");

    first_beat_case();
    late_first_case();
    two_done_case();
    null_beat_case();
    close_stall_case();
    idle_close_case();
    place_case();
    flush_case();
    abort_case();

    knob_partial_pct = 30;
    random_case("random", RANDOM_DESCS / 2);

    knob_ready_pct   = 40;
    knob_refuse_pct  = 40;
    knob_max_delay   = 40;
    knob_outstanding = 8;
    random_case("pressure", RANDOM_DESCS / 2);

    // Cover points
    $display("cover: null beats %0d (part way %0d), flush reads %0d, converted cuts %0d",
             cov_null_beats, cov_null_open, cov_flush_reads, cov_cut_reads);
    $display("cover: abort beats %0d, poison beats %0d, stalled %0d, open checks %0d (%0d stalled)",
             cov_abort_beats, cov_poison_beats, cov_backpressure, cov_open_checks, cov_open_held);
    $display("cover: open flag rises %0d, falls %0d, refused closes %0d, idle close fields %0d",
             cov_open_rises, cov_open_falls, cov_close_stalled, cov_idle_close);
    $display("cover: reads with beats 0 and 1 in two blocks %0d, pair reads across blocks %0d",
             cov_crossing_reads, cov_crossing_pairs);
    $display("cover: reads released ahead of an older read of another stream %0d", cov_done_passed);
    $display("cover: early lag tokens %0d, joined %0d, held back %0d, one bank %0d", cov_early_lag,
             cov_early_join, cov_early_blocked, cov_late_same_bank);
    $display("cover: cycles with two dones %0d (%0d with two error codes), dones on lane 1 %0d",
             cov_two_dones, cov_two_errors, cov_lane1_dones);
    $display("cover: next host beats forwarded from the lookup %0d, with its lag beat %0d",
             cov_next_forward, cov_lag_forward);
    if (cov_null_beats < 3 || cov_flush_reads == 0 || cov_cut_reads == 0 ||
        cov_abort_beats == 0 || cov_poison_beats == 0 || cov_backpressure == 0 ||
        cov_open_checks == 0 || cov_open_held == 0 || cov_open_rises == 0 ||
        cov_open_falls == 0 || cov_close_stalled == 0 || cov_idle_close == 0 ||
        cov_crossing_reads < 10 ||
        cov_crossing_pairs < 4 || cov_done_passed < 10 || cov_early_lag == 0 ||
        cov_early_join == 0 || cov_late_same_bank == 0 || cov_early_blocked == 0 ||
        cov_two_dones < 100 || cov_two_errors < 2 || cov_lane1_dones < 100 ||
        cov_next_forward == 0) begin
      fail("a cover point was never reached");
    end
    $display("%s: %0d descriptors, %0d beats, %0d errors", test_name, desc_count, beats_out,
             errors);
    if (errors != 0) begin
      $display("FAIL %s", test_name);
      $fatal(1, "%s: %0d errors", test_name, errors);
    end
    $display("PASS %s", test_name);
    $finish;
  end

endmodule
