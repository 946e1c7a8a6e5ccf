// Reserved space and bank bound tests

#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <functional>
#include <map>
#include <memory>
#include <set>
#include <vector>

#include "gfr_regs.h"
#include "tb_env.h"

namespace tb {

namespace {

using gfr_ref::u128;

// Timing as in the other random tests: one microsecond is 575 cycles
constexpr unsigned TICK = 575;
constexpr unsigned TIMEOUT_US = 10;
constexpr unsigned QUARANTINE_US = 20;
constexpr uint64_t TIMEOUT_CYCLES = static_cast<uint64_t>(TIMEOUT_US) * TICK;

// A function's use must fall under a lowered quota within this many cycles of the commit. A read
// delayed past its expiry holds its blocks through the timeout, the reissue and its round trip.
constexpr uint64_t FALL_LIMIT = 8 * TIMEOUT_CYCLES;

// A reissue must follow its dropped or delayed first issue within the timeout, the two ticks an
// expiry may be late, one more tick and the wait for NP credit and the port. Reissues are not held
// by the quotas, so the bound holds while the function is over them.
constexpr uint64_t REISSUE_BOUND = TIMEOUT_CYCLES + 3 * TICK + 2000;

std::vector<unsigned> streams_of(const Env& env, unsigned func) {
  std::vector<unsigned> streams;
  for (unsigned s = 0; s < CFG.streams; ++s) {
    if (env.ref.stream_func(s) == func) streams.push_back(s);
  }
  return streams;
}

// Blocks of an aligned read of MRRS bytes
unsigned read_blocks(unsigned mrrs) { return std::max(1u, mrrs / CFG.block_bytes); }

// Most blocks one read of MRRS bytes can take, from a start beat anywhere in its first block
unsigned one_read_blocks(unsigned mrrs) { return mrrs / CFG.block_bytes + 1; }

// Host beats a read touches
uint64_t host_beats(uint64_t addr, uint32_t length) { return (addr + length - 1) / CFG.data_bytes - addr / CFG.data_bytes + 1; }

// Fewest and most blocks the engine can give a read, as it may start the read at any beat of its
// first block
unsigned least_blocks(uint64_t addr, uint32_t length) {
  const uint64_t per_block = CFG.block_bytes / CFG.data_bytes;
  return static_cast<unsigned>((host_beats(addr, length) + per_block - 1) / per_block);
}

unsigned most_blocks(uint64_t addr, uint32_t length) {
  const uint64_t per_block = CFG.block_bytes / CFG.data_bytes;
  return static_cast<unsigned>((host_beats(addr, length) + 2 * per_block - 2) / per_block);
}

// Random length with a long tail, at any alignment
uint32_t reserve_length(Env& env) {
  const double pick = env.uniform();
  if (pick < 0.6) return static_cast<uint32_t>(env.range(1, 600));
  if (pick < 0.95) return static_cast<uint32_t>(env.range(600, 8192));
  return static_cast<uint32_t>(env.range(8192, 32768));
}

// Settings committed for one function and its streams
struct Settings {
  unsigned tag_quota = 0;
  unsigned blk_quota = 0;
  unsigned mrrs_code = 0;
  std::vector<unsigned> limits;
};

// One register that shows the use of a function or stream, with the quota or limit it is held to.
// A read is issued only if the blocks held and reserved plus its own fit the quota, and a lowered
// quota blocks new reads until the use falls below it. Once a sample has shown the use at or
// under the quota, neither count may pass it again, except that a function or stream holding no
// blocks may take one read larger than its quota or limit and then holds that read alone. A
// sample above a block quota must therefore show the blocks of one read, no more than one read
// at the MRRS can take, with no second read of the function or stream sure to hold blocks. A read
// between its expiry and its reissue's tag take still counts against the tag quota but not in
// FN_TAGS_USED, so a tag sample shows the fall only with such reads added.
enum GaugeKind : unsigned { GAUGE_TAGS, GAUGE_BLOCKS, GAUGE_STREAM };

// Fewest and most blocks of a read sure to hold blocks through a sample
struct Holder {
  uint64_t addr = 0;
  unsigned least = 0;
  unsigned most = 0;
};

struct Gauge {
  const char* what = "";
  unsigned kind = GAUGE_TAGS;
  unsigned index = 0;
  unsigned func = 0;
  uint32_t addr = 0;
  bool stream = false;
  unsigned limit = 0;
  unsigned one_read = 0;
  bool known = false;
  uint64_t epoch = 0;
  uint64_t since = 0;
  bool under = false;
  bool stuck_reported = false;
  bool reached = false;
};

class UseWatch {
 public:
  explicit UseWatch(Env& env) : env_(env) {}

  void add(unsigned kind, unsigned index, unsigned func) {
    Gauge gauge;
    gauge.kind = kind;
    gauge.what = kind == GAUGE_TAGS ? "tags" : "blocks";
    gauge.index = index;
    gauge.func = func;
    gauge.stream = kind == GAUGE_STREAM;
    gauge.addr = kind == GAUGE_TAGS ? GFR_FN_TAGS_USED(func) : kind == GAUGE_BLOCKS ? GFR_FN_BLKS_USED(func) : GFR_ST_STATUS(index);
    gauges_.push_back(gauge);
  }

  // Stop judging a function's gauges while its commit runs
  void suspend(unsigned func) {
    for (Gauge& gauge : gauges_) {
      if (gauge.func != func) continue;
      gauge.known = false;
      gauge.epoch++;
    }
  }

  // Judge the gauge from here on against the committed value, with the most blocks one read can take
  void arm(unsigned kind, unsigned index, unsigned limit, unsigned one_read) {
    for (Gauge& gauge : gauges_) {
      if (gauge.kind != kind || gauge.index != index) continue;
      gauge.limit = limit;
      gauge.one_read = one_read;
      gauge.known = true;
      gauge.epoch++;
      gauge.since = env_.cycle;
      gauge.under = false;
      gauge.stuck_reported = false;
      gauge.reached = false;
    }
  }

  // Whether no sample has yet shown the function's tags at or under the committed quota
  bool tags_over(unsigned func) const {
    for (const Gauge& gauge : gauges_) {
      if (gauge.kind == GAUGE_TAGS && gauge.func == func) return gauge.known && !gauge.under;
    }
    return false;
  }

  // Called in every cycle: take the answer of the last sample and start the next one
  void tick() {
    if (op_ && op_->done) {
      judge(gauges_[op_gauge_], op_->data);
      op_.reset();
    }
    if (op_ || gauges_.empty()) return;
    for (size_t i = 0; i < gauges_.size(); ++i) {
      next_ = (next_ + 1) % gauges_.size();
      if (!gauges_[next_].known) continue;
      op_gauge_ = next_;
      op_epoch_ = gauges_[next_].epoch;
      op_start_ = env_.cycle;
      op_ = env_.regs.start(false, gauges_[next_].addr, 0);
      return;
    }
  }

  // Report any gauge whose use has not fallen under its quota in time
  void check_stuck() {
    for (Gauge& gauge : gauges_) {
      if (!gauge.known || gauge.under || gauge.stuck_reported || env_.cycle - gauge.since <= FALL_LIMIT) continue;
      env_.error("%s of %s %u still over its committed value %u %llu cycles after the commit", gauge.what,
                 gauge.stream ? "stream" : "function", gauge.index, gauge.limit,
                 static_cast<unsigned long long>(env_.cycle - gauge.since));
      gauge.stuck_reported = true;
    }
  }

  const std::vector<Gauge>& gauges() const { return gauges_; }

  // Reads of a function that may have expired and wait for their reissue
  std::function<unsigned(unsigned)> awaiting;

  // Reads of the gauge's function or stream issued before a cycle and sure to hold their blocks
  // until now
  std::function<std::vector<Holder>(const Gauge&, uint64_t)> holders;

  uint64_t samples = 0;
  uint64_t judged = 0;
  uint64_t falls = 0;
  uint64_t worst_fall = 0;
  uint64_t over_samples = 0;
  unsigned over_most = 0;
  uint64_t over_held = 0;

  // Commits after which the use came back up to the committed value, per gauge kind
  unsigned reached[3] = {};

