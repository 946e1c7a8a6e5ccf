// Request skid tests

#include <algorithm>
#include <cstdio>
#include <functional>
#include <vector>

#include "gfr_regs.h"
#include "tb_bits.h"
#include "tb_env.h"

namespace tb {

namespace {

// Read request fields
constexpr int REQ_FUNC_LSB = 0;
constexpr int REQ_TAG_LSB = 97;

// Completions held until the test lets them go
constexpr int HOLD_DELAY = 100000000;

// Short timeouts: the tick at the tag count, so 10 us is 10 x tags cycles
constexpr unsigned TIMEOUT_US = 10;
constexpr unsigned QUARANTINE_US = 20;
uint64_t timeout_cycles() { return static_cast<uint64_t>(TIMEOUT_US) * CFG.tags; }

bool bring_up(Env& env) {
  if (!env.reset_and_init()) return false;
  return env.configure(true);
}

std::vector<unsigned> streams_of(const Env& env, unsigned func) {
  std::vector<unsigned> streams;
  for (unsigned s = 0; s < CFG.streams; ++s) {
    if (env.ref.stream_func(s) == func) streams.push_back(s);
  }
  return streams;
}

std::vector<unsigned> streams_not_of(const Env& env, unsigned func) {
  std::vector<unsigned> streams;
  for (unsigned s = 0; s < CFG.streams; ++s) {
    if (env.ref.stream_func(s) != func) streams.push_back(s);
  }
  return streams;
}

bool commit_value(Env& env, unsigned func, uint32_t shadow, uint32_t live, uint32_t value) {
  env.reg_write(shadow, value);
  if (!env.commit_func(func)) return false;
  const uint32_t seen = env.reg_read(live);
  if (seen != value) env.error("live setting 0x%04x of function %u reads %u after committing %u", live, func, seen, value);
  return env.ok();
}

// Tick at the tag count and 10 us timeouts on every function
bool short_timeouts(Env& env) {
  env.reg_write(GFR_TICK_CYCLES, CFG.tags);
  env.reg_write(GFR_QUAR_TIME_US, QUARANTINE_US);
  for (unsigned f = 0; f < CFG.funcs; ++f) {
    if (!commit_value(env, f, GFR_FN_SH_TIMEOUT_US(f), GFR_FN_LIVE_TIMEOUT_US(f), TIMEOUT_US)) return false;
  }
  return true;
}

bool set_policy(Env& env, unsigned stream, unsigned policy) {
  env.reg_write(GFR_ST_SH_POLICY(stream), policy);
  if (!env.commit_func(env.ref.stream_func(stream))) return false;
  const uint32_t live = env.reg_read(GFR_ST_LIVE_POLICY(stream));
  if (live != policy) env.error("ST_LIVE_POLICY(%u) reads %u after committing %u", stream, live, policy);
  return env.ok();
}

// Keep a few descriptors waiting on every listed stream while feeding is on
struct Feeder {
  std::vector<unsigned> streams;
  uint32_t length_min = 256;
  uint32_t length_max = 4096;
  size_t depth = 2;
  bool on = true;
  std::function<void()> also;

  void install(Env& env) {
    env.on_tick = [this, &env] {
      if (also) also();
      if (!on) return;
      for (unsigned s : streams) {
        if (env.producer.pending[s].size() < depth) {
          const uint32_t length = static_cast<uint32_t>(env.range(length_min, length_max));
          env.queue_desc(env.make_desc(s, length, static_cast<unsigned>(env.range(0, 4095))));
        }
      }
    };
  }
};

bool finish_traffic(Env& env, bool exact_reads) {
  if (!env.run_until([&env] {
        for (unsigned s = 0; s < CFG.streams; ++s) {
          if (env.ref.null_owed(s) && env.consumer.available(s) > 0) return false;
        }
        return true;
      }, 3000, "null beats owed on streams with credit")) {
    return false;
  }
  if (!env.drain(4000000)) return false;
  if (!env.check_counters(exact_reads)) return false;
  return env.check_pools_idle();
}

// The last few streams of other functions, to keep traffic beside the one under test. None lies
// between the function's first two streams, so the splitter can pick those in consecutive cycles.
std::vector<unsigned> background(const Env& env, unsigned func) {
  std::vector<unsigned> streams = streams_not_of(env, func);
  if (streams.size() > 8) streams.erase(streams.begin(), streams.end() - 8);
  return streams;
}

unsigned port_func(const Env& env) { return static_cast<unsigned>(get_bits(env.top->rd_req, REQ_FUNC_LSB, 4)); }
unsigned port_tag(const Env& env) { return static_cast<unsigned>(get_bits(env.top->rd_req, REQ_TAG_LSB, 10)); }

// Fewest blocks that hold the host beats a read touches
unsigned least_blocks(uint64_t addr, uint32_t length) {
  const uint64_t beats = (addr + length - 1) / CFG.data_bytes - addr / CFG.data_bytes + 1;
  const uint64_t per_block = CFG.block_bytes / CFG.data_bytes;
  return static_cast<unsigned>((beats + per_block - 1) / per_block);
}

// Requests taken at the port, per function, with a hook on each
class PortLog {
 public:
  explicit PortLog(Env& env) : env_(env), count_(CFG.funcs, 0) {}

  void install(std::function<FaultPlan(const Request&, const gfr_ref::RequestView&)> inner = nullptr) {
    inner_ = inner;
    env_.completer.policy = [this](const Request& request, const gfr_ref::RequestView& view) {
      if (request.func < CFG.funcs) count_[request.func]++;
      total_++;
      return inner_ ? inner_(request, view) : FaultPlan();
    };
  }

  uint64_t count(unsigned func) const { return count_[func]; }
  uint64_t total() const { return total_; }

