// Tag, block and timer pools testbench

module tb_pools;
  import gfr_pkg::*;

  parameter int unsigned BUILD = BUILD_SMALL;

  localparam gfr_cfg_t CFG = build_cfg(BUILD);
  localparam int unsigned TAGS = CFG.tags;
  localparam int unsigned FUNCS = CFG.funcs;
  localparam int unsigned STREAMS = CFG.streams;
  localparam int unsigned BLOCKS = cfg_blocks(CFG);
  localparam int unsigned READ_BLOCKS = cfg_read_blocks(CFG);
  localparam int unsigned RESERVE = (TAGS / 64 > 2) ? TAGS / 64 : 2;
  localparam int unsigned TICK = (TAGS >= 512) ? 575 : TAGS + 72;
  localparam int unsigned QUAR_US = 3;
  localparam int unsigned MAX_TIMEOUT = 6;

  typedef enum int {
    TAG_FREE,
    TAG_ACTIVE,
    TAG_QUAR
  } tag_state_e;

  // Clock and reset
  logic clk;
  logic rst_n;
  int   cycle;
  int   errors;
  int   checks;

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // Tag manager ports
  logic tag_init_done;
  logic tag_avail;
  logic slot_avail;
  logic [MAX_TAG_IDX_W-1:0] tag_head;
  logic [MAX_SLOT_W-1:0] slot_head;
  logic tag_fetch;
  logic slot_fetch;
  logic alloc_valid;
  logic [MAX_TAG_IDX_W-1:0] alloc_tag_idx;
  logic [MAX_SLOT_W-1:0] alloc_slot_idx;
  logic [MAX_FUNC_W-1:0] alloc_func;
  logic realloc_avail;
  logic [MAX_TAG_IDX_W-1:0] realloc_tag_head;
  logic realloc_valid;
  logic [MAX_FUNC_W-1:0] realloc_func;
  logic [MAX_SLOT_W-1:0] realloc_slot;
  logic [FUNCS-1:0][QUOTA_W-1:0] func_tags_used;
  logic slot_free_valid;
  gfr_slot_free_t slot_free;
  logic quar_valid;
  logic [MAX_TAG_IDX_W-1:0] quar_tag;
  logic [MAX_FUNC_W-1:0] quar_func;
  logic quar_end_valid;
  logic [MAX_TAG_IDX_W-1:0] quar_end_tag;
  logic tag_release_valid;
  logic [MAX_TAG_IDX_W-1:0] tag_release_tag;
  logic func_free_valid;
  logic [MAX_FUNC_W-1:0] func_free_func;
  logic alloc_tag;

  // Block allocator ports
  logic alloc_init_done;
  gfr_stream_cfg_t [STREAMS-1:0] stream_cfg;
  logic blk_avail;
  logic [MAX_BLOCK_W-1:0] blk_head;
  logic blk_fetch;
  logic blk_take;
  logic [MAX_FUNC_W-1:0] blk_take_func;
  logic [MAX_BLOCK_W-1:0] blk_take_idx;
  logic charge_valid;
  logic [MAX_FUNC_W-1:0] charge_func;
  logic [MAX_STREAM_W-1:0] charge_stream;
  logic [READ_BLOCKS_W-1:0] charge_count;
  logic [FUNCS-1:0][QUOTA_W-1:0] func_blks_used;
  logic [STREAMS-1:0][QUOTA_W-1:0] stream_blks_used;
  logic eg_done_valid;
  gfr_eg_done_t eg_done;
  logic blk_func_free_valid;
  logic [MAX_FUNC_W-1:0] blk_func_free_func;

  // Timer wheel ports
  logic tmo_init_done;
  logic [15:0] tick_cycles;
  logic [TIMEOUT_W-1:0] quar_time_us;
  logic issue_valid;
  gfr_issue_t issue;
  logic accept_valid;
  logic [MAX_TAG_IDX_W-1:0] accept_tag;
  logic [TIMEOUT_W-1:0] accept_timeout;
  logic arm_valid;
  gfr_arm_t arm;
  logic tmo_valid;
  logic tmo_ready;
  gfr_tmo_evt_t tmo;

  gfr_tag_mgr #(
      .CFG(CFG)
  ) u_tag_mgr (
      .clk              (clk),
      .rst_n            (rst_n),
      .init_done        (tag_init_done),
      .tag_avail        (tag_avail),
      .slot_avail       (slot_avail),
      .tag_head         (tag_head),
      .slot_head        (slot_head),
      .tag_fetch        (tag_fetch),
      .slot_fetch       (slot_fetch),
      .alloc_valid      (alloc_valid),
      .alloc_tag_idx    (alloc_tag_idx),
      .alloc_slot_idx   (alloc_slot_idx),
      .alloc_func       (alloc_func),
      .realloc_avail    (realloc_avail),
      .realloc_tag_head (realloc_tag_head),
      .realloc_valid    (realloc_valid),
      .realloc_func     (realloc_func),
      .realloc_slot     (realloc_slot),
      .func_tags_used   (func_tags_used),
      .slot_free_valid  (slot_free_valid),
      .slot_free        (slot_free),
      .quar_valid       (quar_valid),
      .quar_tag         (quar_tag),
      .quar_func        (quar_func),
      .quar_end_valid   (quar_end_valid),
      .quar_end_tag     (quar_end_tag),
      .tag_release_valid(tag_release_valid),
      .tag_release_tag  (tag_release_tag),
      .func_free_valid  (func_free_valid),
      .func_free_func   (func_free_func),
      .alloc_tag        (alloc_tag)
  );

  gfr_buf_alloc #(
      .CFG(CFG)
  ) u_buf_alloc (
      .clk             (clk),
      .rst_n           (rst_n),
      .init_done       (alloc_init_done),
      .stream_cfg      (stream_cfg),
      .blk_avail       (blk_avail),
      .blk_head        (blk_head),
      .blk_fetch       (blk_fetch),
      .blk_take        (blk_take),
      .blk_take_func   (blk_take_func),
      .blk_take_idx    (blk_take_idx),
      .charge_valid    (charge_valid),
      .charge_func     (charge_func),
      .charge_stream   (charge_stream),
      .charge_count    (charge_count),
      .func_blks_used  (func_blks_used),
      .stream_blks_used(stream_blks_used),
      .free_valid      (eg_done_valid),
      .free            (eg_done),
      .func_free_valid (blk_func_free_valid),
      .func_free_func  (blk_func_free_func)
  );

  gfr_timeout #(
      .CFG(CFG)
  ) u_timeout (
      .clk         (clk),
      .rst_n       (rst_n),
      .init_done   (tmo_init_done),
      .tick_cycles (tick_cycles),
      .quar_time_us(quar_time_us),
      .issue_valid (issue_valid),
      .issue       (issue),
      .accept_valid  (accept_valid),
      .accept_tag    (accept_tag),
      .accept_timeout(accept_timeout),
      .arm_valid   (arm_valid),
      .arm         (arm),
      .tmo_valid   (tmo_valid),
      .tmo_ready   (tmo_ready),
      .tmo         (tmo)
  );

  // Streams belong to function s mod funcs
  always_comb begin
    for (int s = 0; s < STREAMS; s++) begin
      stream_cfg[s] = '0;
      stream_cfg[s].enable = 1'b1;
      stream_cfg[s].func = MAX_FUNC_W'(s % FUNCS);
      stream_cfg[s].blk_limit = QUOTA_W'(BLOCKS);
    end
  end

  function automatic int pick(input int limit);
    return (limit <= 0) ? 0 : int'($urandom_range(limit - 1, 0));
  endfunction

  function automatic bit chance(input int percent);
    return int'($urandom_range(99, 0)) < percent;
  endfunction

  task automatic check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      $display("ERROR cycle %0d: %s", cycle, what);
      if (errors > 20) begin
        $display("FAIL tb_pools: too many errors");
        $fatal(1, "too many errors");
      end
    end
  endtask

  task automatic idle_inputs();
    alloc_valid         = 1'b0;
    alloc_tag_idx       = '0;
    alloc_slot_idx      = '0;
    tag_fetch           = 1'b0;
    slot_fetch          = 1'b0;
    alloc_func          = '0;
    alloc_tag           = 1'b1;
    realloc_valid       = 1'b0;
    realloc_func        = '0;
    realloc_slot        = '0;
    slot_free_valid     = 1'b0;
    slot_free           = '0;
    quar_valid          = 1'b0;
    quar_tag            = '0;
    quar_func           = '0;
    quar_end_valid      = 1'b0;
    quar_end_tag        = '0;
    func_free_valid     = 1'b0;
    func_free_func      = '0;
    blk_take            = 1'b0;
    blk_take_func       = '0;
    blk_take_idx        = '0;
    blk_fetch           = 1'b0;
    charge_valid        = 1'b0;
    charge_func         = '0;
    charge_stream       = '0;
    charge_count        = '0;
    eg_done_valid       = 1'b0;
    eg_done             = '0;
    blk_func_free_valid = 1'b0;
    blk_func_free_func  = '0;
    issue_valid         = 1'b0;
    issue               = '0;
    accept_valid        = 1'b0;
    accept_tag          = '0;
    accept_timeout      = '0;
    arm_valid           = 1'b0;
    arm                 = '0;
    tmo_ready           = 1'b1;
  endtask

  // Reads waiting in the request skid, accepted in order
  typedef struct {
    int tag;
    int timeout;
    int due;
  } skid_wait_t;

  skid_wait_t skid_q[$];
  int skid_hold_max;

  task automatic next_cycle();
    @(negedge clk);
    cycle++;
    idle_inputs();
    tmr_accept();
  endtask

  // ---------------------------------------------------------------------------------------------
  // Tag manager model

  tag_state_e tag_state[TAGS];
  int tag_owner[TAGS];
  bit tag_charged[TAGS];
  bit slot_live[TAGS];
  int slot_tag[TAGS];
  int slot_func[TAGS];
  bit slot_tag_active[TAGS];
  bit slot_flush[TAGS];
  int slot_freed_at[FUNCS];
  int flush_percent;
  int only_func;
  int tags_used_model[FUNCS];
  int free_tags_model;
  int free_slots_model;

  // Tags and slots prefetched as the splitter does, counted free in the model
  int tag_pf[$];
  int slot_pf[$];
  int late_dec_func[$];
  int late_dec_at[$];
  int late_ret_at[$];
  int expect_release;
  int tag_skip_func;
  int tag_skip_at;
  int tag_allocs;
  int tag_reallocs;
  int tag_frees;
  int tag_quars;
  int tag_quar_ends;
  int flush_allocs;
  int func_frees;
  int bulk_slots;
  int bulk_tags;

  task automatic tag_model_reset();
    for (int t = 0; t < TAGS; t++) begin
      tag_state[t] = TAG_FREE;
      tag_owner[t] = 0;
      tag_charged[t] = 1'b0;
      slot_live[t] = 1'b0;
      slot_tag[t] = 0;
      slot_func[t] = 0;
      slot_tag_active[t] = 1'b0;
      slot_flush[t] = 1'b0;
    end
    for (int f = 0; f < FUNCS; f++) begin
      tags_used_model[f] = 0;
      slot_freed_at[f] = -10;
    end
    free_tags_model  = TAGS;
    free_slots_model = TAGS;
    tag_pf.delete();
    slot_pf.delete();
    late_dec_func.delete();
    late_dec_at.delete();
    late_ret_at.delete();
    expect_release = -1;
    tag_skip_func = -1;
    tag_skip_at = -1;
  endtask

  function automatic int late_decrements(input int f);
    int total;
    total = 0;
    foreach (late_dec_at[i]) begin
      if ((late_dec_func[i] == f) && (late_dec_at[i] > cycle)) begin
        total++;
      end
    end
    return total;
  endfunction

  function automatic int tag_free_seen();
    int total;
    total = free_tags_model - tag_pf.size();
    foreach (late_ret_at[i]) begin
      if (late_ret_at[i] > cycle) begin
        total--;
      end
    end
    return total;
  endfunction

  // Compare outputs with the model, then apply one cycle of random requests
  task automatic tag_step(input int p_alloc, input int p_realloc, input int p_quar,
                          input int p_free, input int p_quar_end, input int p_func_free);
    int live_slots[$];
    int active_slots[$];
    int quar_slots[$];
    int quar_tags[$];
    int free_slot_idx;
    int realloc_idx;
    int quar_idx;
    int clear_func;
    int seen_free;

    // Forget late updates the design has already applied
    for (int i = late_dec_at.size() - 1; i >= 0; i--) begin
      if (late_dec_at[i] <= cycle) begin
        late_dec_at.delete(i);
        late_dec_func.delete(i);
      end
    end
    for (int i = late_ret_at.size() - 1; i >= 0; i--) begin
      if (late_ret_at[i] <= cycle) begin
        late_ret_at.delete(i);
      end
    end

    // Check the release pulse
    if (expect_release >= 0) begin
      check(tag_release_valid && (int'(tag_release_tag) == expect_release), $sformatf(
            "tag_release of tag %0d expected, saw valid %0b tag %0d",
            expect_release,
            tag_release_valid,
            tag_release_tag
            ));
    end else begin
      check(!tag_release_valid, "tag_release without a slot free");
    end
    expect_release = -1;

    // Check counts and heads
    for (int f = 0; f < FUNCS; f++) begin
      int expected;
      if ((f == tag_skip_func) && (cycle == tag_skip_at)) begin
        continue;
      end
      expected = tags_used_model[f] + late_decrements(f);
      check(int'(func_tags_used[f]) == expected, $sformatf(
            "func_tags_used[%0d] = %0d, model %0d", f, func_tags_used[f], expected));
    end
    seen_free = tag_free_seen();
    check(!tag_avail || (seen_free > RESERVE), $sformatf("tag_avail at %0d free", seen_free));
    if (tag_avail) begin
      check(tag_state[tag_head] == TAG_FREE, $sformatf("tag_head %0d is not free", tag_head));
      foreach (tag_pf[i]) begin
        check(tag_pf[i] != int'(tag_head), $sformatf("tag_head %0d already prefetched", tag_head));
      end
    end
    if (realloc_avail) begin
      check(tag_state[realloc_tag_head] == TAG_FREE, $sformatf(
            "realloc_tag_head %0d is not free", realloc_tag_head));
    end
    if (tag_avail && realloc_avail) begin
      check(tag_head != realloc_tag_head, "tag_head and realloc_tag_head are the same tag");
    end
    if (slot_avail) begin
      check(!slot_live[slot_head], $sformatf("slot_head %0d is live", slot_head));
      foreach (slot_pf[i]) begin
        check(slot_pf[i] != int'(slot_head), $sformatf("slot_head %0d already prefetched",
                                                       slot_head));
      end
    end

    // Collect candidates
    for (int s = 0; s < TAGS; s++) begin
      if ((only_func >= 0) && (slot_func[s] != only_func)) begin
        continue;
      end
      if (slot_live[s]) begin
        live_slots.push_back(s);
        if (slot_tag_active[s]) begin
          active_slots.push_back(s);
        end else if (!slot_flush[s]) begin
          quar_slots.push_back(s);
        end
      end
    end
    for (int t = 0; t < TAGS; t++) begin
      if (tag_state[t] == TAG_QUAR) begin
        quar_tags.push_back(t);
      end
    end

    // Choose a function to free
    // A slot free of the function in this cycle or the one before would still be returning its
    // tag when the free lands, which the reset sequence rules out with its drain.
    clear_func = -1;
    if (chance(p_func_free)) begin
      clear_func = (only_func >= 0) ? only_func : pick(FUNCS);
      if (slot_freed_at[clear_func] >= cycle - 1) begin
        clear_func = -1;
      end
    end

    // Free a slot
    free_slot_idx = -1;
    if ((live_slots.size() != 0) && chance(p_free)) begin
      free_slot_idx = live_slots[pick(live_slots.size())];
      if (slot_func[free_slot_idx] == clear_func) begin
        free_slot_idx = -1;
      end
    end
    if (free_slot_idx >= 0) begin
      slot_freed_at[slot_func[free_slot_idx]] = cycle;
      slot_free_valid = 1'b1;
      slot_free.slot = MAX_SLOT_W'(free_slot_idx);
      slot_free.func = MAX_FUNC_W'(slot_func[free_slot_idx]);
      slot_free.free_tag = slot_tag_active[free_slot_idx];
      if (slot_tag_active[free_slot_idx]) begin
        int t;
        t = slot_tag[free_slot_idx];
        expect_release = t;
        tag_state[t] = TAG_FREE;
        if (tag_charged[t]) begin
          tag_charged[t] = 1'b0;
          tags_used_model[tag_owner[t]]--;
          late_dec_func.push_back(tag_owner[t]);
          late_dec_at.push_back(cycle + 3);
        end
        free_tags_model++;
        late_ret_at.push_back(cycle + 3);
      end
      slot_live[free_slot_idx] = 1'b0;
      slot_tag_active[free_slot_idx] = 1'b0;
      slot_flush[free_slot_idx] = 1'b0;
      free_slots_model++;
      tag_frees++;
    end

    // Quarantine the active tag of another slot
    quar_idx = -1;
    if ((active_slots.size() != 0) && chance(p_quar)) begin
      quar_idx = active_slots[pick(active_slots.size())];
      if (quar_idx != free_slot_idx) begin
        int t;
        t = slot_tag[quar_idx];
        quar_valid = 1'b1;
        quar_tag = MAX_TAG_IDX_W'(t);
        quar_func = MAX_FUNC_W'(tag_owner[t]);
        tag_state[t] = TAG_QUAR;
        if (tag_charged[t]) begin
          tag_charged[t] = 1'b0;
          tags_used_model[tag_owner[t]]--;
          late_dec_func.push_back(tag_owner[t]);
          late_dec_at.push_back(cycle + 2);
        end
        slot_tag_active[quar_idx] = 1'b0;
        tag_quars++;
      end
    end

    // Return a quarantined tag
    if ((quar_tags.size() != 0) && chance(p_quar_end)) begin
      int t;
      t = quar_tags[pick(quar_tags.size())];
      quar_end_valid = 1'b1;
      quar_end_tag = MAX_TAG_IDX_W'(t);
      tag_state[t] = TAG_FREE;
      free_tags_model++;
      late_ret_at.push_back(cycle + 2);
      tag_quar_ends++;
    end

    // Reissue a read whose tag was quarantined
    realloc_idx = -1;
    if (realloc_avail && (quar_slots.size() != 0) && chance(p_realloc)) begin
      realloc_idx = quar_slots[pick(quar_slots.size())];
      if ((realloc_idx != free_slot_idx) && (clear_func != slot_func[realloc_idx])) begin
        int t;
        t = int'(realloc_tag_head);
        realloc_valid = 1'b1;
        realloc_func = MAX_FUNC_W'(slot_func[realloc_idx]);
        realloc_slot = MAX_SLOT_W'(realloc_idx);
        tag_state[t] = TAG_ACTIVE;
        tag_owner[t] = slot_func[realloc_idx];
        tag_charged[t] = 1'b1;
        tags_used_model[slot_func[realloc_idx]]++;
        free_tags_model--;
        slot_tag[realloc_idx] = t;
        slot_tag_active[realloc_idx] = 1'b1;
        tag_reallocs++;
      end
    end

    // Keep prefetched entries out of the pools, whatever a function free does
    foreach (tag_pf[i]) begin
      check(u_tag_mgr.tags_in_use[tag_pf[i]], $sformatf("prefetched tag %0d back in the pool",
                                                        tag_pf[i]));
    end
    foreach (slot_pf[i]) begin
      check(u_tag_mgr.slots_in_use[slot_pf[i]], $sformatf("prefetched slot %0d back in the pool",
                                                          slot_pf[i]));
    end

    // Prefetch on the room left from the last cycle
    tag_fetch  = tag_avail && (tag_pf.size() < 2);
    slot_fetch = slot_avail && (slot_pf.size() < 2);

    // Issue a new read, or a flush read that takes a slot only, from the prefetched entries
    if ((slot_pf.size() != 0) && chance(p_alloc)) begin
      int f;
      int t;
      int s;
      bit flush;
      f = (only_func >= 0) ? only_func : pick(FUNCS);
      flush = chance(flush_percent);
      if ((f != clear_func) && (flush || (tag_pf.size() != 0))) begin
        s = slot_pf.pop_front();
        alloc_valid = 1'b1;
        alloc_func = MAX_FUNC_W'(f);
        alloc_slot_idx = MAX_SLOT_W'(s);
        alloc_tag = !flush;
        slot_live[s] = 1'b1;
        slot_func[s] = f;
        slot_flush[s] = flush;
        slot_tag_active[s] = !flush;
        free_slots_model--;
        if (flush) begin
          flush_allocs++;
        end else begin
          t = tag_pf.pop_front();
          alloc_tag_idx = MAX_TAG_IDX_W'(t);
          tag_state[t] = TAG_ACTIVE;
          tag_owner[t] = f;
          tag_charged[t] = 1'b1;
          tags_used_model[f]++;
          free_tags_model--;
          slot_tag[s] = t;
          tag_allocs++;
        end
      end
    end
    if (tag_fetch) tag_pf.push_back(int'(tag_head));
    if (slot_fetch) slot_pf.push_back(int'(slot_head));

    // Free the function's slots and every tag still charged to it, after the requests above
    if (clear_func >= 0) begin
      func_free_valid = 1'b1;
      func_free_func = MAX_FUNC_W'(clear_func);
      for (int i = 0; i < TAGS; i++) begin
        if (slot_live[i] && (slot_func[i] == clear_func)) begin
          slot_live[i] = 1'b0;
          slot_tag_active[i] = 1'b0;
          slot_flush[i] = 1'b0;
          free_slots_model++;
          bulk_slots++;
        end
        if (tag_charged[i] && (tag_owner[i] == clear_func)) begin
          tag_charged[i] = 1'b0;
          tag_state[i] = TAG_FREE;
          free_tags_model++;
          late_ret_at.push_back(cycle + 2);
          bulk_tags++;
        end
      end
      tags_used_model[clear_func] = 0;
      for (int i = late_dec_at.size() - 1; i >= 0; i--) begin
        if (late_dec_func[i] == clear_func) begin
          late_dec_func.delete(i);
          late_dec_at.delete(i);
        end
      end

      // The clear lands a cycle later, so its count is not compared in between
      tag_skip_func = clear_func;
      tag_skip_at   = cycle + 1;
      func_frees++;
    end
  endtask

  // Check the heads settle to what the free counts allow
  task automatic tag_settle_check(input string where);
    int pool_tags;
    int pool_slots;
    for (int i = 0; i < 12; i++) begin
      next_cycle();
      tag_step(0, 0, 0, 0, 0, 0);
    end
    pool_tags  = free_tags_model - tag_pf.size();
    pool_slots = free_slots_model - slot_pf.size();
    check(tag_avail == (pool_tags > RESERVE), $sformatf(
          "%s: tag_avail %0b with %0d free tags in the pool", where, tag_avail, pool_tags));
    check(realloc_avail == (pool_tags > 0), $sformatf(
          "%s: realloc_avail %0b with %0d free tags in the pool", where, realloc_avail, pool_tags));
    check(slot_avail == (pool_slots > 0), $sformatf(
          "%s: slot_avail %0b with %0d free slots in the pool", where, slot_avail, pool_slots));
  endtask

  task automatic tag_random_test(input int steps);
    $display("tag manager: random alloc, reissue, quarantine and free, %0d cycles", steps);
    flush_percent = 20;
    for (int i = 0; i < steps; i++) begin
      int phase;
      next_cycle();
      phase = (i / 400) % 3;
      case (phase)
        0: tag_step(85, 30, 10, 15, 20, 0);
        1: tag_step(20, 30, 15, 70, 40, 1);
        default: tag_step(50, 40, 20, 45, 30, 0);
      endcase
      if ((i % 997) == 996) begin
        tag_settle_check("random");
      end
    end
    $display("tag manager: %0d allocs, %0d reallocs, %0d slot frees, %0d quarantines, %0d ends",
             tag_allocs, tag_reallocs, tag_frees, tag_quars, tag_quar_ends);
    flush_percent = 0;
    $display("tag manager: %0d flush reads, %0d function frees of %0d slots and %0d tags",
             flush_allocs, func_frees, bulk_slots, bulk_tags);
  endtask

  task automatic tag_drain();
    int guard;
    guard = 0;
    while (((free_slots_model != TAGS) || (free_tags_model != TAGS)) && (guard < 8 * TAGS)) begin
      next_cycle();
      tag_step(0, 0, 0, 100, 100, 0);
      guard++;
    end
    check(guard < 8 * TAGS, "tag pool did not drain");
    tag_settle_check("drained");
  endtask

  task automatic tag_reserve_test();
    int low_cycles;
    int reallocs_before;
    $display("tag manager: reserve");
    tag_drain();

    // Allocate until only the reserve is left
    low_cycles = 0;
    while (low_cycles < 12) begin
      next_cycle();
      tag_step(100, 0, 0, 0, 0, 0);
      low_cycles = tag_avail ? 0 : low_cycles + 1;
    end
    check(free_tags_model == RESERVE, $sformatf(
          "issue stopped with %0d free tags, reserve %0d", free_tags_model, RESERVE));
    tag_settle_check("reserve");

    // Quarantine more reads than the reserve holds, then reissue them
    for (int i = 0; i < RESERVE + 1; i++) begin
      next_cycle();
      tag_step(0, 0, 100, 0, 0, 0);
    end
    reallocs_before = tag_reallocs;
    for (int i = 0; i < 4 * RESERVE + 12; i++) begin
      next_cycle();
      tag_step(100, 100, 0, 0, 0, 0);
    end
    check(tag_reallocs - reallocs_before == RESERVE, $sformatf(
          "%0d reissues from a reserve of %0d", tag_reallocs - reallocs_before, RESERVE));
    check(free_tags_model == 0, "reserve not used up by reissues");
    tag_settle_check("reserve used");

    // One quarantine end makes a tag available to reissue only
    next_cycle();
    tag_step(0, 0, 0, 0, 100, 0);
    tag_settle_check("one tag back");
    tag_drain();
  endtask

  // Count tags and slots that can still be taken, through the heads
  task automatic tag_fill_check(input int f, input string where);
    int low_cycles;
    only_func = f;
    flush_percent = 0;
    low_cycles = 0;
    while (low_cycles < 12) begin
      next_cycle();
      tag_step(100, 0, 0, 0, 0, 0);
      low_cycles = tag_avail ? 0 : low_cycles + 1;
    end
    // Fetches stop at the reserve. A reissue may have taken a reserve tag while two tags fetched
    // above it were still prefetched, so the pool can end below it, never above.
    check((free_tags_model == RESERVE) || ((free_tags_model < RESERVE) && (tag_reallocs != 0)),
          $sformatf("%s: issue stopped with %0d free tags in the model, %0d in the pool, reserve %0d",
                    where, free_tags_model, u_tag_mgr.free_tags, RESERVE));
    flush_percent = 100;
    low_cycles = 0;
    while (low_cycles < 12) begin
      next_cycle();
      tag_step(100, 0, 0, 0, 0, 0);
      low_cycles = slot_avail ? 0 : low_cycles + 1;
    end
    check(free_slots_model == 0, $sformatf(
          "%s: slots ran out with %0d free in the model", where, free_slots_model));
    flush_percent = 0;
    only_func = -1;
  endtask

  // Free one function holding done reads, flush reads, quarantined tags and a reissue
  task automatic tag_func_free_test();
    int f;
    int g;
    int reads;
    int quar_before;
    int quar_after;
    int tags_before;
    int slots_before;
    int charged_before;
    $display("tag manager: function free of slots, charged tags and flush reads");
    tag_drain();
    f = FUNCS - 1;
    g = 0;
    reads = (TAGS / 4 < 24) ? TAGS / 4 : 24;

    // Reads of both functions, flush reads of the freed one
    only_func = g;
    for (int i = 0; i < reads; i++) begin
      next_cycle();
      tag_step(100, 0, 0, 0, 0, 0);
    end
    only_func = f;
    for (int i = 0; i < reads; i++) begin
      next_cycle();
      tag_step(100, 0, 0, 0, 0, 0);
    end
    flush_percent = 100;
    for (int i = 0; i < 3; i++) begin
      next_cycle();
      tag_step(100, 0, 0, 0, 0, 0);
    end
    flush_percent = 0;

    // Quarantine two tags of the function and reissue one of the reads
    for (int i = 0; i < 2; i++) begin
      next_cycle();
      tag_step(0, 0, 100, 0, 0, 0);
    end
    next_cycle();
    tag_step(0, 100, 0, 0, 0, 0);
    for (int i = 0; i < 4; i++) begin
      next_cycle();
      tag_step(0, 0, 0, 0, 0, 0);
    end
    quar_before = 0;
    for (int t = 0; t < TAGS; t++) begin
      quar_before += (tag_state[t] == TAG_QUAR) ? 1 : 0;
    end
    check(tags_used_model[f] >= reads - 1 && tags_used_model[g] == reads, $sformatf(
          "setup: function %0d holds %0d tags, function %0d holds %0d", f,
          tags_used_model[f], g, tags_used_model[g]));
    check(quar_before == 1 || quar_before == 2, $sformatf(
          "setup: %0d quarantined tags", quar_before));

    // Free, with a quarantine of the function's tag in the same cycle
    tags_before = bulk_tags;
    slots_before = bulk_slots;
    charged_before = tags_used_model[f];
    next_cycle();
    tag_step(0, 0, 100, 0, 0, 100);
    for (int i = 0; i < 6; i++) begin
      next_cycle();
      tag_step(0, 0, 0, 0, 0, 0);
    end
    quar_after = 0;
    for (int t = 0; t < TAGS; t++) begin
      quar_after += (tag_state[t] == TAG_QUAR) ? 1 : 0;
    end
    check(int'(func_tags_used[f]) == 0, $sformatf(
          "function %0d still holds %0d tags after its free", f, func_tags_used[f]));
    check(int'(func_tags_used[g]) == reads, $sformatf(
          "function %0d holds %0d tags after another function's free, expected %0d", g,
          func_tags_used[g], reads));
    check(slots_before + reads + 3 == bulk_slots, $sformatf(
          "free returned %0d slots, expected %0d", bulk_slots - slots_before, reads + 3));
    check(bulk_tags - tags_before == charged_before - (quar_after - quar_before), $sformatf(
          "free returned %0d tags, expected %0d", bulk_tags - tags_before,
          charged_before - (quar_after - quar_before)));
    check(quar_after == quar_before + 1, "quarantine in the cycle of the free did not land");
    $display("tag manager: free returned %0d slots and %0d tags, %0d tags stay quarantined",
             bulk_slots - slots_before, bulk_tags - tags_before, quar_after);

    // Every other tag and slot can be taken again, and the quarantined tags come back once
    tag_fill_check(g, "after function free");
    tag_drain();
  endtask

  // ---------------------------------------------------------------------------------------------
  // Block allocator model

  localparam int unsigned MAX_READS = BLOCKS;

  int blk_owner[BLOCKS];
  int func_blks_model[FUNCS];
  int stream_blks_model[STREAMS];
  bit read_live[MAX_READS];
  int read_func[MAX_READS];
  int read_stream[MAX_READS];
  int read_need[MAX_READS];
  int read_count[MAX_READS];
  int read_charged_at[MAX_READS];
  int read_blocks[MAX_READS][MAX_READ_BLOCKS];
  int collecting[$];
  int late_charge_func[$];
  int late_charge_stream[$];
  int late_charge_count[$];
  int late_charge_at[$];
  int late_free_func[$];
  int late_free_stream[$];
  int late_free_count[$];
  int late_free_at[$];
  int blk_skip_func;
  int blk_skip_at;
  int blocks_charged;
  int blk_takes;
  int blk_frees;
  int blk_bulk_frees;
  int blk_bulk_blocks;

  // Blocks prefetched as the splitter does, owned by no function
  int blk_pf[$];

  task automatic blk_model_reset();
    blk_pf.delete();
    for (int b = 0; b < BLOCKS; b++) begin
      blk_owner[b] = -1;
    end
    for (int f = 0; f < FUNCS; f++) begin
      func_blks_model[f] = 0;
    end
    for (int s = 0; s < STREAMS; s++) begin
      stream_blks_model[s] = 0;
    end
    for (int r = 0; r < MAX_READS; r++) begin
      read_live[r] = 1'b0;
    end
    collecting.delete();
    late_charge_func.delete();
    late_charge_stream.delete();
    late_charge_count.delete();
    late_charge_at.delete();
    late_free_func.delete();
    late_free_stream.delete();
    late_free_count.delete();
    late_free_at.delete();
    blk_skip_func = -1;
    blk_skip_at = -1;
    blocks_charged = 0;
  endtask

  // Blocks freed or charged but not yet counted by the design, which registers both
  function automatic int late_func_blocks(input int f);
    int total;
    total = 0;
    foreach (late_free_at[i]) begin
      if ((late_free_func[i] == f) && (late_free_at[i] > cycle)) begin
        total += late_free_count[i];
      end
    end
    foreach (late_charge_at[i]) begin
      if ((late_charge_func[i] == f) && (late_charge_at[i] > cycle)) begin
        total -= late_charge_count[i];
      end
    end
    return total;
  endfunction

  function automatic int late_stream_blocks(input int s);
    int total;
    total = 0;
    foreach (late_free_at[i]) begin
      if ((late_free_stream[i] == s) && (late_free_at[i] > cycle)) begin
        total += late_free_count[i];
      end
    end
    foreach (late_charge_at[i]) begin
      if ((late_charge_stream[i] == s) && (late_charge_at[i] > cycle)) begin
        total -= late_charge_count[i];
      end
    end
    return total;
  endfunction

  task automatic late_charge(input int f, input int s, input int n);
    late_charge_func.push_back(f);
    late_charge_stream.push_back(s);
    late_charge_count.push_back(n);
    late_charge_at.push_back(cycle + 2);
  endtask

  function automatic bit func_collecting(input int f);
    foreach (collecting[i]) begin
      if (read_func[collecting[i]] == f) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  task automatic blk_step(input int p_charge, input int p_take, input int p_free,
                          input int p_func_free, input int quiet_func = -1);
    int done_reads [$];
    int free_idx;
    int clear_func;
    int free_slot;

    // Check counts and head
    for (int i = late_charge_at.size() - 1; i >= 0; i--) begin
      if (late_charge_at[i] <= cycle) begin
        late_charge_func.delete(i);
        late_charge_stream.delete(i);
        late_charge_count.delete(i);
        late_charge_at.delete(i);
      end
    end
    for (int i = late_free_at.size() - 1; i >= 0; i--) begin
      if (late_free_at[i] <= cycle) begin
        late_free_func.delete(i);
        late_free_stream.delete(i);
        late_free_count.delete(i);
        late_free_at.delete(i);
      end
    end
    for (int f = 0; f < FUNCS; f++) begin
      int expected;
      if ((f == blk_skip_func) && (cycle == blk_skip_at)) begin
        continue;
      end
      expected = func_blks_model[f] + late_func_blocks(f);
      check(int'(func_blks_used[f]) == expected, $sformatf(
            "func_blks_used[%0d] = %0d, model %0d", f, func_blks_used[f], expected));
    end
    for (int s = 0; s < STREAMS; s++) begin
      int expected;
      if (((s % FUNCS) == blk_skip_func) && (cycle == blk_skip_at)) begin
        continue;
      end
      expected = stream_blks_model[s] + late_stream_blocks(s);
      check(int'(stream_blks_used[s]) == expected, $sformatf(
            "stream_blks_used[%0d] = %0d, model %0d", s, stream_blks_used[s], expected));
    end
    if (blk_avail) begin
      check(blk_owner[blk_head] < 0, $sformatf("blk_head %0d is owned", blk_head));
      foreach (blk_pf[i]) begin
        check(blk_pf[i] != int'(blk_head), $sformatf("blk_head %0d already prefetched", blk_head));
      end
    end
    blk_fetch = blk_avail && (blk_pf.size() < 2);
    foreach (blk_pf[i]) begin
      check(u_buf_alloc.in_use[blk_pf[i]], $sformatf("prefetched block %0d back in the pool",
                                                     blk_pf[i]));
    end

    for (int r = 0; r < MAX_READS; r++) begin
      if (read_live[r] && (read_need[r] == 0) && (read_func[r] != quiet_func)) begin
        done_reads.push_back(r);
      end
    end

    // Free a finished read, or a flush read with no blocks
    free_idx = -1;
    if (chance(p_free)) begin
      free_slot = pick(TAGS);
      eg_done.slot = MAX_SLOT_W'(free_slot);
      for (int i = 0; i < MAX_READ_BLOCKS; i++) begin
        eg_done.row[i] = MAX_BLOCK_W'(pick(BLOCKS));
      end
      if ((done_reads.size() != 0) && !chance(10)) begin
        free_idx = done_reads[pick(done_reads.size())];
        eg_done_valid = 1'b1;
        eg_done.func = MAX_FUNC_W'(read_func[free_idx]);
        eg_done.stream = MAX_STREAM_W'(read_stream[free_idx]);
        eg_done.nblocks = READ_BLOCKS_W'(read_count[free_idx]);
        for (int i = 0; i < read_count[free_idx]; i++) begin
          eg_done.row[i] = MAX_BLOCK_W'(read_blocks[free_idx][i]);
          blk_owner[read_blocks[free_idx][i]] = -1;
        end
        func_blks_model[read_func[free_idx]] -= read_count[free_idx];
        stream_blks_model[read_stream[free_idx]] -= read_count[free_idx];
        late_free_func.push_back(read_func[free_idx]);
        late_free_stream.push_back(read_stream[free_idx]);
        late_free_count.push_back(read_count[free_idx]);
        late_free_at.push_back(cycle + 2);
        blocks_charged -= read_count[free_idx];
        read_live[free_idx] = 1'b0;
        blk_frees++;
      end else begin
        int f;
        f = pick(FUNCS);
        eg_done_valid = 1'b1;
        eg_done.func = MAX_FUNC_W'(f);
        eg_done.stream = MAX_STREAM_W'(f + FUNCS * pick(STREAMS / FUNCS));
        eg_done.nblocks = '0;
      end
    end

    // Free every block of one function, which has no read collecting blocks
    clear_func = -1;
    if (chance(p_func_free)) begin
      int f;
      f = (quiet_func >= 0) ? quiet_func : pick(FUNCS);
      if (!func_collecting(f) && ((free_idx < 0) || (read_func[free_idx] != f))) begin
        clear_func = f;
        blk_func_free_valid = 1'b1;
        blk_func_free_func = MAX_FUNC_W'(f);
        for (int b = 0; b < BLOCKS; b++) begin
          if (blk_owner[b] == f) begin
            blk_owner[b] = -1;
            blk_bulk_blocks++;
          end
        end
        for (int r = 0; r < MAX_READS; r++) begin
          if (read_live[r] && (read_func[r] == f)) begin
            blocks_charged -= read_count[r];
            read_live[r] = 1'b0;
          end
        end
        func_blks_model[f] = 0;
        for (int s = 0; s < STREAMS; s++) begin
          if ((s % FUNCS) == f) begin
            stream_blks_model[s] = 0;
          end
        end
        for (int i = late_free_at.size() - 1; i >= 0; i--) begin
          if (late_free_func[i] == f) begin
            late_free_func.delete(i);
            late_free_stream.delete(i);
            late_free_count.delete(i);
            late_free_at.delete(i);
          end
        end
        blk_skip_func = f;
        blk_skip_at   = cycle + 1;
        blk_bulk_frees++;
      end
    end

    // Take the next block of the oldest collecting read from the prefetched ones
    if ((collecting.size() != 0) && (blk_pf.size() != 0) && chance(p_take)) begin
      int r;
      r = collecting[0];
      if (read_charged_at[r] < cycle) begin
        int b;
        b = blk_pf.pop_front();
        blk_take = 1'b1;
        blk_take_func = MAX_FUNC_W'(read_func[r]);
        blk_take_idx = MAX_BLOCK_W'(b);
        blk_owner[b] = read_func[r];
        read_blocks[r][read_count[r]] = b;
        read_count[r]++;
        read_need[r]--;
        if (read_need[r] == 0) begin
          void'(collecting.pop_front());
        end
        blk_takes++;
      end
    end

    // Charge a new read
    if (chance(p_charge)) begin
      int f;
      int n;
      int r;
      f = pick(FUNCS);
      n = 1 + pick(READ_BLOCKS);
      r = -1;
      for (int i = 0; i < MAX_READS; i++) begin
        if (!read_live[i] && (r < 0)) begin
          r = i;
        end
      end
      if ((r >= 0) && (f != clear_func) && (f != quiet_func) && (blocks_charged + n <= BLOCKS)) begin
        int s;
        s = f + FUNCS * pick(STREAMS / FUNCS);
        charge_valid = 1'b1;
        charge_func = MAX_FUNC_W'(f);
        charge_stream = MAX_STREAM_W'(s);
        charge_count = READ_BLOCKS_W'(n);
        read_live[r] = 1'b1;
        read_func[r] = f;
        read_stream[r] = s;
        read_need[r] = n;
        read_count[r] = 0;
        read_charged_at[r] = cycle;
        collecting.push_back(r);
        func_blks_model[f] += n;
        stream_blks_model[s] += n;
        late_charge(f, s, n);
        blocks_charged += n;
      end
    end
    if (blk_fetch) blk_pf.push_back(int'(blk_head));
  endtask

  // Take every block once and check each is handed out exactly once
  task automatic blk_full_take_check();
    bit seen[BLOCKS];
    int taken;
    int low_cycles;
    int guard;
    $display("block allocator: take the whole pool");

    // Let collecting reads finish and free everything
    guard = 0;
    while ((collecting.size() != 0) && (guard < 4 * BLOCKS)) begin
      next_cycle();
      blk_step(0, 100, 0, 0);
      guard++;
    end
    check(collecting.size() == 0, "reads still collecting blocks");
    for (int r = 0; r < MAX_READS; r++) begin
      while (read_live[r]) begin
        next_cycle();
        blk_step(0, 0, 100, 0);
      end
    end
    for (int i = 0; i < 8; i++) begin
      next_cycle();
      blk_step(0, 0, 0, 0);
    end

    // Charge the whole pool to function 0 ahead of its takes
    for (int c = 0; c < BLOCKS; c += READ_BLOCKS) begin
      next_cycle();
      blk_step(0, 0, 0, 0);
      charge_valid  = 1'b1;
      charge_func   = '0;
      charge_stream = '0;
      charge_count  = READ_BLOCKS_W'(READ_BLOCKS);
      func_blks_model[0] += READ_BLOCKS;
      stream_blks_model[0] += READ_BLOCKS;
      late_charge(0, 0, READ_BLOCKS);
      blocks_charged += READ_BLOCKS;
    end

    // Take every block, one a cycle, through the prefetch queue
    for (int b = 0; b < BLOCKS; b++) begin
      seen[b] = 1'b0;
    end
    taken = 0;
    low_cycles = 0;
    while (low_cycles < 12) begin
      next_cycle();
      blk_step(0, 0, 0, 0);
      if (blk_pf.size() > int'(blk_fetch)) begin
        int b;
        int r;
        b = blk_pf.pop_front();
        check(!seen[b], $sformatf("block %0d handed out twice", b));
        seen[b] = 1'b1;
        r = taken;
        blk_take = 1'b1;
        blk_take_func = '0;
        blk_take_idx = MAX_BLOCK_W'(b);
        read_live[r] = 1'b1;
        read_func[r] = 0;
        read_stream[r] = 0;
        read_need[r] = 0;
        read_count[r] = 1;
        read_blocks[r][0] = b;
        blk_owner[b] = 0;
        taken++;
        low_cycles = 0;
      end else begin
        low_cycles++;
      end
    end
    check(taken == BLOCKS, $sformatf("%0d of %0d blocks handed out", taken, BLOCKS));

    // Give them back with a function reset
    next_cycle();
    blk_step(0, 0, 0, 0);
    blk_func_free_valid = 1'b1;
    blk_func_free_func = '0;
    blk_skip_func = 0;
    blk_skip_at = cycle + 1;
    for (int b = 0; b < BLOCKS; b++) begin
      blk_owner[b] = -1;
    end
    for (int r = 0; r < MAX_READS; r++) begin
      read_live[r] = 1'b0;
    end
    blocks_charged = 0;
    func_blks_model[0] = 0;
    for (int s = 0; s < STREAMS; s += FUNCS) begin
      stream_blks_model[s] = 0;
    end
    for (int i = 0; i < 12; i++) begin
      next_cycle();
      blk_step(0, 0, 0, 0);
    end
    check(blk_avail, "no block available after the function reset");
  endtask

  task automatic blk_random_test(input int steps);
    $display("block allocator: random charge, take, free and function reset, %0d cycles", steps);
    for (int i = 0; i < steps; i++) begin
      int quiet;
      next_cycle();

      // Each window ends with one function quiesced, its finished reads held, then reset
      quiet = (i / 1200) % FUNCS;
      case ((i / 300) % 4)
        0: blk_step(40, 90, 15, 0);
        1: blk_step(20, 60, 50, 1);
        2: blk_step(35, 90, 30, 0, quiet);
        default: blk_step(40, 90, 20, 3, quiet);
      endcase
    end
    $display("block allocator: %0d takes, %0d read frees, %0d function resets of %0d blocks",
             blk_takes, blk_frees, blk_bulk_frees, blk_bulk_blocks);
  endtask

  // ---------------------------------------------------------------------------------------------
  // Timer wheel model

  bit tmr_armed[TAGS];
  bit tmr_quar[TAGS];
  int tmr_armed_at[TAGS];
  int tmr_ticks[TAGS];
  int tmr_written_at[TAGS];
  int shown_since;
  int shown_tag;
  int tmr_expiries;
  int tmr_quar_ends;
  int tmr_stale;
  int tmr_races;
  int tmr_worst_late;
  bit tmr_held[TAGS];
  int tmr_accepted_at[TAGS];
  int tmr_long_holds;
  int tmr_held_quars;

  // Accept the oldest request in the skid once its wait is over, which stamps its deadline
  task automatic tmr_accept();
    int t;
    if ((skid_q.size() == 0) || (skid_q[0].due > cycle)) return;
    t = skid_q[0].tag;
    accept_valid = 1'b1;
    accept_tag = MAX_TAG_IDX_W'(t);
    accept_timeout = TIMEOUT_W'(skid_q[0].timeout);
    if (skid_q[0].due - tmr_written_at[t] > skid_q[0].timeout * int'(tick_cycles)) begin
      tmr_long_holds++;
    end
    tmr_held[t] = 1'b0;
    tmr_accepted_at[t] = cycle;
    tmr_armed[t] = 1'b1;
    tmr_armed_at[t] = cycle;
    tmr_ticks[t] = skid_q[0].timeout;
    if (tmr_quar[t] && (int'(quar_time_us) > tmr_ticks[t])) tmr_ticks[t] = int'(quar_time_us);
    tmr_written_at[t] = cycle;
    void'(skid_q.pop_front());
  endtask

  // Send a read into the skid, where it has no deadline until it is accepted
  task automatic tmr_issue(input int t, input int timeout, input int hold);
    issue_valid = 1'b1;
    issue.tag = MAX_TAG_IDX_W'(t);
    issue.timeout_us = TIMEOUT_W'(timeout);
    issue.flush = 1'b0;
    tmr_held[t] = 1'b1;
    tmr_armed[t] = 1'b0;
    tmr_quar[t] = 1'b0;
    tmr_written_at[t] = cycle;
    skid_q.push_back('{tag: t, timeout: timeout, due: cycle + 1 + hold});
  endtask

  task automatic tmr_model_reset();
    for (int t = 0; t < TAGS; t++) begin
      tmr_armed[t] = 1'b0;
      tmr_quar[t] = 1'b0;
      tmr_armed_at[t] = 0;
      tmr_ticks[t] = 0;
      tmr_written_at[t] = -1;
      tmr_held[t] = 1'b0;
      tmr_accepted_at[t] = -10;
    end
    skid_q.delete();
    shown_since = -1;
    shown_tag   = -1;
  endtask

  task automatic tmr_step(input int p_issue, input int p_disarm, input int p_quar, input int p_race,
                          input int p_ready_low);
    int tick_len;
    int armed_tags[$];
    int race_tags [$];
    tick_len = int'(tick_cycles);

    // Track how long the head event has been shown
    if (tmo_valid) begin
      if ((shown_since < 0) || (shown_tag != int'(tmo.tag))) begin
        shown_since = cycle;
        shown_tag   = int'(tmo.tag);
      end
    end else begin
      shown_since = -1;
    end

    // Take or hold the event
    tmo_ready = !chance(p_ready_low);
    if (tmo_valid && tmo_ready) begin
      int t;
      t = int'(tmo.tag);
      if (tmr_written_at[t] >= shown_since) begin
        tmr_stale++;
      end else begin
        int elapsed;
        elapsed = shown_since - tmr_armed_at[t];
        check(tmr_armed[t], $sformatf("expiry of tag %0d that is not armed", t));
        check(!tmr_held[t], $sformatf("expiry of tag %0d whose request is in the skid", t));
        check((tmo.kind == TMO_QUAR_END) == tmr_quar[t], $sformatf(
              "expiry of tag %0d has kind %0d", t, tmo.kind));
        check(elapsed >= tmr_ticks[t] * tick_len, $sformatf(
              "tag %0d expired after %0d cycles, programmed %0d us of %0d cycles",
              t,
              elapsed,
              tmr_ticks[t],
              tick_len
              ));
        check(elapsed <= (tmr_ticks[t] + 2) * tick_len, $sformatf(
              "tag %0d expired after %0d cycles, more than two ticks past %0d us",
              t,
              elapsed,
              tmr_ticks[t]
              ));
        if (elapsed - tmr_ticks[t] * tick_len > tmr_worst_late) begin
          tmr_worst_late = elapsed - tmr_ticks[t] * tick_len;
        end
        tmr_armed[t] = 1'b0;
        if (tmr_quar[t]) begin
          tmr_quar_ends++;
        end else begin
          tmr_expiries++;
        end
      end
      shown_since = -1;
    end

    // Every armed entry must expire within two ticks
    for (int t = 0; t < TAGS; t++) begin
      if (tmr_armed[t]) begin
        armed_tags.push_back(t);
        check(cycle - tmr_armed_at[t] <= (tmr_ticks[t] + 2) * tick_len + 4, $sformatf(
              "tag %0d armed for %0d us missed its expiry", t, tmr_ticks[t]));
        if (cycle - tmr_armed_at[t] >= tmr_ticks[t] * tick_len - 2) begin
          race_tags.push_back(t);
        end
      end
    end

    // Disarm, preferring entries about to expire
    if (tmo_valid && !tmo_ready && chance(p_race * 10)) begin
      int t;
      t = int'(tmo.tag);
      arm_valid = 1'b1;
      arm.kind = ARM_DISARM;
      arm.tag = MAX_TAG_IDX_W'(t);
      tmr_armed[t] = 1'b0;
      tmr_written_at[t] = cycle;
      tmr_races++;
    end else if ((race_tags.size() != 0) && chance(p_race)) begin
      int t;
      t = race_tags[pick(race_tags.size())];
      arm_valid = 1'b1;
      arm.kind = ARM_DISARM;
      arm.tag = MAX_TAG_IDX_W'(t);
      tmr_armed[t] = 1'b0;
      tmr_written_at[t] = cycle;
      tmr_races++;
    end else if ((armed_tags.size() != 0) && chance(p_disarm)) begin
      int t;
      t = armed_tags[pick(armed_tags.size())];
      arm_valid = 1'b1;
      arm.kind = ARM_DISARM;
      arm.tag = MAX_TAG_IDX_W'(t);
      tmr_armed[t] = 1'b0;
      tmr_written_at[t] = cycle;
    end else if (chance(p_quar)) begin
      int t;
      int timeout;
      t = pick(TAGS);
      timeout = 1 + pick(MAX_TIMEOUT);
      if (!(accept_valid && (int'(accept_tag) == t))) begin
        arm_valid = 1'b1;
        arm.kind = ARM_QUARANTINE;
        arm.tag = MAX_TAG_IDX_W'(t);
        arm.timeout_us = TIMEOUT_W'(timeout);
        tmr_quar[t] = 1'b1;
        tmr_written_at[t] = cycle;
        if (tmr_held[t]) begin
          // Quarantined in the skid, by an abort or a reset, it waits for its acceptance
          tmr_held_quars++;
        end else begin
          tmr_armed[t] = 1'b1;
          tmr_armed_at[t] = cycle;
          tmr_ticks[t] = (timeout > int'(quar_time_us)) ? timeout : int'(quar_time_us);
        end
      end
    end

    // Issue, or a flush read that arms nothing
    if (chance(p_issue)) begin
      int t;
      int timeout;
      t = pick(TAGS);
      timeout = 1 + pick(MAX_TIMEOUT);
      // A tag is issued again only after its acceptance has been written, as in the engine,
      // where a new read of the tag needs its old read's completions first
      if (!(arm_valid && (int'(arm.tag) == t)) && !tmr_held[t] &&
          (cycle - tmr_accepted_at[t] > 2)) begin
        if (chance(10)) begin
          issue_valid = 1'b1;
          issue.tag = MAX_TAG_IDX_W'(t);
          issue.timeout_us = TIMEOUT_W'(timeout);
          issue.flush = 1'b1;
        end else begin
          tmr_issue(t, timeout, chance(5) ? pick(skid_hold_max) : pick(4));
        end
        issue.slot = MAX_SLOT_W'(pick(TAGS));
        issue.reissue = chance(20);
      end
    end
  endtask

  // Queue two expiries behind a held tmo_ready and rewrite the second one before it is shown.
  // Its event must then be dropped, not delivered.
  task automatic tmr_queue_race_test();
    int hits;
    $display("timer wheel: rewrite of an expiry queued behind another");
    hits = 0;
    for (int attempt = 0; attempt < 4; attempt++) begin
      int first;
      int second;
      int shown;
      int other;
      int guard;
      first  = (2 * attempt + 2) % TAGS;
      second = (first + 1) % TAGS;

      // Arm both for the same deadline, one by issue and one by quarantine
      next_cycle();
      tmr_step(0, 0, 0, 0, 0);
      tmr_issue(first, QUAR_US, 0);
      arm_valid = 1'b1;
      arm.kind = ARM_QUARANTINE;
      arm.tag = MAX_TAG_IDX_W'(second);
      arm.timeout_us = TIMEOUT_W'(QUAR_US);
      tmr_armed[second] = 1'b1;
      tmr_quar[second] = 1'b1;
      tmr_armed_at[second] = cycle;
      tmr_ticks[second] = QUAR_US;
      tmr_written_at[second] = cycle;

      // Hold tmo_ready until the first expiry is shown, then a few cycles more
      guard = 0;
      while (!tmo_valid && (guard < (QUAR_US + 3) * TICK)) begin
        next_cycle();
        tmr_step(0, 0, 0, 0, 100);
        guard++;
      end
      check(tmo_valid, "no expiry for the queue race");
      shown = int'(tmo.tag);
      other = (shown == first) ? second : first;
      for (int i = 0; i < 4; i++) begin
        next_cycle();
        tmr_step(0, 0, 0, 0, 100);
      end

      // Disarm the entry behind the shown one, then let both go
      next_cycle();
      tmr_step(0, 0, 0, 0, 100);
      if (u_timeout.out_count >= 2) begin
        hits++;
      end
      arm_valid = 1'b1;
      arm.kind = ARM_DISARM;
      arm.tag = MAX_TAG_IDX_W'(other);
      tmr_armed[other] = 1'b0;
      tmr_written_at[other] = cycle;
      for (int i = 0; i < 2 * TAGS + 20; i++) begin
        next_cycle();
        tmr_step(0, 0, 0, 0, 0);
      end
    end
    check(hits > 0, "no queued expiry was rewritten");
    $display("timer wheel: %0d of 4 rewrites hit a queued expiry", hits);
  endtask

  // Show a tag's expiry, hold it, and issue the tag again. The shown event must be withdrawn,
  // so that the old deadline never acts on the new read.
  task automatic tmr_head_withdraw_test();
    int tag;
    int guard;
    bit shown;
    $display("timer wheel: new issue of a tag whose expiry is shown");
    tag = 5 % TAGS;
    next_cycle();
    tmr_step(0, 0, 0, 0, 0);
    tmr_issue(tag, 1, 0);

    // Take other events, and hold this tag's once it is shown
    guard = 0;
    shown = 1'b0;
    while (!shown && guard < 4 * TICK) begin
      next_cycle();
      shown = tmo_valid && int'(tmo.tag) == tag;
      tmr_step(0, 0, 0, 0, shown ? 100 : 0);
      guard++;
    end
    check(shown, "expiry of the held tag never shown");
    $display("timer wheel: expiry of tag %0d shown after %0d cycles", tag, guard);
    for (int i = 0; i < 3; i++) begin
      next_cycle();
      tmr_step(0, 0, 0, 0, 100);
    end

    // Issue it again with a long timeout while the old expiry is shown
    next_cycle();
    tmr_step(0, 0, 0, 0, 100);
    tmr_issue(tag, MAX_TIMEOUT, 0);
    for (int i = 0; i < 3; i++) begin
      next_cycle();
      tmr_step(0, 0, 0, 0, 100);
    end
    $display("timer wheel: after the new issue, event shown %0b for tag %0d, %0d queued",
             tmo_valid, tmo.tag, u_timeout.out_count);
    check(!(tmo_valid && int'(tmo.tag) == tag), "old expiry still shown after a new issue");

    // The new read expires at its own deadline, which the model checks when it is taken
    for (int i = 0; i < (MAX_TIMEOUT + 3) * TICK; i++) begin
      next_cycle();
      tmr_step(0, 0, 0, 0, 0);
    end
    check(!tmr_armed[tag], "new read of the held tag never expired");
  endtask

  task automatic tmr_random_test(input int steps);
    $display("timer wheel: issue, quarantine and disarm races, %0d cycles at %0d cycles a tick",
             steps, tick_cycles);
    skid_hold_max = 3 * int'(tick_cycles);
    for (int i = 0; i < steps; i++) begin
      next_cycle();
      tmr_step(3, 1, 1, 1, 30);
    end

    // Let every request leave the skid and every armed entry expire
    for (int i = 0; i < (MAX_TIMEOUT + 3) * int'(tick_cycles) + skid_hold_max; i++) begin
      next_cycle();
      tmr_step(0, 0, 0, 0, 30);
    end
    skid_hold_max = 4;
    check(skid_q.size() == 0, "requests left in the skid");
    for (int t = 0; t < TAGS; t++) begin
      check(!tmr_armed[t], $sformatf("tag %0d still armed at the end", t));
    end
    $display("timer wheel: %0d expiries, %0d quarantine ends, %0d disarm races, %0d stale",
             tmr_expiries, tmr_quar_ends, tmr_races, tmr_stale);
    $display("timer wheel: %0d requests held in the skid past their timeout, %0d quarantined there",
             tmr_long_holds, tmr_held_quars);
    check(tmr_long_holds > 0, "no request waited in the skid past its timeout");
    check(tmr_held_quars > 0, "no tag was quarantined while its request was in the skid");
    $display("timer wheel: latest expiry %0d cycles past the programmed time", tmr_worst_late);
  endtask

  // Hold two requests in the skid for four ticks against a timeout of one, and quarantine the
  // second there. Neither may expire before its acceptance, and each deadline counts from it.
  task automatic tmr_skid_hold_test();
    int first;
    int second;
    int ended;
    $display("timer wheel: requests held in the skid past their timeout");
    first = 9 % TAGS;
    second = 10 % TAGS;
    next_cycle();
    tmr_step(0, 0, 0, 0, 0);
    tmr_issue(first, 1, 4 * int'(tick_cycles));
    next_cycle();
    tmr_step(0, 0, 0, 0, 0);
    tmr_issue(second, 1, 4 * int'(tick_cycles));
    repeat (int'(tick_cycles)) begin
      next_cycle();
      tmr_step(0, 0, 0, 0, 0);
    end
    arm_valid = 1'b1;
    arm.kind = ARM_QUARANTINE;
    arm.tag = MAX_TAG_IDX_W'(second);
    arm.timeout_us = TIMEOUT_W'(1);
    tmr_quar[second] = 1'b1;
    tmr_written_at[second] = cycle;
    ended = tmr_expiries + tmr_quar_ends;
    while (skid_q.size() != 0) begin
      next_cycle();
      tmr_step(0, 0, 0, 0, 0);
    end
    check(tmr_expiries + tmr_quar_ends == ended, "expiry while the requests were in the skid");
    repeat ((QUAR_US + 3) * int'(tick_cycles)) begin
      next_cycle();
      tmr_step(0, 0, 0, 0, 0);
    end
    check(!tmr_armed[first] && !tmr_armed[second], "held requests never expired after acceptance");
    check(tmr_expiries + tmr_quar_ends == ended + 2, "expected one expiry and one quarantine end");
    $display("timer wheel: both held requests expired from their acceptance");
  endtask

  // Run the tick counter across its wrap with a short tick
  task automatic tmr_wrap_test();
    int start;
    int guard;
    $display("timer wheel: tick counter wrap");

    // Let the entries armed at the normal tick expire first
    for (int i = 0; i < (MAX_TIMEOUT + 3) * int'(tick_cycles); i++) begin
      next_cycle();
      tmr_step(0, 0, 0, 0, 30);
    end

    // Run one tick a cycle up to just short of the wrap
    tick_cycles = 16'd1;
    guard = 0;
    while ((int'(u_timeout.now) != (1 << TICK_W) - 30) && (guard < (1 << TICK_W) + 10)) begin
      next_cycle();
      check(!tmo_valid, "expiry with nothing armed");
      guard++;
    end

    // Arm deadlines that fall past the wrap
    start = cycle;
    for (int t = 0; t < TAGS; t += (TAGS / 8)) begin
      next_cycle();
      tmr_issue(t, TAGS + 100, 0);
    end
    while (cycle - start < 3 * TAGS + 200) begin
      next_cycle();
      if (tmo_valid) begin
        int t;
        int elapsed;
        t = int'(tmo.tag);
        elapsed = cycle - tmr_armed_at[t];
        check(tmr_armed[t] && (elapsed >= TAGS + 100) && (elapsed <= 2 * TAGS + 110), $sformatf(
              "tag %0d expired %0d ticks after arming across the wrap", t, elapsed));
        tmr_armed[t] = 1'b0;
      end
    end
    for (int t = 0; t < TAGS; t++) begin
      check(!tmr_armed[t], $sformatf("tag %0d did not expire across the wrap", t));
    end
    tick_cycles = 16'(TICK);
  endtask

  // ---------------------------------------------------------------------------------------------
  // Reset and sequence

  task automatic wait_init();
    int guard;
    guard = 0;
    while (!(tag_init_done && alloc_init_done && tmo_init_done) && (guard < 100)) begin
      next_cycle();
      guard++;
    end
    check(guard < 100, "init_done not raised");
  endtask

  // Reset in mid-traffic, then use every unit in the first cycle after init
  task automatic reset_test();
    $display("reset: in mid-traffic, then an access in the first cycle after init");
    for (int i = 0; i < 200; i++) begin
      next_cycle();
      tag_step(60, 30, 10, 30, 20, 0);
      blk_step(40, 90, 20, 0);
      tmr_step(20, 2, 2, 0, 30);
    end
    next_cycle();
    rst_n = 1'b0;
    next_cycle();
    next_cycle();
    check(!tag_init_done && !alloc_init_done && !tmo_init_done, "init_done high in reset");
    check(!tmo_valid && !tag_release_valid, "outputs active in reset");
    rst_n = 1'b1;
    tag_model_reset();
    blk_model_reset();
    tmr_model_reset();
    wait_init();
    check(tag_avail && slot_avail && realloc_avail && blk_avail,
          "pools not available in the first cycle after init");
    tag_step(100, 0, 0, 0, 0, 0);
    blk_step(100, 0, 0, 0);
    tmr_step(100, 0, 0, 0, 0);
    for (int i = 0; i < 2000; i++) begin
      next_cycle();
      tag_step(60, 30, 10, 30, 20, 0);
      blk_step(40, 90, 20, 0);
      tmr_step(5, 2, 2, 2, 30);
    end
  endtask

  initial begin
    string name;
    if (!$value$plusargs("test=%s", name)) begin
      name = "unit_pools";
    end
    cycle = 0;
    errors = 0;
    checks = 0;
    tag_allocs = 0;
    tag_reallocs = 0;
    tag_frees = 0;
    tag_quars = 0;
    tag_quar_ends = 0;
    flush_allocs = 0;
    func_frees = 0;
    bulk_slots = 0;
    bulk_tags = 0;
    flush_percent = 0;
    only_func = -1;
    blk_takes = 0;
    blk_frees = 0;
    blk_bulk_frees = 0;
    blk_bulk_blocks = 0;
    tmr_expiries = 0;
    tmr_long_holds = 0;
    tmr_held_quars = 0;
    skid_hold_max = 4;
    tmr_quar_ends = 0;
    tmr_stale = 0;
    tmr_races = 0;
    tmr_worst_late = 0;
    tick_cycles = 16'(TICK);
    quar_time_us = TIMEOUT_W'(QUAR_US);
    rst_n = 1'b0;
    idle_inputs();
    tag_model_reset();
    blk_model_reset();
    tmr_model_reset();
    $display("%s: build %0d, %0d tags, %0d blocks, %0d functions", name, BUILD, TAGS, BLOCKS,
             FUNCS);
    repeat (4) next_cycle();
    rst_n = 1'b1;
    wait_init();

    tag_random_test(12000);
    tag_reserve_test();
    tag_func_free_test();
    blk_random_test(12000);
    blk_full_take_check();
    tmr_random_test(12 * TICK * 8);
    tmr_queue_race_test();
    tmr_skid_hold_test();
    tmr_head_withdraw_test();
    reset_test();
    tmr_wrap_test();

    $display("%s: %0d checks, %0d errors", name, checks, errors);
    if (errors != 0) begin
      $display("FAIL %s", name);
      $fatal(1, "%s failed", name);
    end
    $display("PASS %s", name);
    $finish;
  end

endmodule