 private:
  void judge(Gauge& gauge, uint32_t data) {
    if (gauge.epoch != op_epoch_ || !gauge.known) return;
    samples++;
    const unsigned use = gauge.stream ? GFR_ST_STATUS_BLKS_USED(data) : data;
    if (!gauge.under) {
      const unsigned hidden = gauge.kind == GAUGE_TAGS && awaiting ? awaiting(gauge.func) : 0;
      if (use + hidden > gauge.limit) return;
      gauge.under = true;
      falls++;
      worst_fall = std::max(worst_fall, env_.cycle - gauge.since);
      return;
    }
    judged++;
    if (use >= gauge.limit && !gauge.reached) {
      gauge.reached = true;
      reached[gauge.kind]++;
    }
    if (use <= gauge.limit) return;
    const char* owner = gauge.stream ? "stream" : "function";
    if (gauge.kind == GAUGE_TAGS) {
      env_.error("tags of function %u read %u after falling under the committed quota %u", gauge.index, use, gauge.limit);
      return;
    }
    over_samples++;
    over_most = std::max(over_most, use - gauge.limit);

    // Only one read larger than the quota or limit may hold blocks now
    if (use > gauge.one_read) {
      env_.error("blocks of %s %u read %u after falling under the committed value %u, more than the %u blocks of one read",
                 owner, gauge.index, use, gauge.limit, gauge.one_read);
      return;
    }
    const std::vector<Holder> held = holders ? holders(gauge, op_start_) : std::vector<Holder>();
    if (!held.empty()) over_held++;
    if (held.size() > 1) {
      env_.error("blocks of %s %u read %u above the committed value %u while %zu of its reads hold blocks (0x%llx and "
                 "0x%llx)", owner, gauge.index, use, gauge.limit, held.size(),
                 static_cast<unsigned long long>(held[0].addr), static_cast<unsigned long long>(held[1].addr));
    } else if (held.size() == 1 && held[0].most <= gauge.limit) {
      env_.error("blocks of %s %u read %u above the committed value %u, although its one read sure to hold blocks "
                 "(0x%llx) takes at most %u", owner, gauge.index, use, gauge.limit,
                 static_cast<unsigned long long>(held[0].addr), held[0].most);
    } else if (held.size() == 1 && (use < held[0].least || use > held[0].most)) {
      env_.error("blocks of %s %u read %u above the committed value %u, while its one read holding blocks (0x%llx) "
                 "takes %u to %u", owner, gauge.index, use, gauge.limit,
                 static_cast<unsigned long long>(held[0].addr), held[0].least, held[0].most);
    }
  }

  Env& env_;
  std::vector<Gauge> gauges_;
  std::shared_ptr<RegDriver::Op> op_;
  size_t op_gauge_ = 0;
  uint64_t op_epoch_ = 0;
  uint64_t op_start_ = 0;
  size_t next_ = 0;
};

// Kinds of live change
enum ChangeKind : unsigned { CHANGE_SHRINK, CHANGE_SMALLEST, CHANGE_RAISE, CHANGE_RANDOM, CHANGE_KINDS };

const char* const CHANGE_NAMES[CHANGE_KINDS] = {"shrink below use", "smallest values", "raise", "random"};

class ReserveTest {
 public:
  explicit ReserveTest(Env& env)
      : env_(env),
        watch_(env),
        policy_(CFG.streams, GFR_POLICY_REISSUE),
        feed_(CFG.streams, true),
        armed_(CFG.streams, 0),
        halt_(CFG.streams, HALT_NONE),
        halted_at_(CFG.streams, 0),
        dropped_at_(CFG.streams, 0),
        mrrs_(CFG.funcs, 512),
        mrrs_old_(CFG.funcs, 0),
        held_(CFG.funcs),
        tag_live_(CFG.funcs, CFG.tags),
        blk_live_(CFG.funcs, CFG.blocks()),
        limit_live_(CFG.streams, CFG.blocks()),
        settled_(CFG.funcs, 0) {
    watch_.awaiting = [this](unsigned func) { return awaiting_reissue(func); };
    watch_.holders = [this](const Gauge& gauge, uint64_t before) { return holders(gauge, before); };
  }

  bool run() {
    const uint64_t traffic_cycles = CFG.build == 0 ? 90000 : 150000;
    if (!bring_up()) return false;
    env_.completer.policy = [this](const Request& request, const gfr_ref::RequestView& view) {
      return plan(request, view);
    };
    env_.on_tick = [this] {
      watch_.tick();
      feed_tick();
    };
    env_.note("traffic for %llu cycles on %u streams, functions %u to %u change their quotas, limits and MRRS",
              static_cast<unsigned long long>(traffic_cycles), CFG.streams, watched_.front(), watched_.back());

    // Traffic with live changes and expiries
    const uint64_t end = env_.cycle + traffic_cycles;
    uint64_t next_change = env_.cycle + env_.range(2000, 4000);
    uint64_t next_report = env_.cycle + 20000;
    while (env_.cycle < end && !env_.error_limit()) {
      env_.run(env_.range(800, 2000));
      follow_halts();
      watch_.check_stuck();
      if (env_.cycle >= next_change) {
        if (!change()) break;
        next_change = env_.cycle + env_.range(3000, 7000);
      }
      if (env_.uniform() < 0.35) arm_expiry();
      if (env_.cycle >= next_report) {
        next_report += 20000;
        env_.note("cycle %llu: %u commits, %llu use samples judged, %llu reissues, %u aborts, %llu descriptors done",
                  static_cast<unsigned long long>(env_.cycle), commits_, static_cast<unsigned long long>(watch_.judged),
                  static_cast<unsigned long long>(env_.completer.stats.reissues), aborts_,
                  static_cast<unsigned long long>(env_.ref.descs_done()));
      }
    }
    if (env_.error_limit()) return false;

    // Raise every watched function back to full use, then close the halts and drain
    for (unsigned func : watched_) {
      Settings full = settings_for(func, CHANGE_RAISE);
      full.tag_quota = CFG.tags;
      full.blk_quota = CFG.blocks();
      for (unsigned& limit : full.limits) limit = CFG.blocks();
      if (!commit(func, full, "full use for the drain")) return false;
    }
    feeding_ = false;
    for (unsigned s = 0; s < CFG.streams; ++s) {
      if (armed_[s] == 0) continue;
      armed_[s] = 0;
      if (halt_[s] == HALT_ARMED) {
        env_.allow_abort(s, false);
        halt_[s] = HALT_NONE;
      }
    }
    const uint64_t close_start = env_.cycle;
    while (halts_open() && env_.cycle - close_start < 1000000 && !env_.error_limit()) {
      env_.run(1000);
      follow_halts();
      watch_.check_stuck();
    }
    if (halts_open()) env_.error("stream halts still open %llu cycles after the traffic stopped",
                                 static_cast<unsigned long long>(env_.cycle - close_start));
    if (!env_.drain(3000000)) return false;
    env_.run(500);
    env_.on_tick = nullptr;
    summary();
    return finish();
  }

 private:
  enum HaltState : unsigned { HALT_NONE, HALT_ARMED, HALT_DRAINING, HALT_CLEARING };

  // A new read of the function, kept until its last completion has come
  struct Held {
    uint64_t addr = 0;
    uint32_t length = 0;
    unsigned stream = 0;
    unsigned blocks = 0;
    uint64_t issued = 0;
    bool excluded = false;
  };

  // Cycles a request issued before a commit's copy can still wait for the port's ready
  static constexpr uint64_t PORT_WAIT = 64;