 private:
  Env& env_;
  std::vector<uint64_t> count_;
  uint64_t total_ = 0;
  std::function<FaultPlan(const Request&, const gfr_ref::RequestView&)> inner_;
};

//
// Exact quota check
//

// Reads of one function whose completions the test holds. A read whose last completion has not
// been sent cannot be done, so it holds its tag and at least its fewest blocks. The reads taken
// at the port before a request were cut before it, so those still held when it is taken were
// part of the use that the engine judged it against.
class QuotaJudge {
 public:
  struct Held {
    uint64_t addr = 0;
    unsigned stream = 0;
    unsigned blocks = 0;
    uint64_t taken = 0;
    bool let_go = false;
  };

  QuotaJudge(Env& env, unsigned func) : env_(env), func_(func), limit_(CFG.streams, CFG.blocks()) {}

  void set_quotas(unsigned tags, unsigned blocks) {
    tag_quota_ = tags;
    blk_quota_ = blocks;
  }
  void set_limit(unsigned stream, unsigned blocks) { limit_[stream] = blocks; }
  void set_mrrs(unsigned bytes) { mrrs_ = bytes; }

  // Requests taken before this cycle may have been cut under the old settings
  void settle_from(uint64_t cycle) { settled_ = cycle; }

  FaultPlan plan(const Request& request, const gfr_ref::RequestView& view) {
    FaultPlan result;
    if (request.func != func_ || view.reissue) return result;
    held_.erase(std::remove_if(held_.begin(), held_.end(),
                               [this](const Held& read) { return env_.completer.finished_at.count(read.addr) != 0; }),
                held_.end());
    const unsigned stream = view.desc->desc.stream;
    const unsigned own = least_blocks(request.addr, request.length);
    if (env_.cycle >= settled_) judge(request, stream, own);
    Held read;
    read.addr = request.addr;
    read.stream = stream;
    read.blocks = own;
    read.taken = env_.cycle;
    if (!holding) return result;
    held_.push_back(read);
    result.delay = HOLD_DELAY;
    return result;
  }

  // Let the oldest held read of a stream go, ahead of every other completion, so its stream can
  // release it
  bool let_go(unsigned stream, uint64_t delay) {
    for (Held& read : held_) {
      if (read.stream != stream || read.let_go) continue;
      if (!env_.completer.retime(read.addr, 1, env_.cycle + delay, true)) {
        env_.error("completions of read 0x%llx not held", static_cast<unsigned long long>(read.addr));
        return false;
      }
      read.let_go = true;
      return true;
    }
    return false;
  }

  void let_all_go() {
    for (unsigned s = 0; s < CFG.streams; ++s) {
      while (let_go(s, 20)) {
      }
    }
  }

  // Print the reads still tracked, for a failure report
  void describe() const {
    for (const Held& read : held_) {
      env_.note("  read 0x%llx stream %u taken at %llu%s", static_cast<unsigned long long>(read.addr), read.stream,
                static_cast<unsigned long long>(read.taken), read.let_go ? ", let go" : "");
    }
  }

  size_t held() const {
    size_t count = 0;
    for (const Held& read : held_) count += read.let_go ? 0 : 1;
    return count;
  }

  bool holding = true;
  uint64_t judged = 0;
  uint64_t back_to_back = 0;
  uint64_t at_tag_edge = 0;
  uint64_t at_block_edge = 0;

 private:
  void judge(const Request& request, unsigned stream, unsigned own) {
    unsigned tags = 0;
    unsigned blocks = 0;
    unsigned stream_blocks = 0;
    for (const Held& read : held_) {
      tags++;
      blocks += read.blocks;
      if (read.stream == stream) stream_blocks += read.blocks;
    }
    judged++;

    // With ready always high a read is presented the cycle after it enters the skid, so two reads
    // of the function taken in consecutive cycles entered it in consecutive cycles. That is
    // allowed only while the function had room for two of its largest reads.
    const unsigned largest = mrrs_ / CFG.block_bytes + 1;
    if (env_.controller.ready_prob >= 1.0 && last_cycle_ + 1 == env_.cycle && last_short_) {
      env_.error("reads 0x%llx and 0x%llx of function %u taken in consecutive cycles with room for fewer than two reads "
                 "of %u blocks (at least %u tags and %u blocks in use before the first, quotas %u and %u)",
                 static_cast<unsigned long long>(last_addr_), static_cast<unsigned long long>(request.addr), func_,
                 largest, last_tags_, last_blocks_, tag_quota_, blk_quota_);
    }
    if (last_cycle_ + 1 == env_.cycle) back_to_back++;
    last_short_ = tags + 2 > tag_quota_ || blocks + 2 * largest > blk_quota_;
    last_cycle_ = env_.cycle;
    last_addr_ = request.addr;
    last_tags_ = tags;
    last_blocks_ = blocks;
    if (tags + 1 == tag_quota_) at_tag_edge++;
    if (blocks > 0 && blocks + own <= blk_quota_ && blocks + 2 * own > blk_quota_) at_block_edge++;
    if (tags >= tag_quota_) {
      env_.error("read 0x%llx of function %u taken at the port while %u of its reads held their tags, tag quota %u",
                 static_cast<unsigned long long>(request.addr), func_, tags, tag_quota_);
    }
    if (blocks > 0 && blocks + own > blk_quota_) {
      env_.error("read 0x%llx of function %u needs at least %u blocks while its held reads have at least %u, block quota %u",
                 static_cast<unsigned long long>(request.addr), func_, own, blocks, blk_quota_);
    }
    if (stream_blocks > 0 && stream_blocks + own > limit_[stream]) {
      env_.error("read 0x%llx of stream %u needs at least %u blocks while the stream's held reads have at least %u, limit %u",
                 static_cast<unsigned long long>(request.addr), stream, own, stream_blocks, limit_[stream]);
    }
  }

