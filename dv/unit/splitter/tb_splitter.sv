// Intake and splitter unit test

module tb_splitter;
  import gfr_pkg::*;

  parameter int unsigned BUILD = BUILD_LARGE;

  localparam gfr_cfg_t CFG = build_cfg(BUILD);
  localparam int unsigned STREAMS = CFG.streams;
  localparam int unsigned FUNCS = CFG.funcs;
  localparam int unsigned TAGS = CFG.tags;
  localparam int unsigned DB = CFG.data_bytes;
  localparam int unsigned DEPTH = CFG.desc_depth;
  localparam int unsigned BLOCKS = cfg_blocks(CFG);
  localparam int unsigned BPB = cfg_beats_per_block(CFG);
  localparam int unsigned RESERVE = (TAGS / 64 > 2) ? TAGS / 64 : 2;
  localparam int unsigned MAX_CODE = $clog2(CFG.max_mrrs) - 7;
  localparam int unsigned MAX_ERRORS = 10;
  localparam int unsigned DRAIN_LIMIT = 400_000;
  localparam int unsigned QUIESCE_LIMIT = 20_000;
  localparam longint unsigned WATCHDOG_CYCLES = 1_500_000;
  // A halted stream holds at most two flush reads between pick and slot free
  localparam int unsigned FLUSH_LIMIT = 2;
  localparam int unsigned SKID_DEPTH = 2;
  localparam int unsigned STALL_WAIT = 600;
  localparam int unsigned ABORT_WAIT = 400;
  localparam int unsigned FLUSH_WAIT = 20_000;
  // A reissue that takes its tag in the cycle in which its stream halts still enters the skid
  localparam int unsigned HALT_GRACE = 2;

  // A held function drains within 12 reads of 17 cycles each while the pools and the
  // controller keep up. A commit under random backpressure must still leave most of the
  // 1,000 cycles of a live change for the buffer to come back.
  localparam int unsigned HOLD_DRAIN_LIMIT = 12 * 17 + 16;
  localparam int unsigned HOLD_QUIET = 600;
  // Every stream gets a 4 KiB read before a released function comes round again
  localparam int unsigned HOLD_RESUME_LIMIT = STREAMS * 17 + HOLD_DRAIN_LIMIT;
  localparam int unsigned COMMIT_WAIT_LIMIT = 600;

  // A reissue goes ahead of new reads. Reads may pass it only while it is picked, its record
  // is read and its tag taken, and while each reissue served before it goes through the same.
  localparam int unsigned REISSUE_PASSED = 8;

  // Throughput targets: one read a cycle across streams, one every two cycles from one
  // stream, and 0.21 reads a cycle of 512 bytes at the throughput target.
  localparam real RATE_ACROSS = 0.95;
  localparam real RATE_SINGLE = 0.48;
  localparam real RATE_512 = 0.21;
  localparam real RATE_ONE_READ = 0.48;

  // Clock and reset
  logic clk;
  logic rst_n;
  logic all_init_done;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // Ports
  logic                                             init_done;
  logic                                             s_desc_tvalid;
  logic                                             s_desc_tready;
  gfr_desc_t                                        s_desc_tdata;
  gfr_func_cfg_t   [        FUNCS-1:0]              func_cfg;
  gfr_stream_cfg_t [      STREAMS-1:0]              stream_cfg;
  logic            [      STREAMS-1:0]              stream_in_reset;
  logic                                             func_free_valid;
  logic            [   MAX_FUNC_W-1:0]              func_free_func;
  logic            [      STREAMS-1:0]              q_nonempty;
  logic                                             pop_valid;
  logic            [ MAX_STREAM_W-1:0]              pop_stream;
  logic                                             pop_rd_valid;
  logic            [ MAX_STREAM_W-1:0]              pop_rd_stream;
  gfr_qdesc_t                                       pop_rd_desc;
  logic                                             desc_ret_valid;
  logic            [      TDEST_W-1:0]              desc_ret_stream;
  gfr_evt_t                                         intake_evt;
  gfr_evt_func_t                                    intake_evt_func;
  logic                                             cap_valid;
  gfr_capture_t                                     cap;
  logic            [        FUNCS-1:0]              func_quiesce;
  logic            [        FUNCS-1:0]              func_hold;
  logic            [      STREAMS-1:0]              stream_halted;
  logic            [        FUNCS-1:0]              func_busy;
  logic            [        FUNCS-1:0]              func_issue_busy;
  logic                                             tag_avail;
  logic                                             slot_avail;
  logic            [MAX_TAG_IDX_W-1:0]              tag_head;
  logic            [   MAX_SLOT_W-1:0]              slot_head;
  logic                                             alloc_valid;
  logic                                             tag_fetch;
  logic                                             slot_fetch;
  logic            [MAX_TAG_IDX_W-1:0]              alloc_tag_idx;
  logic            [   MAX_SLOT_W-1:0]              alloc_slot_idx;
  logic                                             blk_fetch;
  logic            [  MAX_BLOCK_W-1:0]              blk_take_idx;
  logic            [   MAX_FUNC_W-1:0]              alloc_func;
  logic                                             realloc_avail;
  logic            [MAX_TAG_IDX_W-1:0]              realloc_tag_head;
  logic                                             realloc_valid;
  logic            [   MAX_FUNC_W-1:0]              realloc_func;
  logic            [   MAX_SLOT_W-1:0]              realloc_slot;
  logic            [        FUNCS-1:0][QUOTA_W-1:0] func_tags_used;
  logic                                             blk_avail;
  logic            [  MAX_BLOCK_W-1:0]              blk_head;
  logic                                             blk_take;
  logic            [   MAX_FUNC_W-1:0]              blk_take_func;
  logic                                             charge_valid;
  logic            [   MAX_FUNC_W-1:0]              charge_func;
  logic            [ MAX_STREAM_W-1:0]              charge_stream;
  logic            [READ_BLOCKS_W-1:0]              charge_count;
  logic            [        FUNCS-1:0][QUOTA_W-1:0] func_blks_used;
  logic            [      STREAMS-1:0][QUOTA_W-1:0] stream_blks_used;
  logic            [  NP_CREDIT_W-1:0]              np_credit_limit;
  logic                                             rd_req_valid;
  logic                                             rd_req_ready;
  gfr_rd_req_t                                      rd_req;
  logic                                             accept_valid;
  logic            [MAX_TAG_IDX_W-1:0]              accept_tag;
  logic            [    TIMEOUT_W-1:0]              accept_timeout;
  logic                                             reissue_valid;
  gfr_reissue_t                                     reissue;
  logic            [ ISSUE_COPIES-1:0]              issue_valid_copies;
  gfr_issue_t      [ ISSUE_COPIES-1:0]              issue_copies;
  logic                                             issue_valid;
  gfr_issue_t                                       issue;
  gfr_evt_t                                         split_evt;
  gfr_evt_func_t                                    split_evt_func;
  logic                                             free_valid;
  gfr_slot_free_t                                   free_info;
  logic            [      STREAMS-1:0]              split_stream_busy;
  logic                                             ri_cancel_valid;
  gfr_reissue_t                                     ri_cancel;
  logic                                             alloc_tag;

  // Judge the broadcast by its first copy
  assign issue_valid = issue_valid_copies[0];
  assign issue = issue_copies[0];

  // Units under test
  gfr_desc_intake #(
      .CFG   (CFG),
      .desc_t(gfr_desc_t)
  ) u_desc_intake (
      .clk            (clk),
      .rst_n          (rst_n),
      .init_done      (init_done),
      .all_init_done  (all_init_done),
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
      .evt            (intake_evt),
      .evt_func       (intake_evt_func),
      .cap_valid      (cap_valid),
      .cap            (cap)
  );

  gfr_req_splitter #(
      .CFG     (CFG),
      .rd_req_t(gfr_rd_req_t)
  ) u_req_splitter (
      .clk              (clk),
      .rst_n            (rst_n),
      .all_init_done    (all_init_done),
      .func_cfg         (func_cfg),
      .stream_cfg       (stream_cfg),
      .func_quiesce     (func_quiesce),
      .func_hold        (func_hold),
      .stream_halted    (stream_halted),
      .func_busy        (func_busy),
      .func_issue_busy  (func_issue_busy),
      .q_nonempty       (q_nonempty),
      .pop_valid        (pop_valid),
      .pop_stream       (pop_stream),
      .pop_rd_valid     (pop_rd_valid),
      .pop_rd_stream    (pop_rd_stream),
      .pop_rd_desc      (pop_rd_desc),
      .tag_avail        (tag_avail),
      .slot_avail       (slot_avail),
      .tag_head         (tag_head),
      .slot_head        (slot_head),
      .tag_fetch        (tag_fetch),
      .slot_fetch       (slot_fetch),
      .alloc_valid      (alloc_valid),
      .alloc_func       (alloc_func),
      .alloc_tag_idx    (alloc_tag_idx),
      .alloc_slot_idx   (alloc_slot_idx),
      .realloc_avail    (realloc_avail),
      .realloc_tag_head (realloc_tag_head),
      .realloc_valid    (realloc_valid),
      .realloc_func     (realloc_func),
      .realloc_slot     (realloc_slot),
      .func_tags_used   (func_tags_used),
      .blk_avail        (blk_avail),
      .blk_head         (blk_head),
      .blk_fetch        (blk_fetch),
      .blk_take         (blk_take),
      .blk_take_func    (blk_take_func),
      .blk_take_idx     (blk_take_idx),
      .charge_valid     (charge_valid),
      .charge_func      (charge_func),
      .charge_stream    (charge_stream),
      .charge_count     (charge_count),
      .func_blks_used   (func_blks_used),
      .stream_blks_used (stream_blks_used),
      .np_credit_limit  (np_credit_limit),
      .rd_req_valid     (rd_req_valid),
      .rd_req_ready     (rd_req_ready),
      .rd_req           (rd_req),
      .accept_valid     (accept_valid),
      .accept_tag       (accept_tag),
      .accept_timeout   (accept_timeout),
      .reissue_valid    (reissue_valid),
      .reissue          (reissue),
      .issue_valid      (issue_valid_copies),
      .issue            (issue_copies),
      .evt              (split_evt),
      .evt_func         (split_evt_func),
      .func_free_valid  (func_free_valid),
      .func_free_func   (func_free_func),
      .slot_free_valid  (free_valid),
      .slot_free        (free_info),
      .split_stream_busy(split_stream_busy),
      .ri_cancel_valid  (ri_cancel_valid),
      .ri_cancel        (ri_cancel),
      .alloc_tag        (alloc_tag)
  );

  // Descriptor as the model keeps it
  typedef struct {
    longint unsigned addr;
    int unsigned     length;
    int unsigned     user;
    bit              irq;
  } model_desc_t;

  // A read the model expects
  typedef struct {
    longint unsigned addr;
    int unsigned     length;
    int unsigned     host_beats;
    int unsigned     nblocks;
    int unsigned     out_beats;
    int unsigned     desc_off;
    bit              first;
    bit              last;
  } model_read_t;

  // A read outstanding in the pools
  typedef struct {
    int unsigned     tag;
    int unsigned     func;
    int unsigned     stream;
    int unsigned     nblocks;
    int unsigned     taken;
    int unsigned     row[MAX_READ_BLOCKS];
    longint unsigned addr;
    int unsigned     length;
    int unsigned     timeout;
    bit              flush;
    bit              has_tag;
    bit              reissue_asked;
    bit              reissued;
    int unsigned     passed_reads;
    int unsigned     reissues_ahead;
    longint unsigned release_at;
  } outstanding_t;

  typedef struct {
    int unsigned tag;
    int unsigned slot;
    int unsigned func;
    bit          has_tag;
    int unsigned taken;
  } alloc_t;

  // Run state
  string           test_name;
  int unsigned     errors;
  longint unsigned cycle;
  string           phase;

  // Knobs of the current phase
  int unsigned     blk_gate;
  int unsigned     ready_gate;
  int unsigned     tag_gate;
  int unsigned     lat_min;
  int unsigned     place_reads;
  int unsigned     place_banks      [CFG.banks];
  int unsigned     lat_max;
  int unsigned     np_window;
  int unsigned     np_delay;
  int unsigned     reissue_rate;
  int unsigned     realloc_gate;
  bit              stall_free       [  STREAMS];
  int unsigned     stall_pass       [  STREAMS];
  int unsigned     tag_pool_limit;
  int unsigned     blk_pool_limit;

  // Model of the producer and the expected reads
  gfr_desc_t       send_q           [        $];
  model_desc_t     exp_q            [  STREAMS]    [$];
  int unsigned     exp_off          [  STREAMS];
  int unsigned     slots_free       [  STREAMS];
  int unsigned     cause_q          [        $];
  gfr_desc_t       cause_desc_q     [        $];
  bit              send_busy;
  gfr_desc_t       send_now;
  bit              check_busy;
  gfr_desc_t       check_now;

  // Model of the pools and the controller
  int unsigned     tag_free         [        $];
  int unsigned     slot_free        [        $];
  int unsigned     blk_free         [        $];
  int unsigned     tag_pf_q         [        $];
  int unsigned     slot_pf_q        [        $];
  int unsigned     blk_pf_q         [        $];
  int unsigned     tags_used        [    FUNCS];
  int unsigned     fblk_used        [    FUNCS];
  int unsigned     sblk_used        [  STREAMS];
  int unsigned     taken_q          [        $];
  alloc_t          alloc_q          [        $];
  int unsigned     realloc_tag      [int unsigned];
  outstanding_t    outstanding      [int unsigned];
  longint unsigned np_return_at     [        $];
  int unsigned     np_limit;
  int unsigned     np_window_set;
  int unsigned     reissue_q        [        $];
  gfr_slot_free_t  free_q           [        $];
  int unsigned     flush_held       [  STREAMS];

  // Live settings held by the model
  int unsigned     mrrs_live        [    FUNCS];
  int unsigned     mrrs_old         [    FUNCS];
  bit              after_commit     [    FUNCS];
  int              commit_to        [    FUNCS];
  longint unsigned commit_at        [    FUNCS];
  longint unsigned commit_wait_max;
  int unsigned     commits_done;
  bit              hold_tb          [    FUNCS];
  bit              hold_quiet       [    FUNCS];
  bit              gated_tb         [  STREAMS];
  bit              dropping         [  STREAMS];
  bit              halt_seen        [  STREAMS];
  bit              halt_prev        [  STREAMS];
  longint unsigned halt_since       [  STREAMS];
  bit              fence_on;
  int unsigned     fence_func;
  bit              fence_grace;
  int unsigned     short_rows;
  int unsigned     accept_q_timeout [        $];
  bit              accept_due;
  int unsigned     accept_due_tag;
  int unsigned     accept_due_timeout;
  gfr_rd_req_t     req_exp_q        [        $];
  int unsigned     skid_peak;
  int unsigned     reset_flushed;

  // Counters
  int unsigned     issued_reads;
  int unsigned     issued_flush;
  int unsigned     issued_reissue;
  int unsigned     issued_func      [    FUNCS];
  int unsigned     reissued_func    [    FUNCS];
  int unsigned     accepted_descs;
  int unsigned     malformed_descs;
  int unsigned     evt_accepted;
  int unsigned     evt_malformed;
  int unsigned     evt_issued;
  int unsigned     evt_reissued;
  int unsigned     rate_count;
  bit              rate_on;
  int unsigned     flush_count      [  STREAMS];
  int unsigned     converted_count  [  STREAMS];
  int unsigned     cancel_count     [  STREAMS];
  int unsigned     dead_reissues;
  int unsigned     late_reissues;
  int unsigned     reads_after_halt;

  // Last read to enter the skid, and whether its function then lacked room for two more
  longint unsigned pace_cycle;
  int unsigned     pace_func;
  bit              pace_short;
  longint unsigned mrrs_changed_at  [    FUNCS];
  int unsigned     pace_short_reads;
  int unsigned     pace_pairs;

  // Report a failed check
  function automatic void fail(input string msg);
    errors++;
    $display("ERROR [%0d %s] %s", cycle, phase, msg);
    if (errors >= MAX_ERRORS) begin
      $display("FAIL %s", test_name);
      $fatal(1, "too many errors");
    end
  endfunction

  // Malformed cause, as the interface specification orders the checks
  function automatic int unsigned expected_cause(input gfr_desc_t d);
    longint unsigned top;
    int unsigned     s;
    int unsigned     sf;
    top = d.addr + longint'(d.length);
    if (d.length == 0) return 1;
    if (d.length > DESC_LEN_MAX) return 2;
    if ((top < d.addr) && (top != 0)) return 3;
    s = d.stream;
    if (s >= STREAMS) return 4;
    sf = stream_cfg[s].func;
    if (d.func != sf) return 5;
    if (!stream_cfg[s].enable || (sf >= FUNCS) || !func_cfg[sf].enable) return 6;
    if (stream_in_reset[s]) return 7;
    return 0;
  endfunction

  // Cut of the next read of a stream, under one MRRS
  function automatic model_read_t next_cut(input int unsigned s, input int unsigned mrrs);
    model_read_t     r;
    model_desc_t     d;
    int unsigned     off;
    int unsigned     rest;
    int unsigned     edge_gap;
    int unsigned     pos;
    longint unsigned a;
    d = exp_q[s][0];
    off = exp_off[s];
    a = d.addr + longint'(off);
    rest = d.length - off;
    edge_gap = mrrs - int'(a % longint'(mrrs));
    r.addr = a;
    r.length = (rest < edge_gap) ? rest : edge_gap;
    r.first = (off == 0);
    r.last = (off + r.length == d.length);
    r.host_beats = (int'(a % DB) + r.length + DB - 1) / DB;
    r.nblocks = (r.host_beats + BPB - 1) / BPB;
    pos = off;
    r.out_beats = (pos + r.length) / DB - pos / DB;
    if (r.last && ((pos + r.length) % DB != 0)) r.out_beats++;
    r.desc_off = int'(d.addr % DB);
    return r;
  endfunction

  // Compare an issued read with a model cut
  function automatic bit cut_matches(input model_read_t r, input gfr_issue_t i, input bit flush);
    if (i.addr_lo != r.addr[11:0]) return 0;
    if (i.length != r.length) return 0;
    if (i.host_beats != r.host_beats) return 0;
    // A read stopped by a reset counts only the blocks it holds, checked against its takes
    if (!(i.flush && i.has_tag) && (i.nblocks != (flush ? 0 : r.nblocks))) return 0;
    if (i.out_beats != r.out_beats) return 0;
    if (i.desc_off != r.desc_off) return 0;
    if (i.desc_first != r.first) return 0;
    if (i.desc_last != r.last) return 0;
    return 1;
  endfunction

  function automatic int unsigned bytes_of(input int unsigned code);
    return 128 << code;
  endfunction

  function automatic int unsigned rand_pct(input int unsigned pct);
    return ($urandom_range(99) < pct) ? 1 : 0;
  endfunction

  // Fill the pools
  task automatic reset_pools();
    tag_free.delete();
    slot_free.delete();
    blk_free.delete();
    tag_pf_q.delete();
    slot_pf_q.delete();
    blk_pf_q.delete();
    for (int i = 0; i < TAGS; i++) begin
      tag_free.push_back(i);
      slot_free.push_back(TAGS - 1 - i);
    end
    for (int i = 0; i < BLOCKS; i++) begin
      blk_free.push_back(i);
    end
    for (int f = 0; f < FUNCS; f++) begin
      tags_used[f] = 0;
      fblk_used[f] = 0;
    end
    for (int s = 0; s < STREAMS; s++) begin
      sblk_used[s] = 0;
    end
  endtask

  // Drive the inputs of one cycle from the model
  task automatic drive();
    int unsigned usable_tags;
    usable_tags = tag_free.size();
    if (tag_pool_limit < TAGS) begin
      usable_tags = (usable_tags > TAGS - tag_pool_limit) ? usable_tags - (TAGS - tag_pool_limit)
                                                            : 0;
    end
    tag_avail = (usable_tags > RESERVE) && (tag_free.size() >= 2) && (slot_free.size() > 0) &&
        rand_pct(tag_gate);
    slot_avail = slot_free.size() > 0;

    // Offer nothing in reset, as the pools, which share the reset, do
    tag_avail = tag_avail && rst_n;
    slot_avail = slot_avail && rst_n;
    tag_head = (tag_free.size() > 0) ? tag_free[0] : 0;
    slot_head = (slot_free.size() > 0) ? slot_free[0] : 0;
    realloc_avail = (tag_free.size() >= 2) && rand_pct(realloc_gate);
    realloc_tag_head = (tag_free.size() >= 2) ? tag_free[1] : 0;
    blk_avail = (blk_free.size() > BLOCKS - blk_pool_limit) && rand_pct(blk_gate) && rst_n;
    blk_head = (blk_free.size() > 0) ? blk_free[0] : 0;
    for (int f = 0; f < FUNCS; f++) begin
      func_tags_used[f] = tags_used[f];
      func_blks_used[f] = fblk_used[f];
    end
    for (int s = 0; s < STREAMS; s++) begin
      stream_blks_used[s] = sblk_used[s];
    end
    np_credit_limit = np_limit[7:0];
    rd_req_ready = rand_pct(ready_gate);
    for (int f = 0; f < FUNCS; f++) begin
      func_cfg[f].mrrs = MRRS_CODE_W'(mrrs_live[f]);
      func_hold[f] = (commit_to[f] >= 0) || hold_tb[f];
    end

    // Free one slot a cycle to the splitter
    free_valid = free_q.size() > 0;
    free_info = (free_q.size() > 0) ? free_q.pop_front() : '0;

    // Reissue one read a cycle at most
    reissue_valid = 1'b0;
    reissue = '0;
    if (reissue_q.size() > 0) begin
      int unsigned slot;
      slot = reissue_q.pop_front();
      reissue_valid = 1'b1;
      reissue.slot = slot;
      reissue.func = outstanding[slot].func;
      reissue.stream = outstanding[slot].stream;
    end

    // Present the next descriptor into a free slot
    if (!send_busy && (send_q.size() > 0)) begin
      gfr_desc_t d;
      d = send_q[0];
      if ((d.stream >= STREAMS) || (slots_free[d.stream] > 0)) begin
        send_now  = send_q.pop_front();
        send_busy = 1'b1;
      end
    end
    s_desc_tvalid = send_busy;
    s_desc_tdata  = send_busy ? send_now : '0;
  endtask

  // Queue the request that a read entering the skid must present
  task automatic expect_request(input gfr_rd_req_t req, input int unsigned timeout);
    req_exp_q.push_back(req);
    accept_q_timeout.push_back(timeout);
  endtask

  // Compare each accepted request with the oldest issued one, and report it a cycle later
  task automatic check_request();
    gfr_rd_req_t want;
    if (accept_valid != accept_due) begin
      fail($sformatf("acceptance reported %0d, expected %0d", accept_valid, accept_due));
    end else if (accept_valid && ((accept_tag != accept_due_tag) ||
                                  (accept_timeout != accept_due_timeout))) begin
      fail($sformatf("acceptance of tag %0d reported as tag %0d", accept_due_tag, accept_tag));
    end
    accept_due = rd_req_valid && rd_req_ready;
    accept_due_tag = rd_req.tag - TAG_BASE;
    accept_due_timeout = accept_q_timeout.size() > 0 ? accept_q_timeout[0] : 0;
    if (!rd_req_valid) return;
    if (req_exp_q.size() == 0) begin
      fail($sformatf("request for tag %0d presented without an issue", rd_req.tag));
      return;
    end
    want = req_exp_q[0];
    if (rd_req != want) begin
      fail($sformatf("request tag %0d at %h len %0d, expected tag %0d at %h len %0d", rd_req.tag,
                     rd_req.addr, rd_req.length, want.tag, want.addr, want.length));
    end
    if (req_exp_q.size() > skid_peak) skid_peak = req_exp_q.size();
    if (rd_req_ready) begin
      void'(req_exp_q.pop_front());
      void'(accept_q_timeout.pop_front());
    end
  endtask

  // Check one issued read against the model
  task automatic check_issue();
    int unsigned  s;
    int unsigned  f;
    model_read_t  r;
    bit           ok;
    outstanding_t o;
    alloc_t       a;

    s = issue.stream;
    f = issue.func;
    if (issue.reissue) begin
      // A dead reissue is not sent, so it is not counted as reissued
      if (!issue.flush) begin
        issued_reissue++;
        reissued_func[f]++;
      end
      if (!outstanding.exists(issue.slot)) begin
        fail($sformatf("reissue of slot %0d that holds no read", issue.slot));
        return;
      end
      o = outstanding[issue.slot];
      if (!o.reissue_asked || o.reissued) fail($sformatf("unrequested reissue of %0d", issue.slot));
      if (o.passed_reads > REISSUE_PASSED * (1 + o.reissues_ahead)) begin
        fail($sformatf("reissue of slot %0d waited behind %0d new reads", issue.slot, o.passed_reads
             ));
      end
      foreach (outstanding[slot]) begin
        if (outstanding[slot].reissue_asked && !outstanding[slot].reissued) begin
          outstanding[slot].reissues_ahead++;
        end
      end
      if (!realloc_tag.exists(issue.slot) || (realloc_tag[issue.slot] != issue.tag)) begin
        fail($sformatf("reissue of slot %0d under tag %0d, not its new tag", issue.slot, issue.tag
             ));
      end
      if ((issue.addr_lo != o.addr[11:0]) || (issue.length != o.length) ||
          (issue.stream != o.stream) || (issue.func != o.func) ||
          (issue.timeout_us != o.timeout)) begin
        fail($sformatf("reissue of slot %0d differs from the first issue", issue.slot));
      end
      if (!issue.has_tag) fail($sformatf("reissue of slot %0d without its tag", issue.slot));
      if (issue.flush) begin
        // A dead reissue of a function being reset is never offered to the controller
        dead_reissues++;
        if (!func_quiesce[f])
          fail($sformatf("dead reissue of slot %0d outside a reset", issue.slot));
      end else begin
        gfr_rd_req_t req;
        if ((s < STREAMS) && stream_halted[s] && (cycle > halt_since[s] + HALT_GRACE)) begin
          late_reissues++;
          fail($sformatf("reissue of slot %0d sent %0d cycles after stream %0d halted",
                         issue.slot, cycle - halt_since[s], s));
        end
        req = '0;
        req.tag = TAG_BASE + issue.tag;
        req.addr = o.addr;
        req.length = o.length;
        req.req_id = func_cfg[f].req_id;
        req.func = f;
        expect_request(req, o.timeout);
      end

      // Quarantine takes the old tag off the function at once in this model
      tag_free.push_back(o.tag);
      tags_used[o.func]--;
      o.tag = issue.tag;
      o.reissued = 1'b1;
      o.release_at = cycle + $urandom_range(lat_max, lat_min);
      outstanding[issue.slot] = o;
      realloc_tag.delete(issue.slot);
      return;
    end

    if (issue.flush) begin
      issued_flush++;
      if (s < STREAMS) begin
        // A flush read cut before the halt was cleared may still leave after it
        if (!halt_seen[s] && !func_quiesce[f]) begin
          fail($sformatf("flush read on running stream %0d", s));
        end
        if (func_quiesce[f]) reset_flushed++;
        flush_count[s]++;
        if (issue.has_tag) begin
          converted_count[s]++;
        end else begin
          flush_held[s]++;
          if (flush_held[s] > FLUSH_LIMIT) begin
            fail($sformatf("stream %0d holds %0d flush reads", s, flush_held[s]));
          end
        end
      end
    end else begin
      if ((s < STREAMS) && stream_halted[s]) reads_after_halt++;
      check_pace(f);
      issued_reads++;
      issued_func[f]++;
      if (rate_on) rate_count++;
      foreach (outstanding[slot]) begin
        if (outstanding[slot].reissue_asked && !outstanding[slot].reissued) begin
          outstanding[slot].passed_reads++;
        end
      end
    end

    // Cut arithmetic
    if (s >= STREAMS || exp_q[s].size() == 0) begin
      fail($sformatf("read on stream %0d with no descriptor expected", s));
      return;
    end
    if (f != stream_cfg[s].func) fail($sformatf("read of stream %0d under function %0d", s, f));
    if (hold_quiet[f]) fail($sformatf("read of held function %0d after its reads drained", f));
    r  = next_cut(s, bytes_of(mrrs_live[f]));
    ok = cut_matches(r, issue, !issue.has_tag);
    if (!ok && after_commit[f]) begin
      r  = next_cut(s, bytes_of(mrrs_old[f]));
      ok = cut_matches(r, issue, !issue.has_tag);
    end
    after_commit[f] = 1'b0;
    if (!ok) begin
      r = next_cut(s, bytes_of(mrrs_live[f]));
      fail($sformatf(
           {
             "stream %0d read at %h len %0d host %0d blk %0d out %0d off %0d f%0d l%0d",
             ", expected at %h len %0d host %0d blk %0d out %0d off %0d f%0d l%0d"
           },
           s,
           issue.addr_lo,
           issue.length,
           issue.host_beats,
           issue.nblocks,
           issue.out_beats,
           issue.desc_off,
           issue.desc_first,
           issue.desc_last,
           r.addr[11:0],
           r.length,
           r.host_beats,
           r.nblocks,
           r.out_beats,
           r.desc_off,
           r.first,
           r.last
           ));
    end
    if ((int'(issue.addr_lo) + int'(issue.length)) > 4096) fail("read crosses a 4 KiB boundary");
    if (issue.user != exp_q[s][0].user || issue.irq_on_done != exp_q[s][0].irq) begin
      fail("descriptor user field or interrupt flag lost");
    end
    if (issue.timeout_us != func_cfg[f].timeout_us) fail("timeout not the function's");

    // Only a read that enters the skid in the first cycle of the reset may do so after it
    if (fence_on && (f == fence_func) && !issue.flush && !fence_grace) begin
      fail($sformatf("read of tag %0d of function %0d sent after its reset", issue.tag, f));
    end

    // Request to the controller, through the skid
    if (!issue.flush) begin
      gfr_rd_req_t req;
      req = '0;
      req.tag = TAG_BASE + issue.tag;
      req.addr = r.addr;
      req.length = issue.length;
      req.req_id = func_cfg[f].req_id;
      req.func = f;
      expect_request(req, issue.timeout_us);
    end

    // Tag, slot and blocks
    if (alloc_q.size() == 0) begin
      fail("read issued without an allocation");
      return;
    end
    a = alloc_q.pop_front();
    if (a.has_tag != issue.has_tag) begin
      fail($sformatf("read with has_tag %0d took a tag %0d", issue.has_tag, a.has_tag));
    end
    if (!issue.has_tag && ((issue.nblocks != 0) || !issue.flush)) begin
      fail("tagless read is not a flush read of no blocks");
    end
    if (((a.tag != issue.tag) && a.has_tag) || (a.slot != issue.slot) || (a.func != f)) begin
      fail($sformatf(
           "read took tag %0d slot %0d, allocation gave %0d %0d",
           issue.tag,
           issue.slot,
           a.tag,
           a.slot
           ));
    end
    o = '{default: 0};
    o.tag = issue.tag;
    o.func = f;
    o.stream = s;
    o.flush = issue.flush;
    o.has_tag = issue.has_tag;
    o.addr = r.addr;
    o.length = issue.length;
    o.timeout = issue.timeout_us;
    o.nblocks = issue.has_tag ? r.nblocks : 0;
    o.taken = a.taken;
    if (a.taken != issue.nblocks) begin
      fail($sformatf("read counts %0d blocks and holds %0d", issue.nblocks, a.taken));
    end
    if (issue.has_tag && (a.taken != r.nblocks)) begin
      if (issue.flush && func_quiesce[f]) begin
        short_rows++;
      end else begin
        fail($sformatf("read of %0d blocks took %0d outside a reset", r.nblocks, a.taken));
      end
    end
    for (int b = 0; b < int'(a.taken); b++) begin
      if (taken_q.size() == 0) begin
        fail("row holds more blocks than were taken");
        break;
      end
      o.row[b] = taken_q.pop_front();
      if (issue.row[b] != o.row[b]) begin
        fail($sformatf("row entry %0d is block %0d, block %0d was taken", b, issue.row[b], o.row[b]
             ));
      end
    end
    check_place();
    o.release_at = cycle + $urandom_range(lat_max, lat_min);
    if (outstanding.exists(issue.slot)) fail($sformatf("slot %0d issued twice", issue.slot));
    outstanding[issue.slot] = o;

    // Ask for a reissue now and then
    if (!issue.flush && (reissue_rate > 0) && ($urandom_range(999) < reissue_rate)) begin
      o.reissue_asked = 1'b1;
      outstanding[issue.slot] = o;
      reissue_q.push_back(issue.slot);
    end

    // Advance the model
    exp_off[s] += issue.length;
    if (exp_off[s] == exp_q[s][0].length) begin
      void'(exp_q[s].pop_front());
      exp_off[s] = 0;
    end
  endtask

  // Reads of one function enter the skid in consecutive cycles only while the function has room
  // for two reads of the largest size at its MRRS. Room is judged against the reads already in
  // the skid or sent and not yet freed, which the splitter can only see as more.
  task automatic check_pace(input int unsigned f);
    int unsigned tags;
    int unsigned blocks;
    int unsigned largest;
    bit          settled;
    tags   = 0;
    blocks = 0;
    foreach (outstanding[slot]) begin
      if ((outstanding[slot].func == f) && outstanding[slot].has_tag) begin
        tags++;
        blocks += outstanding[slot].taken;
      end
    end
    largest = bytes_of(mrrs_live[f]) / CFG.block_bytes + 1;
    if (largest > MAX_READ_BLOCKS) largest = MAX_READ_BLOCKS;

    // Skip a pair just after a commit, since the splitter reads the MRRS a cycle late
    settled = cycle > mrrs_changed_at[f] + 4;
    if ((pace_cycle + 1 == cycle) && (pace_func == f) && settled) begin
      pace_pairs++;
      if (pace_short) begin
        fail($sformatf("function %0d entered the skid in consecutive cycles with room for fewer than two reads of %0d blocks",
                       f, largest));
      end
    end
    pace_short = (tags + 2 > func_cfg[f].tag_quota) || (blocks + 2 * largest > func_cfg[f].blk_quota);
    if (pace_short) pace_short_reads++;
    pace_cycle = cycle;
    pace_func  = f;
  endtask

  // The start beat stays inside the slack of the last block, masked to the largest 2^k - 1
  // that fits. With the whole block as mask, host beat 0 must land on every bank.
  task automatic check_place();
    int unsigned slack;
    int unsigned mask;
    int unsigned position;
    int unsigned bank;
    if (issue.nblocks == 0) begin
      if (issue.place != 0) fail($sformatf("read without blocks has start beat %0d", issue.place));
      return;
    end
    slack = int'(issue.nblocks) * BPB - int'(issue.host_beats);
    mask  = 0;
    while (2 * mask + 1 <= slack) mask = 2 * mask + 1;
    if (int'(issue.place) > slack || (int'(issue.place) & ~mask) != 0) begin
      fail($sformatf(
           "start beat %0d for %0d host beats in %0d blocks",
           issue.place,
           issue.host_beats,
           issue.nblocks
           ));
    end
    if (slack == BPB - 1 && !issue.flush) begin
      position = int'(issue.place);
      bank = (int'(issue.row[0]) * BPB + position) % CFG.banks;
      place_banks[bank]++;
      place_reads++;
    end
  endtask

  // Free the reads whose latency has run out
  task automatic release_reads();
    int unsigned done_slots[$];
    foreach (outstanding[slot]) begin
      bit stalled;
      stalled = outstanding[slot].flush && stall_free[outstanding[slot].stream];
      if ((outstanding[slot].release_at <= cycle) &&
          (!outstanding[slot].reissue_asked || outstanding[slot].reissued) &&
          (!stalled || (stall_pass[outstanding[slot].stream] != 0))) begin
        done_slots.push_back(slot);
        if (stalled) stall_pass[outstanding[slot].stream]--;
      end
    end
    foreach (done_slots[i]) begin
      outstanding_t   o;
      gfr_slot_free_t fr;
      o = outstanding[done_slots[i]];
      if (o.has_tag) begin
        tag_free.push_back(o.tag);
        tags_used[o.func]--;
      end
      slot_free.push_back(done_slots[i]);
      for (int b = 0; b < int'(o.taken); b++) begin
        blk_free.push_back(o.row[b]);
      end
      fblk_used[o.func] -= o.nblocks;
      sblk_used[o.stream] -= o.nblocks;
      fr = '0;
      fr.slot = done_slots[i];
      fr.func = o.func;
      fr.stream = o.stream;
      fr.flush = o.flush;
      fr.free_tag = o.has_tag;
      free_q.push_back(fr);
      if (o.flush && !o.has_tag) flush_held[o.stream]--;
      outstanding.delete(done_slots[i]);
    end
  endtask

  // Sample the outputs of one cycle and update the model
  task automatic sample ();
    for (int s = 0; s < STREAMS; s++) begin
      if (stream_halted[s]) halt_seen[s] = 1'b1;
      if (stream_halted[s] && !halt_prev[s]) halt_since[s] = cycle;
      halt_prev[s] = stream_halted[s];
    end

    // Descriptor handshake
    if (all_init_done && s_desc_tvalid) begin
      bit want_ready;
      want_ready = (s_desc_tdata.stream >= STREAMS) || (slots_free[s_desc_tdata.stream] > 0);
      if (s_desc_tready != want_ready) fail("descriptor ready does not follow the free slots");
    end
    // The intake checks the settings one cycle after the handshake
    if (check_busy) begin
      int unsigned c;
      c = expected_cause(check_now);
      if (c == 0) begin
        model_desc_t m;
        m.addr = check_now.addr;
        m.length = check_now.length;
        m.user = check_now.user;
        m.irq = check_now.irq_on_done;
        exp_q[check_now.stream].push_back(m);
        accepted_descs++;
      end else begin
        cause_q.push_back(c);
        cause_desc_q.push_back(check_now);
        malformed_descs++;
      end
      check_busy = 1'b0;
    end
    if (s_desc_tvalid && s_desc_tready) begin
      if (s_desc_tdata.stream < STREAMS) slots_free[s_desc_tdata.stream]--;
      check_now  = s_desc_tdata;
      check_busy = 1'b1;
      send_busy  = 1'b0;
    end

    // Slot returns
    if (desc_ret_valid) begin
      if (desc_ret_stream >= STREAMS) fail("slot returned for a stream out of range");
      else if (slots_free[desc_ret_stream] >= DEPTH) begin
        fail($sformatf("stream %0d got back more slots than it has", desc_ret_stream));
      end else begin
        slots_free[desc_ret_stream]++;
      end
    end

    // Captures and intake events
    if (cap_valid) begin
      if (cause_q.size() == 0) fail("capture of a descriptor that is not malformed");
      else begin
        int unsigned c;
        gfr_desc_t   d;
        c = cause_q.pop_front();
        d = cause_desc_q.pop_front();
        if ((cap.cause != c) || (cap.data != d)) begin
          fail($sformatf("capture cause %0d, expected %0d", cap.cause, c));
        end
      end
    end
    if (intake_evt.desc_accepted) evt_accepted++;
    if (intake_evt.desc_malformed) evt_malformed++;
    if (split_evt.read_issued) evt_issued++;
    if (split_evt.read_reissued) evt_reissued++;

    // Pools, the reissue tag first because it is the second entry of the free list
    if (realloc_valid) begin
      if (!realloc_avail) fail("reissue tag taken while none is free");
      realloc_tag[realloc_slot] = realloc_tag_head;
      tag_free.delete(1);
      tags_used[realloc_func]++;
    end
    if (alloc_valid && (slot_pf_q.size() == 0)) begin
      fail("slot taken while none is prefetched");
    end else if (alloc_valid && !alloc_tag) begin
      alloc_t a;
      a.tag = 0;
      a.has_tag = 1'b0;
      a.taken = 0;
      a.slot = slot_pf_q.pop_front();
      if (alloc_slot_idx != a.slot) fail($sformatf("slot %0d taken, %0d is prefetched first",
                                                   alloc_slot_idx, a.slot));
      a.func = alloc_func;
      alloc_q.push_back(a);
    end else if (alloc_valid && (tag_pf_q.size() == 0)) begin
      fail("tag taken while none is prefetched");
    end else if (alloc_valid) begin
      alloc_t a;
      a.tag = tag_pf_q.pop_front();
      a.has_tag = 1'b1;
      a.taken = 0;
      a.slot = slot_pf_q.pop_front();
      if ((alloc_slot_idx != a.slot) || (alloc_tag_idx != a.tag)) begin
        fail($sformatf("slot %0d and tag %0d taken, %0d and %0d are prefetched first",
                       alloc_slot_idx, alloc_tag_idx, a.slot, a.tag));
      end
      a.func = alloc_func;
      alloc_q.push_back(a);
      tags_used[alloc_func]++;
      if (tags_used[alloc_func] > func_cfg[alloc_func].tag_quota && commit_to[alloc_func] < 0) begin
        fail($sformatf(
             "function %0d holds %0d tags against a quota of %0d",
             alloc_func,
             tags_used[alloc_func],
             func_cfg[alloc_func].tag_quota
             ));
      end
    end
    if (charge_valid) begin
      fblk_used[charge_func] += charge_count;
      sblk_used[charge_stream] += charge_count;
      if (fblk_used[charge_func] > func_cfg[charge_func].blk_quota) begin
        fail($sformatf(
             "function %0d charged %0d blocks against a quota of %0d",
             charge_func,
             fblk_used[charge_func],
             func_cfg[charge_func].blk_quota
             ));
      end
      if (sblk_used[charge_stream] > stream_cfg[charge_stream].blk_limit) begin
        fail($sformatf(
             "stream %0d charged %0d blocks against a limit of %0d",
             charge_stream,
             sblk_used[charge_stream],
             stream_cfg[charge_stream].blk_limit
             ));
      end
    end
    if (blk_take && (blk_pf_q.size() == 0)) begin
      fail("block taken while none is prefetched");
    end else if (blk_take) begin
      int unsigned owner;
      if (blk_take_idx != blk_pf_q[0]) begin
        fail($sformatf("block %0d taken, %0d is prefetched first", blk_take_idx, blk_pf_q[0]));
      end
      taken_q.push_back(blk_pf_q.pop_front());

      // Count the take against the collecting read, allocated before any read started now
      owner = alloc_q.size() - (alloc_valid ? 2 : 1);
      alloc_q[owner].taken++;
    end

    // Prefetches, after the takes, since a take can only use an entry fetched before. The
    // model's pools offer entries in reset too, which the splitter ignores then.
    if (!rst_n) begin
      tag_pf_q.delete();
      slot_pf_q.delete();
      blk_pf_q.delete();
    end else if (tag_fetch) begin
      if (!tag_avail) fail("tag fetched while the pool offers none");
      tag_pf_q.push_back(tag_free.pop_front());
    end
    if (slot_fetch && rst_n) begin
      if (!slot_avail) fail("slot fetched while the pool offers none");
      slot_pf_q.push_back(slot_free.pop_front());
    end
    if (blk_fetch && rst_n) begin
      if (!blk_avail) fail("block fetched while the pool offers none");
      blk_pf_q.push_back(blk_free.pop_front());
    end
    if ((tag_pf_q.size() > 2) || (slot_pf_q.size() > 2) || (blk_pf_q.size() > 2)) begin
      fail("more than two entries prefetched from a pool");
    end

    // Controller credits
    if (rd_req_valid && rd_req_ready) begin
      np_return_at.push_back(cycle + np_delay);
    end
    while ((np_return_at.size() > 0) && (np_return_at[0] <= cycle)) begin
      void'(np_return_at.pop_front());
      np_limit++;
    end

    for (int f = 0; f < FUNCS; f++) begin
      if (hold_quiet[f] && func_busy[f]) fail($sformatf("held function %0d busy again", f));
      if (func_issue_busy[f] && !func_busy[f]) begin
        fail($sformatf("function %0d has reads past the cut queue while not busy", f));
      end
    end

    // Reissues handed back by a stream abort
    if (ri_cancel_valid) begin
      int unsigned slot;
      slot = ri_cancel.slot;
      if (!outstanding.exists(slot)) begin
        fail($sformatf("cancel of slot %0d that holds no read", slot));
      end else begin
        outstanding_t o;
        o = outstanding[slot];
        if (!o.reissue_asked || o.reissued) fail($sformatf("cancel of slot %0d not queued", slot));
        if ((ri_cancel.func != o.func) || (ri_cancel.stream != o.stream)) begin
          fail($sformatf(
               "cancel of slot %0d names function %0d stream %0d",
               slot,
               ri_cancel.func,
               ri_cancel.stream
               ));
        end
        if (!stream_halted[o.stream])
          fail($sformatf("cancel of slot %0d of a running stream", slot));
        if (realloc_tag.exists(slot)) fail($sformatf("cancelled slot %0d took a new tag", slot));
        cancel_count[o.stream]++;
        // The checker ends the read, and its old tag stays in quarantine in this model
        o.reissued = 1'b1;
        o.release_at = cycle + 10;
        outstanding[slot] = o;
      end
    end

    // Check that every copy of the broadcast fires with the same read
    for (int c = 1; c < ISSUE_COPIES; c++) begin
      if ((issue_valid_copies[c] != issue_valid) || (issue_valid && (issue_copies[c] != issue)))
        fail($sformatf("broadcast copy %0d differs from copy 0", c));
    end
    check_request();
    if (issue_valid) check_issue();
    if (req_exp_q.size() > SKID_DEPTH) begin
      fail($sformatf("%0d requests wait in a skid of %0d", req_exp_q.size(), SKID_DEPTH));
    end
    fence_grace = 1'b0;
    release_reads();
  endtask

  // Cycle loop
  always begin
    @(negedge clk);
    drive();
    #0.5;
    sample ();
    cycle++;
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "watchdog: the test did not end in %0d cycles", cycle);
  end

  // Commits, applied in a cycle in which the splitter holds no read of the function
  always @(negedge clk) begin
    #0.75;
    for (int f = 0; f < FUNCS; f++) begin
      if ((commit_to[f] >= 0) && !func_busy[f]) begin
        if (cycle - commit_at[f] > commit_wait_max) commit_wait_max = cycle - commit_at[f];
        commits_done++;
        mrrs_old[f] = mrrs_live[f];
        mrrs_live[f] = commit_to[f];
        mrrs_changed_at[f] = cycle;
        after_commit[f] = 1'b1;
        commit_to[f] = -1;
      end
    end
  end

  // Random descriptor of one stream
  function automatic gfr_desc_t random_desc(input int unsigned s, input int unsigned max_len);
    gfr_desc_t   d;
    int unsigned kind;
    d = '0;
    d.stream = s;
    d.func = stream_cfg[s].func;
    d.user = $urandom_range(255);
    d.irq_on_done = $urandom_range(1);
    kind = $urandom_range(99);
    d.addr = {$urandom(), $urandom()};
    if (kind < 40) begin
      d.length = $urandom_range(600, 1);
    end else if (kind < 70) begin
      d.length = $urandom_range(8192, 1);
    end else if (kind < 85) begin
      d.length = $urandom_range(max_len, 1);
    end else if (kind < 95) begin
      // Start near a 4 KiB boundary
      d.addr[11:0] = 12'hFFF - 12'($urandom_range(70));
      d.length = $urandom_range(300, 1);
    end else begin
      // End exactly at the top of the address space
      d.length = $urandom_range(5000, 1);
      d.addr   = 64'(0) - 64'(d.length);
    end
    if ((d.addr + 64'(d.length) < d.addr) && (d.addr + 64'(d.length) != 0)) begin
      d.addr = d.addr - 64'(d.length);
    end
    return d;
  endfunction

  // Wait until every sent descriptor is cut and every read released
  task automatic drain();
    int unsigned waited;
    bit          busy;
    waited = 0;
    do begin
      @(posedge clk);
      waited++;
      busy = (send_q.size() > 0) || send_busy || check_busy || (outstanding.size() > 0) ||
          (reissue_q.size() > 0);
      for (int s = 0; s < STREAMS; s++) begin
        if (!dropping[s] && (exp_q[s].size() > 0) && !gated_tb[s]) busy = 1'b1;
        if ((slots_free[s] != DEPTH) && !gated_tb[s]) busy = 1'b1;
      end
    end while (busy && (waited < DRAIN_LIMIT));
    if (busy) begin
      fail("traffic did not drain");
      for (int s = 0; s < STREAMS; s++) begin
        if (exp_q[s].size() > 0 || slots_free[s] != DEPTH) begin
          $display("  stream %0d: %0d descriptors left, %0d slots free", s, exp_q[s].size(),
                   slots_free[s]);
        end
      end
    end
    repeat (20) @(posedge clk);
  endtask

  // Settings of a fresh phase
  task automatic default_config();
    for (int f = 0; f < FUNCS; f++) begin
      func_cfg[f] = '0;
      func_cfg[f].enable = 1'b1;
      func_cfg[f].req_id = 16'h0100 + 16'(f);
      func_cfg[f].tag_quota = QUOTA_W'(TAGS);
      func_cfg[f].blk_quota = QUOTA_W'(BLOCKS);
      func_cfg[f].weight = 1;
      func_cfg[f].timeout_us = 16'(1000 + f);
      mrrs_live[f] = MRRS_512 <= MAX_CODE ? MRRS_512 : MAX_CODE;
      mrrs_old[f] = mrrs_live[f];
      after_commit[f] = 1'b0;
      commit_to[f] = -1;
      commit_at[f] = 0;
      hold_tb[f] = 1'b0;
      hold_quiet[f] = 1'b0;
    end
    for (int s = 0; s < STREAMS; s++) begin
      stream_cfg[s] = '0;
      stream_cfg[s].enable = 1'b1;
      stream_cfg[s].func = MAX_FUNC_W'(s % FUNCS);
      stream_cfg[s].blk_limit = QUOTA_W'(BLOCKS);
      gated_tb[s] = 1'b0;
      dropping[s] = 1'b0;
      halt_seen[s] = 1'b0;
    end
    stream_in_reset = '0;
    stream_halted = '0;
    func_quiesce = '0;
    blk_gate = 80;
    ready_gate = 70;
    tag_gate = 90;
    lat_min = 20;
    lat_max = 300;
    np_window = 32;
    np_delay = 40;
    reissue_rate = 0;
    realloc_gate = 100;
    for (int s = 0; s < STREAMS; s++) stall_free[s] = 1'b0;
    for (int s = 0; s < STREAMS; s++) stall_pass[s] = 0;
    tag_pool_limit = TAGS;
    blk_pool_limit = BLOCKS;
  endtask

  // Settings change on the falling edge, away from the units' clock edge
  task automatic start_phase(input string name);
    @(negedge clk);
    phase = name;
    $display("[%0d] phase %s", cycle, name);
  endtask

  // Random traffic on every stream
  task automatic phase_random(input int unsigned count, input int unsigned max_len);
    for (int i = 0; i < count; i++) begin
      int unsigned s;
      s = $urandom_range(STREAMS - 1);
      if (gated_tb[s]) continue;
      send_q.push_back(random_desc(s, max_len));
    end
  endtask

  // Issue rate of one phase, over a window after the pipeline has filled
  task automatic measure(input string name, input real target, input int unsigned window);
    real rate;
    repeat (300) @(posedge clk);
    rate_count = 0;
    rate_on = 1'b1;
    repeat (window) @(posedge clk);
    rate_on = 1'b0;
    rate = real'(rate_count) / real'(window);
    $display("[%0d] rate %s: %0d reads in %0d cycles, %0.3f a cycle (target %0.2f)", cycle, name,
             rate_count, window, rate, target);
    if (rate < target) fail($sformatf("rate %s %0.3f below %0.2f", name, rate, target));
  endtask

  // Long descriptors on the given streams, enough to outlast a measurement
  task automatic long_traffic(input int unsigned first, input int unsigned streams,
                              input int unsigned length);
    for (int r = 0; r < DEPTH; r++) begin
      for (int s = first; s < first + streams; s++) begin
        gfr_desc_t d;
        d = '0;
        d.stream = s;
        d.func = stream_cfg[s].func;
        d.addr = {32'h0000_1234, 20'($urandom()), 12'h000} + 64'(r * length);
        d.length = length;
        send_q.push_back(d);
      end
    end
  endtask

  task automatic ideal_resources();
    blk_gate = 100;
    ready_gate = 100;
    tag_gate = 100;
    np_window = 128;
    np_delay = 24;
    lat_min = 40;
    lat_max = (BUILD == BUILD_LARGE) ? 120 : 60;
  endtask

  // Move the controller's credit window to the phase's setting
  task automatic open_credits();
    np_limit = np_limit + np_window - np_window_set;
    np_window_set = np_window;
  endtask

  // Start a function reset, noting the request already offered
  task automatic quiesce_function(input int unsigned f);
    @(negedge clk);
    func_quiesce[f] = 1'b1;
    fence_on = 1'b1;
    fence_func = f;
    fence_grace = 1'b1;
    for (int s = 0; s < STREAMS; s++) begin
      if (stream_cfg[s].func == f) begin
        stream_in_reset[s] = 1'b1;
        dropping[s] = 1'b1;
      end
    end
  endtask

  // Free step of a function reset
  // Every slot free of the function reaches the splitter before the free step, and the free
  // step returns what the function still holds without one.
  task automatic free_function(input int unsigned f);
    int unsigned done_slots[$];
    while (free_q.size() > 0) @(posedge clk);
    @(negedge clk);
    func_free_valid = 1'b1;
    func_free_func  = f;
    foreach (outstanding[slot]) begin
      if (outstanding[slot].func == f) done_slots.push_back(slot);
    end
    foreach (done_slots[i]) begin
      outstanding_t o;
      o = outstanding[done_slots[i]];
      if (o.has_tag) begin
        tag_free.push_back(o.tag);
        tags_used[o.func]--;
      end
      slot_free.push_back(done_slots[i]);
      for (int b = 0; b < int'(o.taken); b++) blk_free.push_back(o.row[b]);
      fblk_used[o.func] -= o.nblocks;
      sblk_used[o.stream] -= o.nblocks;
      if (o.flush && !o.has_tag) flush_held[o.stream]--;
      realloc_tag.delete(done_slots[i]);
      outstanding.delete(done_slots[i]);
    end
    $display("[%0d] function %0d freed, %0d reads released by the free step", cycle, f,
             done_slots.size());
    @(negedge clk);
    func_free_valid = 1'b0;
    fence_on = 1'b0;
  endtask

  // Nothing held for any stream once traffic has drained
  task automatic check_idle();
    if (split_stream_busy != '0) begin
      fail($sformatf("stream busy %h with nothing left to issue", split_stream_busy));
    end
  endtask

  // Reads of one stream kept outstanding for a long time
  task automatic stream_traffic(input int unsigned s, input int unsigned count,
                                input int unsigned length);
    for (int i = 0; i < count; i++) begin
      gfr_desc_t d;
      d = '0;
      d.stream = s;
      d.func = stream_cfg[s].func;
      d.addr = 64'h0000_0050_0000_0000 + 64'(s) * 64'h100_0000 + 64'(i * length);
      d.length = length;
      send_q.push_back(d);
    end
  endtask

  // Up to count outstanding reads of a stream asked for a reissue
  function automatic int unsigned ask_reissues(input int unsigned s, input int unsigned count);
    int unsigned asked;
    asked = 0;
    foreach (outstanding[slot]) begin
      if ((asked < count) && (outstanding[slot].stream == s) && !outstanding[slot].flush &&
          !outstanding[slot].reissue_asked) begin
        outstanding[slot].reissue_asked = 1'b1;
        reissue_q.push_back(slot);
        asked++;
      end
    end
    return asked;
  endfunction

  // Wait for the splitter to let go of a halted stream, then clear the halt. The stream stays
  // busy until every descriptor it holds has been cut into flush reads, two at a time.
  task automatic clear_halt(input int unsigned s);
    int unsigned waited;
    waited = 0;
    while (split_stream_busy[s] && (waited < FLUSH_WAIT)) begin
      @(posedge clk);
      waited++;
    end
    if (split_stream_busy[s]) fail($sformatf("stream %0d stayed busy after its abort", s));
    @(negedge clk);
    stream_halted[s] = 1'b0;
  endtask

  // Reset a function under traffic, then drain what the other functions still send
  task automatic reset_function(input int unsigned f);
    int unsigned waited;
    int unsigned issued_before;
    quiesce_function(f);
    @(posedge clk);
    waited = 0;
    while (func_busy[f] && (waited < QUIESCE_LIMIT)) begin
      @(posedge clk);
      waited++;
    end
    if (func_busy[f]) fail("splitter stayed busy with a quiesced function");
    free_function(f);
    repeat (STREAMS * DEPTH + 50) @(posedge clk);
    for (int s = 0; s < STREAMS; s++) begin
      if (dropping[s]) begin
        exp_q[s].delete();
        exp_off[s] = 0;
      end
    end
    // Descriptors still waiting to be sent to a reset stream are dropped as malformed
    drain();
    issued_before = issued_reads + issued_flush;
    repeat (200) @(posedge clk);
    if (issued_reads + issued_flush != issued_before) fail("reads issued after the traffic drained");
  endtask

  // Function reset around the first cut of a descriptor
  // The splitter loads a descriptor one cycle after it leaves its queue and takes its first cut
  // one cycle later. The reset starts in the load cycle, in the cut cycle or after it, when the
  // stream already holds the descriptor.
  task automatic phase_reset_cut(input int unsigned count);
    for (int delay = 0; delay < 4; delay++) begin
      int unsigned waited;
      bit          seen;
      start_phase($sformatf("reset at cycle %0d after a descriptor leaves its queue", delay + 1));
      default_config();
      phase_random(count, 20000);
      waited = 0;
      do begin
        @(negedge clk);
        waited++;
        seen = pop_rd_valid && (int'(pop_rd_stream) < STREAMS) &&
            (stream_cfg[int'(pop_rd_stream)].func == 0);
      end while (!seen && (waited < QUIESCE_LIMIT));
      if (!seen) fail("no descriptor of function 0 left its queue");
      repeat (delay) @(negedge clk);
      reset_function(0);
    end
  endtask

  task automatic phase_cancel();
    int unsigned asked_halted;
    int unsigned asked_running;
    int unsigned reissued_before;
    start_phase("cancel");
    default_config();
    ideal_resources();
    open_credits();
    lat_min = 3000;
    lat_max = 4000;
    // Let every read go before asking, so no new read passes the reissues held back
    stream_traffic(0, (BUILD == BUILD_FORMAL) ? 1 : 8, (BUILD == BUILD_FORMAL) ? 1024 : 2048);
    stream_traffic(1, (BUILD == BUILD_FORMAL) ? 1 : 8, (BUILD == BUILD_FORMAL) ? 1024 : 2048);
    repeat (300) @(posedge clk);
    @(negedge clk);
    realloc_gate  = 0;
    asked_halted  = ask_reissues(0, 6);
    asked_running = ask_reissues(1, 3);
    repeat (50) @(posedge clk);
    if (!split_stream_busy[1]) fail("stream busy low while its reissues wait for a tag");
    reissued_before = issued_reissue;
    @(negedge clk);
    stream_halted[0] = 1'b1;
    repeat (2) @(posedge clk);
    @(negedge clk);
    realloc_gate = 100;
    repeat (ABORT_WAIT) @(posedge clk);
    $display(
        "[%0d] %0d reissues of the halted stream cancelled of %0d asked, %0d of the other sent",
        cycle, cancel_count[0], asked_halted, issued_reissue - reissued_before);
    if (cancel_count[0] != asked_halted) begin
      fail($sformatf(
           "%0d of %0d reissues of the halted stream cancelled", cancel_count[0], asked_halted));
    end
    if (issued_reissue - reissued_before != asked_running) begin
      fail($sformatf(
           "%0d of %0d reissues of the running stream sent",
           issued_reissue - reissued_before,
           asked_running
           ));
    end
    if (asked_halted == 0) fail("no reissue of the halted stream was asked");
    clear_halt(0);
    drain();
    check_idle();
  endtask

  task automatic phase_convert();
    int unsigned normal_before;
    int unsigned expect_min;
    start_phase("convert");
    default_config();
    ideal_resources();
    np_window = 4;
    open_credits();
    // The output register, the ready queue and the read collecting blocks hold a tag each.
    // The formal build runs out of tags after two of them.
    expect_min = (BUILD == BUILD_FORMAL) ? 2 : 4;
    lat_min = 50;
    lat_max = 100;
    for (int f = 0; f < FUNCS; f++) mrrs_live[f] = MRRS_128;
    // Stop credit returns, so reads of the stream wait in the issue stages
    np_delay = 1_000_000;
    stream_traffic(0, 12, 1024);
    repeat (400) @(posedge clk);
    normal_before = issued_reads;
    reads_after_halt = 0;
    if (!split_stream_busy[0]) fail("stream busy low while its reads wait for credit");
    @(negedge clk);
    stream_halted[0] = 1'b1;
    repeat (ABORT_WAIT) @(posedge clk);
    $display("[%0d] %0d waiting reads of the halted stream broadcast as flush, %0d sent", cycle,
             converted_count[0], reads_after_halt);
    if (converted_count[0] < expect_min) begin
      fail($sformatf("%0d reads converted, expected at least %0d", converted_count[0], expect_min));
    end
    if (reads_after_halt != 0) fail("read of a halted stream sent after the halt");
    if (issued_reads != normal_before) fail("read sent while no credit was left");
    clear_halt(0);
    // Give back the credits held by the requests already accepted
    @(negedge clk);
    np_return_at.delete();
    np_limit = np_limit + np_window;
    np_delay = 24;
    drain();
    check_idle();
  endtask

  task automatic phase_dead();
    int unsigned asked;
    int unsigned dead_before;
    int unsigned reissued_before;
    start_phase("reissue in a reset");
    default_config();
    ideal_resources();
    np_window = 4;
    open_credits();
    lat_min = 3000;
    lat_max = 4000;
    for (int f = 0; f < FUNCS; f++) mrrs_live[f] = MRRS_128;
    np_delay = 1_000_000;
    stream_traffic(0, 12, 1024);
    repeat (400) @(posedge clk);
    if (rd_req_valid) fail("request offered with no credit left");
    @(negedge clk);
    asked = ask_reissues(0, 1);
    repeat (50) @(posedge clk);
    // One credit lets the waiting read go, and the reissue waits for the next without a tag
    @(negedge clk);
    np_limit = np_limit + 1;
    repeat (20) @(posedge clk);
    dead_before   = dead_reissues;
    reissued_before = issued_reissue;
    reset_flushed = 0;
    if (realloc_tag.size() != 0) fail("reissue took its tag with no credit left");
    quiesce_function(stream_cfg[0].func);
    repeat (20) @(posedge clk);
    $display("[%0d] %0d reads of the function holding a tag broadcast as flush in the reset",
             cycle, reset_flushed);
    if (reset_flushed == 0) fail("no waiting read was broadcast as flush in the reset");
    $display("[%0d] %0d reissues sent and %0d broadcast dead in the reset, %0d new tags taken",
             cycle, issued_reissue - reissued_before, dead_reissues - dead_before,
             realloc_tag.size());
    if (asked != 1) fail("no reissue was asked before the reset");
    if ((issued_reissue != reissued_before) || (dead_reissues != dead_before) ||
        (realloc_tag.size() != 0)) begin
      fail("reissue waiting for credit in the reset was not dropped before its tag");
    end
    @(negedge clk);
    np_return_at.delete();
    np_limit = np_limit + np_window;
    np_delay = 24;
    begin
      int unsigned waited;
      waited = 0;
      while (func_busy[stream_cfg[0].func] && (waited < QUIESCE_LIMIT)) begin
        @(posedge clk);
        waited++;
      end
      if (func_busy[stream_cfg[0].func]) fail("splitter stayed busy in the reset");
    end
    free_function(stream_cfg[0].func);
    repeat (STREAMS * DEPTH + 50) @(posedge clk);
    for (int s = 0; s < STREAMS; s++) begin
      if (dropping[s]) begin
        exp_q[s].delete();
        exp_off[s] = 0;
      end
    end
    drain();
    check_idle();
  endtask

  // Reissues of stream 0 wait for NP credit, or for room in a skid held full by stream 1, when
  // stream 0 halts. The waiting reissue must be handed back without a tag and never sent, and
  // every tag must come back once traffic drains.
  task automatic phase_halt_reissue(input bit skid_full);
    int unsigned asked;
    int unsigned cancelled_before;
    int unsigned reissued_before;
    int unsigned late_before;
    int unsigned tags_now;
    start_phase(skid_full ? "halted reissue, skid full" : "halted reissue, no credit");
    default_config();
    ideal_resources();
    if (!skid_full) np_window = 4;
    open_credits();
    lat_min = 3000;
    lat_max = 4000;
    for (int f = 0; f < FUNCS; f++) mrrs_live[f] = MRRS_128;

    // Let reads of stream 0 be accepted and stay outstanding, four of them to use up the credit.
    // The formal build's eight tags leave room for only two beside the reads of stream 1.
    if (!skid_full) np_delay = 1_000_000;
    stream_traffic(0, (skid_full && (BUILD == BUILD_FORMAL)) ? 1 : 2, 256);
    repeat (200) @(posedge clk);
    if (req_exp_q.size() != 0) fail("reads of stream 0 not all accepted");

    // Fill the skid with reads of stream 1 that the controller does not take
    if (skid_full) begin
      @(negedge clk);
      ready_gate = 0;
      stream_traffic(1, (BUILD == BUILD_FORMAL) ? 1 : 2, 256);
      repeat (200) @(posedge clk);
      if (req_exp_q.size() != SKID_DEPTH) begin
        fail($sformatf("skid holds %0d reads of stream 1, expected %0d", req_exp_q.size(),
                       SKID_DEPTH));
      end
    end
    if (!skid_full && rd_req_valid) fail("request offered with no credit left");

    // Ask two reissues. Without credit one credit lets the first go and the second waits.
    @(negedge clk);
    cancelled_before = cancel_count[0];
    reissued_before = issued_reissue;
    late_before = late_reissues;
    asked = ask_reissues(0, 2);
    repeat (50) @(posedge clk);
    if (!skid_full) begin
      @(negedge clk);
      np_limit = np_limit + 1;
      repeat (50) @(posedge clk);
    end
    $display("[%0d] %0d reissues of stream 0 asked, %0d sent before the halt", cycle, asked,
             issued_reissue - reissued_before);
    if (asked != 2) fail("two reissues of stream 0 were not asked");
    if (issued_reissue - reissued_before != (skid_full ? 0 : 1)) begin
      fail($sformatf("%0d reissues sent before the halt, expected %0d",
                     issued_reissue - reissued_before, skid_full ? 0 : 1));
    end

    // Halt stream 0, then give back room and credit
    @(negedge clk);
    stream_halted[0] = 1'b1;
    repeat (ABORT_WAIT) @(posedge clk);
    @(negedge clk);
    ready_gate = 100;
    if (!skid_full) begin
      np_return_at.delete();
      np_limit = np_limit + np_window;
      np_delay = 24;
    end
    repeat (ABORT_WAIT) @(posedge clk);
    $display("[%0d] %0d waiting reissues of the halted stream cancelled, %0d sent after the halt",
             cycle, cancel_count[0] - cancelled_before, late_reissues - late_before);
    if (cancel_count[0] - cancelled_before != (skid_full ? 2 : 1)) begin
      fail($sformatf("%0d waiting reissues of the halted stream cancelled, expected %0d",
                     cancel_count[0] - cancelled_before, skid_full ? 2 : 1));
    end
    if (late_reissues != late_before) fail("reissue of the halted stream sent after the halt");
    clear_halt(0);
    drain();
    check_idle();

    // Every tag is back in the pool or prefetched
    tags_now = tag_free.size() + tag_pf_q.size();
    $display("[%0d] %0d of %0d tags free after the halt", cycle, tags_now, TAGS);
    if ((tags_now != TAGS) || (realloc_tag.size() != 0)) begin
      fail($sformatf("%0d of %0d tags free after the halt, %0d new tags held", tags_now, TAGS,
                     realloc_tag.size()));
    end
  endtask

  // Two streams of function 0 at block quota 8 and MRRS 256, whose reads take one or two blocks,
  // beside 4 KiB reads of the other functions. A 4 KiB read collects its 16 blocks one a cycle,
  // so reads of function 0 picked two cycles apart queue up behind it and would enter the skid
  // back to back unless the splitter spaces them.
  task automatic phase_pace();
    int unsigned pairs_before;
    int unsigned short_before;
    start_phase("pace");
    default_config();
    ideal_resources();
    open_credits();
    lat_min = 20;
    lat_max = 200;
    stream_cfg[1].func = 0;
    func_cfg[0].blk_quota = QUOTA_W'(8);
    mrrs_live[0] = MRRS_256;
    for (int f = 1; f < FUNCS; f++) mrrs_live[f] = MAX_CODE;
    pairs_before = pace_pairs;
    short_before = pace_short_reads;
    for (int r = 0; r < 6; r++) begin
      for (int s = 0; s < STREAMS; s++) begin
        gfr_desc_t d;
        if ((s >= 2) && (r >= 2)) continue;
        d = '0;
        d.stream = s;
        d.func = stream_cfg[s].func;
        d.addr = {32'h0000_4321, 20'($urandom()), 12'h000} + 64'($urandom_range(255));
        d.length = (s < 2) ? 8192 : 32768;
        send_q.push_back(d);
      end
    end
    drain();
    $display("[%0d] pace: %0d reads with room for fewer than two, %0d back-to-back pairs", cycle,
             pace_short_reads - short_before, pace_pairs - pairs_before);
    if (pace_short_reads - short_before < 50) fail("too few reads near the block quota");
  endtask

  // Test sequence
  initial begin
    int unsigned descs;
    if (!$value$plusargs("test=%s", test_name)) test_name = "unit_splitter";
    errors = 0;
    cycle = 0;
    phase = "reset";
    rate_on = 1'b0;
    send_busy = 1'b0;
    check_busy = 1'b0;
    np_limit = 0;
    np_window_set = 0;
    func_free_valid = 1'b0;
    func_free_func = '0;
    fence_on = 1'b0;
    default_config();
    reset_pools();
    for (int s = 0; s < STREAMS; s++) begin
      slots_free[s] = DEPTH;
      exp_off[s] = 0;
      flush_count[s] = 0;
      converted_count[s] = 0;
      cancel_count[s] = 0;
      flush_held[s] = 0;
      halt_prev[s] = 1'b0;
      halt_since[s] = 0;
    end
    for (int f = 0; f < FUNCS; f++) begin
      issued_func[f]   = 0;
      reissued_func[f] = 0;
      mrrs_changed_at[f] = 0;
    end
    pace_cycle = 0;
    pace_func = 0;
    pace_short = 1'b0;
    pace_short_reads = 0;
    pace_pairs = 0;
    commit_wait_max = 0;
    commits_done = 0;
    late_reissues = 0;
    descs = (BUILD == BUILD_FORMAL) ? 300 : 1500;

    rst_n = 1'b0;
    all_init_done = 1'b0;
    repeat (5) @(posedge clk);
    rst_n = 1'b1;
    repeat (3) @(posedge clk);
    if (!init_done) fail("intake did not finish initialization");
    all_init_done = 1'b1;
    open_credits();

    // Random descriptors with random backpressure and reissues
    start_phase("random");
    for (int f = 0; f < FUNCS; f++) mrrs_live[f] = $urandom_range(MAX_CODE);
    reissue_rate = 20;
    phase_random(descs, 40000);
    drain();

    // Reissues under saturating traffic, with the ready queue kept full
    start_phase("reissue");
    default_config();
    ideal_resources();
    ready_gate   = 50;
    reissue_rate = 50;
    for (int f = 0; f < FUNCS; f++) mrrs_live[f] = MRRS_128;
    long_traffic(0, STREAMS, (BUILD == BUILD_FORMAL) ? 16384 : 4096);
    drain();

    // Small quotas and limits
    start_phase("quota");
    default_config();
    for (int f = 0; f < FUNCS; f++) begin
      func_cfg[f].tag_quota = QUOTA_W'($urandom_range(6, 1));
      func_cfg[f].blk_quota = QUOTA_W'($urandom_range(24, 16));
      mrrs_live[f] = $urandom_range(MAX_CODE);
    end
    for (int s = 0; s < STREAMS; s++) begin
      stream_cfg[s].blk_limit = QUOTA_W'($urandom_range(24, 16));
    end
    lat_min = 5;
    lat_max = 80;
    phase_random(descs / 2, 20000);
    drain();

    // Two streams of one function near its block quota, with blocks offered in bursts
    phase_pace();

    // Live MRRS changes under traffic
    start_phase("commit");
    default_config();
    commit_wait_max = 0;
    commits_done = 0;
    fork
      phase_random(descs, 20000);
      begin
        repeat (descs / 4) begin
          int unsigned f;
          repeat ($urandom_range(60, 5)) @(posedge clk);
          f = $urandom_range(FUNCS - 1);
          if (commit_to[f] < 0) commit_at[f] = cycle;
          commit_to[f] = $urandom_range(MAX_CODE);
        end
      end
    join
    drain();
    $display("[%0d] %0d commits, the longest waited %0d cycles for the splitter (limit %0d)",
             cycle, commits_done, commit_wait_max, COMMIT_WAIT_LIMIT);
    if (commits_done == 0) fail("no commit took effect");
    if (commit_wait_max > COMMIT_WAIT_LIMIT) fail("a commit waited too long for the splitter");

    // Malformed descriptors among valid ones
    start_phase("malformed");
    default_config();
    stream_cfg[STREAMS-1].enable = 1'b0;
    stream_in_reset[0] = 1'b1;
    if (FUNCS > 1) func_cfg[FUNCS-1].enable = 1'b0;
    for (int i = 0; i < descs / 2; i++) begin
      gfr_desc_t   d;
      int unsigned s;
      s = $urandom_range(STREAMS - 1);
      d = random_desc(s, 9000);
      case ($urandom_range(
          9
      ))
        0: d.length = 0;
        1: d.length = DESC_LEN_MAX + $urandom_range(5000, 1);
        2: d.addr = 64'(0) - 64'($urandom_range(d.length - 1, 0));
        3: d.stream = STREAMS + $urandom_range(255 - STREAMS);
        4: d.func = (d.func + 1 + $urandom_range(FUNCS - 1)) % 256;
        default: ;
      endcase
      send_q.push_back(d);
    end
    drain();
    if ((evt_malformed != malformed_descs) || (evt_accepted != accepted_descs)) begin
      fail($sformatf(
           "intake counted %0d accepted and %0d malformed, expected %0d and %0d",
           evt_accepted,
           evt_malformed,
           accepted_descs,
           malformed_descs
           ));
    end

    // Halted streams send flush reads
    start_phase("flush");
    default_config();
    for (int s = 0; s < STREAMS; s += 2) stream_halted[s] = 1'b1;
    phase_random(descs / 4, 3000);
    drain();
    for (int s = 0; s < STREAMS; s++) begin
      if (!stream_halted[s] && (flush_count[s] != 0)) fail("flush read on a running stream");
    end
    check_idle();

    // A stalled consumer holds two flush slots of a halted stream, and no tag is needed
    start_phase("flush stall");
    default_config();
    stream_halted[0] = 1'b1;
    stall_free[0] = 1'b1;
    tag_gate = 0;
    flush_count[0] = 0;
    for (int f = 0; f < FUNCS; f++) mrrs_live[f] = MRRS_128;
    for (int i = 0; i < 3; i++) begin
      gfr_desc_t d;
      d = '0;
      d.stream = 0;
      d.func = stream_cfg[0].func;
      d.addr = 64'h0000_0040_0000_0000 + 64'(i * 4096);
      d.length = 1024;
      send_q.push_back(d);
    end
    repeat (STALL_WAIT) @(posedge clk);
    $display("[%0d] stalled stream holds %0d flush reads (expected %0d)", cycle, flush_held[0],
             FLUSH_LIMIT);
    if (flush_held[0] != FLUSH_LIMIT) begin
      fail($sformatf(
           "stalled halted stream holds %0d flush reads, expected %0d", flush_held[0], FLUSH_LIMIT
           ));
    end

    // Free one held flush read and expect its place to be taken again
    stall_pass[0] = 1;
    repeat (STALL_WAIT) @(posedge clk);
    $display("[%0d] after one free the stalled stream holds %0d flush reads (expected %0d)", cycle,
             flush_held[0], FLUSH_LIMIT);
    if ((stall_pass[0] != 0) || (flush_held[0] != FLUSH_LIMIT)) begin
      fail($sformatf(
           "stalled halted stream holds %0d flush reads after one free, expected %0d",
           flush_held[0],
           FLUSH_LIMIT
           ));
    end
    @(negedge clk);
    stall_free[0] = 1'b0;
    drain();
    if (flush_count[0] != 3 * 1024 / 128) begin
      fail($sformatf(
           "halted stream sent %0d flush reads, expected %0d", flush_count[0], 3 * 1024 / 128));
    end
    check_idle();

    // Reissues of a halted stream are handed back before they take a tag
    if (STREAMS > 1) phase_cancel();

    // Reads of a halted stream waiting for credit leave as flush broadcasts
    phase_convert();

    // A reissue waiting for credit in a reset is dropped before it takes a tag
    phase_dead();

    // A reissue of a halted stream waiting for credit or for skid room is cancelled
    if (STREAMS > 1) begin
      phase_halt_reissue(1'b0);
      phase_halt_reissue(1'b1);
    end

    // Function reset: quiesce, wait for the safe point, free the queues
    start_phase("reset");
    default_config();
    phase_random(descs / 2, 20000);
    repeat (300) @(posedge clk);
    reset_function(0);

    phase_reset_cut(descs / 4);

    // A held function starts no new read and loses none, and the others go on
    start_phase("hold");
    default_config();
    ideal_resources();
    open_credits();
    reissue_rate = 300;
    for (int f = 0; f < FUNCS; f++) mrrs_live[f] = MAX_CODE;
    long_traffic(0, STREAMS, (BUILD == BUILD_FORMAL) ? 262144 : 65536);
    repeat (400) @(posedge clk);
    for (int round = 0; round < 2; round++) begin
      int unsigned     held_func;
      longint unsigned hold_start;
      int unsigned     issued_other;
      int unsigned     reissued_held;
      held_func = round * (FUNCS - 1);
      @(negedge clk);
      hold_tb[held_func] = 1'b1;
      hold_start = cycle;
      @(posedge clk);
      while (func_busy[held_func] && (cycle - hold_start < HOLD_DRAIN_LIMIT)) @(posedge clk);
      if (func_busy[held_func]) begin
        fail($sformatf("held function %0d still busy after %0d cycles", held_func, HOLD_DRAIN_LIMIT
             ));
      end
      $display("[%0d] function %0d held, its reads drained in %0d cycles (limit %0d)", cycle,
               held_func, cycle - hold_start, HOLD_DRAIN_LIMIT);

      // Keep the hold and watch the function stay idle
      @(negedge clk);
      hold_quiet[held_func] = 1'b1;
      issued_other = issued_reads - issued_func[held_func];
      reissued_held = reissued_func[held_func];
      repeat (HOLD_QUIET) @(posedge clk);
      issued_other  = issued_reads - issued_func[held_func] - issued_other;
      reissued_held = reissued_func[held_func] - reissued_held;
      $display("[%0d] %0d reads of other functions and %0d reissues of function %0d while held",
               cycle, issued_other, reissued_held, held_func);
      if ((FUNCS > 1) && (issued_other == 0)) fail("other functions stopped under the hold");

      // Release and see the function resume
      @(negedge clk);
      hold_quiet[held_func] = 1'b0;
      hold_tb[held_func] = 1'b0;
      begin
        int unsigned     issued_before;
        longint unsigned release_at;
        issued_before = issued_func[held_func];
        release_at = cycle;
        while ((issued_func[held_func] == issued_before) &&
               (cycle - release_at < HOLD_RESUME_LIMIT)) begin
          @(posedge clk);
        end
        if (issued_func[held_func] == issued_before) begin
          fail($sformatf("function %0d did not resume after the hold", held_func));
        end
        $display("[%0d] function %0d resumed %0d cycles after the release (limit %0d)", cycle,
                 held_func, cycle - release_at, HOLD_RESUME_LIMIT);
      end
    end
    drain();

    // Throughput with ideal pools and controller
    // The formal build has too few tags and blocks to sustain a rate, so it is not measured.
    if (BUILD != BUILD_FORMAL) begin
      start_phase("rate");
      default_config();
      ideal_resources();
      open_credits();
      for (int f = 0; f < FUNCS; f++) mrrs_live[f] = MRRS_128;
      long_traffic(0, STREAMS, (BUILD == BUILD_LARGE) ? 8192 : 32768);
      measure("across streams, 128 B reads", RATE_ACROSS, 3000);
      drain();

      @(negedge clk);
      default_config();
      ideal_resources();
      for (int f = 0; f < FUNCS; f++) mrrs_live[f] = MRRS_128;
      long_traffic(0, 1, 262144);
      measure("one stream, 128 B reads", RATE_SINGLE, 3000);
      drain();

      @(negedge clk);
      default_config();
      ideal_resources();
      for (int f = 0; f < FUNCS; f++) mrrs_live[f] = MRRS_512;
      long_traffic(0, STREAMS, 65536);
      measure("across streams, 512 B reads", RATE_512, 3000);
      drain();

      @(negedge clk);
      default_config();
      ideal_resources();
      for (int s = 0; s < STREAMS; s++) stream_cfg[s].func = 0;
      for (int f = 0; f < FUNCS; f++) mrrs_live[f] = MRRS_128;
      long_traffic(0, STREAMS, (BUILD == BUILD_LARGE) ? 8192 : 32768);
      measure("every stream on one function, 128 B reads", RATE_ACROSS, 3000);
      drain();

      @(negedge clk);
      default_config();
      ideal_resources();
      for (int f = 0; f < FUNCS; f++) mrrs_live[f] = MRRS_512;
      stream_traffic(0, 2500, 512);
      measure("one stream, 512 B one-read descriptors", RATE_ONE_READ, 3000);
      drain();
    end

    // Totals
    if (evt_issued != issued_reads) fail("read_issued events differ from issued reads");
    if (evt_reissued != issued_reissue) fail("read_reissued events differ from reissues");
    if (issued_reissue == 0) fail("no reissue was exercised");
    if (issued_flush == 0) fail("no flush read was exercised");
    if (req_exp_q.size() != 0) fail($sformatf("%0d issued requests never presented", req_exp_q.size()));
    $display("[%0d] request skid held up to %0d reads", cycle, skid_peak);
    $display("[%0d] %0d reads stopped by a reset short of their blocks", cycle, short_rows);
    if (skid_peak < SKID_DEPTH) fail("the request skid never filled");
    $display("[%0d] host beat 0 of %0d reads with a whole block of slack, by bank: %p", cycle,
             place_reads, place_banks);
    if (place_reads < 64) fail("too few reads with a whole block of slack to judge the spread");
    foreach (place_banks[b]) begin
      if (place_banks[b] * 2 * CFG.banks < place_reads) begin
        fail($sformatf("bank %0d holds host beat 0 of only %0d reads", b, place_banks[b]));
      end
    end
    $display("[%0d] %0d descriptors accepted, %0d malformed, %0d reads, %0d flush, %0d reissued",
             cycle, accepted_descs, malformed_descs, issued_reads, issued_flush, issued_reissue);
    if (errors == 0) begin
      $display("PASS %s", test_name);
    end else begin
      $display("FAIL %s", test_name);
    end
    $finish;
  end

endmodule