  bool bring_up() {
    env_.consumer.ready_prob = 0.85;
    env_.consumer.return_prob = 0.7;
    env_.consumer.max_chunk = 32;
    env_.consumer.window.assign(TDEST_STREAMS, 0);
    for (unsigned s = 0; s < TDEST_STREAMS; ++s) env_.consumer.window[s] = static_cast<unsigned>(env_.range(8, 128));
    env_.controller.ready_prob = 0.8;
    env_.controller.initial_limit = 64;
    env_.producer.valid_prob = 0.8;
    env_.completer.cfg.rcb = env_.uniform() < 0.5 ? 64 : 128;
    env_.completer.cfg.max_payload = 256;
    env_.completer.cfg.gap_prob = 0.02;
    env_.completer.cfg.delay_min = 200;
    env_.completer.cfg.delay_max = 900;
    env_.watchdog = 60000;
    env_.ref.set_mrrs_tolerant(true);
    if (!env_.reset_and_init()) return false;
    if (!env_.configure(true)) return false;

    // Every third stream aborts on expiry, the others reissue
    env_.reg_write(GFR_TICK_CYCLES, TICK);
    env_.reg_write(GFR_QUAR_TIME_US, QUARANTINE_US);
    for (unsigned s = 0; s < CFG.streams; s += 3) {
      policy_[s] = GFR_POLICY_ABORT;
      env_.reg_write(GFR_ST_SH_POLICY(s), GFR_POLICY_ABORT);
    }
    for (unsigned f = 0; f < CFG.funcs; ++f) {
      env_.reg_write(GFR_FN_SH_TIMEOUT_US(f), TIMEOUT_US);
      env_.reg_write(GFR_FN_SH_MRRS(f), static_cast<uint32_t>(env_.range(GFR_MRRS_128, GFR_MRRS_4096)));
      if (!env_.commit_func(f)) return false;
      mrrs_[f] = 128u << env_.reg_read(GFR_FN_LIVE_MRRS(f));
    }
    for (unsigned s = 0; s < CFG.streams; ++s) {
      if (env_.reg_read(GFR_ST_LIVE_POLICY(s)) != policy_[s]) env_.error("ST_LIVE_POLICY(%u) does not read %u", s, policy_[s]);
    }

    // Watch the use of the functions that change
    const unsigned count = CFG.build == 0 ? 3 : 2;
    for (unsigned f = 1; f <= count; ++f) {
      watched_.push_back(f);
      watch_.add(GAUGE_TAGS, f, f);
      watch_.add(GAUGE_BLOCKS, f, f);
      for (unsigned s : streams_of(env_, f)) watch_.add(GAUGE_STREAM, s, f);
    }
    return env_.ok();
  }

  // Keep about two descriptors waiting on each fed stream
  void feed_tick() {
    if (!feeding_ || env_.producer.queued() >= 2 * CFG.streams) return;
    const unsigned stream = static_cast<unsigned>(env_.range(0, CFG.streams - 1));
    if (!feed_[stream] || env_.producer.pending[stream].size() >= 2) return;
    env_.queue_desc(env_.make_desc(stream, reserve_length(env_), static_cast<unsigned>(env_.range(0, 4095))));
  }

  // A new read must be cut at the function's live MRRS, or at the old one while its commit runs
  bool cut_at(const Request& request, const gfr_ref::RequestView& view, unsigned mrrs) const {
    const u128 aligned = (static_cast<u128>(request.addr) / mrrs + 1) * mrrs;
    const u128 expected = std::min(aligned, view.desc->end());
    return static_cast<u128>(request.addr) + request.length == expected;
  }

  // Judge every new read against the reads of its function still waiting for completions, then
  // keep it among them
  FaultPlan plan(const Request& request, const gfr_ref::RequestView& view) {
    const FaultPlan result = faults(request, view);
    if (request.func >= CFG.funcs) return result;
    const unsigned func = request.func;
    const unsigned stream = view.desc->desc.stream;

    // A reissue served in full holds its new tag and its blocks until its last completion
    if (view.reissue) {
      if (result.drop || env_.ref.abort_allowed(stream)) return result;
      for (Held& read : held_[func]) {
        if (read.addr == request.addr) read.excluded = false;
      }
      return result;
    }
    judge_issue(func, stream, request);
    Held read;
    read.addr = request.addr;
    read.length = request.length;
    read.stream = stream;
    read.blocks = least_blocks(request.addr, request.length);
    read.issued = env_.cycle;
    read.excluded = env_.ref.abort_allowed(stream);
    held_[func].push_back(read);
    return result;
  }

  // Reads of the gauge's function, or of its stream, that were requested before the sample began
  // and cannot have been released since: those whose last completion has not come, and every
  // later read of the same stream. Reads on a stream that may abort are left out.
  std::vector<Holder> holders(const Gauge& gauge, uint64_t before) {
    std::vector<Holder> result;
    std::set<unsigned> blocked;
    for (const Held& read : held_[gauge.func]) {
      if (env_.ref.find(read.addr) == nullptr) continue;
      if (env_.completer.finished_at.count(read.addr) == 0) blocked.insert(read.stream);
      if (read.excluded || env_.ref.abort_allowed(read.stream) || blocked.count(read.stream) == 0) continue;
      if (read.issued >= before || (gauge.stream && read.stream != gauge.index)) continue;
      Holder holder;
      holder.addr = read.addr;
      holder.least = least_blocks(read.addr, read.length);
      holder.most = most_blocks(read.addr, read.length);
      result.push_back(holder);
    }
    return result;
  }

  // A read whose last completion has not come cannot be done, and a stream releases its reads in
  // order, so from the first such read of a stream on every read of the stream still holds its
  // tag and blocks. Those issued before this read are part of the use the engine judged it
  // against, so the function must have been under its quota and the stream under its limit with
  // them alone. A read that expires keeps its blocks and counts against the tag quota until its
  // reissue takes a tag, so it is counted throughout. A read that may abort is not counted from
  // its first issue to its reissue, because an abort quarantines its tag before it is done, but it
  // still holds back the reads behind it. Reads at the port during a commit are not judged,
  // because they may have been issued under either settings.
  void judge_issue(unsigned func, unsigned stream, const Request& request) {
    std::vector<Held>& held = held_[func];
    held.erase(std::remove_if(held.begin(), held.end(), [this](const Held& read) { return env_.ref.find(read.addr) == nullptr; }),
               held.end());
    if (env_.cycle < settled_[func]) return;
    std::set<unsigned> blocked;
    unsigned tags = 0;
    unsigned blocks = 0;
    unsigned stream_blocks = 0;
    unsigned waiting = 0;
    for (const Held& read : held) {
      const bool finished = env_.completer.finished_at.count(read.addr) != 0;
      if (!finished) {
        blocked.insert(read.stream);
        waiting++;
      }
      if (read.excluded || blocked.count(read.stream) == 0) continue;
      tags++;
      blocks += read.blocks;
      if (read.stream == stream) stream_blocks += read.blocks;
    }
    issues_judged_++;
    if (tags >= tag_live_[func]) {
      env_.error("read 0x%llx of function %u issued while %u of its reads (%u of them waiting for completions) could not "
                 "have been released, tag quota %u",
                 static_cast<unsigned long long>(request.addr), func, tags, waiting, tag_live_[func]);
    }
    if (blocks >= blk_live_[func]) {
      env_.error("read 0x%llx of function %u issued while reads of it that could not have been released held at least %u "
                 "blocks, block quota %u",
                 static_cast<unsigned long long>(request.addr), func, blocks, blk_live_[func]);
    }
    if (stream_blocks >= limit_live_[stream]) {
      env_.error("read 0x%llx of stream %u issued while reads of it that could not have been released held at least %u "
                 "blocks, limit %u",
                 static_cast<unsigned long long>(request.addr), stream, stream_blocks, limit_live_[stream]);
    }
    // Reads held by the function or stream leave room for this one's blocks, unless it holds none
    const unsigned own = least_blocks(request.addr, request.length);
    if (blocks > 0 && blocks + own > blk_live_[func]) {
      env_.error("read 0x%llx of function %u needs at least %u blocks, issued while reads of it that could not have been "
                 "released held at least %u, block quota %u",
                 static_cast<unsigned long long>(request.addr), func, own, blocks, blk_live_[func]);
    }
    if (stream_blocks > 0 && stream_blocks + own > limit_live_[stream]) {
      env_.error("read 0x%llx of stream %u needs at least %u blocks, issued while reads of it that could not have been "
                 "released held at least %u, limit %u",
                 static_cast<unsigned long long>(request.addr), stream, own, stream_blocks, limit_live_[stream]);
    }
    if (blocks + own > blk_live_[func] || stream_blocks + own > limit_live_[stream]) issues_past_++;
    if (tags + 1 == tag_live_[func]) issues_at_quota_++;
  }