  Env& env_;
  unsigned func_;
  unsigned tag_quota_ = 0;
  unsigned blk_quota_ = 0;
  std::vector<unsigned> limit_;
  uint64_t settled_ = 0;
  unsigned mrrs_ = 512;
  std::vector<Held> held_;

  // Last read judged, and whether its function then had room for fewer than two largest reads
  uint64_t last_cycle_ = UINT64_MAX - 1;
  uint64_t last_addr_ = 0;
  unsigned last_tags_ = 0;
  unsigned last_blocks_ = 0;
  bool last_short_ = false;
};

// Sample the use registers of a function against its live quotas
void check_use(Env& env, unsigned func, unsigned tag_quota, unsigned blk_quota, const char* when) {
  const uint32_t tags = env.reg_read(GFR_FN_TAGS_USED(func));
  const uint32_t blocks = env.reg_read(GFR_FN_BLKS_USED(func));
  if (tags > tag_quota) env.error("%s: FN_TAGS_USED(%u) reads %u over the tag quota %u", when, func, tags, tag_quota);
  if (blocks > blk_quota) env.error("%s: FN_BLKS_USED(%u) reads %u over the block quota %u", when, func, blocks, blk_quota);
}

// Let the held reads of a pair of streams go in turn, one a round or, with pairs set, two in every
// other round, and wait each time for the engine to take the room that the release frees
bool trickle(Env& env, QuotaJudge& judge, const std::vector<unsigned>& streams, unsigned rounds, unsigned func,
             unsigned tag_quota, unsigned blk_quota, bool pairs = false) {
  for (unsigned round = 0; round < rounds && !env.error_limit(); ++round) {
    const unsigned stream = streams[round % streams.size()];
    const unsigned other = streams[(round + 1) % streams.size()];
    if (pairs && round % 2 == 1) judge.let_go(other, 10);
    if (!judge.let_go(stream, 10) && !judge.let_go(other, 10)) {
      const uint32_t tags = env.reg_read(GFR_FN_TAGS_USED(func));
      const uint32_t blocks = env.reg_read(GFR_FN_BLKS_USED(func));
      const uint32_t first = GFR_ST_STATUS_BLKS_USED(env.reg_read(GFR_ST_STATUS(stream)));
      const uint32_t second = GFR_ST_STATUS_BLKS_USED(env.reg_read(GFR_ST_STATUS(other)));
      env.error("round %u: no held read of streams %u and %u left, with FN_TAGS_USED %u, FN_BLKS_USED %u and %u and %u "
                "blocks used by the streams, %zu and %zu descriptors waiting", round, stream, other, tags, blocks, first,
                second, env.producer.pending[stream].size(), env.producer.pending[other].size());
      judge.describe();
      for (unsigned s : streams) {
        const gfr_ref::DescEntry* head = env.ref.head(s);
        if (head == nullptr) continue;
        env.note("  stream %u head 0x%llx of %u bytes at beat %u of %u, %zu reads requested, %lld credits", s,
                 static_cast<unsigned long long>(head->desc.addr), head->desc.length, head->next_beat, head->beats,
                 head->reads.size(), static_cast<long long>(env.consumer.available(s)));
      }
      return false;
    }
    env.run(300 + env.range(0, 100));
    check_use(env, func, tag_quota, blk_quota, "while reads are held");
  }
  return env.ok();
}

}  // namespace

//
// DR-44: the controller holds its ready low for more than two timeouts with reads in the skid
//

bool test_skid_ready_low(Env& env) {
  env.completer.cfg.rcb = 64;
  env.completer.cfg.delay_min = 100;
  env.completer.cfg.delay_max = 400;
  env.controller.initial_limit = 64;
  env.watchdog = 4 * timeout_cycles() + 3 * static_cast<uint64_t>(QUARANTINE_US) * CFG.tags;
  if (!bring_up(env)) return false;
  if (!short_timeouts(env)) return false;

  // Half the streams abort on expiry, so an expiry in the skid would also halt a stream
  std::vector<unsigned> streams;
  for (unsigned s = 0; s < CFG.streams; s += std::max(1u, CFG.streams / 8)) streams.push_back(s);
  for (size_t i = 0; i < streams.size(); i += 2) {
    if (!set_policy(env, streams[i], GFR_POLICY_ABORT)) return false;
  }
  env.allow_reissue = false;
  PortLog log(env);
  uint64_t drop_addr = 0;
  bool drop_next = false;
  log.install([&](const Request& request, const gfr_ref::RequestView& view) {
    FaultPlan plan;
    if (drop_next && !view.reissue) {
      const auto place = std::find(streams.begin(), streams.end(), view.desc->desc.stream);
      if (place != streams.end() && (place - streams.begin()) % 2 == 1) {
        drop_next = false;
        drop_addr = request.addr;
        plan.drop = true;
      }
    }
    return plan;
  });
  Feeder feeder;
  feeder.streams = streams;
  feeder.length_min = 64;
  feeder.length_max = 2048;
  feeder.install(env);
  env.run(3000);

  const uint64_t hold = 2 * timeout_cycles() + static_cast<uint64_t>(QUARANTINE_US) * CFG.tags + 2000;
  for (unsigned round = 0; round < 3 && !env.error_limit(); ++round) {
    // Stop taking requests and let the skid fill
    env.controller.ready_prob = 0.0;
    if (!env.run_until([&env] { return env.top->rd_req_valid != 0; }, 5000, "a request in the skid")) return false;
    const unsigned tag = port_tag(env);
    const uint64_t taken = log.total();
    const uint32_t timeouts = env.counter(GFR_CNT_GLOBAL_BANK, GFR_EVT_READ_TIMEOUT);
    env.note("round %u: ready low from cycle %llu for %llu cycles with tag %u on the port", round,
             static_cast<unsigned long long>(env.cycle), static_cast<unsigned long long>(hold), tag);
    env.run(hold);

    // Nothing in the skid may have expired, and the request on the port is the same one
    if (!env.top->rd_req_valid || port_tag(env) != tag) {
      env.error("round %u: request tag %u left the port while ready was low", round, tag);
    }
    if (log.total() != taken) env.error("round %u: %llu requests taken with ready low", round,
                                       static_cast<unsigned long long>(log.total() - taken));
    const uint32_t timeouts_after = env.counter(GFR_CNT_GLOBAL_BANK, GFR_EVT_READ_TIMEOUT);
    if (timeouts_after != timeouts) {
      env.error("round %u: read_timeout rose by %u while every read was in the skid or done", round,
                timeouts_after - timeouts);
    }
    const uint32_t aborts = env.counter(GFR_CNT_GLOBAL_BANK, GFR_EVT_STREAM_ABORT);
    if (aborts != 0) env.error("round %u: stream_abort reads %u", round, aborts);

    // Take the skid's requests again; in the last round lose the first read taken, whose
    // deadline must count from its acceptance
    if (round == 2) {
      drop_next = true;
      env.allow_reissue = true;
    }
    env.controller.ready_prob = 0.8;
    env.run(3000);
  }
  if (drop_addr == 0) {
    env.error("no read of a reissuing stream was taken after the last stall");
    return false;
  }
  if (!env.poll_reg(GFR_CNT(GFR_CNT_GLOBAL_BANK, GFR_EVT_READ_REISSUED), [](uint32_t v) { return v > 0; },
                    3 * timeout_cycles() + 4000, "reissue of the lost read")) {
    return false;
  }
  env.note("read 0x%llx lost after the stall and reissued; expiry checked against its acceptance",
           static_cast<unsigned long long>(drop_addr));
  feeder.on = false;
  if (!finish_traffic(env, true)) return false;
  env.expect_counter(GFR_CNT_GLOBAL_BANK, GFR_EVT_READ_TIMEOUT, 1, "read_timeout");
  env.expect_counter(GFR_CNT_GLOBAL_BANK, GFR_EVT_STREAM_ABORT, 0, "stream_abort");
  return env.ok();
}

//
// DR-45: a function reset while a read of the function waits ahead of the skid
//

namespace {

void enable_all_of(Env& env, unsigned func) {
  env.enable_func(func, true);
  for (unsigned s : streams_of(env, func)) env.enable_stream(s, true);
}

// Queue one single-read descriptor on each of the first count streams of the list
void queue_single_reads(Env& env, const std::vector<unsigned>& streams, unsigned count) {
  for (unsigned i = 0; i < count; ++i) env.queue_desc(env.make_desc(streams[i % streams.size()], 256, 0));
}

// Reset the function while its read waits ahead of the skid, which the caller has blocked. The
// reset must end with the skid still blocked, because the read is only cancelled. Behind a full
// skid the read must have taken its tag and blocks. The specification does not say whether a read
// takes them while NP credit is at its limit, so there the test only reports what it sees.
bool reset_waiting_read(Env& env, PortLog& log, unsigned func, bool must_hold) {
  const std::vector<unsigned> own = streams_of(env, func);
  const uint64_t before = log.count(func);
  env.queue_desc(env.make_desc(own[0], 700, 0x10));
  uint32_t tags = 0;
  if (must_hold) {
    if (!env.poll_reg(GFR_FN_TAGS_USED(func), [](uint32_t v) { return v > 0; }, 3000,
                      "a tag taken by the read waiting ahead of the skid", &tags)) {
      return false;
    }
  } else {
    env.run(1000);
    tags = env.reg_read(GFR_FN_TAGS_USED(func));
  }
  const uint32_t blocks = env.reg_read(GFR_FN_BLKS_USED(func));
  if (tags > 0 && blocks == 0) env.error("function %u holds a tag but no blocks ahead of the skid", func);
  if (log.count(func) != before) env.error("a read of function %u was taken while the skid was blocked", func);
  env.note("function %u holds %u tags and %u blocks ahead of the skid at cycle %llu", func, tags, blocks,
           static_cast<unsigned long long>(env.cycle));
  env.run(200);

  env.reset_write(func);
  if (!env.wait_reset_done(func, 3000)) return false;
  const uint32_t tags_after = env.reg_read(GFR_FN_TAGS_USED(func));
  const uint32_t blocks_after = env.reg_read(GFR_FN_BLKS_USED(func));
  if (tags_after != 0 || blocks_after != 0) {
    env.error("function %u holds %u tags and %u blocks after its reset", func, tags_after, blocks_after);
  }
  return env.ok();
}

// No read of the function may follow its reset
void check_none_after(Env& env, PortLog& log, unsigned func, uint64_t before) {
  if (log.count(func) != before) {
    env.error("%llu read(s) of function %u taken after the reset cancelled them",
              static_cast<unsigned long long>(log.count(func) - before), func);
  }
}

}  // namespace

bool test_skid_reset(Env& env) {
  const unsigned func = 1;
  env.completer.cfg.delay_min = 100;
  env.completer.cfg.delay_max = 400;
  env.controller.initial_limit = 64;
  if (!bring_up(env)) return false;
  PortLog log(env);
  log.install();
  const std::vector<unsigned> others = streams_not_of(env, func);
  Feeder feeder;
  feeder.streams = others;
  feeder.install(env);

  for (unsigned round = 0; round < 3 && !env.error_limit(); ++round) {
    env.run(3000);
    feeder.on = false;
    if (!env.run_until([&env] { return env.idle(); }, 200000, "the other streams idle")) return false;

    // Fill the skid with two other functions' reads
    env.controller.ready_prob = 0.0;
    queue_single_reads(env, others, REQ_SKID_DEPTH);
    if (!env.run_until([&env] { return env.top->rd_req_valid != 0; }, 2000, "a read in the skid")) return false;
    env.run(100);
    if (port_func(env) == func) env.error("round %u: a read of function %u is on the port", round, func);
    const uint64_t before = log.count(func);
    const uint64_t total = log.total();
    if (!reset_waiting_read(env, log, func, true)) return false;

    // The skid gives up only the two reads it held
    env.controller.ready_prob = 0.8;
    env.run(2000);
    check_none_after(env, log, func, before);
    if (log.total() != total + REQ_SKID_DEPTH) {
      env.error("round %u: %llu reads taken after the skid was opened, expected the %u it held", round,
                static_cast<unsigned long long>(log.total() - total), REQ_SKID_DEPTH);
    }
    enable_all_of(env, func);
    for (unsigned s : streams_of(env, func)) env.queue_desc(env.make_desc(s, static_cast<uint32_t>(env.range(100, 3000)), 0x21));
    feeder.on = true;
  }
  feeder.on = false;
  return finish_traffic(env, false);
}

bool test_skid_reset_np(Env& env) {
  const unsigned func = 1;
  env.completer.cfg.delay_min = 100;
  env.completer.cfg.delay_max = 400;
  env.controller.initial_limit = 16;
  if (!bring_up(env)) return false;
  PortLog log(env);
  log.install();
  const std::vector<unsigned> others = streams_not_of(env, func);
  Feeder feeder;
  feeder.streams = others;
  feeder.install(env);

  for (unsigned round = 0; round < 3 && !env.error_limit(); ++round) {
    env.run(3000);
    feeder.on = false;
    if (!env.run_until([&env] { return env.idle() && env.completer.idle(); }, 200000, "the other streams idle")) return false;

    // Use up every credit with other functions' reads
    env.controller.hold_limit = true;
    queue_single_reads(env, others, env.controller.window());
    if (!env.run_until([&env] { return env.controller.window() == 0 && !env.top->rd_req_valid; }, 5000,
                       "the NP credit used up")) {
      env.error("round %u: NP window stays at %u with the limit held", round, env.controller.window());
      return false;
    }
    env.run(100);
    const uint64_t before = log.count(func);
    if (!reset_waiting_read(env, log, func, false)) return false;

    // The cancelled read was never charged, so one more credit lets exactly one other read out
    const uint64_t total = log.total();
    queue_single_reads(env, others, 2);
    env.run(500);
    env.controller.give_now(1);
    env.run(1000);
    check_none_after(env, log, func, before);
    if (log.total() != total + 1) {
      env.error("round %u: %llu reads taken for one credit given after the reset", round,
                static_cast<unsigned long long>(log.total() - total));
    }
    env.controller.hold_limit = false;
    env.run(1000);
    check_none_after(env, log, func, before);
    enable_all_of(env, func);
    for (unsigned s : streams_of(env, func)) env.queue_desc(env.make_desc(s, static_cast<uint32_t>(env.range(100, 3000)), 0x21));
    feeder.on = true;
  }
  feeder.on = false;
  return finish_traffic(env, false);
}

//
// DR-46: two streams of one function at one below its quota
//

bool test_skid_quota_pair(Env& env) {
  const unsigned func = 1;
  const std::vector<unsigned> pair = {func, func + CFG.funcs};
  env.completer.cfg.rcb = 64;
  env.controller.initial_limit = 128;
  env.controller.credit_at_forward = true;
  env.controller.ready_prob = 1.0;
  env.consumer.window.assign(TDEST_STREAMS, 1024);
  if (!bring_up(env)) return false;
  Feeder feeder;
  feeder.streams = background(env, func);
  feeder.install(env);
  QuotaJudge judge(env, func);
  PortLog log(env);
  log.install([&judge](const Request& request, const gfr_ref::RequestView& view) { return judge.plan(request, view); });

  // Tag quota, with one-block reads of 128 bytes
  const unsigned tag_quota = 6;
  if (!env.set_mrrs(func, GFR_MRRS_128)) return false;
  if (!commit_value(env, func, GFR_FN_SH_TAG_QUOTA(func), GFR_FN_LIVE_TAG_QUOTA(func), tag_quota)) return false;
  judge.set_quotas(tag_quota, CFG.blocks());
  judge.set_mrrs(128);
  for (unsigned s : pair) {
    for (unsigned i = 0; i < 2; ++i) env.queue_desc(env.make_desc(s, 4096, 0));
  }
  if (!env.run_until([&judge] { return judge.held() >= tag_quota; }, 5000, "the function's tags all held")) return false;
  env.run(500);
  if (judge.held() != tag_quota) env.error("%zu reads of function %u held with tag quota %u", judge.held(), func, tag_quota);
  if (!trickle(env, judge, pair, 40, func, tag_quota, CFG.blocks())) return false;
  judge.holding = false;
  judge.let_all_go();
  env.note("tag quota: %llu reads judged, %llu with the function one tag under its quota, %llu taken the cycle after "
           "another of the function",
           static_cast<unsigned long long>(judge.judged), static_cast<unsigned long long>(judge.at_tag_edge),
           static_cast<unsigned long long>(judge.back_to_back));
  if (judge.at_tag_edge < 20) env.error("only %llu reads judged one tag under the quota", static_cast<unsigned long long>(judge.at_tag_edge));
  if (!env.run_until([&env, &pair] { return env.ref.head(pair[0]) == nullptr && env.ref.head(pair[1]) == nullptr; }, 200000,
                     "the pair's descriptors done")) {
    return false;
  }

  // Block quota, with reads of 512 bytes, room for about four
  const unsigned per_read = least_blocks(0, 512);
  const unsigned blk_quota = 4 * per_read + per_read / 2 + 1;
  if (!env.set_mrrs(func, GFR_MRRS_512)) return false;
  if (!commit_value(env, func, GFR_FN_SH_TAG_QUOTA(func), GFR_FN_LIVE_TAG_QUOTA(func), CFG.tags)) return false;
  if (!commit_value(env, func, GFR_FN_SH_BLK_QUOTA(func), GFR_FN_LIVE_BLK_QUOTA(func), blk_quota)) return false;
  judge.set_quotas(CFG.tags, blk_quota);
  judge.set_mrrs(512);
  judge.judged = 0;
  judge.back_to_back = 0;
  judge.holding = true;
  for (unsigned s : pair) {
    for (unsigned i = 0; i < 3; ++i) env.queue_desc(env.make_desc(s, 8192, 0));
  }
  if (!env.run_until([&judge] { return judge.held() >= 3; }, 5000, "the function's blocks in use")) return false;
  env.run(500);
  if (!trickle(env, judge, pair, 40, func, CFG.tags, blk_quota, true)) return false;
  judge.holding = false;
  judge.let_all_go();
  env.note("block quota %u: %llu reads judged, %llu with room for exactly one more read, %llu taken the cycle after "
           "another of the function",
           blk_quota, static_cast<unsigned long long>(judge.judged), static_cast<unsigned long long>(judge.at_block_edge),
           static_cast<unsigned long long>(judge.back_to_back));
  if (judge.judged < 30) env.error("only %llu reads judged at the block quota", static_cast<unsigned long long>(judge.judged));
  feeder.on = false;
  return finish_traffic(env, true);
}

//
// Quotas and limits lowered while prefetched entries sit at the splitter
//

bool test_skid_quota_lower(Env& env) {
  const unsigned func = 1;
  const std::vector<unsigned> pair = {func, func + CFG.funcs};
  env.completer.cfg.rcb = 64;
  env.controller.initial_limit = 128;
  env.controller.credit_at_forward = true;
  env.controller.ready_prob = 1.0;
  env.consumer.window.assign(TDEST_STREAMS, 1024);
  if (!bring_up(env)) return false;
  Feeder feeder;
  feeder.streams = background(env, func);
  feeder.install(env);
  QuotaJudge judge(env, func);
  PortLog log(env);
  log.install([&judge](const Request& request, const gfr_ref::RequestView& view) { return judge.plan(request, view); });
  if (!env.set_mrrs(func, GFR_MRRS_256)) return false;
  judge.set_mrrs(256);
  const unsigned start_tags = 16;
  const unsigned start_blocks = 32;
  env.reg_write(GFR_FN_SH_TAG_QUOTA(func), start_tags);
  if (!commit_value(env, func, GFR_FN_SH_BLK_QUOTA(func), GFR_FN_LIVE_BLK_QUOTA(func), start_blocks)) return false;
  judge.set_quotas(start_tags, start_blocks);
  for (unsigned s : pair) {
    for (unsigned i = 0; i < 4; ++i) env.queue_desc(env.make_desc(s, 8192, static_cast<unsigned>(env.range(0, 255))));
  }

  // Each round lowers the quotas and limits below the use the held reads make
  const unsigned most = least_blocks(0, 256) + 1;
  for (unsigned round = 0; round < 4 && !env.error_limit(); ++round) {
    if (!env.run_until([&judge] { return judge.held() >= 8; }, 20000, "reads of the function held")) return false;
    env.run(200);

    // The use registers count the held reads and none of the entries prefetched at the splitter,
    // once every read that has started has reached the port
    uint32_t tags_used = env.reg_read(GFR_FN_TAGS_USED(func));
    for (unsigned i = 0; i < 20 && tags_used > judge.held(); ++i) {
      env.run(100);
      tags_used = env.reg_read(GFR_FN_TAGS_USED(func));
    }
    const unsigned use = static_cast<unsigned>(judge.held());
    const uint32_t blocks_used = env.reg_read(GFR_FN_BLKS_USED(func));
    if (tags_used != use) env.error("round %u: FN_TAGS_USED(%u) reads %u with %u reads held", round, func, tags_used, use);
    if (blocks_used < use * least_blocks(0, 256) || blocks_used > use * most) {
      env.error("round %u: FN_BLKS_USED(%u) reads %u with %u reads of %u to %u blocks held", round, func, blocks_used, use,
                least_blocks(0, 256), most);
    }

    // Lower every quota and limit under the held use
    const unsigned tag_quota = std::max(1u, use / 2 + round % 2);
    const unsigned blk_quota = std::max(most, use * least_blocks(0, 256) / 2);
    const unsigned limit = std::max(most, blk_quota / 2 + 1);
    env.reg_write(GFR_FN_SH_TAG_QUOTA(func), tag_quota);
    env.reg_write(GFR_FN_SH_BLK_QUOTA(func), blk_quota);
    for (unsigned s : pair) env.reg_write(GFR_ST_SH_LIMIT(s), limit);
    judge.settle_from(UINT64_MAX);
    if (!env.commit_func(func)) return false;
    judge.set_quotas(tag_quota, blk_quota);
    for (unsigned s : pair) judge.set_limit(s, limit);
    judge.settle_from(env.cycle + 64);
    const uint32_t live_tags = env.reg_read(GFR_FN_LIVE_TAG_QUOTA(func));
    const uint32_t live_blocks = env.reg_read(GFR_FN_LIVE_BLK_QUOTA(func));
    if (live_tags != tag_quota || live_blocks != blk_quota) {
      env.error("round %u: live quotas %u and %u after committing %u and %u", round, live_tags, live_blocks, tag_quota,
                blk_quota);
    }
    env.note("round %u: %u reads held, quotas lowered to %u tags and %u blocks, stream limit %u", round, use, tag_quota,
             blk_quota, limit);

    // Nothing new may be taken until the use falls under the new values
    const uint64_t taken = log.count(func);
    env.run(1000);
    if (log.count(func) != taken) {
      env.error("round %u: %llu read(s) of function %u taken with every quota under the held use", round,
                static_cast<unsigned long long>(log.count(func) - taken), func);
    }

    // Let the held reads go one at a time; every read taken meanwhile is judged exactly
    for (unsigned i = 0; i < use + 6 && !env.error_limit(); ++i) {
      if (!judge.let_go(pair[i % 2], 10) && !judge.let_go(pair[(i + 1) % 2], 10)) break;
      env.run(250);
    }

    // Raise them again for the next round
    for (unsigned s : pair) env.reg_write(GFR_ST_SH_LIMIT(s), CFG.blocks());
    env.reg_write(GFR_FN_SH_TAG_QUOTA(func), start_tags);
    env.reg_write(GFR_FN_SH_BLK_QUOTA(func), start_blocks);

    // A raise is judged throughout, because reads cut under the lower values also meet the new ones
    judge.set_quotas(start_tags, start_blocks);
    for (unsigned s : pair) judge.set_limit(s, CFG.blocks());
    judge.settle_from(0);
    if (!env.commit_func(func)) return false;
    for (unsigned s : pair) env.queue_desc(env.make_desc(s, 8192, static_cast<unsigned>(env.range(0, 255))));
  }
  judge.holding = false;
  judge.let_all_go();
  env.note("%llu reads judged, %llu taken the cycle after another of the function",
           static_cast<unsigned long long>(judge.judged), static_cast<unsigned long long>(judge.back_to_back));
  if (judge.judged < 20) env.error("only %llu reads judged against lowered quotas", static_cast<unsigned long long>(judge.judged));
  if (!env.run_until([&env, &judge] {
        return env.ref.head(func) == nullptr && env.ref.head(func + CFG.funcs) == nullptr;
      }, 400000, "the pair's descriptors done")) {
    return false;
  }
  feeder.on = false;
  return finish_traffic(env, true);
}

//
// A function reset and a stream abort while a read of the function waits in the skid
//

bool test_skid_abort(Env& env) {
  const unsigned func = 1;
  const unsigned stream = func;
  env.completer.cfg.rcb = 64;
  env.completer.cfg.delay_min = 100;
  env.completer.cfg.delay_max = 300;
  env.controller.initial_limit = 64;
  env.consumer.window.assign(TDEST_STREAMS, 512);
  if (!bring_up(env)) return false;
  if (!short_timeouts(env)) return false;
  if (!set_policy(env, stream, GFR_POLICY_ABORT)) return false;
  if (!env.set_mrrs(func, GFR_MRRS_512)) return false;
  Feeder feeder;
  feeder.streams = streams_not_of(env, func);
  feeder.length_max = 2048;
  feeder.install(env);

  // Lose the first read of the stream, and hold the port on the second. A read taken after its
  // descriptor has ended never reaches the completer's policy, so the port is watched for it.
  uint64_t lost = 0;
  int watch_tag = -1;
  uint64_t watch_taken = 0;
  PortLog log(env);
  log.install([&](const Request& request, const gfr_ref::RequestView& view) {
    FaultPlan plan;
    if (request.func != func || view.reissue) return plan;
    if (lost == 0) {
      lost = request.addr;
      plan.drop = true;
      env.controller.refuse_func = static_cast<int>(func);
    }
    return plan;
  });
  env.on_observe = [&] {
    if (watch_tag >= 0 && watch_taken == 0 && env.top->rd_req_valid && env.top->rd_req_ready &&
        port_tag(env) == static_cast<unsigned>(watch_tag)) {
      watch_taken = env.cycle;
    }
  };
  env.allow_abort(stream);
  env.allow_reissue = false;
  env.run(1000);
  env.queue_desc(env.make_desc(stream, 1024, 0));
  if (!env.run_until([&] { return lost != 0 && env.top->rd_req_valid && port_func(env) == func; }, 5000,
                     "the stream's second read in the skid")) {
    return false;
  }
  const unsigned skid_tag = port_tag(env);
  watch_tag = static_cast<int>(skid_tag);
  const uint32_t late_before = env.counter(func, GFR_EVT_CPL_LATE);
  const uint32_t accepted_before = env.counter(func, GFR_EVT_CPL_ACCEPTED);
  if (!env.poll_reg(GFR_ST_STATUS(stream), [](uint32_t v) { return (v & GFR_ST_STATUS_HALTED) != 0; },
                    3 * timeout_cycles() + 3000, "halt of the stream")) {
    return false;
  }
  if (!env.top->rd_req_valid || port_tag(env) != skid_tag) env.error("the read in the skid left before the abort");
  env.note("stream %u halted with tag %u in the skid at cycle %llu", stream, skid_tag, static_cast<unsigned long long>(env.cycle));

  // Hold it past two more timeouts; it must not expire there
  env.run(2 * timeout_cycles());
  env.controller.refuse_func = -1;
  if (!env.run_until([&watch_taken] { return watch_taken != 0; }, 2000, "the read in the skid taken")) return false;
  const unsigned pieces = 512 / 64;
  env.poll_reg(GFR_CNT(func, GFR_EVT_CPL_LATE), [late_before, pieces](uint32_t v) { return v - late_before >= pieces; }, 20000,
               "late completions of the read from the skid");
  env.run(200);
  const uint32_t late = env.counter(func, GFR_EVT_CPL_LATE) - late_before;
  const uint32_t accepted = env.counter(func, GFR_EVT_CPL_ACCEPTED) - accepted_before;
  if (late != pieces || accepted != 0) {
    env.error("the aborted stream's read from the skid counted %u late and %u accepted, expected %u late", late, accepted,
              pieces);
  }
  env.expect_counter(func, GFR_EVT_READ_TIMEOUT, 1, "read_timeout of the function");
  env.expect_counter(func, GFR_EVT_STREAM_ABORT, 1, "stream_abort of the function");
  env.note("tag %u taken from the skid at cycle %llu after the abort", skid_tag,
           static_cast<unsigned long long>(watch_taken));

  // Clear the halt once the old descriptor has left
  if (!env.run_until([&env, stream] { return env.ref.head(stream) == nullptr; }, 20000, "the aborted descriptor out")) {
    return false;
  }
  env.reg_write(GFR_ST_CTRL(stream), GFR_ST_CTRL_ENABLE | GFR_ST_CTRL_HALT_CLEAR);
  if (!env.poll_reg(GFR_ST_STATUS(stream), [](uint32_t v) { return (v & GFR_ST_STATUS_HALTED) == 0; }, 2000,
                    "halt clear")) {
    return false;
  }
  env.allow_abort(stream, false);

  // Now a function reset with a read of the function held in the skid
  log.install();
  env.controller.refuse_func = static_cast<int>(func);
  env.queue_desc(env.make_desc(stream, 512, 0));
  if (!env.run_until([&env] { return env.top->rd_req_valid && port_func(env) == func; }, 5000, "a read of the function in the skid")) {
    return false;
  }
  const unsigned reset_tag = port_tag(env);
  watch_tag = static_cast<int>(reset_tag);
  watch_taken = 0;
  const uint32_t late_reset = env.counter(func, GFR_EVT_CPL_LATE);
  env.reset_write(func);
  if (!env.wait_reset_done(func, 3000)) return false;
  if (!env.top->rd_req_valid || port_tag(env) != reset_tag) env.error("the read in the skid left before the reset ended");
  const uint32_t tags = env.reg_read(GFR_FN_TAGS_USED(func));
  if (tags != 0) env.error("FN_TAGS_USED(%u) reads %u after the reset with tag %u in the skid", func, tags, reset_tag);
  env.run(2 * timeout_cycles());
  env.controller.refuse_func = -1;
  if (!env.run_until([&watch_taken] { return watch_taken != 0; }, 2000, "the read in the skid taken after the reset")) {
    return false;
  }
  env.poll_reg(GFR_CNT(func, GFR_EVT_CPL_LATE), [late_reset, pieces](uint32_t v) { return v - late_reset >= pieces; }, 20000,
               "late completions of the reset function's read from the skid");
  env.run(200);
  const uint32_t late_after = env.counter(func, GFR_EVT_CPL_LATE) - late_reset;
  if (late_after != pieces) env.error("the reset function's read from the skid counted %u late, expected %u", late_after, pieces);

  // The tag comes back only after its quarantine, and the function works again
  env.on_observe = nullptr;
  enable_all_of(env, func);
  env.queue_desc(env.make_desc(stream, 3000, 0x13));
  feeder.on = false;
  return finish_traffic(env, false);
}

//
// The NP limit reached with the skid full
//

bool test_skid_np_full(Env& env) {
  env.completer.cfg.delay_min = 100;
  env.completer.cfg.delay_max = 300;
  env.controller.initial_limit = 8;
  env.controller.hold_limit = true;
  if (!bring_up(env)) return false;
  PortLog log(env);
  log.install();
  Feeder feeder;
  for (unsigned s = 0; s < CFG.streams; ++s) feeder.streams.push_back(s);
  feeder.length_min = 64;
  feeder.length_max = 1024;
  feeder.install(env);
  if (!env.run_until([&env] { return env.controller.window() == 0 && !env.top->rd_req_valid; }, 5000,
                     "the first credits used")) {
    return false;
  }

  unsigned full_rounds = 0;
  for (unsigned round = 0; round < 24 && !env.error_limit(); ++round) {
    // Block the port and give one to four credits, so the skid fills against them
    env.controller.ready_prob = 0.0;
    const unsigned credits = 1 + round % 4;
    const uint64_t total = log.total();
    env.controller.give_now(credits);
    env.run(300);
    if (!env.top->rd_req_valid) env.error("round %u: no request presented after %u credits", round, credits);
    if (credits == REQ_SKID_DEPTH) full_rounds++;

    // Every credit is used and no request passes the limit
    env.controller.ready_prob = 1.0;
    if (!env.run_until([&env] { return env.controller.window() == 0; }, 2000, "the NP window used up")) {
      env.error("round %u: NP window stays at %u with reads waiting", round, env.controller.window());
      return false;
    }
    env.run(300);
    if (log.total() != total + credits) {
      env.error("round %u: %llu requests taken for %u credits", round, static_cast<unsigned long long>(log.total() - total),
                credits);
    }
    if (env.top->rd_req_valid) env.error("round %u: request presented with the NP window closed", round);
  }
  env.note("%llu requests taken, %u rounds with the limit reached and the skid full",
           static_cast<unsigned long long>(log.total()), full_rounds);
  env.controller.hold_limit = false;
  env.controller.ready_prob = 0.8;
  feeder.on = false;
  return finish_traffic(env, true);
}

}  // namespace tb
