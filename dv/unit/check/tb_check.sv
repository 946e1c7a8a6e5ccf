// Completion checker and scoreboard unit test

module tb_check;
  import gfr_pkg::*;
  import tb_check_pkg::*;

  parameter int unsigned BUILD = BUILD_LARGE;

  localparam gfr_cfg_t CFG = build_cfg(BUILD);
  localparam int unsigned DB = CFG.data_bytes;
  localparam int unsigned DATA_BITS = DB * 8;
  localparam int unsigned TAGS = CFG.tags;
  localparam int unsigned FUNCS = CFG.funcs;
  localparam int unsigned STREAMS = CFG.streams;
  localparam int unsigned RESERVE = (TAGS / 64 > 2) ? TAGS / 64 : 2;
  localparam int unsigned PAGE = 4096;

  // Run shape
  localparam int unsigned RANDOM_CYCLES = 12000;
  localparam int unsigned SATURATED_CYCLES = 600;
  localparam int unsigned BUSY_CYCLES = 4000;
  localparam int unsigned DRAIN_LIMIT = 60000;
  localparam int unsigned WRITER_DELAY_MAX = 6;

  // A failing run stops early so that it keeps a short log
  localparam int unsigned ERROR_LIMIT = 50;

  // The writer stand-in sometimes holds the report before a reset long enough for the reissue's
  // first completions to queue behind it, so the reset meets reports of its slot on both sides
  localparam int unsigned RESET_HOLD_PERCENT = 50;
  localparam int unsigned RESET_HOLD_MIN = 20;
  localparam int unsigned RESET_HOLD_SPAN = 80;
  localparam int unsigned MEET_WINDOW = 2;

  // A timer event waits while cancels, function resets and doomed tags take the event stage,
  // each once
  localparam int unsigned TMO_WAIT_LIMIT = 2 * TAGS + FUNCS;

  // A function reset is taken in an event item slot, which comes at least every ninth cycle, and
  // cancels go first
  localparam int unsigned RESET_TAKE_LIMIT = 64;

  // Cycles without an item slot after which the checker forces one
  localparam int unsigned SHARE_CYCLES = 8;

  // Rounds of the directed same-tag race, and the one-beat completions that fill the port
  // while its expiry waits for a forced slot
  localparam int unsigned RACE_ROUNDS = 6;
  localparam int unsigned RACE_FILLERS = SHARE_CYCLES + 2;

  // Stream halts last this long before the environment clears them
  localparam int unsigned HALT_MIN = 100;
  localparam int unsigned HALT_SPAN = 500;

  // A converted cut, a flush read that holds a tag, among the flush reads
  localparam int unsigned FLUSH_TAG_PERCENT = 50;

  // Issue rate that keeps the completion channel below its capacity
  localparam int unsigned BASE_ISSUE_PERCENT = (DB >= 128) ? 8 : 3;

  typedef enum int {
    R_WAIT,
    R_REISSUE,
    R_DONE,
    R_ABANDONED
  } read_state_e;

  typedef enum int {
    W_NONE,
    W_ACTIVE,
    W_QUARANTINE
  } wheel_e;

  // Read held by the environment, one per busy slot
  class read_c;
    int          slot;
    int          tag;
    int          func;
    int          stream;
    int          addr_lo;
    int          length;
    bit          flush;
    bit          holds_tag;
    read_state_e state;
  endclass

  // Writer report in flight, or a slot to free once the reports before it have left
  class report_c;
    int          ready;
    bit          closed;
    bit          to_scoreboard;
    gfr_sb_rpt_t rpt;
    read_c       free_read;
  endclass

  class pending_c;
    int ready;
    int slot;
  endclass

  // Clock and reset
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic all_init_done = 1'b0;
  always #5 clk = ~clk;

  // Checker ports
  logic                                check_init_done;
  logic                                cpl_valid;
  logic                                cpl_ready;
  gfr_cpl_hdr_t                        cpl_hdr;
  logic            [    DATA_BITS-1:0] cpl_data;
  logic                                cpl_last;
  gfr_func_cfg_t   [        FUNCS-1:0] func_cfg;
  gfr_stream_cfg_t [      STREAMS-1:0] stream_cfg;
  logic                                issue_valid;
  gfr_issue_t                          issue;
  logic                                tag_release_valid;
  logic            [MAX_TAG_IDX_W-1:0] tag_release_tag;
  logic                                tmo_valid;
  logic                                tmo_ready;
  gfr_tmo_evt_t                        tmo;
  logic                                reset_evt_valid;
  logic            [   MAX_FUNC_W-1:0] reset_evt_func;
  logic                                cw_valid;
  gfr_cw_t                             cw;
  logic            [    DATA_BITS-1:0] cw_data;
  logic                                cwe_valid;
  gfr_cw_t                             cwe;
  logic                                early_valid;
  gfr_early_t                          early;
  logic                                arm_valid;
  gfr_arm_t                            arm;
  logic                                reissue_valid;
  gfr_reissue_t                        reissue;
  logic                                quar_valid;
  logic            [MAX_TAG_IDX_W-1:0] quar_tag;
  logic            [   MAX_FUNC_W-1:0] quar_func;
  logic                                quar_end_valid;
  logic            [MAX_TAG_IDX_W-1:0] quar_end_tag;
  logic                                abort_valid;
  logic            [ MAX_STREAM_W-1:0] abort_stream;
  gfr_evt_t                            evt;
  gfr_evt_func_t                       evt_func;
  logic                                cap_valid;
  gfr_capture_t                        cap;
  logic                                ri_cancel_valid;
  gfr_reissue_t                        ri_cancel;
  logic                                rpt_hold;
  logic                                rpt_low;
  logic            [      STREAMS-1:0] stream_halted;
  logic                                func_free_valid;
  logic            [   MAX_FUNC_W-1:0] func_free_func;
  logic            [        FUNCS-1:0] sweep_busy;

  // Scoreboard ports
  logic                                sb_init_done;
  logic            [              1:0] rpt_valid;
  gfr_sb_rpt_t     [              1:0] rpt;
  logic            [              1:0] done_valid;
  gfr_done_t       [              1:0] done;

  gfr_cpl_check #(
      .CFG      (CFG),
      .cpl_hdr_t(gfr_cpl_hdr_t)
  ) u_cpl_check (
      .clk              (clk),
      .rst_n            (rst_n),
      .init_done        (check_init_done),
      .all_init_done    (all_init_done),
      .cpl_valid        (cpl_valid),
      .cpl_ready        (cpl_ready),
      .cpl_hdr          (cpl_hdr),
      .cpl_data         (cpl_data),
      .cpl_last         (cpl_last),
      .func_cfg         (func_cfg),
      .stream_cfg       (stream_cfg),
      .issue_valid      (issue_valid),
      .issue            (issue),
      .tag_release_valid(tag_release_valid),
      .tag_release_tag  (tag_release_tag),
      .tmo_valid        (tmo_valid),
      .tmo_ready        (tmo_ready),
      .tmo              (tmo),
      .reset_evt_valid  (reset_evt_valid),
      .reset_evt_func   (reset_evt_func),
      .cw_valid         (cw_valid),
      .cw               (cw),
      .cw_data          (cw_data),
      .cwe_valid        (cwe_valid),
      .cwe              (cwe),
      .early_valid      (early_valid),
      .early            (early),
      .arm_valid        (arm_valid),
      .arm              (arm),
      .reissue_valid    (reissue_valid),
      .reissue          (reissue),
      .quar_valid       (quar_valid),
      .quar_tag         (quar_tag),
      .quar_func        (quar_func),
      .quar_end_valid   (quar_end_valid),
      .quar_end_tag     (quar_end_tag),
      .abort_valid      (abort_valid),
      .abort_stream     (abort_stream),
      .evt              (evt),
      .evt_func         (evt_func),
      .cap_valid        (cap_valid),
      .cap              (cap),
      .ri_cancel_valid  (ri_cancel_valid),
      .ri_cancel        (ri_cancel),
      .rpt_hold         (rpt_hold),
      .rpt_low          (rpt_low),
      .stream_halted    (stream_halted),
      .func_free_valid  (func_free_valid),
      .func_free_func   (func_free_func),
      .sweep_busy       (sweep_busy)
  );

  gfr_scoreboard #(
      .CFG(CFG)
  ) u_scoreboard (
      .clk            (clk),
      .rst_n          (rst_n),
      .init_done      (sb_init_done),
      .issue_valid    (issue_valid),
      .issue          (issue),
      .rpt_valid      (rpt_valid),
      .rpt            (rpt),
      .done_valid     (done_valid),
      .done           (done),
      .func_free_valid(func_free_valid),
      .func_free_func (func_free_func)
  );

  // ---------------------------------------------------------------------------------------------
  // Environment state
  // ---------------------------------------------------------------------------------------------

  check_model model;
  string      test_name;
  int         cycle;
  int         errors;
  int         next_cpl_id;

  // Pools and reads
  int         free_tags              [$];
  int         free_slots             [$];
  read_c      reads                  [int];
  int         tag_slot               [int];
  bit         func_quiet             [int];
  bit         free_due               [int];

  // Completer
  cpl_c       pending                [int] [$];
  int         pending_ready          [int];
  cpl_c       sending;
  int         sending_beat;
  int         last_head_tag;
  int         last_head_cycle;

  // Timer wheel
  wheel_e     wheel_kind             [int];
  int         wheel_deadline         [int];
  int         wheel_stamp            [int];
  int         tmo_stamp;
  bit         tmo_busy;

  // Release, reissue and writer queues
  pending_c   release_q              [$];
  pending_c   reissue_q              [$];
  report_c    writer_q               [$];
  report_c    open_report;
  int         slot_length            [int];

  // End items expected on the event port, in order, and whether a function reset may drop them
  outcome_c   exp_ends               [$];

  // Writer items seen on the checker's output, per slot and per function
  int         seen_items_slot        [int];
  int         seen_items_func        [int];

  // Phase controls
  bit         allow_issue;
  int         issue_percent;
  int         send_percent;
  int         gap_percent;
  int         bogus_percent;
  int         short_deadline_percent;
  int         late_keep_percent;
  int         reset_func_pending;
  int         forced_cpl_tag;
  int         forced_tmo_tag;
  int         forced_tmo_kind;
  int         free_func_pending;
  int         held_func;
  pending_c   held_q                 [$];
  int         halt_until             [int];
  pending_c   cancel_q               [$];
  read_c      directed_issue;
  bit         cut_64;
  bit         busy_window;
  int         tmo_wait_run;

  // Coverage beyond the model's own counts
  int         back_to_back;
  int         races                  [int];
  int         tmo_waits;
  int         saturated_events;
  int         events_inside;
  int         disarms_dropped;
  int         busy_cycles;
  int         busy_beats;
  int         busy_events;
  int         busy_reissues;
  int         busy_qends;
  int         busy_fences;
  int         held_races;
  int         race_tag;
  int         race_fillers           [$];
  int         race_swaps;
  bit         race_met;
  int         race_rounds_met;
  int         lane_pairs             [4]   [4];
  int         merged_bytes;
  int         split_pairs;
  int         split_resets;
  int         two_dones;
  int         meet_hold_slot;
  int         meet_hold_limit;
  int         meet_before;
  int         meet_after;
  int         max_sweep;
  int         reset_takes;
  int         fence_takes;
  int         count_slot_hist        [int] [int];
  int         reset_slot_hist        [int] [int];

  function automatic int urand(int limit);
    return (limit <= 0) ? 0 : int'($urandom % limit);
  endfunction

  function automatic bit chance(int percent);
    return urand(100) < percent;
  endfunction

  function automatic void fail(string msg);
    errors++;
    $display("ERROR cycle %0d: %s", cycle, msg);
    if (errors >= ERROR_LIMIT) begin
      $display("FAIL %s: stopped after %0d errors", test_name, errors);
      $finish;
    end
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Completer
  // ---------------------------------------------------------------------------------------------

  function automatic beat_t random_beat();
    beat_t value;
    for (int w = 0; w < MAX_DATA_BITS / 32; w++) begin
      value[w*32+:32] = $urandom;
    end
    return value;
  endfunction

  // One completion of a read, from byte address start to stop, of a read ending at last
  function automatic cpl_c make_cpl(int tag, int func, int start, int stop, int last);
    cpl_c c;
    int   len;
    int   beats;
    c = new();
    c.id = next_cpl_id++;
    c.hdr = '0;
    c.hdr.tag = WIRE_TAG_W'(TAG_BASE + tag);
    c.hdr.req_id = func_cfg[func].req_id;
    c.hdr.status = CPL_SC;
    c.hdr.poisoned = chance(3);
    c.hdr.byte_count = BYTE_COUNT_W'(last - start);
    c.hdr.lower_addr = LOWER_ADDR_W'(start % 128);
    if (stop == last) begin
      len = (start % 4 + (last - start) + 3) / 4;
    end else begin
      len = (stop - (start / 4) * 4) / 4;
    end
    c.hdr.length_dw = LEN_DW_W'(len);
    beats = (len * 4 + DB - 1) / DB;
    if (beats == 0) begin
      beats = 1;
    end
    for (int b = 0; b < beats; b++) begin
      c.beats.push_back(random_beat());
    end
    return c;
  endfunction

  // Cut a read at its completion boundaries, in address order
  function automatic void plan_read(read_c r, int first_delay);
    int   rcb;
    int   cur;
    int   stop;
    int   last;
    int   ur_at;
    cpl_c list  [$];
    cpl_c swap;
    rcb  = (cut_64 || chance(50)) ? 64 : 128;
    cur  = r.addr_lo;
    last = r.addr_lo + r.length;
    while (cur < last) begin
      stop = ((cur / rcb) + 1) * rcb;
      if (!cut_64 && chance(30)) begin
        stop += rcb * urand(4);
      end
      if (!cut_64 && chance(5)) begin
        stop = last;
      end
      if (stop > last) begin
        stop = last;
      end
      list.push_back(make_cpl(r.tag, r.func, cur, stop, last));
      cur = stop;
    end

    // End the read early with UR or CA
    if (chance(5)) begin
      ur_at = urand(list.size());
      list[ur_at].hdr.status = chance(50) ? CPL_UR : (chance(50) ? CPL_CA : CPL_CRS);
      list[ur_at].hdr.length_dw = '0;
      list[ur_at].hdr.poisoned = 1'b0;
      list[ur_at].beats = '{random_beat()};
      while (list.size() > ur_at + 1) begin
        void'(list.pop_back());
      end
    end

    // Lose one completion, or deliver the final one first
    if (list.size() > 1 && chance(2)) begin
      list.delete(urand(list.size()));
    end else if (list.size() > 1 && chance(2)) begin
      swap = list[list.size()-1];
      list[list.size()-1] = list[list.size()-2];
      list[list.size()-2] = swap;
    end

    pending[r.tag] = list;
    pending_ready[r.tag] = cycle + first_delay;
  endfunction

  // Bogus copy of a completion that a check must reject
  function automatic cpl_c make_bogus(cpl_c base);
    cpl_c c;
    int   kind;
    int   len;
    int   beats;
    int   tries;
    c = new();
    c.id = next_cpl_id++;
    c.bogus = 1'b1;
    c.hdr = base.hdr;
    kind = urand(8);
    case (kind)
      0: begin
        c.hdr.tag = WIRE_TAG_W
            '(chance(50) ? urand(TAG_BASE) : TAG_BASE + TAGS + urand(1024 - TAG_BASE - TAGS));
      end
      1: begin
        c.hdr.tag = WIRE_TAG_W'(TAG_BASE + urand(TAGS));
        tries = 0;
        while (model.tag_tab[c.hdr.tag-TAG_BASE].state != M_FREE && tries < 16) begin
          c.hdr.tag = WIRE_TAG_W'(TAG_BASE + urand(TAGS));
          tries++;
        end
      end
      2: c.hdr.req_id = c.hdr.req_id ^ REQ_ID_W'(1 + urand(255));
      3: c.hdr.byte_count = c.hdr.byte_count + BYTE_COUNT_W'(chance(50) ? 1 : 4);
      4: c.hdr.lower_addr = c.hdr.lower_addr + LOWER_ADDR_W'(4 + 4 * urand(8));
      // Run past the byte count, so that a non-final copy is too long as well
      5: begin
        c.hdr.length_dw = LEN_DW_W'((int'(c.hdr.lower_addr) % 4 + int'(c.hdr.byte_count) + 3) / 4 +
                                    1 + urand(3));
      end
      6: c.hdr.length_dw = '0;
      default: begin
        if (c.hdr.length_dw > LEN_DW_W'(1)) begin
          c.hdr.length_dw = c.hdr.length_dw - LEN_DW_W'(1);
        end else begin
          c.hdr.lower_addr = c.hdr.lower_addr ^ LOWER_ADDR_W'(1);
        end
      end
    endcase
    len   = int'(c.hdr.length_dw);
    beats = (len * 4 + DB - 1) / DB;
    if (beats == 0) begin
      beats = 1;
    end
    for (int b = 0; b < beats; b++) begin
      c.beats.push_back(random_beat());
    end
    return c;
  endfunction

  // Pick the completion that starts in this cycle, if any
  function automatic cpl_c pick_completion();
    int ready_tags[$];
    int tag;
    // Offer the raced tag's last late completion in every cycle of a race
    if (race_tag >= 0 && pending.exists(race_tag) && pending[race_tag].size() > 0) begin
      return pending[race_tag].pop_front();
    end
    if (forced_cpl_tag >= 0) begin
      tag = forced_cpl_tag;
      forced_cpl_tag = -1;
      if (pending.exists(tag) && pending[tag].size() > 0) begin
        return pending[tag].pop_front();
      end
      return null;
    end
    if (!chance(send_percent)) begin
      return null;
    end
    foreach (pending[t]) begin
      if (pending[t].size() > 0 && pending_ready[t] <= cycle) begin
        ready_tags.push_back(t);
      end
    end
    if (ready_tags.size() == 0) begin
      return null;
    end
    tag = ready_tags[urand(ready_tags.size())];
    if (chance(bogus_percent)) begin
      return make_bogus(pending[tag][0]);
    end
    pending_ready[tag] = cycle + urand(4);
    return pending[tag].pop_front();
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Issue, release and the timer wheel
  // ---------------------------------------------------------------------------------------------

  function automatic void arm_wheel(int tag);
    wheel_kind[tag]  = W_ACTIVE;
    wheel_stamp[tag] = cycle;
    if (chance(short_deadline_percent)) begin
      wheel_deadline[tag] = cycle + 20 + urand(150);
    end else begin
      wheel_deadline[tag] = cycle + 3000 + urand(2000);
    end
  endfunction

  function automatic gfr_issue_t issue_fields(read_c r, bit again);
    gfr_issue_t value;
    value = '0;
    value.reissue = again;
    value.flush = r.flush;
    value.has_tag = r.holds_tag;
    value.tag = MAX_TAG_IDX_W'(r.holds_tag ? r.tag : 0);
    value.slot = MAX_SLOT_W'(r.slot);
    value.stream = MAX_STREAM_W'(r.stream);
    value.func = MAX_FUNC_W'(r.func);
    value.addr_lo = PAGE_BITS'(r.addr_lo);
    value.length = READ_LEN_W'(r.length);
    value.timeout_us = func_cfg[r.func].timeout_us;
    return value;
  endfunction

  // Random read shape inside one 4 KiB page
  function automatic void shape_read(read_c r);
    int kind;
    kind = urand(100);
    if (kind < 3) begin
      r.addr_lo = PAGE - 1;
      r.length  = 1;
    end else if (kind < 25) begin
      r.length = 1 + urand(64);
    end else if (kind < 80) begin
      r.length = 1 + urand(512);
    end else begin
      r.length = 1 + urand(CFG.max_mrrs);
    end
    if (kind >= 3) begin
      r.addr_lo = chance(30) ? 64 * urand(PAGE / 64) : urand(PAGE);
      if (r.addr_lo + r.length > PAGE) begin
        r.addr_lo = PAGE - r.length;
      end
    end
  endfunction

  // Choose this cycle's issue: a waiting reissue, a new read or a flush read
  function automatic bit pick_issue(output gfr_issue_t value);
    read_c r;
    int    func;
    pending_c p;
    if (directed_issue != null) begin
      r = directed_issue;
      directed_issue = null;
      value = issue_fields(r, 1'b0);
      arm_wheel(r.tag);
      plan_read(r, 2);
      return 1;
    end
    // Reissues of a function in reset wait until its fence has passed
    if (reissue_q.size() > 0 && reissue_q[0].ready <= cycle && free_tags.size() > 0 &&
        !func_quiet.exists(
            reads[reissue_q[0].slot].func
        )) begin
      p = reissue_q.pop_front();
      r = reads[p.slot];
      free_tags.shuffle();
      r.tag = free_tags.pop_front();
      r.state = R_WAIT;
      r.holds_tag = 1'b1;
      tag_slot[r.tag] = r.slot;
      value = issue_fields(r, 1'b1);
      arm_wheel(r.tag);
      plan_read(r, 4 + urand(60));
      return 1;
    end
    if (!allow_issue || !chance(issue_percent) || free_slots.size() == 0) begin
      return 0;
    end
    func = urand(FUNCS);
    if (func_quiet.exists(func)) begin
      return 0;
    end
    r = new();
    free_slots.shuffle();
    r.slot = free_slots.pop_front();
    r.func = func;
    r.stream = func + FUNCS * urand(STREAMS / FUNCS);
    r.flush = chance(3);
    r.holds_tag = !r.flush || chance(FLUSH_TAG_PERCENT);
    shape_read(r);
    reads[r.slot] = r;
    slot_length[r.slot] = r.length;
    r.state = R_WAIT;
    if (!r.holds_tag) begin
      value = issue_fields(r, 1'b0);
      return 1;
    end
    if (free_tags.size() <= RESERVE) begin
      free_slots.push_back(r.slot);
      reads.delete(r.slot);
      return 0;
    end
    free_tags.shuffle();
    r.tag = free_tags.pop_front();
    tag_slot[r.tag] = r.slot;
    value = issue_fields(r, 1'b0);
    // A converted cut expects nothing and arms no deadline
    if (r.flush) begin
      return 1;
    end
    arm_wheel(r.tag);
    plan_read(r, 4 + urand(80));
    return 1;
  endfunction

  // Choose this cycle's timer event
  function automatic bit pick_tmo(output gfr_tmo_evt_t value);
    int due[$];
    value = '0;
    if (forced_tmo_tag >= 0) begin
      value.kind = 2'(forced_tmo_kind);
      value.tag  = MAX_TAG_IDX_W'(forced_tmo_tag);
      return 1;
    end
    foreach (wheel_kind[t]) begin
      if (wheel_kind[t] != W_NONE && wheel_deadline[t] <= cycle) begin
        // A quarantine lasts longer than any completion still on its way
        if (wheel_kind[t] == W_QUARANTINE && ((pending.exists(
                t
            ) && pending[t].size() > 0) ||
                (sending != null && int'(sending.hdr.tag) == TAG_BASE + t))) begin
          continue;
        end
        due.push_back(t);
      end
    end
    if (due.size() == 0) begin
      return 0;
    end
    value.tag  = MAX_TAG_IDX_W'(due[urand(due.size())]);
    value.kind = (wheel_kind[int'(value.tag)] == W_QUARANTINE) ? TMO_QUAR_END : TMO_EXPIRE;
    return 1;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Monitors
  // ---------------------------------------------------------------------------------------------

  function automatic void check_item();
    item_c it;
    gfr_cw_t want;
    logic [DATA_BITS-1:0] want_data;
    if (model.exp_items.size() == 0) begin
      fail($sformatf("unexpected writer item %p", cw));
      return;
    end
    it   = model.exp_items.pop_front();
    want = it.cw;
    if (cw !== want) begin
      fail($sformatf("writer item %p, expected %p", cw, want));
    end
    if (cw.kind == CW_DATA) begin
      want_data = it.cpl.beats[it.beat][DATA_BITS-1:0];
      if (cw_data !== want_data) begin
        fail($sformatf("writer data of completion %0d beat %0d differs", it.cpl.id, it.beat));
      end
    end
    if (it.beat >= it.cpl.beat_cycle.size()) begin
      fail($sformatf(
           "writer item for beat %0d of completion %0d before it was sent", it.beat, it.cpl.id));
    end else if (cycle != it.cpl.beat_cycle[it.beat] + OUT_DELAY) begin
      fail($sformatf(
           "writer item for completion %0d beat %0d at cycle %0d, sent at %0d",
           it.cpl.id,
           it.beat,
           cycle,
           it.cpl.beat_cycle[it.beat]
           ));
    end
    if (cw.first) begin
      seen_items_slot[int'(cw.slot)] = (seen_items_slot.exists(int'(cw.slot)) ?
                                        seen_items_slot[int'(cw.slot)] : 0) + 1;
      seen_items_func[int'(cw.func)] = (seen_items_func.exists(int'(cw.func)) ?
                                        seen_items_func[int'(cw.func)] : 0) + 1;
    end
  endfunction

  // Outputs of one event leave together, in event order, a fixed time after the event is taken
  function automatic void check_outcome(bit qend_from_event);
    outcome_c d;
    bit       want_cw;
    bit       want_arm;
    bit       want_reissue;
    bit       want_abort;
    bit       cw_event;
    int       seen;
    cw_event = cwe_valid && (cwe.kind != CW_END);

    // A cancel shows only its end item
    while (model.exp_outcome.size() > 0 && model.exp_outcome[0].kind == D_CANCEL &&
           model.exp_outcome[0].cycle <= cycle) begin
      d = model.exp_outcome.pop_front();
      exp_ends.push_back(d);
    end
    if (!(cw_event || quar_valid || reissue_valid || abort_valid || qend_from_event ||
          (arm_valid && arm.kind == ARM_QUARANTINE))) begin
      return;
    end
    if (model.exp_outcome.size() == 0) begin
      fail("event outputs with no event outcome expected");
      return;
    end
    d = model.exp_outcome.pop_front();
    if (busy_window) begin
      busy_reissues += (d.kind == D_REISSUE);
      busy_qends += (d.kind == D_QUAR_END);
      busy_fences += (d.kind == D_FENCE);
    end
    if (cycle != d.cycle) begin
      fail($sformatf(
           "event outcome %s of tag %0d at cycle %0d, expected at %0d",
           d.kind.name(),
           d.tag,
           cycle,
           d.cycle
           ));
    end
    want_cw = (d.kind == D_REISSUE) || (d.kind == D_FENCE);
    want_arm = (d.kind == D_REISSUE) || (d.kind == D_ABORT) || (d.kind == D_QUARANTINE);
    want_reissue = (d.kind == D_REISSUE);
    want_abort = (d.kind == D_ABORT);
    if (cw_event != want_cw || quar_valid != want_arm || reissue_valid != want_reissue ||
        abort_valid != want_abort || qend_from_event != (d.kind == D_QUAR_END) ||
        (arm_valid && arm.kind == ARM_QUARANTINE) != want_arm) begin
      fail($sformatf(
           "event outputs of kind %s for tag %0d: cw %0b quar %0b reissue %0b abort %0b qend %0b",
           d.kind.name(),
           d.tag,
           cw_event,
           quar_valid,
           reissue_valid,
           abort_valid,
           qend_from_event
           ));
      return;
    end
    if (want_arm) begin
      if (int'(quar_tag) != d.tag || int'(quar_func) != d.func || int'(arm.tag) != d.tag ||
          int'(arm.timeout_us) != d.timeout_us) begin
        fail($sformatf(
             "quarantine of tag %0d func %0d timeout %0d, expected %0d %0d %0d",
             quar_tag,
             quar_func,
             arm.timeout_us,
             d.tag,
             d.func,
             d.timeout_us
             ));
      end
    end
    if (want_reissue) begin
      if (cwe.kind != CW_RESET || int'(cwe.slot) != d.slot || int'(cwe.func) != d.func ||
          int'(reissue.slot) != d.slot || int'(reissue.func) != d.func ||
          int'(reissue.stream) != d.stream) begin
        fail($sformatf(
             "reissue %p with %p, expected slot %0d func %0d stream %0d",
             reissue,
             cwe,
             d.slot,
             d.func,
             d.stream
             ));
      end
      seen = seen_items_slot.exists(d.slot) ? seen_items_slot[d.slot] : 0;
      if (seen != d.items_before) begin
        fail($sformatf(
             "reset of slot %0d after %0d of its completions, expected %0d",
             d.slot,
             seen,
             d.items_before
             ));
      end
    end
    // The end item leaves with the other outputs of its event
    if (d.end_item) begin
      exp_ends.push_back(d);
    end
    if (want_abort && int'(abort_stream) != d.stream) begin
      fail($sformatf("abort of stream %0d, expected %0d", abort_stream, d.stream));
    end
    if (d.kind == D_QUAR_END && int'(quar_end_tag) != d.tag) begin
      fail($sformatf("quarantine end of tag %0d, expected %0d", quar_end_tag, d.tag));
    end
    if (d.kind == D_FENCE) begin
      seen = seen_items_func.exists(d.func) ? seen_items_func[d.func] : 0;
      if (cwe.kind != CW_FENCE || int'(cwe.func) != d.func) begin
        fail($sformatf("fence item %p, expected function %0d", cwe, d.func));
      end
      if (seen != d.items_before) begin
        fail($sformatf(
             "fence of function %0d after %0d of its completions, expected %0d",
             d.func,
             seen,
             d.items_before
             ));
      end
    end
  endfunction

  // Match each end item on the event port to the oldest expected one, which must leave in the
  // cycle of its event's outcome
  function automatic void check_end_item();
    outcome_c d;
    int       seen;
    while (exp_ends.size() > 0 && exp_ends[0].cycle < cycle) begin
      fail($sformatf("end item of slot %0d due in cycle %0d never left", exp_ends[0].slot,
                     exp_ends[0].cycle));
      void'(exp_ends.pop_front());
    end
    if (!(cwe_valid && cwe.kind == CW_END)) begin
      return;
    end
    if (exp_ends.size() == 0) begin
      fail($sformatf("end item %p with none expected", cwe));
      return;
    end
    d = exp_ends.pop_front();
    if (int'(cwe.slot) != d.slot || int'(cwe.func) != d.func || cwe.err != ERR_ABORT ||
        !cwe.first || !cwe.last) begin
      fail($sformatf(
           "end item %p of %s, expected slot %0d func %0d with the abort code",
           cwe,
           d.kind.name(),
           d.slot,
           d.func
           ));
    end
    seen = seen_items_slot.exists(d.slot) ? seen_items_slot[d.slot] : 0;
    if (seen != d.items_before) begin
      fail($sformatf(
           "abort end of slot %0d after %0d of its completions, expected %0d",
           d.slot,
           seen,
           d.items_before
           ));
    end
  endfunction

  // Sample every output visible in this cycle
  function automatic void monitor();
    timed_c   m;
    bit       qend_from_event;
    gfr_evt_t want_evt;
    done_c    d;
    report_c  rp;
    read_c    r;
    pending_c p;

    // Writer items and the writer stand-in. Like the writer, it queues a completion's report at
    // its first beat and closes it at the last, and queues an event behind the completion item of
    // its cycle.
    if (cwe_valid && (open_report != null || (cw_valid && cw.kind == CW_DATA && !cw.last))) begin
      events_inside++;
    end
    if (cw_valid) begin
      if (cw.kind == CW_DATA && !cw.first) begin
        check_item();
        if (open_report == null) begin
          fail("completion beat with no report open");
        end else if (cw.last) begin
          open_report.closed = 1'b1;
          open_report.ready = cycle + 1 + urand(WRITER_DELAY_MAX);
          open_report = null;
        end
      end else begin
        rp = new();
        rp.ready = cycle + 1 + urand(WRITER_DELAY_MAX);
        rp.closed = 1'b1;
        rp.to_scoreboard = 1'b1;
        rp.free_read = null;
        rp.rpt = '0;
        rp.rpt.slot = cw.slot;
        rp.rpt.func = cw.func;
        check_item();
        if (cw.kind == CW_DATA) begin
          rp.rpt.kind = RPT_BYTES;
          rp.rpt.bytes = cw.bytes;
          rp.rpt.poisoned = cw.poisoned;
          if (!cw.last) begin
            rp.closed   = 1'b0;
            open_report = rp;
          end
        end else begin
          rp.rpt.kind = RPT_END;
          rp.rpt.err = cw.err;
          rp.rpt.err_off = READ_LEN_W'(slot_length[int'(cw.slot)] - int'(cw.bytes));
        end
        writer_q.push_back(rp);
      end
    end
    if (cwe_valid) begin
      // Hold the report just before a reset
      if (cwe.kind == CW_RESET && writer_q.size() > 0 && writer_q[$].to_scoreboard) begin
        if (chance(RESET_HOLD_PERCENT)) begin
          writer_q[$].ready += RESET_HOLD_MIN + urand(RESET_HOLD_SPAN);
        end
      end
      rp = new();
      rp.ready = cycle + 1 + urand(WRITER_DELAY_MAX);
      rp.closed = 1'b1;
      rp.to_scoreboard = 1'b1;
      rp.free_read = null;
      rp.rpt = '0;
      rp.rpt.slot = cwe.slot;
      rp.rpt.func = cwe.func;
      if (cwe.kind == CW_END) begin
        rp.rpt.kind = RPT_END;
        rp.rpt.err  = cwe.err;
      end else begin
        rp.rpt.kind = (cwe.kind == CW_RESET) ? RPT_RESET : RPT_FENCE;
      end
      writer_q.push_back(rp);
    end

    // Early notice and disarm
    if (model.exp_early.size() > 0 && model.exp_early[0].cycle < cycle) begin
      fail($sformatf("missing early notice for tag %0d", model.exp_early[0].tag));
      void'(model.exp_early.pop_front());
    end
    if (early_valid) begin
      if (model.exp_early.size() == 0 || model.exp_early[0].cycle != cycle) begin
        fail($sformatf("unexpected early notice %p", early));
      end else begin
        m = model.exp_early.pop_front();
        if (int'(early.tag) != m.tag || int'(early.slot) != m.slot) begin
          fail($sformatf("early notice %p, expected tag %0d slot %0d", early, m.tag, m.slot));
        end
      end
      // A quarantine takes the arm port from a disarm, and the read's deadline stays armed
      if (arm_valid && arm.kind == ARM_QUARANTINE) begin
        disarms_dropped++;
      end else if (!(arm_valid && arm.kind == ARM_DISARM && arm.tag == early.tag)) begin
        fail("early notice without its disarm");
      end else begin
        wheel_kind[int'(early.tag)] = W_NONE;
      end
    end else if (arm_valid && arm.kind == ARM_DISARM) begin
      fail($sformatf("disarm of tag %0d without an early notice", arm.tag));
    end

    // Quarantine end from a late completion, or from an event
    qend_from_event = 1'b0;
    if (model.exp_qend.size() > 0 && model.exp_qend[0].cycle < cycle) begin
      fail($sformatf("missing quarantine end of tag %0d", model.exp_qend[0].tag));
      void'(model.exp_qend.pop_front());
    end
    if (quar_end_valid) begin
      if (model.exp_qend.size() > 0 && model.exp_qend[0].cycle == cycle) begin
        m = model.exp_qend.pop_front();
        if (int'(quar_end_tag) != m.tag) begin
          fail($sformatf("quarantine end of tag %0d, expected %0d", quar_end_tag, m.tag));
        end
      end else begin
        qend_from_event = 1'b1;
      end
    end
    check_outcome(qend_from_event);
    check_end_item();

    // Environment reactions to the event outputs
    if (arm_valid && arm.kind == ARM_QUARANTINE) begin
      wheel_kind[int'(arm.tag)] = W_QUARANTINE;
      wheel_stamp[int'(arm.tag)] = cycle;
      wheel_deadline[int'(arm.tag)] = cycle + 100 + urand(400);
    end
    if (quar_valid) begin
      int tag;
      tag = int'(quar_tag);
      if (tag_slot.exists(tag)) begin
        r = reads[tag_slot[tag]];
        if (reissue_valid) begin
          r.state = R_REISSUE;
          p = new();
          p.ready = cycle + 1 + urand(10);
          p.slot = r.slot;
          reissue_q.push_back(p);
        end
        // The tag stays in quarantine, and an aborted read is released without it
        r.holds_tag = 1'b0;
        tag_slot.delete(tag);
      end
      if (!chance(late_keep_percent) && pending.exists(tag)) begin
        pending[tag].delete();
      end
    end
    if (abort_valid) begin
      halt_stream(int'(abort_stream));
    end
    model.resolve(cycle);
    if (quar_end_valid) begin
      free_tags.push_back(int'(quar_end_tag));
      wheel_kind[int'(quar_end_tag)] = W_NONE;
    end

    // Captures
    if (model.exp_cap.size() > 0 && model.exp_cap[0].cycle < cycle) begin
      fail($sformatf("missing capture of cause %0d", model.exp_cap[0].cause));
      void'(model.exp_cap.pop_front());
    end
    if (cap_valid) begin
      if (model.exp_cap.size() == 0 || model.exp_cap[0].cycle != cycle) begin
        fail($sformatf("unexpected capture %p", cap));
      end else begin
        m = model.exp_cap.pop_front();
        if (int'(cap.cause) != m.cause || cap.data != 128'(m.hdr)) begin
          fail($sformatf(
               "capture cause %0d data %h, expected %0d %h",
               cap.cause,
               cap.data,
               m.cause,
               128'(m.hdr)
               ));
        end
      end
    end

    // Counted events
    want_evt = model.exp_evt.exists(cycle) ? model.exp_evt[cycle] : '0;
    if (evt !== want_evt) begin
      fail($sformatf("events %b, expected %b", evt, want_evt));
    end else begin
      for (int i = 0; i < EVT_COUNT; i++) begin
        if (want_evt[i] && i != EVT_CPL_UNEXPECTED &&
            int'(evt_func[i]) != model.exp_evt_func[cycle][i]) begin
          fail($sformatf(
               "event %0d counted for function %0d, expected %0d",
               i,
               evt_func[i],
               model.exp_evt_func[cycle][i]
               ));
        end
      end
    end
    if (model.exp_evt.exists(cycle)) begin
      model.exp_evt.delete(cycle);
      model.exp_evt_func.delete(cycle);
    end

    // Dones from the scoreboard, on either lane
    if (&done_valid) begin
      two_dones++;
    end
    for (int lane = 0; lane < 2; lane++) begin
      if (done_valid[lane]) begin
        int slot;
        slot = int'(done[lane].slot);
        if (!model.exp_done.exists(slot)) begin
          fail($sformatf("unexpected done on lane %0d %p", lane, done[lane]));
        end else begin
          d = model.exp_done[slot];
          if (int'(done[lane].err) != d.err || int'(done[lane].err_off) != d.err_off ||
            done[lane].poisoned != d.poisoned) begin
            fail($sformatf(
                 "done on lane %0d %p, expected err %0d offset %0d poisoned %0b",
                 lane,
                 done[lane],
                 d.err,
                 d.err_off,
                 d.poisoned
                 ));
          end
          model.exp_done.delete(slot);
        end
        if (reads.exists(slot)) begin
          reads[slot].state = R_DONE;
          p = new();
          p.ready = cycle + urand(20);
          p.slot = slot;
          if (reads[slot].func == held_func) begin
            held_q.push_back(p);
          end else begin
            release_q.push_back(p);
          end
        end
      end
    end
  endfunction

  // ---------------------------------------------------------------------------------------------
  // One cycle
  // ---------------------------------------------------------------------------------------------

  // Run every cycle from one place, and let the sequence below wait for it
  event cycle_tick;
  bit   running = 1'b0;

  always @(negedge clk) begin
    if (running) begin
      cycle_body();
      ->cycle_tick;
    end
  end

  task automatic step();
    @(cycle_tick);
  endtask

  // Sample the outputs, drive the inputs and feed the model, all between two clock edges
  task automatic cycle_body();
    cpl_c         head;
    gfr_issue_t   issue_value;
    gfr_tmo_evt_t tmo_value;
    bit           do_issue;
    bit           do_release;
    int           release_tag;
    bit           do_reset;
    int           reset_func;
    pending_c     p;
    read_c        r;
    report_c      rp;

    cycle++;
    monitor();

    // Completion beat
    cpl_valid = 1'b0;
    cpl_last  = 1'b0;
    cpl_hdr   = 'x;
    cpl_data  = 'x;
    head      = null;
    if (sending == null) begin
      sending = pick_completion();
      sending_beat = 0;
      head = sending;
    end
    // A completion may pause between its beats
    if (sending != null && (head != null || !chance(gap_percent))) begin
      cpl_valid = 1'b1;
      cpl_hdr   = (sending_beat == 0) ? sending.hdr : 'x;
      cpl_data  = sending.beats[sending_beat][DATA_BITS-1:0];
      cpl_last  = (sending_beat == sending.nbeats() - 1);
    end

    if (busy_window) begin
      busy_cycles++;
      busy_beats += cpl_valid;
    end

    // Timer event, held until taken
    if (!tmo_busy) begin
      tmo_busy = pick_tmo(tmo_value);
      if (tmo_busy) begin
        tmo = tmo_value;
        tmo_stamp = wheel_stamp.exists(int'(tmo_value.tag)) ? wheel_stamp[int'(tmo_value.tag)] : -1;
      end
    end
    tmo_valid   = tmo_busy;

    // Release of a done read
    do_release  = 1'b0;
    release_tag = 0;
    if (release_q.size() > 0 && release_q[0].ready <= cycle) begin
      p = release_q.pop_front();
      r = reads[p.slot];
      if (r.holds_tag) begin
        do_release  = 1'b1;
        release_tag = r.tag;
        tag_slot.delete(r.tag);
        free_tags.push_back(r.tag);
      end
      reads.delete(p.slot);
      free_slots.push_back(p.slot);
    end
    tag_release_valid = do_release;
    tag_release_tag = MAX_TAG_IDX_W'(release_tag);

    // Issue
    do_issue = pick_issue(issue_value);
    issue_valid = do_issue;
    issue = issue_value;

    // Function reset and function free
    do_reset = 1'b0;
    reset_func = 0;
    if (reset_func_pending >= 0) begin
      do_reset = 1'b1;
      reset_func = reset_func_pending;
      reset_func_pending = -1;
    end
    reset_evt_valid = do_reset;
    reset_evt_func  = MAX_FUNC_W'(reset_func);
    func_free_valid = 1'b0;
    func_free_func  = '0;
    begin
      int ready_func;
      ready_func = -1;
      foreach (free_due[f]) begin
        if (ready_func < 0 && !sweep_busy[f] && !func_has_reads(f)) begin
          ready_func = f;
        end
      end
      if (ready_func >= 0 && free_func_pending < 0) begin
        free_func_pending = ready_func;
        free_due.delete(ready_func);
        func_quiet.delete(ready_func);
      end
    end
    if (free_func_pending >= 0) begin
      func_free_valid = 1'b1;
      func_free_func = MAX_FUNC_W'(free_func_pending);
      free_func_pending = -1;
    end

    // Reissue cancels of halted streams, one a cycle
    ri_cancel_valid = 1'b0;
    ri_cancel = '0;
    if (cancel_q.size() > 0) begin
      p = cancel_q.pop_front();
      ri_cancel_valid = 1'b1;
      ri_cancel.slot = MAX_SLOT_W'(p.slot);
      ri_cancel.func = MAX_FUNC_W'(reads[p.slot].func);
      ri_cancel.stream = MAX_STREAM_W'(reads[p.slot].stream);
    end

    // Halts, cleared a while after the abort
    foreach (halt_until[s]) begin
      if (stream_halted[s] && cycle >= halt_until[s]) begin
        stream_halted[s] = 1'b0;
        model.halted[s]  = 1'b0;
        halt_until.delete(s);
      end
    end

    // Writer reports in checker order, up to two a cycle: the head on lane 0 and the entry behind
    // it on lane 1, each once closed and ready. Two byte reports of one slot leave as one report
    // on lane 0, any other pair of one slot leaves one a cycle, and two fences never leave
    // together.
    rpt_valid = '0;
    rpt = '0;
    while (writer_q.size() > 0 && writer_q[0].ready <= cycle && !writer_q[0].to_scoreboard) begin
      rp = writer_q.pop_front();
      free_read(rp.free_read);
    end
    if (meet_hold_slot >= 0 && (meet_queued() || cycle > meet_hold_limit)) begin
      meet_hold_slot = -1;
    end
    if (meet_hold_slot < 0 && writer_q.size() > 0 && writer_q[0].closed
        && writer_q[0].ready <= cycle) begin
      rp = writer_q.pop_front();
      rpt_valid[0] = 1'b1;
      rpt[0] = rp.rpt;
      if (rp.rpt.kind == RPT_FENCE) begin
        free_reset_slots(int'(rp.rpt.func));
      end
      if (writer_q.size() > 0 && writer_q[0].to_scoreboard && writer_q[0].closed
          && writer_q[0].ready <= cycle) begin
        if (writer_q[0].rpt.kind != RPT_FENCE && rpt[0].kind != RPT_FENCE
            && writer_q[0].rpt.slot == rpt[0].slot) begin
          if (writer_q[0].rpt.kind == RPT_BYTES && rpt[0].kind == RPT_BYTES) begin
            rp = writer_q.pop_front();
            rpt[0].bytes = rpt[0].bytes + rp.rpt.bytes;
            rpt[0].poisoned = rpt[0].poisoned | rp.rpt.poisoned;
            merged_bytes++;
          end else begin
            split_pairs++;
            if (writer_q[0].rpt.kind == RPT_RESET) split_resets++;
          end
        end else if (!(writer_q[0].rpt.kind == RPT_FENCE && rpt[0].kind == RPT_FENCE)) begin
          rp = writer_q.pop_front();
          rpt_valid[1] = 1'b1;
          rpt[1] = rp.rpt;
          lane_pairs[rpt[0].kind][rpt[1].kind]++;
          if (rp.rpt.kind == RPT_FENCE) begin
            free_reset_slots(int'(rp.rpt.func));
          end
        end
      end
    end
    note_meetings();

    // Let the drives settle before reading the handshakes. The event takes and tmo_ready depend
    // on cpl_valid, which was driven just above.
    #1;

    // Keep the raced completion only in the cycle that takes the expiry, and send a filler
    // in its place until then
    if (race_tag >= 0 && head != null && int'(head.hdr.tag) == TAG_BASE + race_tag) begin
      if (tmo_valid && tmo_ready && int'(tmo.tag) == race_tag && tmo.kind == TMO_EXPIRE) begin
        race_met = 1'b1;
        race_tag = -1;
      end else if (race_fillers.size() > 0) begin
        pending[race_tag].push_front(head);
        sending  = pending[race_fillers.pop_front()].pop_front();
        head     = sending;
        cpl_hdr  = sending.hdr;
        cpl_data = sending.beats[0][DATA_BITS-1:0];
        cpl_last = (sending.nbeats() == 1);
        race_swaps++;
        #1;
      end else begin
        race_tag = -1;
      end
    end

    // Feed the model in the order the checker applies them
    if (cpl_valid && cpl_ready) begin
      sending.beat_cycle.push_back(cycle);
      if (sending_beat == 0) begin
        model.completion(sending, cycle);
        if (last_head_cycle == cycle - 1 && last_head_tag == int'(sending.hdr.tag)) begin
          back_to_back++;
        end
        last_head_tag   = int'(sending.hdr.tag);
        last_head_cycle = cycle;
      end
      sending_beat++;
      if (sending_beat == sending.nbeats()) begin
        sending = null;
      end
    end
    // The design picks the order of cancels, resets and swept tags; the model decides each outcome
    if (u_cpl_check.u_events.cancel_take) begin
      int slot;
      slot = int'(u_cpl_check.u_events.cancel_slot);
      if (!model.cancel(slot, reads[slot].func, cycle)) begin
        free_read(reads[slot]);
      end
    end
    if (u_cpl_check.u_events.doom_take) begin
      reset_takes++;
      model.func_reset(int'(u_cpl_check.u_events.reset_pick_func), cycle);
    end
    if (u_cpl_check.u_events.fence_take) begin
      fence_takes++;
      model.func_fence(int'(u_cpl_check.u_events.fence_pick_func), cycle);
    end
    if (u_cpl_check.u_events.sweep_take) begin
      model.sweep(int'(u_cpl_check.u_events.sweep_tag), cycle);
    end
    if (tmo_valid && tmo_ready) begin
      void'(model.timer(int'(tmo.kind), int'(tmo.tag), cycle));
      // The handshake disarms the entry only if nothing armed it again while the event waited.
      // A forced event of the other kind leaves the entry armed, because the wheel keeps one
      // deadline per tag and never shows an expiry of a tag whose quarantine it has armed.
      if (wheel_stamp.exists(int'(tmo.tag)) && wheel_stamp[int'(tmo.tag)] == tmo_stamp) begin
        if ((wheel_kind[int'(tmo.tag)] == W_QUARANTINE) == (tmo.kind == TMO_QUAR_END)) begin
          wheel_kind[int'(tmo.tag)] = W_NONE;
        end
      end
      tmo_busy = 1'b0;
      tmo_wait_run = 0;
      if (forced_tmo_tag >= 0) begin
        forced_tmo_tag = -1;
      end
      if (send_percent == 100) begin
        saturated_events++;
      end
      if (busy_window) begin
        busy_events++;
      end
    end else if (tmo_valid) begin
      tmo_waits++;
      tmo_wait_run++;
      if (tmo_wait_run > TMO_WAIT_LIMIT) begin
        fail($sformatf("timer event for tag %0d waited %0d cycles", tmo.tag, tmo_wait_run));
      end
    end
    if (do_release) begin
      model.release_tag(release_tag);
    end
    if (do_issue) begin
      if (issue_value.flush) begin
        model.flush(int'(issue_value.slot));
      end
      if (issue_value.has_tag) begin
        model.issue(int'(issue_value.tag), int'(issue_value.slot), int'(issue_value.func),
                    int'(issue_value.stream), int'(issue_value.addr_lo), int'(issue_value.length),
                    issue_value.reissue, issue_value.flush);
      end
    end
    if (func_free_valid) begin
      model.func_free(int'(func_free_func));
    end
  endtask

  // Halt a stream as the reconfiguration controller does, a cycle after the abort. Each queued
  // reissue of the stream is either cancelled or sent anyway, to be doomed at issue.
  function automatic void halt_stream(int stream);
    pending_c kept[$];
    stream_halted[stream] = 1'b1;
    halt_until[stream] = cycle + 1 + int'(HALT_MIN) + urand(HALT_SPAN);
    foreach (reissue_q[i]) begin
      if (reads[reissue_q[i].slot].stream == stream && chance(60)) begin
        cancel_q.push_back(reissue_q[i]);
      end else begin
        kept.push_back(reissue_q[i]);
      end
    end
    reissue_q = kept;
  endfunction

  // Free the slot of a read that will never be done, unless it is already gone
  function automatic void free_read(read_c r);
    if (r != null && reads.exists(r.slot) && reads[r.slot] == r) begin
      reads.delete(r.slot);
      free_slots.push_back(r.slot);
      if (tag_slot.exists(r.tag) && tag_slot[r.tag] == r.slot) begin
        tag_slot.delete(r.tag);
      end
    end
  endfunction

  // A held stand-in waits for a reset of the held slot with a report of the slot behind it
  function automatic bit meet_queued();
    bit reset_seen;
    reset_seen = 1'b0;
    foreach (writer_q[i]) begin
      if (writer_q[i].to_scoreboard && int'(writer_q[i].rpt.slot) == meet_hold_slot) begin
        if (reset_seen && writer_q[i].closed && writer_q[i].rpt.kind == RPT_BYTES) begin
          return 1'b1;
        end
        if (writer_q[i].rpt.kind == RPT_RESET) begin
          reset_seen = 1'b1;
        end
      end
    end
    return 1'b0;
  endfunction

  // Count resets that meet a counting report of their slot within MEET_WINDOW cycles before or
  // after it. The two lanes of one cycle never name one slot.
  function automatic void note_meetings();
    int slot;
    for (int lane = 0; lane < 2; lane++) begin
      if (rpt_valid[lane] && (rpt[lane].kind == RPT_BYTES || rpt[lane].kind == RPT_END)) begin
        slot = int'(rpt[lane].slot);
        count_slot_hist[cycle][slot] = 1;
        for (int d = 1; d <= int'(MEET_WINDOW); d++) begin
          if (reset_slot_hist.exists(cycle - d) && reset_slot_hist[cycle-d].exists(slot)) begin
            meet_after++;
          end
        end
      end
    end
    for (int lane = 0; lane < 2; lane++) begin
      if (rpt_valid[lane] && rpt[lane].kind == RPT_RESET) begin
        slot = int'(rpt[lane].slot);
        reset_slot_hist[cycle][slot] = 1;
        for (int d = 1; d <= int'(MEET_WINDOW); d++) begin
          if (count_slot_hist.exists(cycle - d) && count_slot_hist[cycle-d].exists(slot)) begin
            meet_before++;
          end
        end
      end
    end
    count_slot_hist.delete(cycle - int'(MEET_WINDOW));
    reset_slot_hist.delete(cycle - int'(MEET_WINDOW));
  endfunction

  // Reads cut off by a function reset are freed once its fence has reached the scoreboard, and
  // its queued reissues are dropped as the splitter drops them. The function is freed once its
  // other reads have been released, and only then takes new reads, because the checker dooms
  // every read of a function issued between its reset doom and its free.
  function automatic void free_reset_slots(int func);
    read_c    cut[$];
    pending_c kept[$];
    foreach (reads[s]) begin
      if (reads[s].func == func && reads[s].state == R_ABANDONED) begin
        cut.push_back(reads[s]);
      end
    end
    foreach (reissue_q[i]) begin
      if (reads.exists(reissue_q[i].slot) && reads[reissue_q[i].slot].func == func) begin
        cut.push_back(reads[reissue_q[i].slot]);
      end else begin
        kept.push_back(reissue_q[i]);
      end
    end
    reissue_q = kept;
    foreach (cut[i]) begin
      free_read(cut[i]);
    end
    free_due[func] = 1'b1;
  endfunction

  function automatic bit func_has_reads(int func);
    foreach (reads[s]) begin
      if (reads[s].func == func) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Directed cases
  // ---------------------------------------------------------------------------------------------

  task automatic run_cycles(int count);
    repeat (count) step();
  endtask

  // Wait until nothing is left in flight
  task automatic drain(string what);
    int start;
    start = cycle;
    allow_issue = 1'b0;
    while (cycle - start < DRAIN_LIMIT) begin
      if (reads.size() == 0 && sending == null && writer_q.size() == 0 && cancel_q.size() == 0 &&
          release_q.size() == 0 && reissue_q.size() == 0 && !tmo_busy &&
          model.exp_outcome.size() == 0 && model.exp_items.size() == 0 && exp_ends.size() == 0 &&
          free_tags.size() == TAGS && model.exp_done.size() == 0) begin
        break;
      end
      // Let every deadline come due so that the drain ends
      foreach (wheel_kind[t]) begin
        if (wheel_kind[t] != W_NONE && wheel_deadline[t] > cycle + 200) begin
          wheel_deadline[t] = cycle + 200;
        end
      end
      step();
    end
    for (int t = 0; t < TAGS; t++) begin
      if (model.tag_tab[t].doomed) begin
        fail($sformatf("tag %0d still doomed after %s", t, what));
      end
    end
    if (sweep_busy != '0) begin
      fail($sformatf("sweep busy %b after %s", sweep_busy, what));
    end
    if (cycle - start >= DRAIN_LIMIT) begin
      fail($sformatf(
           "%s did not drain: %0d reads, %0d free tags, %0d dones expected",
           what,
           reads.size(),
           free_tags.size(),
           model.exp_done.size()
           ));
      foreach (reads[s]) begin
        $display("  slot %0d tag %0d func %0d state %s flush %0b model tag state %s", s,
                 reads[s].tag, reads[s].func, reads[s].state.name(), reads[s].flush,
                 model.tag_tab[reads[s].tag].state.name());
      end
      // Name the tags that never came back
      for (int t = 0; t < TAGS; t++) begin
        int    found[$];
        string entry;
        found = free_tags.find_first_index(x) with (x == t);
        entry = "none";
        if (wheel_kind.exists(t)) begin
          entry = wheel_kind[t].name();
        end
        if (found.size() == 0) begin
          $display("  tag %0d not free, model tag state %s, wheel entry %s", t,
                   model.tag_tab[t].state.name(), entry);
        end
      end
    end
    run_cycles(8);
    $display("[%0d] %s drained", cycle, what);
  endtask

  // Issue one read with a chosen shape and return its slot
  task automatic issue_read(int addr_lo, int length, int func, int stream, output int slot);
    read_c r;
    while (reissue_q.size() > 0 || free_slots.size() == 0 || free_tags.size() <= RESERVE) begin
      step();
    end
    r = new();
    free_slots.shuffle();
    r.slot = free_slots.pop_front();
    r.func = func;
    r.stream = stream;
    r.addr_lo = addr_lo;
    r.length = length;
    r.flush = 1'b0;
    r.holds_tag = 1'b1;
    r.state = R_WAIT;
    free_tags.shuffle();
    r.tag = free_tags.pop_front();
    tag_slot[r.tag] = r.slot;
    reads[r.slot] = r;
    slot_length[r.slot] = r.length;
    directed_issue = r;
    slot = r.slot;
    step();
  endtask

  // Back-to-back completions of one tag
  task automatic case_back_to_back();
    int slot;
    int tag;
    int len;
    $display("[%0d] case: back-to-back completions of one tag", cycle);
    allow_issue  = 1'b0;
    send_percent = 0;
    for (int k = 0; k < 6; k++) begin
      len = (DB >= 128) ? 512 : 32;
      issue_read((DB >= 128) ? 512 * urand(8) : 48 + 128 * urand(30), len, urand(FUNCS), urand(
                 STREAMS), slot);
      tag = reads[slot].tag;
      // Cut at every 128 B (one beat each in the large build), or at 64 B in the small one
      pending[tag].delete();
      if (DB >= 128) begin
        for (int c = 0; c < 4; c++) begin
          pending[tag].push_back(make_cpl(
                                 tag,
                                 reads[slot].func,
                                 reads[slot].addr_lo + 128 * c,
                                 reads[slot].addr_lo + 128 * (c + 1),
                                 reads[slot].addr_lo + 512
                                 ));
        end
      end else begin
        pending[tag].push_back(make_cpl(
                               tag,
                               reads[slot].func,
                               reads[slot].addr_lo,
                               reads[slot].addr_lo + 16,
                               reads[slot].addr_lo + 32
                               ));
        pending[tag].push_back(make_cpl(
                               tag,
                               reads[slot].func,
                               reads[slot].addr_lo + 16,
                               reads[slot].addr_lo + 32,
                               reads[slot].addr_lo + 32
                               ));
      end
      run_cycles(3);
      while (pending[tag].size() > 0) begin
        if (sending == null) begin
          forced_cpl_tag = tag;
        end
        step();
      end
    end
    send_percent = 70;
    drain("back-to-back");
  endtask

  // Expiry in the cycle before, the cycle of and the cycle after the final completion
  task automatic case_expiry_race();
    int slot;
    int tag;
    int offset;
    $display("[%0d] case: expiry racing the final completion", cycle);
    allow_issue = 1'b0;
    short_deadline_percent = 0;
    for (int k = 0; k < 12; k++) begin
      offset = k % 3 - 1;
      send_percent = 0;
      issue_read(64 * urand(32), 64 + urand(700), urand(FUNCS), urand(STREAMS), slot);
      tag = reads[slot].tag;
      // Deliver all but the last completion
      send_percent = 100;
      while (pending[tag].size() > 1 || sending != null) begin
        step();
      end
      send_percent = 0;
      run_cycles(4);
      while (tmo_busy) begin
        step();
      end
      // Line the two up at the ports
      if (offset < 0) begin
        forced_tmo_tag  = tag;
        forced_tmo_kind = TMO_EXPIRE;
        step();
        forced_cpl_tag = tag;
        step();
      end else if (offset == 0) begin
        forced_tmo_tag  = tag;
        forced_tmo_kind = TMO_EXPIRE;
        forced_cpl_tag  = tag;
        step();
      end else begin
        forced_cpl_tag = tag;
        step();
        forced_tmo_tag  = tag;
        forced_tmo_kind = TMO_EXPIRE;
        step();
      end
      races[offset]++;
      send_percent = 70;
      run_cycles(40);
    end
    short_deadline_percent = 8;
    drain("expiry race");
  endtask

  // Reset of a reissue between reports of its slot. The writer stand-in holds its reports until
  // the reissue's first report has queued behind the reset, then releases them back to back.
  task automatic case_reset_meets();
    int slot;
    int tag;
    int hits;
    $display("[%0d] case: reissue reset between reports of its slot", cycle);
    allow_issue = 1'b0;
    short_deadline_percent = 0;
    hits = 0;
    for (int k = 0; k < 24 && hits < 4; k++) begin
      send_percent = 0;
      issue_read(64 * urand(32), 256 + urand(700), urand(FUNCS), urand(STREAMS), slot);
      tag = reads[slot].tag;
      meet_hold_slot = slot;
      meet_hold_limit = cycle + 400;

      // Deliver all but the last completion, then expire the tag
      send_percent = 100;
      while (pending[tag].size() > 1 || sending != null) begin
        step();
      end
      send_percent = 0;
      run_cycles(2);
      while (tmo_busy) begin
        step();
      end
      forced_tmo_tag  = tag;
      forced_tmo_kind = TMO_EXPIRE;
      step();
      run_cycles(4);
      if (reads.exists(slot) && reads[slot].state == R_REISSUE) begin
        hits++;
      end

      // Let the reissue complete while the stand-in holds
      send_percent = 100;
      while (meet_hold_slot >= 0) begin
        step();
      end
      run_cycles(20);
    end
    $display("[%0d] %0d reissues lined up", cycle, hits);
    send_percent = 70;
    short_deadline_percent = 8;
    drain("reset meetings");
  endtask

  // No idle completion cycle while deadlines expire
  task automatic case_saturated();
    $display("[%0d] case: completion stream with no idle cycle and timer events", cycle);
    allow_issue   = 1'b1;
    issue_percent = 4 * BASE_ISSUE_PERCENT;
    send_percent  = 0;
    run_cycles(300);
    short_deadline_percent = 40;
    send_percent = 100;
    gap_percent = 0;
    run_cycles(SATURATED_CYCLES);
    short_deadline_percent = 8;
    send_percent = 70;
    gap_percent = 3;
    issue_percent = BASE_ISSUE_PERCENT;
    drain("saturated stream");
  endtask

  // Completions that pause between beats while reads are reissued
  task automatic case_gaps();
    $display("[%0d] case: pauses inside completions while reads expire", cycle);
    allow_issue = 1'b1;
    issue_percent = 2 * BASE_ISSUE_PERCENT;
    gap_percent = 40;
    short_deadline_percent = 50;
    send_percent = 90;
    run_cycles(2000);
    issue_percent = BASE_ISSUE_PERCENT;
    gap_percent = 3;
    short_deadline_percent = 8;
    send_percent = 70;
    drain("pauses inside completions");
  endtask

  // Cut off the function with the most reads waiting for bytes
  task automatic reset_busiest_func(bit expire_one = 1'b0);
    int func;
    int doomed;
    int start;
    int takes;
    int takes_fence;
    int expire_tag;
    int saved_send;
    int waiting[int];

    // Wait for the free of an earlier reset, since a function is reset again only after it
    start = cycle;
    while (free_due.size() > 0 && cycle - start < DRAIN_LIMIT) begin
      step();
    end
    if (free_due.size() > 0) begin
      fail($sformatf("%0d reset functions not freed in %0d cycles", free_due.size(), DRAIN_LIMIT));
    end
    func = 0;
    foreach (reads[s]) begin
      if (!reads[s].flush && model.tag_tab[reads[s].tag].state == M_ACTIVE &&
          !model.tag_tab[reads[s].tag].received) begin
        waiting[reads[s].func] = (waiting.exists(reads[s].func) ? waiting[reads[s].func] : 0) + 1;
        if (waiting[reads[s].func] > (waiting.exists(func) ? waiting[func] : 0)) begin
          func = reads[s].func;
        end
      end
    end
    $display("[%0d] resetting function %0d with %0d reads waiting", cycle, func, waiting.exists(
             func) ? waiting[func] : 0);

    // Pick a waiting read of the function to expire right behind the reset
    expire_tag = -1;
    saved_send = send_percent;
    if (expire_one) begin
      foreach (reads[s]) begin
        if (expire_tag < 0 && reads[s].func == func && !reads[s].flush &&
            reads[s].state == R_WAIT && model.tag_tab[reads[s].tag].state == M_ACTIVE &&
            !model.tag_tab[reads[s].tag].received) begin
          expire_tag = reads[s].tag;
        end
      end
      send_percent = 0;
      while (sending != null || tmo_busy) begin
        step();
      end
    end

    func_quiet[func] = 1'b1;
    reset_func_pending = func;

    // Wait for the checker to take the reset doom
    takes = reset_takes;
    takes_fence = fence_takes;
    start = cycle;
    while (reset_takes == takes && cycle - start < RESET_TAKE_LIMIT) begin
      step();
    end
    if (reset_takes == takes) begin
      fail($sformatf("reset of function %0d not taken in %0d cycles", func, cycle - start));
    end

    // Offer the expiry once the fence has taken its item slot, in the next slot, because no
    // completion is sent, while the sweep has not yet picked up the doomed tags
    if (expire_tag >= 0) begin
      start = cycle;
      while (fence_takes == takes_fence && cycle - start < RESET_TAKE_LIMIT) begin
        step();
      end
      forced_tmo_tag  = expire_tag;
      forced_tmo_kind = TMO_EXPIRE;
    end
    while (cycle - start < 2) begin
      step();
    end
    send_percent = saved_send;

    // Reads cut off by the reset never end
    doomed = 0;
    foreach (reads[s]) begin
      if (reads[s].func == func && !reads[s].flush && reads[s].state == R_WAIT &&
          model.tag_tab[reads[s].tag].state == M_ACTIVE && model.tag_tab[reads[s].tag].doomed ||
          reads[s].tag == expire_tag && reads[s].state == R_WAIT) begin
        reads[s].state = R_ABANDONED;
        doomed++;
      end
    end

    // The sweep quarantines them about one a cycle, and sweep_busy follows the table a cycle late.
    // A tag that was loaded for the abort sweep before the reset doom hit it waits there for the
    // next item slot.
    start = cycle;
    run_cycles(4);
    while (sweep_busy[func] && cycle - start < 4 * TAGS) begin
      step();
    end
    $display("[%0d] sweep of %0d doomed tags done in %0d cycles", cycle, doomed, cycle - start);
    if (cycle - start > doomed + 12 + SHARE_CYCLES + 1) begin
      fail($sformatf("sweep of %0d tags took %0d cycles", doomed, cycle - start));
    end
    for (int t = 0; t < TAGS; t++) begin
      if (model.tag_tab[t].doomed && model.tag_tab[t].func == func) begin
        fail($sformatf("tag %0d of function %0d still doomed after its sweep", t, func));
      end
    end
    if (doomed > max_sweep) begin
      max_sweep = doomed;
    end
  endtask

  // Function free: reads of one function done but not released lose their tags in one step, and
  // a completion for such a tag is then unexpected
  task automatic case_func_free();
    int   func;
    int   slot;
    int   count;
    int   stale_tag;
    int   start;
    int   holding;
    cpl_c c;
    $display("[%0d] case: function free of done reads", cycle);
    if (reads.size() != 0 || free_slots.size() < 6 || free_tags.size() <= RESERVE + 6) begin
      fail("no free slots and tags left for the function free case");
      return;
    end
    func = urand(FUNCS);
    held_func = func;
    allow_issue = 1'b0;

    // Wait out a halt of the function's stream, which would doom the reads at issue
    start = cycle;
    while (stream_halted[func] && cycle - start < DRAIN_LIMIT) begin
      step();
    end
    if (stream_halted[func]) begin
      fail($sformatf("stream %0d still halted for the function free case", func));
    end
    for (int k = 0; k < 6; k++) begin
      issue_read(64 * urand(PAGE / 64 - 8), 1 + urand(256), func, func, slot);
    end
    start = cycle;
    while (held_q.size() < 6 && cycle - start < DRAIN_LIMIT) begin
      step();
    end
    if (held_q.size() < 6) begin
      fail($sformatf("only %0d of 6 reads done for the function free", held_q.size()));
    end
    run_cycles(4);

    // Free the function and hand its slots and tags back without a release
    // Reads ended by an abort have left their tags in quarantine, and those stay there
    count = model.freed_tags;
    holding = 0;
    stale_tag = -1;
    foreach (held_q[i]) begin
      if (reads[held_q[i].slot].holds_tag) begin
        holding++;
        stale_tag = reads[held_q[i].slot].tag;
      end
    end
    free_func_pending = func;
    step();
    foreach (held_q[i]) begin
      read_c r;
      r = reads[held_q[i].slot];
      if (r.holds_tag) begin
        tag_slot.delete(r.tag);
        free_tags.push_back(r.tag);
      end
      reads.delete(r.slot);
      free_slots.push_back(r.slot);
    end
    held_q.delete();
    held_func = -1;
    run_cycles(2);
    if (model.freed_tags - count != holding) begin
      fail($sformatf(
           "function free released %0d tags, expected %0d", model.freed_tags - count, holding));
    end

    // A completion for a freed tag is unexpected
    if (stale_tag >= 0) begin
      c = make_cpl(stale_tag, func, 0, 64, 64);
      pending[stale_tag].push_back(c);
      pending_ready[stale_tag] = cycle;
      forced_cpl_tag = stale_tag;
      run_cycles(20);
      if (c.verdict != V_UNEXPECTED) begin
        fail($sformatf("completion for freed tag %0d judged %s", stale_tag, c.verdict.name()));
      end
    end
    drain("function free");
  endtask

  // Function reset in the middle of reads
  task automatic case_func_reset();
    $display("[%0d] case: function reset", cycle);
    allow_issue   = 1'b1;
    issue_percent = 4 * BASE_ISSUE_PERCENT;
    send_percent  = 20;
    run_cycles(300);
    issue_percent = BASE_ISSUE_PERCENT;
    send_percent  = 70;
    reset_busiest_func(1'b1);
    run_cycles(300);
    reset_busiest_func();
    run_cycles(600);
    drain("function reset");
  endtask

  // A late completion that uses up a quarantined tag's count in the same cycle as a timer
  // quarantine end of another tag
  task automatic case_quar_end_race();
    int slot_a;
    int slot_b;
    int tag_a;
    int tag_b;
    int addr;
    int len;
    $display("[%0d] case: late completion against a quarantine end of another tag", cycle);
    allow_issue = 1'b0;
    send_percent = 0;
    short_deadline_percent = 0;
    late_keep_percent = 100;
    for (int k = 0; k < 4; k++) begin
      addr = 64 * urand(32);
      len  = 1 + urand(60);
      issue_read(addr, len, urand(FUNCS), urand(STREAMS), slot_a);
      tag_a = reads[slot_a].tag;
      issue_read(64 * urand(32), 64, urand(FUNCS), urand(STREAMS), slot_b);
      tag_b = reads[slot_b].tag;

      // Hold all of A in one completion, and nothing of B
      pending[tag_a].delete();
      pending[tag_a].push_back(make_cpl(tag_a, reads[slot_a].func, addr, addr + len, addr + len));
      pending[tag_b].delete();

      // Expire both
      while (tmo_busy) begin
        step();
      end
      forced_tmo_tag  = tag_a;
      forced_tmo_kind = TMO_EXPIRE;
      step();
      while (tmo_busy) begin
        step();
      end
      forced_tmo_tag  = tag_b;
      forced_tmo_kind = TMO_EXPIRE;
      step();
      run_cycles(4);
      while (tmo_busy) begin
        step();
      end

      // Line up the late completion of A with the quarantine end of B
      forced_tmo_tag  = tag_b;
      forced_tmo_kind = TMO_QUAR_END;
      forced_cpl_tag  = tag_a;
      step();
      held_races++;
      run_cycles(10);
    end
    send_percent = 70;
    short_deadline_percent = 8;
    late_keep_percent = 60;
    drain("quarantine end race");
  endtask

  // An expiry is taken in a cycle with a completion beat only from a forced item slot. Send
  // one-beat completions of fresh reads, one a cycle, until the checker's slot counter shows that
  // the next cycle is forced. The slot counter is read only to place the stimulus. The fillers go
  // to streams that are not halted, because a filler doomed at issue would be swept in the forced
  // slot ahead of the timer event.
  task automatic fill_to_forced_slot();
    int slot;
    int addr;
    int stream;
    int fillers[$];
    for (int n = 0; n <= SHARE_CYCLES; n++) begin
      addr   = 64 * urand(32);
      stream = urand(STREAMS);
      for (int k = 0; k < STREAMS && stream_halted[stream]; k++) begin
        stream = (stream + 1) % STREAMS;
      end
      issue_read(addr, 4, urand(FUNCS), stream, slot);
      fillers.push_back(reads[slot].tag);
      pending[reads[slot].tag].delete();
      pending[reads[slot].tag].push_back(make_cpl(reads[slot].tag, reads[slot].func, addr,
                                                  addr + 4, addr + 4));
    end
    while (fillers.size() > 0) begin
      forced_cpl_tag = fillers.pop_front();
      step();
      if (!u_cpl_check.u_events.item_ok && (u_cpl_check.u_events.item_share ||
          int'(u_cpl_check.u_events.slot_wait) + 1 == SHARE_CYCLES)) begin
        return;
      end
    end
    fail("no forced item slot after a run of completion beats");
  endtask

  // The last late completion of a quarantined tag in the same cycle as a timer event of that
  // tag, an expiry or a quarantine end in turn
  task automatic case_quar_end_same_tag();
    int slot;
    int tag;
    int addr;
    int len;
    $display("[%0d] case: last late completion against a timer event of its own tag", cycle);
    allow_issue = 1'b0;
    send_percent = 0;
    short_deadline_percent = 0;
    late_keep_percent = 100;
    for (int k = 0; k < 8; k++) begin
      addr = 64 * urand(32);
      len  = 1 + urand(60);
      issue_read(addr, len, urand(FUNCS), urand(STREAMS), slot);
      tag = reads[slot].tag;

      // Hold the whole read in one completion
      pending[tag].delete();
      pending[tag].push_back(make_cpl(tag, reads[slot].func, addr, addr + len, addr + len));

      // Quarantine the tag
      while (tmo_busy) begin
        step();
      end
      forced_tmo_tag  = tag;
      forced_tmo_kind = TMO_EXPIRE;
      step();
      run_cycles(4);
      while (tmo_busy) begin
        step();
      end

      // Fill the port until the next cycle is a forced item slot
      if (k % 2 == 0) begin
        fill_to_forced_slot();
      end

      // Send the completion with a timer event of the same tag
      forced_tmo_tag  = tag;
      forced_tmo_kind = (k % 2 == 0) ? TMO_EXPIRE : TMO_QUAR_END;
      forced_cpl_tag  = tag;
      step();
      run_cycles(10);
    end
    send_percent = 70;
    short_deadline_percent = 8;
    late_keep_percent = 60;
    drain("same-tag quarantine end race");
  endtask

  // Stream that reissues on expiry and is not halted, so that no abort sweep competes with an
  // expiry for the event stage
  function automatic int quiet_stream();
    int stream;
    for (int tries = 0; tries < 1000; tries++) begin
      stream = urand(STREAMS);
      if (model.policy[stream] == int'(POLICY_REISSUE) && !stream_halted[stream]) begin
        return stream;
      end
    end
    fail("no stream with the reissue policy that is not halted");
    return 0;
  endfunction

  // The last late completion of a quarantined tag in the very cycle that takes an expiry of
  // that tag. The expiry is presented while one-beat completions of other reads fill the port,
  // so it waits for the forced item slot, and the late completion is offered in every cycle
  // but kept only in the cycle whose tmo_ready shows the take.
  task automatic case_expiry_last_late();
    int slot;
    int tag;
    int addr;
    int len;
    int filler_slot;
    int filler_addr;
    int met;
    int dropped_before;
    int qend_before;
    int late_before;
    int found[$];
    $display("[%0d] case: expiry taken with the last late completion of its tag", cycle);
    allow_issue = 1'b0;
    send_percent = 0;
    short_deadline_percent = 0;
    late_keep_percent = 100;
    met = 0;
    for (int k = 0; k < RACE_ROUNDS; k++) begin
      addr = 64 * urand(32);
      len  = 1 + urand(60);
      issue_read(addr, len, urand(FUNCS), quiet_stream(), slot);
      tag = reads[slot].tag;

      // Hold the whole read in one completion
      pending[tag].delete();
      pending[tag].push_back(make_cpl(tag, reads[slot].func, addr, addr + len, addr + len));

      // Quarantine the tag
      while (tmo_busy) begin
        step();
      end
      forced_tmo_tag  = tag;
      forced_tmo_kind = TMO_EXPIRE;
      step();
      run_cycles(4);

      // Reads whose one-beat completions fill the port
      race_fillers.delete();
      for (int n = 0; n < RACE_FILLERS; n++) begin
        filler_addr = 64 * urand(32);
        issue_read(filler_addr, 4, urand(FUNCS), quiet_stream(), filler_slot);
        pending[reads[filler_slot].tag].delete();
        pending[reads[filler_slot].tag].push_back(make_cpl(
                                                  reads[filler_slot].tag,
                                                  reads[filler_slot].func,
                                                  filler_addr,
                                                  filler_addr + 4,
                                                  filler_addr + 4
                                                  ));
        race_fillers.push_back(reads[filler_slot].tag);
      end
      run_cycles(4);
      while (tmo_busy || sending != null) begin
        step();
      end

      // Present the expiry and race the completion against it
      dropped_before  = model.expiry_dropped;
      qend_before     = model.late_quar_end;
      late_before     = model.verdicts[V_LATE];
      race_met        = 1'b0;
      race_tag        = tag;
      forced_tmo_tag  = tag;
      forced_tmo_kind = TMO_EXPIRE;
      while (race_tag >= 0) begin
        step();
      end
      run_cycles(12);

      // The expiry finds no read, and the count of the late completion frees the tag
      if (!race_met) begin
        fail($sformatf(
             "round %0d: the expiry of tag %0d was not taken with its last late completion", k, tag
             ));
      end else begin
        met++;
        if (model.expiry_dropped != dropped_before + 1 || model.late_quar_end != qend_before + 1 ||
            model.verdicts[V_LATE] != late_before + 1) begin
          fail($sformatf(
               "round %0d: tag %0d race expected one dropped expiry, one late completion %s",
               k,
               tag,
               "and one quarantine end by count"
               ));
        end
        found = free_tags.find_first_index(x) with (x == tag);
        if (found.size() == 0) begin
          fail($sformatf("round %0d: tag %0d not back in the pool after the race", k, tag));
        end
      end

      // Send the fillers left over
      send_percent = 100;
      while (race_fillers.size() > 0) begin
        forced_cpl_tag = race_fillers.pop_front();
        step();
      end
      send_percent = 0;
      run_cycles(10);
    end
    race_rounds_met += met;
    $display(
        "[%0d] %0d of %0d expiries taken with their tag's last late completion, %0d fillers sent first",
        cycle, met, RACE_ROUNDS, race_swaps);
    send_percent = 70;
    short_deadline_percent = 8;
    late_keep_percent = 60;
    drain("expiry with the last late completion");
  endtask

  // A reissue still queued when an abort halts its stream. The reissue is held back while a
  // second read of the stream expires under the abort policy.
  task automatic case_cancel();
    int stream;
    int slot_a;
    int slot_b;
    int saved_policy;
    bit held;
    $display("[%0d] case: reissue cancelled by a stream abort", cycle);
    allow_issue = 1'b0;
    send_percent = 0;
    short_deadline_percent = 0;
    for (int k = 0; k < 6; k++) begin
      stream = urand(STREAMS);
      while (stream_halted[stream]) begin
        step();
      end
      saved_policy = model.policy[stream];
      stream_cfg[stream].policy = POLICY_REISSUE;
      model.policy[stream] = int'(POLICY_REISSUE);
      issue_read(64 * urand(32), 64, urand(FUNCS), stream, slot_a);
      issue_read(64 * urand(32), 64, urand(FUNCS), stream, slot_b);

      // Expire the first read and hold its reissue
      while (tmo_busy) begin
        step();
      end
      forced_tmo_tag  = reads[slot_a].tag;
      forced_tmo_kind = TMO_EXPIRE;
      held = 1'b0;
      for (int n = 0; n < 4 * TMO_WAIT_LIMIT && !held; n++) begin
        step();
        foreach (reissue_q[i]) begin
          if (reissue_q[i].slot == slot_a) begin
            reissue_q[i].ready = cycle + 1000;
            held = 1'b1;
          end
        end
      end
      if (!held) begin
        fail("no reissue queued for the cancel case");
      end

      // Abort the stream with an expiry of the second read
      stream_cfg[stream].policy = POLICY_ABORT;
      model.policy[stream] = int'(POLICY_ABORT);
      while (tmo_busy) begin
        step();
      end
      forced_tmo_tag  = reads[slot_b].tag;
      forced_tmo_kind = TMO_EXPIRE;
      for (int n = 0; n < 4 * TMO_WAIT_LIMIT && forced_tmo_tag >= 0; n++) begin
        step();
      end
      run_cycles(4);
      stream_cfg[stream].policy = gfr_policy_e'(saved_policy);
      model.policy[stream] = saved_policy;
      foreach (reissue_q[i]) begin
        reissue_q[i].ready = cycle;
      end
      run_cycles(20);
    end
    send_percent = 70;
    short_deadline_percent = 8;
    drain("reissue cancel");
  endtask

  // One completion beat in every cycle for several thousand cycles, while reads expire and are
  // reissued, quarantines end and a function is reset
  task automatic case_busy();
    int saved_policy[int];
    $display("[%0d] case: a completion beat in every cycle with timer events and a reset", cycle);

    // Reissue on every stream, so that most expiries send a reset item
    for (int st = 0; st < STREAMS; st++) begin
      saved_policy[st] = model.policy[st];
      stream_cfg[st].policy = POLICY_REISSUE;
      model.policy[st] = int'(POLICY_REISSUE);
    end

    // Fill the completer with reads cut at 64 bytes
    cut_64 = 1'b1;
    allow_issue = 1'b1;
    issue_percent = 40;
    send_percent = 0;
    gap_percent = 0;
    short_deadline_percent = 30;
    run_cycles(400);

    send_percent = 100;
    busy_window  = 1'b1;
    // Reset two functions, so that a fence meets a completion report
    run_cycles(BUSY_CYCLES / 3);
    reset_busiest_func();
    run_cycles(BUSY_CYCLES / 3);
    reset_busiest_func();
    run_cycles(BUSY_CYCLES / 3);
    busy_window = 1'b0;
    $display(
        "[%0d] busy window: %0d beats in %0d cycles, %0d timer events, %0d reissues, %0d quarantine ends, %0d fences",
        cycle, busy_beats, busy_cycles, busy_events, busy_reissues, busy_qends, busy_fences);
    if (busy_beats != busy_cycles) begin
      fail($sformatf(
           "completion port idle in %0d cycles of the busy window", busy_cycles - busy_beats));
    end

    cut_64 = 1'b0;
    issue_percent = BASE_ISSUE_PERCENT;
    send_percent = 70;
    gap_percent = 3;
    short_deadline_percent = 8;
    drain("busy completion port");
    for (int st = 0; st < STREAMS; st++) begin
      stream_cfg[st].policy = gfr_policy_e'(saved_policy[st]);
      model.policy[st] = saved_policy[st];
    end
  endtask

  // ---------------------------------------------------------------------------------------------
  // Main
  // ---------------------------------------------------------------------------------------------

  initial begin
    int seed_value;
    if (!$value$plusargs("test=%s", test_name)) begin
      test_name = "unit_check";
    end
    errors = 0;
    cycle = 0;
    next_cpl_id = 0;
    forced_cpl_tag = -1;
    forced_tmo_tag = -1;
    race_tag = -1;
    race_swaps = 0;
    race_rounds_met = 0;
    meet_hold_slot = -1;
    reset_func_pending = -1;
    free_func_pending = -1;
    held_func = -1;
    directed_issue = null;
    last_head_tag = -1;
    last_head_cycle = -10;
    sending = null;
    tmo_busy = 1'b0;
    tmo_wait_run = 0;
    open_report = null;
    cut_64 = 1'b0;
    busy_window = 1'b0;
    model = new(TAGS, FUNCS, STREAMS, DB);

    // Live settings
    for (int f = 0; f < FUNCS; f++) begin
      func_cfg[f] = '0;
      func_cfg[f].enable = 1'b1;
      func_cfg[f].req_id = REQ_ID_W'(16'h0100 + f);
      func_cfg[f].timeout_us = TIMEOUT_W'(10 + urand(64000));
      model.req_id[f] = int'(func_cfg[f].req_id);
      model.timeout_us[f] = int'(func_cfg[f].timeout_us);
    end
    for (int s = 0; s < STREAMS; s++) begin
      stream_cfg[s] = '0;
      stream_cfg[s].enable = 1'b1;
      stream_cfg[s].func = MAX_FUNC_W'(s % FUNCS);
      stream_cfg[s].policy = chance(25) ? POLICY_ABORT : POLICY_REISSUE;
      model.policy[s] = int'(stream_cfg[s].policy);
    end
    for (int t = 0; t < TAGS; t++) begin
      free_tags.push_back(t);
      free_slots.push_back(t);
    end

    cpl_valid = 1'b0;
    cpl_hdr = '0;
    cpl_data = '0;
    cpl_last = 1'b0;
    issue_valid = 1'b0;
    issue = '0;
    tag_release_valid = 1'b0;
    tag_release_tag = '0;
    tmo_valid = 1'b0;
    tmo = '0;
    reset_evt_valid = 1'b0;
    reset_evt_func = '0;
    rpt_valid = '0;
    rpt = '0;
    ri_cancel_valid = 1'b0;
    ri_cancel = '0;
    rpt_hold = 1'b0;
    rpt_low = 1'b1;
    stream_halted = '0;
    func_free_valid = 1'b0;
    func_free_func = '0;

    // Reset, then initialization
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (3) @(negedge clk);
    all_init_done = 1'b1;
    repeat (3) @(negedge clk);
    if (!cpl_ready || !check_init_done || !sb_init_done) begin
      fail("not ready after initialization");
    end
    $display("[%0d] %s: build %0d, %0d tags, %0d-byte beats", cycle, test_name, BUILD, TAGS, DB);
    running = 1'b1;

    // Default traffic shape
    allow_issue = 1'b1;
    issue_percent = BASE_ISSUE_PERCENT;
    send_percent = 70;
    gap_percent = 3;
    bogus_percent = 6;
    short_deadline_percent = 8;
    late_keep_percent = 60;

    case_back_to_back();
    case_expiry_race();
    case_reset_meets();
    case_quar_end_race();
    case_quar_end_same_tag();
    case_expiry_last_late();
    case_cancel();

    $display("[%0d] case: random traffic", cycle);
    allow_issue = 1'b1;
    for (int k = 0; k < 4; k++) begin
      run_cycles(RANDOM_CYCLES / 4);
      $display("[%0d] random traffic: %0d completions, %0d reads open, %0d errors", cycle,
               next_cpl_id, reads.size(), errors);
    end
    drain("random traffic");

    case_saturated();
    case_busy();
    case_gaps();
    case_func_reset();
    case_func_free();

    report();
    $finish;
  end

  // ---------------------------------------------------------------------------------------------
  // Coverage and verdict
  // ---------------------------------------------------------------------------------------------

  function automatic void need(bit hit, string what);
    if (!hit) begin
      fail($sformatf("case not reached: %s", what));
    end
  endfunction

  // Count the cycles with two reports, or those with a byte or end report on lane 1
  function automatic int pair_count(bit counting_only);
    int total;
    total = 0;
    for (int k0 = 0; k0 < 4; k0++) begin
      for (int k1 = 0; k1 < 4; k1++) begin
        if (!counting_only || k1 == RPT_BYTES || k1 == RPT_END) total += lane_pairs[k0][k1];
      end
    end
    return total;
  endfunction

  function automatic void report();
    $display(
        "verdicts: accepted %0d, unexpected %0d, late %0d, wrong requester %0d, mis-sized %0d, ended %0d",
        model.verdicts[V_ACCEPT], model.verdicts[V_UNEXPECTED], model.verdicts[V_LATE],
        model.verdicts[V_WRONG_REQ], model.verdicts[V_MISSIZED], model.verdicts[V_END]);
    $display("causes: byte count %0d, lower address %0d, payload %0d, length %0d, boundary %0d",
             model.causes[CCAP_BYTE_COUNT], model.causes[CCAP_LOWER_ADDR],
             model.causes[CCAP_PAYLOAD], model.causes[CCAP_LENGTH], model.causes[CCAP_BOUNDARY]);
    $display("expiries: dropped %0d, reissued %0d, aborted %0d, after reset %0d",
             model.expiry_dropped, model.expiry_reissue, model.expiry_abort, model.expiry_doomed);
    $display("sweep: reset %0d, abort %0d, dropped %0d; doomed at issue %0d, cancels %0d, %s %0d",
             model.swept_reset, model.swept_abort, model.sweep_dropped, model.doomed_at_issue,
             model.cancels, "abort ends", model.abort_ends);
    $display("cancels dropped after their function's reset event %0d", model.cancels_dropped);
    $display("flush reads with a tag %0d, tags freed by a function free %0d", model.flush_tags,
             model.freed_tags);
    $display("quarantine ends: by count %0d, by deadline %0d, held for the deadline %0d",
             model.late_quar_end, model.timer_quar_end, model.late_held);
    $display("late completions left off their tag's count %0d", model.late_uncounted);
    $display("fences %0d; back-to-back completions of one tag %0d", model.fences, back_to_back);
    $display(
        "races: before %0d, same cycle %0d, after %0d; timer waits %0d; events while saturated %0d",
        races[-1], races[0], races[1], tmo_waits, saturated_events);
    $display("event items inside a completion %0d; disarms dropped for a quarantine %0d",
             events_inside, disarms_dropped);
    $display("late completions lined up with a quarantine end of another tag %0d", held_races);
    $display("last late completions meeting their own tag's expiry %0d, quarantine end %0d",
             model.late_met_expiry, model.late_met_quar_end);
    $display(
        "report lanes: %0d pairs, %0d with a byte or end report on lane 1, %0d fences on %s",
        pair_count(0), pair_count(1), lane_pairs[RPT_BYTES][RPT_FENCE] +
        lane_pairs[RPT_END][RPT_FENCE] + lane_pairs[RPT_RESET][RPT_FENCE], "lane 1");
    $display("same-slot pairs: %0d byte reports merged, %0d left one a cycle (%0d resets)",
             merged_bytes, split_pairs, split_resets);
    $display("resets meeting a report of their slot: %0d before, %0d after; two dones a cycle %0d",
             meet_before, meet_after, two_dones);
    need(model.verdicts[V_ACCEPT] > 0, "accepted completion");
    need(model.verdicts[V_UNEXPECTED] > 0, "unexpected completion");
    need(model.verdicts[V_LATE] > 0, "late completion");
    need(model.late_uncounted > 0, "late completion left off its tag's count");
    need(model.verdicts[V_WRONG_REQ] > 0, "wrong requester");
    need(model.verdicts[V_END] > 0, "UR or CA");
    for (int c = CCAP_BYTE_COUNT; c <= CCAP_BOUNDARY; c++) begin
      need(model.causes[c] > 0, $sformatf("mis-sized cause %0d", c));
    end
    need(model.poisoned_accepts > 0, "poisoned completion");
    need(model.expiry_dropped > 0, "expiry dropped after the final completion");
    need(model.expiry_reissue > 0, "reissue");
    need(model.expiry_abort > 0, "abort");
    need(model.expiry_doomed > 0, "expiry after a function reset");
    need(model.late_quar_end > 0, "quarantine ended by its late completions");
    need(model.timer_quar_end > 0, "quarantine ended by its deadline");
    need(model.late_held > 0, "late completions used up against a quarantine end of another tag");
    need(model.late_met_expiry > 0, "last late completion meeting an expiry of its tag");
    need(race_rounds_met == RACE_ROUNDS,
         "every directed expiry taken with its tag's last late completion");
    need(model.late_met_quar_end > 0, "last late completion meeting a quarantine end of its tag");
    need(model.fences > 0, "function reset");
    need(model.swept_reset > 0 && max_sweep >= 4, "sweep of a function reset");
    need(model.swept_abort > 0, "sweep of a tag doomed by a stream abort");
    need(model.doomed_at_issue > 0, "read issued for a halted stream");
    need(model.cancels > 0, "reissue cancelled by a stream abort");
    need(model.flush_tags > 0, "flush read that holds a tag");
    need(model.freed_tags > 0, "function free");
    need(back_to_back > 0, "back-to-back completions of one tag");
    need(saturated_events > 0, "timer events during a saturated stream");
    need(events_inside > 0, "an event item inside an accepted completion");
    need(disarms_dropped > 0, "a disarm dropped for a quarantine in the same cycle");
    need(busy_reissues > 0, "reissue while the completion port is busy");
    need(busy_qends > 0, "quarantine end while the completion port is busy");
    need(busy_fences > 0, "function reset while the completion port is busy");
    need(pair_count(1) > 0, "a byte or end report on lane 1");
    need(lane_pairs[RPT_BYTES][RPT_RESET] + lane_pairs[RPT_END][RPT_RESET] > 0,
         "a reset on lane 1 beside a report of another slot");
    need(merged_bytes > 0, "two byte reports of one slot merged into one");
    need(split_resets > 0, "a reset held a cycle behind a report of its slot");
    need(meet_before > 0, "a reset just after a report of its slot");
    need(meet_after > 0, "a reset just before a report of its slot");
    need(two_dones > 0, "two dones in one cycle");
    if (model.exp_items.size() != 0 || model.exp_outcome.size() != 0 ||
        model.exp_done.size() != 0 || model.exp_early.size() != 0 ||
        model.exp_qend.size() != 0 || model.exp_cap.size() != 0) begin
      fail("expected outputs left over at the end");
    end
    $display("%0d cycles, %0d completions, %0d errors", cycle, next_cpl_id, errors);
    if (errors == 0) begin
      $display("PASS %s", test_name);
    end else begin
      $display("FAIL %s", test_name);
    end
  endfunction

endmodule