  // Drop or delay a few first issues past their expiry, and drop the planned ones
  FaultPlan faults(const Request& request, const gfr_ref::RequestView& view) {
    FaultPlan result;
    const unsigned stream = view.desc->desc.stream;
    const unsigned func = request.func;
    if (!view.reissue && func < CFG.funcs) {
      const bool live = cut_at(request, view, mrrs_[func]);
      const bool old = mrrs_old_[func] != 0 && cut_at(request, view, mrrs_old_[func]);
      if (!live && !old) {
        env_.error("read 0x%llx of %u bytes of function %u not cut at its MRRS of %u%s",
                   static_cast<unsigned long long>(request.addr), request.length, func, mrrs_[func],
                   mrrs_old_[func] != 0 ? " or the one before the commit" : "");
      }
      cuts_checked_++;
    }
    if (view.reissue) {
      auto first = first_issue_.find(request.addr);
      if (first == first_issue_.end()) {
        env_.error("reissue of read 0x%llx, which was neither dropped nor delayed", static_cast<unsigned long long>(request.addr));
      } else {
        const uint64_t lag = env_.cycle - first->second;
        worst_reissue_ = std::max(worst_reissue_, lag);
        if (lag > REISSUE_BOUND) {
          env_.error("reissue of read 0x%llx of function %u sent %llu cycles after its first issue, bound %llu",
                     static_cast<unsigned long long>(request.addr), func, static_cast<unsigned long long>(lag),
                     static_cast<unsigned long long>(REISSUE_BOUND));
        }
        first_issue_.erase(first);
      }
      if (watch_.tags_over(func)) reissues_over_++;
      if (drop_again_.erase(request.addr) > 0) result.drop = true;

      // Hold the reissue of a delayed read now and then, so the old tag's late completions come
      // while it is in flight
      if (slow_reads_.erase(request.addr) > 0 && env_.uniform() < 0.5) {
        result.delay = static_cast<int>(env_.range(2500, 4000));
        slow_reissues_++;
      }
      return result;
    }
    if (func_drop_ == static_cast<int>(func) && policy_[stream] == GFR_POLICY_REISSUE && halt_[stream] == HALT_NONE &&
        armed_[stream] == 0) {
      result.drop = true;
      func_drop_ = -1;
      first_issue_[request.addr] = env_.cycle;
      planned_drops_++;
      return result;
    }
    if (armed_[stream] > 0) {
      result.drop = true;
      if (armed_[stream] == 2) drop_again_.insert(request.addr);
      armed_[stream] = 0;
      dropped_at_[stream] = env_.cycle;
      if (policy_[stream] == GFR_POLICY_REISSUE) first_issue_[request.addr] = env_.cycle;
      planned_drops_++;
      return result;
    }
    if (policy_[stream] != GFR_POLICY_REISSUE || halt_[stream] != HALT_NONE) return result;
    const double pick = env_.uniform();
    if (pick < 0.003) {
      result.drop = true;
      first_issue_[request.addr] = env_.cycle;
      drops_++;
    } else if (pick < 0.006) {
      result.delay = static_cast<int>(TIMEOUT_CYCLES + 3 * TICK + env_.range(200, 2000));
      first_issue_[request.addr] = env_.cycle;
      slow_reads_.insert(request.addr);
      slows_++;
    }
    return result;
  }

  // Plan an expiry: one drop aborts an abort stream, a dropped reissue aborts a reissue stream
  void arm_expiry() {
    const unsigned stream = static_cast<unsigned>(env_.range(0, CFG.streams - 1));
    if (halt_[stream] != HALT_NONE || armed_[stream] != 0 || !feeding_) return;
    const bool twice = policy_[stream] == GFR_POLICY_REISSUE && env_.uniform() < 0.3;
    armed_[stream] = twice ? 2 : 1;
    if (policy_[stream] == GFR_POLICY_ABORT || twice) {
      env_.allow_abort(stream, true);
      halt_[stream] = HALT_ARMED;
      for (Held& read : held_[env_.ref.stream_func(stream)]) {
        if (read.stream == stream) read.excluded = true;
      }
    }
  }

  // Dropped or delayed first issues of a function whose reissue has not been requested
  unsigned awaiting_reissue(unsigned func) {
    unsigned count = 0;
    for (const auto& first : first_issue_) {
      const gfr_ref::DescEntry* desc = env_.ref.find(first.first);
      if (desc != nullptr && desc->desc.func == func) count++;
    }
    return count;
  }

  bool halts_open() const {
    return std::any_of(halt_.begin(), halt_.end(), [](unsigned state) { return state != HALT_NONE; });
  }

  // Drain each halted stream, then clear its halt, because where a descriptor cut part way at the
  // abort resumes after an early clear is not specified
  void follow_halts() {
    for (unsigned s = 0; s < CFG.streams; ++s) {
      const bool halted = (env_.reg_read(GFR_ST_STATUS(s)) & GFR_ST_STATUS_HALTED) != 0;
      if (halted && halt_[s] == HALT_NONE) {
        env_.error("stream %u halted with no planned expiry", s);
      } else if (halted && halt_[s] == HALT_ARMED) {
        halt_[s] = HALT_DRAINING;
        halted_at_[s] = env_.cycle;
        feed_[s] = false;
        aborts_++;
      } else if (halt_[s] == HALT_DRAINING && env_.ref.head(s) == nullptr && env_.producer.pending[s].empty()) {
        env_.reg_write(GFR_ST_CTRL(s), (env_.ref.stream_enabled(s) ? GFR_ST_CTRL_ENABLE : 0) | GFR_ST_CTRL_HALT_CLEAR);
        halt_[s] = HALT_CLEARING;
      } else if (!halted && halt_[s] == HALT_CLEARING) {
        env_.allow_abort(s, false);
        halt_[s] = HALT_NONE;
        feed_[s] = true;
      } else if (halt_[s] == HALT_ARMED && armed_[s] == 0 && env_.cycle - dropped_at_[s] > 6 * TIMEOUT_CYCLES) {
        env_.error("stream %u not halted %llu cycles after its planned drop", s,
                   static_cast<unsigned long long>(env_.cycle - dropped_at_[s]));
        env_.allow_abort(s, false);
        halt_[s] = HALT_NONE;
      } else if (halted && halt_[s] != HALT_ARMED && env_.cycle - halted_at_[s] > 500000) {
        env_.error("stream %u still halted %llu cycles after its abort", s,
                   static_cast<unsigned long long>(env_.cycle - halted_at_[s]));
        halted_at_[s] = env_.cycle;
      }
    }
  }

  // Pick new settings of the given kind
  Settings settings_for(unsigned func, unsigned kind) {
    Settings next;
    const std::vector<unsigned> streams = streams_of(env_, func);
    next.mrrs_code = static_cast<unsigned>(env_.range(GFR_MRRS_128, GFR_MRRS_4096));
    if (kind != CHANGE_RANDOM && env_.uniform() < 0.5) {
      unsigned code = 0;
      while ((128u << code) < mrrs_[func]) code++;
      next.mrrs_code = code;
    }
    const unsigned most = read_blocks(128u << next.mrrs_code);
    switch (kind) {
      case CHANGE_SHRINK: {
        // Quotas under the use just read, but never under one read's blocks
        const uint32_t tags = env_.reg_read(GFR_FN_TAGS_USED(func));
        const uint32_t blocks = env_.reg_read(GFR_FN_BLKS_USED(func));
        next.tag_quota = tags > 1 ? static_cast<unsigned>(env_.range(1, tags - 1)) : 1;
        next.blk_quota = blocks > most ? static_cast<unsigned>(env_.range(most, blocks - 1)) : most;
        for (unsigned s : streams) {
          const uint32_t used = GFR_ST_STATUS_BLKS_USED(env_.reg_read(GFR_ST_STATUS(s)));
          next.limits.push_back(used > most ? static_cast<unsigned>(env_.range(most, used - 1)) : most);
        }
        break;
      }
      case CHANGE_SMALLEST:
        // One tag, one block and MRRS 128, so every read fits the quota
        next.mrrs_code = GFR_MRRS_128;
        next.tag_quota = 1;
        next.blk_quota = 1;
        next.limits.assign(streams.size(), 1);
        break;
      case CHANGE_RAISE:
        next.tag_quota = static_cast<unsigned>(env_.range(CFG.tags / 2, CFG.tags));
        next.blk_quota = static_cast<unsigned>(env_.range(CFG.blocks() / 2, CFG.blocks()));
        for (size_t i = 0; i < streams.size(); ++i) {
          next.limits.push_back(static_cast<unsigned>(env_.range(CFG.blocks() / 4, CFG.blocks())));
        }
        break;
      default:
        next.tag_quota = static_cast<unsigned>(env_.range(1, CFG.tags / 4));
        next.blk_quota = static_cast<unsigned>(env_.range(most, CFG.blocks() / 2));
        for (size_t i = 0; i < streams.size(); ++i) {
          next.limits.push_back(static_cast<unsigned>(env_.range(most, CFG.blocks() / 4)));
        }
        break;
    }
    return next;
  }

  // Commit live changes on one or two watched functions. The first four changes take each kind
  // in turn, the rest are drawn.
  bool change() {
    static const unsigned order[CHANGE_KINDS] = {CHANGE_SHRINK, CHANGE_SMALLEST, CHANGE_RAISE, CHANGE_RANDOM};
    const unsigned first = watched_[env_.range(0, watched_.size() - 1)];
    std::vector<unsigned> funcs(1, first);
    if (env_.uniform() < 0.4) {
      const unsigned second = watched_[env_.range(0, watched_.size() - 1)];
      if (second != first) funcs.push_back(second);
    }
    for (unsigned func : funcs) {
      unsigned kind = changes_ < CHANGE_KINDS ? order[changes_] : static_cast<unsigned>(env_.range(0, CHANGE_KINDS - 1));
      if (changes_ >= CHANGE_KINDS && kind == CHANGE_SMALLEST && env_.uniform() < 0.5) kind = CHANGE_SHRINK;
      changes_++;
      kind_count_[kind]++;

      // Drop a read of the function first, so its reissue comes while the use is over the new quota
      if (kind != CHANGE_RAISE) {
        func_drop_ = static_cast<int>(func);
        for (unsigned i = 0; i < 3000 && func_drop_ >= 0 && !env_.error_limit(); ++i) env_.tick();
        if (func_drop_ >= 0) {
          env_.note("no read of function %u came to drop before the commit", func);
        } else {
          // Let the stream issue reads behind the dropped one, which it cannot release before the reissue
          env_.run(300);
        }
        func_drop_ = -1;
      }
      if (!commit(func, settings_for(func, kind), CHANGE_NAMES[kind])) return false;
    }
    return true;
  }

  // Write the shadow settings, commit them and judge the use against the live values
  bool commit(unsigned func, const Settings& next, const char* kind) {
    const std::vector<unsigned> streams = streams_of(env_, func);
    env_.reg_write(GFR_FN_SH_TAG_QUOTA(func), next.tag_quota);
    env_.reg_write(GFR_FN_SH_BLK_QUOTA(func), next.blk_quota);
    env_.reg_write(GFR_FN_SH_MRRS(func), next.mrrs_code);
    for (size_t i = 0; i < streams.size(); ++i) env_.reg_write(GFR_ST_SH_LIMIT(streams[i]), next.limits[i]);

    // Take the use just before the commit, then let both MRRS pass while it runs
    const uint32_t tags_before = env_.reg_read(GFR_FN_TAGS_USED(func));
    const uint32_t blocks_before = env_.reg_read(GFR_FN_BLKS_USED(func));
    watch_.suspend(func);
    const unsigned mrrs = 128u << next.mrrs_code;
    const unsigned old_mrrs = mrrs_[func];
    mrrs_old_[func] = old_mrrs;
    mrrs_[func] = mrrs;
    const uint64_t written = env_.cycle;
    settled_[func] = UINT64_MAX;
    env_.reg_write(GFR_FN_CTRL(func), (env_.ref.func_enabled(func) ? GFR_FN_CTRL_ENABLE : 0) | GFR_FN_CTRL_COMMIT);
    if (!env_.run_until([&] { return !(env_.reg_read(GFR_FN_STATUS(func)) & GFR_FN_STATUS_COMMIT_PENDING); }, 20000,
                        "end of a commit")) {
      return false;
    }
    mrrs_old_[func] = 0;
    const uint64_t took = env_.cycle - written;
    commits_++;

    // Live values must read as committed, in the ranges of the specification
    const uint32_t tag_quota = env_.reg_read(GFR_FN_LIVE_TAG_QUOTA(func));
    const uint32_t blk_quota = env_.reg_read(GFR_FN_LIVE_BLK_QUOTA(func));
    const uint32_t code = env_.reg_read(GFR_FN_LIVE_MRRS(func));
    if (tag_quota != next.tag_quota || blk_quota != next.blk_quota || code != next.mrrs_code) {
      env_.error("function %u live tag quota %u, block quota %u, MRRS code %u after committing %u, %u and %u", func,
                 tag_quota, blk_quota, code, next.tag_quota, next.blk_quota, next.mrrs_code);
    }
    tag_live_[func] = tag_quota;
    blk_live_[func] = blk_quota;
    settled_[func] = env_.cycle + PORT_WAIT;
    const unsigned one_read = one_read_blocks(std::max(mrrs, old_mrrs));
    watch_.arm(GAUGE_TAGS, func, tag_quota, 0);
    watch_.arm(GAUGE_BLOCKS, func, blk_quota, one_read);
    unsigned smallest_limit = CFG.blocks();
    for (size_t i = 0; i < streams.size(); ++i) {
      const uint32_t limit = env_.reg_read(GFR_ST_LIVE_LIMIT(streams[i]));
      if (limit != next.limits[i]) {
        env_.error("ST_LIVE_LIMIT(%u) reads %u after committing %u", streams[i], limit, next.limits[i]);
      }
      watch_.arm(GAUGE_STREAM, streams[i], limit, one_read);
      limit_live_[streams[i]] = limit;
      smallest_limit = std::min<unsigned>(smallest_limit, limit);
    }
    if (tags_before > tag_quota) tags_below_use_++;
    if (blocks_before > blk_quota) blocks_below_use_++;
    if (tag_quota == 1 && blk_quota == 1 && smallest_limit == 1) smallest_done_++;
    if ((128u << code) != old_mrrs) mrrs_changes_++;
    env_.note("commit %u on function %u (%s): tag quota %u with %u in use, block quota %u with %u in use, MRRS %u, "
              "smallest stream limit %u, pending for %llu cycles",
              commits_, func, kind, tag_quota, tags_before, blk_quota, blocks_before, mrrs, smallest_limit,
              static_cast<unsigned long long>(took));
    return !env_.error_limit();
  }

  void summary() {
    const CompleterStats& st = env_.completer.stats;
    env_.note("%u commits (%u shrinks below use, %u to the smallest values, %u raises, %u random), %u with the tag quota "
              "under the use at the write, %u with the block quota under it, %u to one tag, one block and limit 1, %u "
              "MRRS changes",
              commits_, kind_count_[CHANGE_SHRINK], kind_count_[CHANGE_SMALLEST], kind_count_[CHANGE_RAISE],
              kind_count_[CHANGE_RANDOM], tags_below_use_, blocks_below_use_, smallest_done_, mrrs_changes_);
    env_.note("%llu use samples, %llu judged after the use fell under its quota or limit, %llu falls, the slowest %llu "
              "cycles after its commit",
              static_cast<unsigned long long>(watch_.samples), static_cast<unsigned long long>(watch_.judged),
              static_cast<unsigned long long>(watch_.falls), static_cast<unsigned long long>(watch_.worst_fall));
    std::printf("[%s] figure: %llu judged block samples above the committed value, at most %u blocks above it, %llu of "
                "them with the one read that holds blocks known\n",
                env_.name.c_str(), static_cast<unsigned long long>(watch_.over_samples), watch_.over_most,
                static_cast<unsigned long long>(watch_.over_held));
    env_.note("the use came back up to the committed value after %u tag quotas, %u block quotas and %u stream limits",
              watch_.reached[GAUGE_TAGS], watch_.reached[GAUGE_BLOCKS], watch_.reached[GAUGE_STREAM]);
    std::printf("[%s] figure: %llu reissues, %u of them sent while their function was over its tag quota, the latest %llu "
                "cycles after its first issue (bound %llu)\n",
                env_.name.c_str(), static_cast<unsigned long long>(env_.completer.stats.reissues), reissues_over_,
                static_cast<unsigned long long>(worst_reissue_), static_cast<unsigned long long>(REISSUE_BOUND));
    env_.note("%llu new reads judged at the port against the reads of their function still waiting for completions, "
              "%llu with one tag left under the quota, %llu larger than the room left under the block quota or limit",
              static_cast<unsigned long long>(issues_judged_), static_cast<unsigned long long>(issues_at_quota_),
              static_cast<unsigned long long>(issues_past_));
    env_.note("%llu cuts checked against the MRRS, %llu reads dropped and %llu delayed past expiry at random (%llu "
              "reissues of them held), %llu planned drops, %llu reissues, %llu late completions, %u aborts",
              static_cast<unsigned long long>(cuts_checked_), static_cast<unsigned long long>(drops_),
              static_cast<unsigned long long>(slows_), static_cast<unsigned long long>(slow_reissues_),
              static_cast<unsigned long long>(planned_drops_),
              static_cast<unsigned long long>(st.reissues), static_cast<unsigned long long>(st.late), aborts_);
  }

  bool finish() {
    if (tags_below_use_ == 0 || blocks_below_use_ == 0) {
      env_.error("no commit put the tag quota (%u) or the block quota (%u) under the function's use", tags_below_use_,
                 blocks_below_use_);
    }
    if (smallest_done_ == 0 || kind_count_[CHANGE_RAISE] == 0 || mrrs_changes_ == 0) {
      env_.error("the run made %u commits to the smallest values, %u raises and %u MRRS changes", smallest_done_,
                 kind_count_[CHANGE_RAISE], mrrs_changes_);
    }
    if (watch_.judged == 0 || watch_.reached[GAUGE_TAGS] == 0 || watch_.reached[GAUGE_BLOCKS] == 0) {
      env_.error("%llu use samples judged, and the use came back up to %u tag quotas and %u block quotas",
                 static_cast<unsigned long long>(watch_.judged), watch_.reached[GAUGE_TAGS], watch_.reached[GAUGE_BLOCKS]);
    }
    if (issues_at_quota_ == 0) env_.error("no new read was judged with its function one tag under its quota");
    if (reissues_over_ == 0) env_.error("no reissue was sent while its function was over its tag quota");
    if (aborts_ == 0 || env_.completer.stats.reissues == 0 || slows_ == 0) {
      env_.error("the run saw %u aborts, %llu reissues and %llu reads delayed past expiry", aborts_,
                 static_cast<unsigned long long>(env_.completer.stats.reissues), static_cast<unsigned long long>(slows_));
    }

    // No completion was planted to be discarded, so none may be
    const unsigned bank = GFR_CNT_GLOBAL_BANK;
    env_.expect_counter(bank, GFR_EVT_CPL_UNEXPECTED, 0, "cpl_unexpected");
    env_.expect_counter(bank, GFR_EVT_CPL_WRONG_REQ, 0, "cpl_wrong_req");
    env_.expect_counter(bank, GFR_EVT_CPL_MISSIZED, 0, "cpl_missized");
    env_.check_counters(true);
    return env_.check_pools_idle();
  }

  Env& env_;
  UseWatch watch_;
  std::vector<unsigned> watched_;
  std::vector<unsigned> policy_;
  std::vector<bool> feed_;
  std::vector<unsigned> armed_;
  std::vector<unsigned> halt_;
  std::vector<uint64_t> halted_at_;
  std::vector<uint64_t> dropped_at_;
  std::vector<unsigned> mrrs_;
  std::vector<unsigned> mrrs_old_;
  std::set<uint64_t> drop_again_;
  std::set<uint64_t> slow_reads_;
  uint64_t slow_reissues_ = 0;
  std::map<uint64_t, uint64_t> first_issue_;
  std::vector<std::vector<Held>> held_;
  std::vector<unsigned> tag_live_;
  std::vector<unsigned> blk_live_;
  std::vector<unsigned> limit_live_;
  std::vector<uint64_t> settled_;
  uint64_t issues_judged_ = 0;
  uint64_t issues_at_quota_ = 0;
  uint64_t issues_past_ = 0;
  int func_drop_ = -1;
  unsigned reissues_over_ = 0;
  uint64_t worst_reissue_ = 0;
  bool feeding_ = true;
  unsigned changes_ = 0;
  unsigned commits_ = 0;
  unsigned kind_count_[CHANGE_KINDS] = {};
  unsigned tags_below_use_ = 0;
  unsigned blocks_below_use_ = 0;
  unsigned smallest_done_ = 0;
  unsigned mrrs_changes_ = 0;
  unsigned aborts_ = 0;
  uint64_t cuts_checked_ = 0;
  uint64_t drops_ = 0;
  uint64_t slows_ = 0;
  uint64_t planned_drops_ = 0;
};

// Short reads at any alignment, so a completion beat lands across two host beats and an output
// beat reads two
uint32_t short_length(Env& env) { return static_cast<uint32_t>(env.range(1, 320)); }

// Function and stream of a read larger than the block quota or limit
struct BelowRead {
  const char* what = "";
  unsigned func = 0;
  unsigned stream = 0;
  bool by_stream = false;

  // Reads requested while the quota or limit is below one read
  bool judging = false;
  std::vector<uint64_t> open;
  uint64_t reads_judged = 0;

  // Use samples while judging
  unsigned most_blocks = 0;
  uint64_t samples = 0;
  uint64_t samples_over = 0;

  // Most reads open at once after the raise
  unsigned most_open_raised = 0;

  unsigned id() const { return by_stream ? stream : func; }
};

// Reads of a function or stream that have not had their last completion, as seen at the
// request port
unsigned count_open(const Env& env, std::vector<uint64_t>& open) {
  open.erase(std::remove_if(open.begin(), open.end(),
                            [&env](uint64_t addr) { return env.completer.finished_at.count(addr) != 0; }),
             open.end());
  return static_cast<unsigned>(open.size());
}

}  // namespace

// A block quota of 1, then a stream limit of 1, with MRRS 4096, so most reads of the function or
// stream need more blocks than it may hold. Each read must be issued once the function or stream
// holds no blocks, one at a time, while another function's traffic goes on. Raising the quota or
// limit under traffic must let several reads out at once again.
bool test_quota_below_read(Env& env) {
  const unsigned quota_func = 1;
  const unsigned limit_func = 2;
  const unsigned other_func = 3;
  const unsigned limit_stream = limit_func;
  const unsigned sibling_stream = limit_func + CFG.funcs;
  const unsigned descs = 6;
  const unsigned raise_after = 3;
  const uint32_t length = 16384;
  const unsigned offsets[descs] = {0x0C3, 0x801, 0xFFF, 0x000, 0x5A5, 0x010};
  const uint64_t desc_watchdog = 20000;
  const uint64_t window = 2000;
  const unsigned most_blocks = read_blocks(4096);

  env.completer.cfg.rcb = 128;
  env.completer.cfg.max_payload = 512;
  env.completer.cfg.delay_min = 150;
  env.completer.cfg.delay_max = 400;
  env.controller.initial_limit = 64;
  env.consumer.window.assign(TDEST_STREAMS, 256);
  env.consumer.return_prob = 1.0;
  env.watchdog = 20000;
  if (!env.reset_and_init()) return false;
  if (!env.configure(true)) return false;
  const std::vector<unsigned> other_streams = streams_of(env, other_func);

  BelowRead targets[2];
  targets[0].what = "function";
  targets[0].func = quota_func;
  targets[0].stream = quota_func;
  targets[1].what = "stream";
  targets[1].func = limit_func;
  targets[1].stream = limit_stream;
  targets[1].by_stream = true;
  BelowRead* active = nullptr;
  std::vector<uint64_t> sibling_open;
  unsigned sibling_most = 0;

  // Judge each new read of the limited function or stream at the request port, and put a
  // poisoned completion and an error status on some of them
  std::vector<unsigned> reads_cut(CFG.streams, 0);
  env.completer.policy = [&](const Request& request, const gfr_ref::RequestView& view) {
    FaultPlan plan;
    if (view.reissue || view.desc == nullptr) return plan;
    const unsigned stream = view.desc->desc.stream;
    const unsigned index = reads_cut[stream]++;
    if (stream == sibling_stream) {
      sibling_most = std::max(sibling_most, count_open(env, sibling_open) + 1);
      sibling_open.push_back(request.addr);
    }
    for (BelowRead& target : targets) {
      if (stream != target.stream) continue;
      if (index == 7) plan.poison_piece = 2;
      if (index == 13) {
        plan.err_piece = 3;
        plan.err_status = target.by_stream ? STATUS_CA : STATUS_UR;
      }
      const unsigned before = count_open(env, target.open);
      if (target.judging) {
        target.reads_judged++;
        if (before != 0) {
          env.error("read 0x%llx of %s %u requested while %u of its reads wait for completions, with its %s at 1 block "
                    "and MRRS 4096",
                    static_cast<unsigned long long>(request.addr), target.what, target.id(),
                    before, target.by_stream ? "limit" : "block quota");
        }
      } else {
        target.most_open_raised = std::max(target.most_open_raised, before + 1);
      }
      target.open.push_back(request.addr);
    }
    return plan;
  };

  // Sample the use of the limited function or stream whenever the control port is free
  std::shared_ptr<RegDriver::Op> sample;
  BelowRead* sampled = nullptr;
  env.on_tick = [&] {
    if (sample && sample->done) {
      if (sampled == active && sampled != nullptr && sampled->judging) {
        const unsigned use = sampled->by_stream ? GFR_ST_STATUS_BLKS_USED(sample->data) : sample->data;
        sampled->samples++;
        sampled->most_blocks = std::max(sampled->most_blocks, use);
        if (use > 1) sampled->samples_over++;
        if (use > most_blocks) {
          env.error("%s %u holds %u blocks against its %s of 1, more than the %u blocks of one read at MRRS 4096",
                    sampled->what, sampled->id(), use,
                    sampled->by_stream ? "limit" : "block quota", most_blocks);
        }
      }
      sample.reset();
    }
    if (!sample && active != nullptr && active->judging) {
      sampled = active;
      sample = env.regs.start(false, active->by_stream ? GFR_ST_STATUS(active->stream) : GFR_FN_BLKS_USED(active->func), 0);
    }
    for (unsigned s : other_streams) {
      if (env.producer.pending[s].size() < 2) {
        env.queue_desc(env.make_desc(s, static_cast<uint32_t>(env.range(256, 6144)), static_cast<unsigned>(env.range(0, 4095))));
      }
    }
  };

  // Count the last beats of every stream and the other function's beats
  std::vector<std::vector<uint64_t>> last_beats(CFG.streams);
  uint64_t other_out = 0;
  env.on_observe = [&] {
    if (!env.top->m_axis_tvalid || !env.top->m_axis_tready) return;
    const unsigned stream = env.top->m_axis_tdest;
    if (stream >= CFG.streams) return;
    if (env.top->m_axis_tlast) last_beats[stream].push_back(env.cycle);
    if (env.ref.stream_func(stream) == other_func) other_out++;
  };
  env.note("traffic on the %zu streams of function %u throughout", other_streams.size(), other_func);

  for (BelowRead& target : targets) {
    // Commit the quota or limit of 1 block with MRRS 4096 under the other function's traffic
    if (target.by_stream) {
      env.reg_write(GFR_ST_SH_LIMIT(target.stream), 1);
    } else {
      env.reg_write(GFR_FN_SH_BLK_QUOTA(target.func), 1);
    }
    if (!env.set_mrrs(target.func, GFR_MRRS_4096)) return false;
    const uint32_t quota = env.reg_read(GFR_FN_LIVE_BLK_QUOTA(target.func));
    const uint32_t limit = env.reg_read(GFR_ST_LIVE_LIMIT(target.stream));
    const uint32_t expect_quota = target.by_stream ? CFG.blocks() : 1;
    const uint32_t expect_limit = target.by_stream ? 1 : CFG.blocks();
    if (quota != expect_quota || limit != expect_limit) {
      env.error("function %u block quota %u and stream %u limit %u after the commit, expected %u and %u", target.func,
                quota, target.stream, limit, expect_quota, expect_limit);
    }
    env.note("%s %u: %s of 1 block with MRRS 4096, %u descriptors of %u bytes", target.what,
             target.id(), target.by_stream ? "stream limit" : "block quota", descs,
             length);

    // Queue the descriptors, and on the stream's sibling as many at the full limit
    std::vector<uint64_t> queued;
    const size_t done_before = last_beats[target.stream].size();
    const size_t sibling_before = last_beats[sibling_stream].size();
    for (unsigned i = 0; i < descs; ++i) env.queue_desc(env.make_desc(target.stream, length, offsets[i]));
    if (target.by_stream) {
      for (unsigned i = 0; i < descs; ++i) env.queue_desc(env.make_desc(sibling_stream, length, offsets[descs - 1 - i]));
    }
    active = &target;
    target.judging = true;

    // Run until every descriptor has left, raising the quota or limit under traffic part way
    const uint64_t start = env.cycle;
    uint64_t last_done = start;
    uint64_t worst = 0;
    uint64_t next_window = start + window;
    uint64_t other_mark = other_out;
    bool raised = false;
    while (last_beats[target.stream].size() - done_before < descs && !env.error_limit()) {
      env.tick();
      const size_t done = last_beats[target.stream].size() - done_before;
      if (done > 0 && last_beats[target.stream].back() > last_done) {
        worst = std::max(worst, last_beats[target.stream].back() - last_done);
        last_done = last_beats[target.stream].back();
      }
      if (env.cycle - last_done > desc_watchdog) {
        env.error("%s %u: descriptor %zu not done %llu cycles after the one before it", target.what,
                  target.id(), done, static_cast<unsigned long long>(desc_watchdog));
        return false;
      }
      if (env.cycle >= next_window) {
        if (other_out == other_mark) {
          env.error("no beat of function %u left in the %llu cycles to cycle %llu", other_func,
                    static_cast<unsigned long long>(window), static_cast<unsigned long long>(env.cycle));
        }
        other_mark = other_out;
        next_window += window;
      }
      if (!raised && done >= raise_after) {
        raised = true;
        target.judging = false;
        env.note("%s %u: %llu reads judged one at a time, up to %u blocks held (%llu of %llu samples above 1); raising the "
                 "%s to %u blocks at cycle %llu",
                 target.what, target.id(),
                 static_cast<unsigned long long>(target.reads_judged), target.most_blocks,
                 static_cast<unsigned long long>(target.samples_over), static_cast<unsigned long long>(target.samples),
                 target.by_stream ? "limit" : "block quota", CFG.blocks(), static_cast<unsigned long long>(env.cycle));
        if (target.by_stream) {
          env.reg_write(GFR_ST_SH_LIMIT(target.stream), CFG.blocks());
        } else {
          env.reg_write(GFR_FN_SH_BLK_QUOTA(target.func), CFG.blocks());
        }
        if (!env.commit_func(target.func)) return false;
      }
    }
    if (env.error_limit()) return false;
    active = nullptr;
    env.note("%s %u: %u descriptors done in %llu cycles, at most %llu cycles apart, up to %u reads open at once after "
             "the raise",
             target.what, target.id(), descs,
             static_cast<unsigned long long>(env.cycle - start), static_cast<unsigned long long>(worst),
             target.most_open_raised);

    // One at a time must have been judged on reads that passed the quota, and the raise must open it up
    if (target.reads_judged < 2 * raise_after) {
      env.error("%s %u: only %llu reads requested under the limit of 1 block", target.what, target.id(),
                static_cast<unsigned long long>(target.reads_judged));
    }
    if (target.samples_over == 0) {
      env.error("%s %u: no use sample showed more than 1 block in %llu samples", target.what, target.id(),
                static_cast<unsigned long long>(target.samples));
    }
    if (target.most_open_raised < 3) {
      env.error("%s %u: at most %u reads open at once after the %s was raised, expected several", target.what,
                target.id(), target.most_open_raised, target.by_stream ? "limit" : "block quota");
    }
    if (target.by_stream) {
      if (!env.run_until([&] { return last_beats[sibling_stream].size() - sibling_before >= descs; }, 100000,
                         "last descriptor of the sibling stream")) {
        return false;
      }
      env.note("stream %u of the same function: up to %u reads open at once", sibling_stream, sibling_most);
      if (sibling_most < 3) {
        env.error("stream %u, at the full limit beside stream %u, had at most %u reads open at once", sibling_stream,
                  target.stream, sibling_most);
      }
    }
  }

  // Stop the other function's traffic and drain
  env.on_tick = nullptr;
  if (!env.drain(200000)) return false;
  env.on_observe = nullptr;
  env.note("%llu beats of function %u left during the run", static_cast<unsigned long long>(other_out), other_func);
  env.check_counters(true);
  return env.check_pools_idle();
}

bool test_reserve_live(Env& env) {
  ReserveTest test(env);
  return test.run();
}

// Tag quota of a function with a reissue in flight. One read of the function is dropped and its
// reissue held, with a done read of the same stream waiting behind it, so the function holds its
// quota of two tags through the reissue. A read of another stream, sent after the reissue, and the
// third read of the same descriptor, waiting at the quota since before the expiry, must both wait
// until the reissue has finished.
bool test_reserve_reissue(Env& env) {
  const unsigned func = 1;
  const unsigned first_stream = func;
  const unsigned second_stream = func + CFG.funcs;
  const unsigned quota = 2;
  const uint64_t reissue_hold = 3000;
  env.completer.cfg.delay_min = 200;
  env.completer.cfg.delay_max = 400;
  env.consumer.window.assign(TDEST_STREAMS, 64);
  if (!env.reset_and_init()) return false;
  if (!env.configure(true)) return false;
  env.reg_write(GFR_TICK_CYCLES, TICK);
  env.reg_write(GFR_QUAR_TIME_US, QUARANTINE_US);
  env.reg_write(GFR_FN_SH_TIMEOUT_US(func), TIMEOUT_US);
  env.reg_write(GFR_FN_SH_TAG_QUOTA(func), quota);
  if (!env.set_mrrs(func, GFR_MRRS_128)) return false;
  if (env.reg_read(GFR_FN_LIVE_TAG_QUOTA(func)) != quota) env.error("FN_LIVE_TAG_QUOTA(%u) does not read %u", func, quota);

  // Drop the first read of each case and hold its reissue
  uint64_t dropped = 0;
  uint64_t reissued_at = 0;
  uint64_t waiting = 0;
  uint64_t waiting_at = 0;
  env.completer.policy = [&](const Request& request, const gfr_ref::RequestView& view) {
    FaultPlan plan;
    if (request.addr == dropped && !view.reissue) plan.drop = true;
    if (request.addr == dropped && view.reissue) {
      plan.delay = static_cast<int>(reissue_hold);
      reissued_at = env.cycle;
    }
    if (request.addr == waiting) waiting_at = env.cycle;
    return plan;
  };

  const char* const names[] = {"read of another stream sent after the reissue",
                               "third read of the descriptor, waiting since before the expiry"};
  for (unsigned round = 0; round < 2 && !env.error_limit(); ++round) {
    const bool same = round == 1;
    const gfr_ref::Descriptor held = env.make_desc(first_stream, same ? 384 : 256, 0);
    const gfr_ref::Descriptor other = env.make_desc(second_stream, 128, 0);
    dropped = held.addr;
    waiting = same ? held.addr + 256 : other.addr;
    reissued_at = 0;
    waiting_at = 0;
    env.queue_desc(held);
    env.note("%s: the first read of stream %u is dropped and its reissue held for %llu cycles", names[round], first_stream,
             static_cast<unsigned long long>(reissue_hold));
    if (!env.run_until([&] { return reissued_at != 0; }, 4 * TIMEOUT_CYCLES, "reissue of the dropped read")) return false;
    if (!same) {
      env.run(200);
      env.queue_desc(other);
    }

    // Follow the tags until the reissue has finished
    unsigned most = 0;
    while (env.completer.finished_at.count(held.addr) == 0 && env.cycle < reissued_at + 2 * reissue_hold &&
           !env.error_limit()) {
      most = std::max<unsigned>(most, env.reg_read(GFR_FN_TAGS_USED(func)));
    }
    const uint64_t finished = env.completer.finished_at.count(held.addr) != 0 ? env.completer.finished_at[held.addr] : 0;
    env.note("%s: reissue requested at cycle %llu and finished at %llu, waiting read requested at %llu, FN_TAGS_USED read "
             "up to %u meanwhile",
             names[round], static_cast<unsigned long long>(reissued_at), static_cast<unsigned long long>(finished),
             static_cast<unsigned long long>(waiting_at), most);
    if (finished == 0) env.error("%s: the reissue never finished", names[round]);
    if (waiting_at != 0 && waiting_at < finished) {
      env.error("%s: requested at cycle %llu while function %u held its quota of %u tags with a reissue in flight",
                names[round], static_cast<unsigned long long>(waiting_at), func, quota);
    }
    if (most > quota) env.error("%s: FN_TAGS_USED(%u) read %u against a tag quota of %u", names[round], func, most, quota);
    if (!env.drain(200000)) return false;
  }
  env.check_counters(true);
  return env.check_pools_idle();
}

bool test_bank_bound(Env& env) {
  const uint64_t warm_cycles = 3000;
  const uint64_t measure_cycles = CFG.build == 0 ? 40000 : 100000;
  env.controller.initial_limit = 128;
  env.controller.credit_at_forward = true;
  env.controller.ready_prob = 1.0;
  env.completer.cfg.rcb = 64;
  env.completer.cfg.max_payload = 512;
  env.completer.cfg.delay_min = 100;
  env.completer.cfg.delay_max = 400;
  env.completer.cfg.gap_prob = 0.0;
  env.completer.cfg.rate = 1.0;
  env.consumer.window.assign(TDEST_STREAMS, 1024);
  env.consumer.max_chunk = 255;
  env.consumer.ready_prob = 1.0;
  env.consumer.return_prob = 1.0;
  env.producer.valid_prob = 1.0;
  env.watchdog = 20000;

  // Count the ports over the measured window
  bool feeding = false;
  bool measuring = false;
  uint64_t cycles = 0;
  uint64_t beats_in = 0;
  uint64_t ready_low = 0;
  uint64_t beats_out = 0;
  uint64_t idle_in = 0;
  env.on_tick = [&env, &feeding] {
    if (!feeding) return;
    for (unsigned s = 0; s < CFG.streams; ++s) {
      if (env.producer.pending[s].size() < 2) {
        env.queue_desc(env.make_desc(s, short_length(env), static_cast<unsigned>(env.range(0, 4095))));
      }
    }
  };
  env.on_observe = [&] {
    if (!env.init_seen) return;
    if (!env.top->cpl_ready) ready_low++;
    if (!measuring) return;
    cycles++;
    if (env.top->cpl_valid && env.top->cpl_ready) beats_in++;
    if (!env.top->cpl_valid) idle_in++;
    if (env.top->m_axis_tvalid && env.top->m_axis_tready) beats_out++;
  };
  if (!env.reset_and_init()) return false;
  if (!env.configure(true)) return false;
  feeding = true;
  env.note("short reads of 1 to 320 bytes at any alignment on %u streams, completions offered back to back, credit "
           "returned at once",
           CFG.streams);
  env.note("run with +perf=N to have each bank's write queue depths printed every N cycles");

  env.run(warm_cycles);
  measuring = true;
  for (uint64_t done = 0; done < measure_cycles && !env.error_limit(); done += 10000) {
    env.run(std::min<uint64_t>(10000, measure_cycles - done));
    env.note("cycle %llu: %llu completion beats in over %llu cycles, %llu output beats, completion ready low %llu cycles",
             static_cast<unsigned long long>(env.cycle), static_cast<unsigned long long>(beats_in),
             static_cast<unsigned long long>(cycles), static_cast<unsigned long long>(beats_out),
             static_cast<unsigned long long>(ready_low));
  }
  measuring = false;
  feeding = false;
  const double in_rate = cycles > 0 ? static_cast<double>(beats_in) / static_cast<double>(cycles) : 0.0;
  const double out_rate = cycles > 0 ? static_cast<double>(beats_out) / static_cast<double>(cycles) : 0.0;
  std::printf("[%s] figure: completion beats %.4f a cycle, output beats %.4f a cycle over %llu cycles, completion ready "
              "low in %llu cycles after initialization\n",
              env.name.c_str(), in_rate, out_rate, static_cast<unsigned long long>(cycles),
              static_cast<unsigned long long>(ready_low));

  // The bound means something only if the completions came in every cycle
  if (in_rate < 0.95) {
    env.error("completions came at %.4f beats a cycle (%llu cycles without one), under the 0.95 the test needs", in_rate,
              static_cast<unsigned long long>(idle_in));
  }
  if (ready_low != 0) env.error("completion ready low in %llu cycles after initialization", static_cast<unsigned long long>(ready_low));
  if (!env.drain(1000000)) return false;
  env.on_tick = nullptr;
  env.on_observe = nullptr;
  env.check_counters(true);
  return env.check_pools_idle();
}

}  // namespace tb
