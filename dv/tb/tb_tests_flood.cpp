// Completion floods in mixed orders

#include <algorithm>
#include <cstdio>
#include <map>
#include <string>
#include <utility>
#include <vector>

#include "gfr_regs.h"
#include "tb_bits.h"
#include "tb_env.h"

namespace tb {

namespace {

using gfr_ref::Descriptor;

constexpr uint64_t LATENCY_TARGET = 16;

// Output quiet this long before a probe's completions are sent, and before any other finishing
// completion for its read to be timed. A beat of another stream before the timed read's first
// beat spoils the sample, because it shows a grant at the output.
constexpr uint64_t PROBE_QUIET = 8;
constexpr uint64_t QUIET_CYCLES = 2;


// A timed read whose first beat has not left by then counts with this latency
constexpr uint64_t LATENCY_LIMIT = 400;

// Reads finishing in consecutive cycles that every round must see, and the bursts of
// one-completion reads held back and then sent one a cycle to make sure of it. A burst gathers for
// far less than the timeout, so none of its reads expires.
constexpr uint64_t STREAK_TARGET = 8;
constexpr unsigned BURST_READS = 12;
constexpr uint64_t BURST_GATHER_LIMIT = 300;
constexpr uint64_t BURST_LEAD = 16;

constexpr unsigned TIMEOUT_US = 10;
constexpr unsigned QUARANTINE_US = 40;

// Held completions wait until the test sends them
constexpr int HOLD_DELAY = 100000000;

// Completion header fields
constexpr int HDR_STATUS_LSB = 32;
constexpr int HDR_TAG_LSB = 51;

constexpr int NO_STREAM = -1;

// Descriptor kinds: one read of one one-beat completion, reads whose completions are all one
// beat, and completions of several beats
enum Kind : unsigned { KIND_SINGLE = 0, KIND_RUN, KIND_MULTI, KINDS };
const char* const KIND_NAMES[KINDS] = {"one-completion", "one-beat run", "multi-beat"};

// Shares of the kinds in the descriptors fed during a phase
const double MIXES[][KINDS] = {{0.8, 0.1, 0.1}, {0.1, 0.8, 0.1}, {0.15, 0.15, 0.7}, {0.34, 0.33, 0.33}};
constexpr unsigned MIX_COUNT = 4;

// Error classes of the offset coverage
enum ErrClass : unsigned { ERR_CLASS_UR = 0, ERR_CLASS_CA, ERR_CLASSES };
const char* const ERR_CLASS_NAMES[ERR_CLASSES] = {"UR", "CA"};

struct Layout {
  unsigned rounds = 0;
  uint64_t round_cycles = 0;
  uint64_t round_limit = 0;
  unsigned delay_min = 0;
  unsigned delay_max = 0;
  size_t backlog_beats = 0;
  uint64_t phase_min = 0;
  uint64_t phase_max = 0;
  unsigned late_cap = 0;
  unsigned final_first_cap = 0;
  unsigned probes = 0;
  uint64_t probe_spacing = 0;
  uint64_t quiet_limit = 0;
  uint32_t multi_max = 0;

  // Reads of these completion counts must see a UR and a CA at every completion
  std::vector<unsigned> required_pieces;
  unsigned longest_run = 0;
};

Layout build_layout() {
  Layout layout;
  if (CFG.build == 0) {
    layout.rounds = 8;
    layout.round_cycles = 12000;
    layout.round_limit = 60000;
    layout.delay_min = 60;
    layout.delay_max = 200;
    layout.backlog_beats = 500;
    layout.phase_min = 200;
    layout.phase_max = 800;
    layout.late_cap = 8;
    layout.final_first_cap = 8;
    layout.probes = 5;
    layout.probe_spacing = 1200;
    layout.quiet_limit = 3000;
    layout.multi_max = 4096;
    layout.required_pieces = {1, 4, 8};
    layout.longest_run = 4;
  } else {
    layout.rounds = 14;
    layout.round_cycles = 3500;
    layout.round_limit = 30000;
    layout.delay_min = 20;
    layout.delay_max = 60;
    layout.backlog_beats = 200;
    layout.phase_min = 100;
    layout.phase_max = 400;
    layout.late_cap = 4;
    layout.final_first_cap = 4;
    layout.probes = 5;
    layout.probe_spacing = 400;
    layout.quiet_limit = 800;
    layout.multi_max = 2048;
    layout.required_pieces = {1, 2, 8};
    layout.longest_run = 2;
  }
  return layout;
}

struct Shape {
  unsigned kind = KIND_SINGLE;
  unsigned rcb = 0;
  unsigned max_payload = 0;
};

// Completions of a read cut at the boundary alone
unsigned pieces_of(uint64_t addr, uint32_t length, unsigned rcb) {
  return static_cast<unsigned>((addr % rcb + length + rcb - 1) / rcb);
}

std::vector<unsigned> streams_of(const Env& env, unsigned func) {
  std::vector<unsigned> streams;
  for (unsigned s = 0; s < CFG.streams; ++s) {
    if (env.ref.stream_func(s) == func) streams.push_back(s);
  }
  return streams;
}

// A first issue held back until its reissue goes out, or until its stream or function ends it
struct HeldRead {
  uint64_t addr = 0;
  unsigned issue = 0;
  unsigned func = 0;
  unsigned stream = 0;
  bool released = false;
};

// The UR or CA planned for a tag's current read
struct ErrPlan {
  bool valid = false;
  unsigned cls = 0;
  unsigned pieces = 0;
  unsigned piece = 0;
};

// A read at its stream's head whose finishing completion came with the output quiet
struct Candidate {
  unsigned stream = 0;
  uint64_t addr = 0;
  uint64_t finish = 0;
  unsigned kind = 0;
};

struct LatencySample {
  unsigned stream = 0;
  uint64_t addr = 0;
  uint64_t finish = 0;
  uint64_t latency = 0;
  unsigned kind = 0;
  bool probe = false;
};

// What one round saw
struct RoundFigures {
  uint64_t cycles = 0;
  uint64_t beats = 0;
  uint64_t probe_cycles = 0;
  uint64_t probe_beats = 0;
  uint64_t finishes = 0;
  uint64_t longest_streak = 0;
  unsigned longest_run = 0;
  unsigned bursts = 0;
  uint64_t tag_changes = 0;
  unsigned phases[2] = {};
  unsigned holds = 0;
  unsigned held_done = 0;
  uint64_t reset_done = 0;
  uint64_t halt = 0;
  uint64_t clear = 0;
  unsigned samples = 0;
  unsigned probes = 0;
  unsigned spoiled = 0;
  uint64_t quiet_worst = 0;
  LatencySample worst;
};

class Flood {
 public:
  Flood(Env& env, const Layout& layout)
      : layout_(layout),
        env_(env),
        feed_(CFG.streams, true),
        tag_plan_(1024),
        covered_(ERR_CLASSES, std::vector<uint32_t>(CFG.max_mrrs / 64 + 2, 0)),
        next_piece_(ERR_CLASSES, std::vector<unsigned>(CFG.max_mrrs / 64 + 2, 0)) {}

  bool bring_up() {
    env_.controller.initial_limit = NP_WINDOW;
    env_.controller.credit_at_forward = true;
    env_.controller.forward_delay = 8;
    env_.controller.ready_prob = 1.0;
    env_.completer.cfg.rcb = CFG.build == 0 ? 128 : 64;
    env_.completer.cfg.max_payload = 0;
    env_.completer.cfg.rate = 1.0;
    env_.completer.cfg.gap_prob = 0.0;
    env_.completer.cfg.delay_min = layout_.delay_min;
    env_.completer.cfg.delay_max = layout_.delay_max;
    env_.consumer.ready_prob = 1.0;
    env_.consumer.return_prob = 1.0;
    env_.consumer.max_chunk = 255;

    // Small windows, so a held stream soon has no credit left at the engine
    env_.consumer.window.assign(TDEST_STREAMS, 0);
    for (unsigned s = 0; s < CFG.streams; ++s) env_.consumer.window[s] = static_cast<unsigned>(env_.range(2, 16));
    env_.producer.valid_prob = 1.0;
    env_.watchdog = 40000;
    if (!env_.reset_and_init() || !env_.configure(true)) return false;
    env_.regs.ready_prob = 1.0;

    // Ticks as short as the wheel allows and the shortest timeout, with a quarantine well past
    // the longest delay of a completion
    env_.reg_write(GFR_TICK_CYCLES, CFG.tags);
    env_.reg_write(GFR_QUAR_TIME_US, QUARANTINE_US);
    for (unsigned f = 0; f < CFG.funcs; ++f) {
      env_.reg_write(GFR_FN_SH_TIMEOUT_US(f), TIMEOUT_US);
      if (!commit(f)) return false;
      const uint32_t live = env_.reg_read(GFR_FN_LIVE_TIMEOUT_US(f));
      if (live != TIMEOUT_US) env_.error("FN_LIVE_TIMEOUT_US(%u) reads %u after committing %u", f, live, TIMEOUT_US);
    }
    timeout_cycles_ = static_cast<uint64_t>(TIMEOUT_US) * CFG.tags;
    env_.completer.cfg.delay_limit = static_cast<uint64_t>(QUARANTINE_US) * CFG.tags;

    env_.completer.policy = [this](const Request& request, const gfr_ref::RequestView& view) {
      return plan(request, view);
    };
    env_.completer.defer = [this](uint64_t read_addr) { return deferred(read_addr); };
    env_.on_tick = [this] { tick(); };
    env_.on_observe = [this] { observe(); };
    next_phase();
    return env_.ok();
  }

  // One round: a function reset, an abort and its clear, and the probes, all under the flood
  bool round(unsigned index) {
    RoundFigures& figures = open_round();
    const unsigned reset_func = index % CFG.funcs;
    reset_func_ = static_cast<int>(reset_func);

    // Keep the stream to abort and the probe stream off the function to reset
    unsigned abort_stream = 0;
    do {
      abort_stream = static_cast<unsigned>(env_.range(0, CFG.streams - 1));
    } while (env_.ref.stream_func(abort_stream) == reset_func);
    unsigned probe_stream = 0;
    do {
      probe_stream = static_cast<unsigned>(env_.range(0, CFG.streams - 1));
    } while (env_.ref.stream_func(probe_stream) == reset_func || probe_stream == abort_stream);
    const unsigned abort_func = env_.ref.stream_func(abort_stream);
    env_.consumer.hold[abort_stream] = false;

    // Allow the abort before the policy write, because an expiry can halt the stream as soon as
    // the commit has copied the policy, before the commit is seen to end
    env_.allow_abort(abort_stream);
    if (!set_policy(abort_stream, GFR_POLICY_ABORT)) return false;
    abort_stream_ = static_cast<int>(abort_stream);
    trigger_sent_ = false;

    // Let the probe stream drain before its first probe
    feed_[probe_stream] = false;
    env_.consumer.hold[probe_stream] = false;
    probe_stream_ = static_cast<int>(probe_stream);
    probe_due_ = env_.cycle + layout_.probe_spacing / 2;

    const uint64_t start = env_.cycle;
    const uint64_t reset_at = start + env_.range(layout_.round_cycles / 8, layout_.round_cycles / 2);
    env_.note("round %u: function %u reset at cycle %llu, stream %u of function %u to abort, probes on stream %u",
              index, reset_func, static_cast<unsigned long long>(reset_at), abort_stream, abort_func, probe_stream);

    enum AbortState : unsigned { WAIT_HALT, DRAIN, CLEARING, CLEARED };
    unsigned state = WAIT_HALT;
    bool reset_done = false;
    uint64_t next_poll = start;
    auto over = [&] {
      return reset_done && state == CLEARED && figures.probes + figures.spoiled >= layout_.probes &&
             probe_state_ == PROBE_IDLE && env_.cycle >= start + layout_.round_cycles;
    };
    while (!over()) {
      env_.run(32);
      if (env_.error_limit()) return false;
      if (env_.cycle > start + layout_.round_limit) {
        env_.error("round %u: not over %llu cycles after its start (function reset %s, abort state %u, %u of %u probes)",
                   index, static_cast<unsigned long long>(env_.cycle - start), reset_done ? "done" : "not done", state,
                   figures.probes + figures.spoiled, layout_.probes);
        return false;
      }
      if (!reset_done && env_.cycle >= reset_at) {
        if (!reset_function(reset_func, figures)) return false;
        reset_done = true;
      }
      if (state == WAIT_HALT && env_.cycle >= next_poll) {
        next_poll = env_.cycle + 128;
        if (env_.reg_read(GFR_ST_STATUS(abort_stream)) & GFR_ST_STATUS_HALTED) {
          // From now on a descriptor of the stream must leave flushed
          env_.ref.set_halted(abort_stream, true);
          feed_[abort_stream] = false;
          env_.producer.pending[abort_stream].clear();

          // Send the held first issues of the stream now. The abort has quarantined their tags,
          // and the drain can outlast the quarantine time.
          release_held([abort_stream](const HeldRead& held) { return held.stream == abort_stream; });
          figures.halt = env_.cycle - start;
          aborts_++;
          state = DRAIN;
        }
      } else if (state == DRAIN && env_.ref.head(abort_stream) == nullptr && env_.producer.pending[abort_stream].empty() &&
                 !env_.producer.holding(abort_stream)) {
        release_held([abort_stream](const HeldRead& held) { return held.stream == abort_stream; });
        env_.ref.set_halted(abort_stream, false);
        env_.reg_write(GFR_ST_CTRL(abort_stream), GFR_ST_CTRL_ENABLE | GFR_ST_CTRL_HALT_CLEAR);
        next_poll = env_.cycle;
        state = CLEARING;
      } else if (state == CLEARING && env_.cycle >= next_poll) {
        next_poll = env_.cycle + 64;
        if (!(env_.reg_read(GFR_ST_STATUS(abort_stream)) & GFR_ST_STATUS_HALTED)) {
          figures.clear = env_.cycle - start;
          if (!set_policy(abort_stream, GFR_POLICY_REISSUE)) return false;
          env_.allow_abort(abort_stream, false);
          abort_stream_ = NO_STREAM;
          feed_[abort_stream] = true;
          state = CLEARED;
        }
      }
    }
    probe_stream_ = NO_STREAM;
    feed_[probe_stream] = true;
    close_round(index);
    return !env_.error_limit();
  }

  // Stop feeding, let every held credit go and drain, then compare the counters
  bool finish() {
    feeding_ = false;
    for (unsigned s = 0; s < CFG.streams; ++s) env_.consumer.hold[s] = false;
    const bool drained = env_.drain(2000000);
    env_.on_tick = nullptr;
    env_.on_observe = nullptr;
    env_.completer.defer = nullptr;
    summary();
    if (!drained) return false;

    const CompleterStats& st = env_.completer.stats;
    env_.check_counters(false);
    const unsigned bank = GFR_CNT_GLOBAL_BANK;
    env_.expect_counter(bank, GFR_EVT_READ_REISSUED, st.reissues, "read_reissued");
    env_.expect_counter_range(bank, GFR_EVT_READ_TIMEOUT, st.reissues + aborts_, expiries_planned_, "read_timeout");
    env_.expect_counter(bank, GFR_EVT_STREAM_ABORT, aborts_, "stream_abort");
    env_.check_pools_idle();
    judge_stimulus();
    return env_.ok();
  }

 private:
  enum ProbeState : unsigned { PROBE_IDLE, PROBE_ISSUING, PROBE_QUIETING, PROBE_SENT };

  //
  // Traffic
  //

  void tick() {
    if (env_.cycle >= phase_end_) next_phase();
    step_probe();
    step_burst();
    if (!feeding_) return;
    if (env_.completer.ready_beats(env_.cycle) > layout_.backlog_beats) return;
    for (unsigned s = 0; s < CFG.streams; ++s) {
      if (feed_[s] && env_.producer.pending[s].size() < 2) env_.queue_desc(make(s, pick_kind()));
    }
  }

  // Alternate runs of one read with rotations over 8 to 32 reads, pick the kinds fed, and hold
  // or return the credits of a few streams
  void next_phase() {
    order_runs_ = !order_runs_;
    mix_ = static_cast<unsigned>(env_.range(0, MIX_COUNT - 1));
    CompleterCfg& cfg = env_.completer.cfg;
    cfg.runs = order_runs_;
    cfg.in_order = order_runs_;
    cfg.rotation = order_runs_ ? 0 : static_cast<unsigned>(env_.range(8, 32));
    phase_end_ = env_.cycle + env_.range(layout_.phase_min, layout_.phase_max);
    if (round_ != nullptr) round_->phases[order_runs_ ? 0 : 1]++;
    if (!feeding_ || probe_state_ != PROBE_IDLE) return;

    unsigned held_done = 0;
    for (unsigned s = 0; s < CFG.streams; ++s) {
      if (static_cast<int>(s) == abort_stream_ || static_cast<int>(s) == probe_stream_) continue;
      if (env_.consumer.hold[s]) {
        held_done += done_at_head(s) ? 1 : 0;
        if (env_.uniform() < 0.5) env_.consumer.hold[s] = false;
      } else if (env_.uniform() < 0.08 && !env_.ref.func_in_reset(env_.ref.stream_func(s))) {
        env_.consumer.hold[s] = true;
        if (round_ != nullptr) round_->holds++;
      }
    }
    if (round_ != nullptr) round_->held_done = std::max(round_->held_done, held_done);
  }

  // Whether the first read of the stream's head descriptor has all its data
  bool done_at_head(unsigned stream) {
    gfr_ref::DescEntry* head = env_.ref.head(stream);
    if (head == nullptr || head->next_beat != 0 || head->flushed) return false;
    auto read = head->reads.find(head->desc.addr);
    return read != head->reads.end() && read->second.has_outcome;
  }

  unsigned pick_kind() {
    const double pick = env_.uniform();
    if (pick < MIXES[mix_][KIND_SINGLE]) return KIND_SINGLE;
    if (pick < MIXES[mix_][KIND_SINGLE] + MIXES[mix_][KIND_RUN]) return KIND_RUN;
    return KIND_MULTI;
  }

  // A descriptor of the kind at a random alignment. A probe is one read, inside one MRRS block.
  Descriptor make(unsigned stream, unsigned kind, bool probe = false) {
    const unsigned bus = CFG.data_bytes;
    const unsigned mrrs = 512;
    Shape shape;
    shape.kind = kind;
    uint32_t length = 1;
    unsigned offset = static_cast<unsigned>(env_.range(0, 4095));
    if (probe) offset = offset / mrrs * mrrs + offset % (mrrs / 4);
    if (kind == KIND_SINGLE) {
      shape.rcb = CFG.build == 0 ? 128 : 64;
      const unsigned room = std::min(shape.rcb - offset % shape.rcb, bus - (offset & 3));
      length = static_cast<uint32_t>(env_.range(1, room));
    } else if (kind == KIND_RUN && CFG.build == 0) {
      // Every completion of 64 or 128 bytes fits one beat at any alignment
      shape.rcb = env_.uniform() < 0.5 ? 64 : 128;
      const uint32_t most = probe ? mrrs - offset % mrrs : 2048;
      length = static_cast<uint32_t>(env_.range(shape.rcb - offset % shape.rcb + 1, most));
    } else if (kind == KIND_RUN) {
      // A non-final completion ends on a 64-byte boundary, so only a read that starts in the
      // second half of a line has two one-beat completions
      shape.rcb = 64;
      offset = offset / 64 * 64 + static_cast<unsigned>(env_.range(32, 63));
      length = static_cast<uint32_t>(64 - offset % 64 + env_.range(1, 32));
    } else {
      shape.rcb = CFG.build == 0 ? 128 : 64;
      shape.max_payload = CFG.build == 0 || env_.uniform() < 0.5 ? 4 * shape.rcb : 0;
      if (probe) {
        length = static_cast<uint32_t>(env_.range(shape.rcb + 1, mrrs - offset % mrrs));
      } else {
        length = static_cast<uint32_t>(env_.range(1, layout_.multi_max));
      }
    }
    const Descriptor desc = env_.make_desc(stream, length, offset);
    shapes_[desc.addr] = shape;
    if (!probe) kinds_fed_[kind]++;
    return desc;
  }

  // Faults of one read: held first issues, final completions first, UR and CA at each completion
  // in turn, poison, and on the stream to abort a lost read and slow ones
  FaultPlan plan(const Request& request, const gfr_ref::RequestView& view) {
    FaultPlan result;
    tag_plan_[request.tag & 0x3FF] = ErrPlan();
    if (view.desc == nullptr) return result;
    const unsigned stream = view.desc->desc.stream;
    auto found = shapes_.find(view.desc->desc.addr);
    const Shape shape = found == shapes_.end() ? Shape{KIND_SINGLE, env_.completer.cfg.rcb, 0} : found->second;
    result.rcb = shape.rcb;
    result.max_payload = shape.max_payload;

    // Send the expired issue's completions while the reissue is in flight
    if (view.reissue) {
      release_held([&request](const HeldRead& held) { return held.addr == request.addr; });
      return result;
    }
    if (view.desc->desc.addr == probe_desc_) {
      result.delay = HOLD_DELAY;
      probe_addr_ = request.addr;
      probe_issued_ = true;
      return result;
    }
    if (joins_burst(stream, shape, found != shapes_.end())) {
      result.delay = HOLD_DELAY;
      burst_.push_back(std::make_pair(request.addr, view.read->issues));
      return result;
    }
    if (static_cast<int>(stream) == abort_stream_) {
      if (!trigger_sent_) {
        result.drop = true;
        trigger_sent_ = true;
        expiries_planned_++;
      } else if (env_.uniform() < 0.5) {
        result.delay = static_cast<int>(env_.range(layout_.delay_min, timeout_cycles_ * 3 / 4));
        expiries_planned_++;
      }
      return result;
    }

    // Errors come more often on reads of a completion count that has not yet had one at every
    // completion
    const bool known = shape.max_payload <= shape.rcb;
    const unsigned pieces = known ? pieces_of(request.addr, request.length, shape.rcb) : 1;
    const size_t count_slot = std::min<size_t>(pieces, next_piece_[0].size() - 1);
    unsigned lacking = ERR_CLASSES;
    for (unsigned cls = 0; cls < ERR_CLASSES; ++cls) {
      if (known && pieces >= 2 && next_piece_[cls][count_slot] < pieces) lacking = cls;
    }
    const double err_share = lacking < ERR_CLASSES ? 0.3 : 0.04;
    const double pick = env_.uniform();
    if (pick < 0.004 && round_late_ < layout_.late_cap) {
      result.late = true;
      result.delay = HOLD_DELAY;
      HeldRead held;
      held.addr = request.addr;
      held.issue = view.read->issues;
      held.func = request.func;
      held.stream = stream;
      held_.push_back(held);
      round_late_++;
      expiries_planned_++;
    } else if (pick < 0.008 && known && pieces >= 2 && round_final_first_ < layout_.final_first_cap) {
      result.final_first = true;
      round_final_first_++;
      final_firsts_++;
      expiries_planned_++;
    } else if (pick < 0.008 + err_share && known) {
      unsigned cls = env_.uniform() < 0.5 ? ERR_CLASS_UR : ERR_CLASS_CA;
      if (lacking < ERR_CLASSES) cls = lacking;
      unsigned& next = next_piece_[cls][count_slot];
      const unsigned piece = next++ % pieces;
      result.err_piece = static_cast<int>(piece);
      result.err_status = cls == ERR_CLASS_UR ? STATUS_UR : (env_.uniform() < 0.25 ? STATUS_CRS : STATUS_CA);
      if (piece > 0 && env_.uniform() < 0.3) result.poison_piece = static_cast<int>(env_.range(0, piece - 1));
      ErrPlan& slot = tag_plan_[request.tag & 0x3FF];
      slot.valid = true;
      slot.cls = cls;
      slot.pieces = pieces;
      slot.piece = piece;
      errors_planned_++;
    } else if (pick < 0.03 + err_share) {
      const unsigned most = known ? pieces : std::max<unsigned>(1, request.length / shape.max_payload);
      result.poison_piece = static_cast<int>(env_.range(0, most - 1));
      poisons_planned_++;
    }
    return result;
  }

  template <typename Match>
  void release_held(const Match& match) {
    for (HeldRead& held : held_) {
      if (held.released || !match(held)) continue;
      if (!env_.completer.retime(held.addr, held.issue, env_.cycle + env_.range(0, 64))) {
        env_.error("no held completions of read 0x%llx issue %u", static_cast<unsigned long long>(held.addr), held.issue);
      }
      held.released = true;
      held_released_++;
    }
  }

  // Commit a function's shadow settings, polling until the commit is no longer pending
  bool commit(unsigned func) {
    env_.reg_write(GFR_FN_CTRL(func), (env_.ref.func_enabled(func) ? GFR_FN_CTRL_ENABLE : 0) | GFR_FN_CTRL_COMMIT);
    return env_.poll_reg(
        GFR_FN_STATUS(func), [](uint32_t value) { return (value & GFR_FN_STATUS_COMMIT_PENDING) == 0; }, 20000,
        "commit of shadow settings");
  }

  bool set_policy(unsigned stream, unsigned policy) {
    env_.reg_write(GFR_ST_SH_POLICY(stream), policy);
    if (!commit(env_.ref.stream_func(stream))) return false;
    const uint32_t live = env_.reg_read(GFR_ST_LIVE_POLICY(stream));
    if (live != policy) env_.error("ST_LIVE_POLICY(%u) reads %u after committing %u", stream, live, policy);
    return !env_.error_limit();
  }

  // Reset a function in mid-flood. Its held reads are sent once no completion of it can be
  // taken any more, then its streams get their credit back, close and start again.
  bool reset_function(unsigned func, RoundFigures& figures) {
    const std::vector<unsigned> streams = streams_of(env_, func);
    resetting_ = true;
    for (unsigned s : streams) {
      feed_[s] = false;
      env_.producer.pending[s].clear();
    }
    env_.reset_write(func);
    if (!env_.wait_reset_done(func)) return false;
    figures.reset_done = env_.reset_done_cycle(func) - env_.reset_write_cycle(func);
    const uint64_t quiet_from = env_.reset_answer_cycle(func) + RESET_DROP_CYCLES + 8;
    if (env_.cycle < quiet_from) env_.run(quiet_from - env_.cycle);
    release_held([func](const HeldRead& held) { return held.func == func; });
    env_.reg_write(GFR_FN_IRQ_STATUS(func), GFR_FIRQ_RESET_DONE);
    for (unsigned s : streams) env_.consumer.hold[s] = false;
    auto closed = [this, &streams] {
      for (unsigned s : streams) {
        if (env_.ref.null_owed(s)) return false;
      }
      return true;
    };
    if (!env_.run_until(closed, 20000, "null beats of the reset function's streams")) return false;
    env_.enable_func(func, true);
    for (unsigned s : streams) env_.enable_stream(s, true);
    for (unsigned s : streams) feed_[s] = true;
    resetting_ = false;
    resets_++;
    return !env_.error_limit();
  }

  //
  // Bursts
  //

  // Gather one-completion reads while no probe runs, send them one a cycle ahead of the flood,
  // and start again until the round has seen its streak of reads finishing in consecutive cycles
  void step_burst() {
    if (burst_state_ == BURST_IDLE) {
      if (round_ == nullptr || !feeding_ || resetting_ || probe_state_ != PROBE_IDLE) return;
      if (round_->longest_streak >= STREAK_TARGET) return;
      burst_.clear();
      burst_start_ = env_.cycle;
      burst_state_ = BURST_GATHERING;
    } else if (burst_state_ == BURST_GATHERING) {
      const bool full = burst_.size() >= BURST_READS;
      if (!full && feeding_ && env_.cycle - burst_start_ < BURST_GATHER_LIMIT) return;
      const uint64_t first = env_.cycle + BURST_LEAD;
      for (size_t i = 0; i < burst_.size(); ++i) {
        if (!env_.completer.retime(burst_[i].first, burst_[i].second, first + i, true)) {
          env_.error("no held completion of burst read 0x%llx", static_cast<unsigned long long>(burst_[i].first));
        }
      }
      burst_end_ = first + burst_.size() + PROBE_QUIET;
      if (round_ != nullptr) round_->bursts++;
      burst_state_ = BURST_SENT;
    } else if (env_.cycle > burst_end_) {
      burst_state_ = BURST_IDLE;
    }
  }

  // Whether a new read joins the burst being gathered. Its stream must not abort, time a probe
  // or belong to the function that this round resets.
  bool joins_burst(unsigned stream, const Shape& shape, bool known) const {
    if (burst_state_ != BURST_GATHERING || burst_.size() >= BURST_READS) return false;
    if (!known || shape.kind != KIND_SINGLE) return false;
    if (static_cast<int>(stream) == abort_stream_ || static_cast<int>(stream) == probe_stream_) return false;
    const unsigned func = env_.ref.stream_func(stream);
    return static_cast<int>(func) != reset_func_ && !env_.ref.func_in_reset(func);
  }

  //
  // Probes
  //

  // Issue a probe read with its completions held, then hold every other stream's credit, and
  // hold back the completions of the streams that still have some, until the output is quiet.
  // The probe's completions then go ahead of the flood, its first beat is timed, and the
  // credits come back in one burst.
  void step_probe() {
    if (probe_stream_ == NO_STREAM || round_ == nullptr) return;
    const unsigned stream = static_cast<unsigned>(probe_stream_);
    if (probe_state_ == PROBE_IDLE) {
      if (env_.cycle < probe_due_ || resetting_ || round_->probes + round_->spoiled >= layout_.probes) return;
      if (burst_state_ != BURST_IDLE) return;
      if (env_.ref.head(stream) != nullptr || !env_.producer.pending[stream].empty() || env_.producer.holding(stream)) return;
      probe_kind_ = (probe_kind_ + 1) % KINDS;
      probe_issued_ = false;
      const Descriptor desc = make(stream, probe_kind_, true);
      probe_desc_ = desc.addr;
      env_.queue_desc(desc);
      probe_state_ = PROBE_ISSUING;
    } else if (probe_state_ == PROBE_ISSUING && probe_issued_) {
      for (unsigned s = 0; s < CFG.streams; ++s) env_.consumer.hold[s] = s != stream;
      probe_start_ = env_.cycle;
      probe_state_ = PROBE_QUIETING;
    } else if (probe_state_ == PROBE_QUIETING) {
      const bool silent = env_.cycle > last_out_ + PROBE_QUIET;
      const bool late = env_.cycle - probe_start_ > layout_.quiet_limit;
      if (!silent && !late) return;
      round_->quiet_worst = std::max(round_->quiet_worst, env_.cycle - probe_start_);
      send_probe(stream, !silent);
    } else if (probe_state_ == PROBE_SENT && env_.cycle - probe_sent_ > LATENCY_LIMIT) {
      env_.error("probe 0x%llx on stream %u: no beat %llu cycles after its completions were sent",
                 static_cast<unsigned long long>(probe_addr_), stream, static_cast<unsigned long long>(LATENCY_LIMIT));
      round_->spoiled++;
      end_probe();
    }
  }

  // Send the probe's completions ahead of the flood. One sent before every other stream fell
  // silent, so that it does not expire, is not timed.
  void send_probe(unsigned stream, bool spoiled) {
    gfr_ref::DescEntry* head = env_.ref.head(stream);
    if (head == nullptr || head->desc.addr != probe_addr_ || head->next_beat != 0) {
      env_.error("probe 0x%llx not at the head of stream %u", static_cast<unsigned long long>(probe_addr_), stream);
    }
    if (env_.consumer.available(stream) < 1) {
      env_.error("probe 0x%llx has no credit on stream %u", static_cast<unsigned long long>(probe_addr_), stream);
    }
    if (!env_.completer.retime(probe_addr_, 1, env_.cycle, true)) {
      env_.error("no held completions of probe 0x%llx", static_cast<unsigned long long>(probe_addr_));
    }
    if (spoiled) {
      env_.note("probe 0x%llx sent untimed: output not quiet %llu cycles after the hold",
                static_cast<unsigned long long>(probe_addr_), static_cast<unsigned long long>(env_.cycle - probe_start_));
    }
    probe_spoiled_ = spoiled;
    probe_sent_ = env_.cycle;
    probe_state_ = PROBE_SENT;
  }

  // While a probe is timed, a stream with credit left gets no completion, so it cannot send
  bool deferred(uint64_t read_addr) {
    if (probe_state_ != PROBE_QUIETING && probe_state_ != PROBE_SENT) return false;
    const gfr_ref::DescEntry* desc = env_.ref.find(read_addr);
    if (desc == nullptr) return false;
    const unsigned stream = desc->desc.stream;
    return static_cast<int>(stream) != probe_stream_ && env_.consumer.available(stream) > 0;
  }

  // First beat of the probe stream
  void probe_beat(unsigned stream) {
    auto finished = env_.completer.finished_at.find(probe_addr_);
    if (finished == env_.completer.finished_at.end() || finished->second < probe_sent_) {
      env_.error("probe 0x%llx left before its last completion", static_cast<unsigned long long>(probe_addr_));
    } else if (probe_spoiled_) {
      round_->spoiled++;
    } else {
      Candidate candidate;
      candidate.stream = stream;
      candidate.addr = probe_addr_;
      candidate.finish = finished->second;
      candidate.kind = probe_kind_;
      sample(candidate, env_.cycle - candidate.finish, true);
    }
    end_probe();
  }

  void end_probe() {
    for (unsigned s = 0; s < CFG.streams; ++s) env_.consumer.hold[s] = false;
    probe_state_ = PROBE_IDLE;
    probe_due_ = env_.cycle + env_.range(layout_.probe_spacing / 2, layout_.probe_spacing);
  }

  //
  // Port watch
  //

  void observe() {
    const Vgfr_top& top = *env_.top;
    const uint64_t now = env_.cycle;
    RoundFigures* figures = round_;
    const bool probing = probe_state_ != PROBE_IDLE;
    const bool beat_in = top.cpl_valid && top.cpl_ready;
    if (figures != nullptr) {
      (probing ? figures->probe_cycles : figures->cycles)++;
      if (beat_in) (probing ? figures->probe_beats : figures->beats)++;
    }

    // Completion port: one-beat runs of one tag, tag changes, and the UR and CA sent
    if (beat_in) {
      if (!in_packet_) {
        const unsigned tag = static_cast<unsigned>(get_bits(top.cpl_hdr, HDR_TAG_LSB, 10));
        const unsigned status = static_cast<unsigned>(get_bits(top.cpl_hdr, HDR_STATUS_LSB, 3));
        if (top.cpl_last) {
          const bool follows = last_one_beat_ + 1 == now;
          run_ = follows && last_tag_ == tag ? run_ + 1 : 1;
          if (follows && last_tag_ != tag && figures != nullptr) figures->tag_changes++;
          if (figures != nullptr) figures->longest_run = std::max(figures->longest_run, run_);
          last_one_beat_ = now;
          last_tag_ = tag;
        }
        const ErrPlan& slot = tag_plan_[tag & 0x3FF];
        if (status != STATUS_SC && slot.valid && slot.pieces < covered_[slot.cls].size() && slot.piece < 32) {
          covered_[slot.cls][slot.pieces] |= 1u << slot.piece;
        }
      }
      in_packet_ = !top.cpl_last;
    }

    // Output: a beat of a timed stream ends its sample, a beat of any other spoils it
    if (top.m_axis_tvalid && top.m_axis_tready) {
      const unsigned stream = top.m_axis_tdest;
      if (static_cast<int>(stream) == probe_stream_ && probe_state_ == PROBE_SENT) {
        probe_beat(stream);
      } else if (probe_state_ == PROBE_SENT) {
        probe_spoiled_ = true;
      }
      for (const Candidate& candidate : candidates_) {
        if (candidate.stream != stream) continue;
        const unsigned func = env_.ref.stream_func(stream);
        if (!env_.ref.func_in_reset(func) && !env_.ref.abort_allowed(stream)) sample(candidate, now - candidate.finish, false);
      }
      candidates_.clear();
      last_out_ = now;
    }
    for (auto it = candidates_.begin(); it != candidates_.end();) {
      if (now - it->finish < LATENCY_LIMIT) {
        ++it;
        continue;
      }
      sample(*it, now - it->finish, false);
      it = candidates_.erase(it);
    }

    // Reads finishing in consecutive cycles, and a head read finishing with the output quiet
    if (env_.completer.last_finish != now || env_.completer.last_finish_serial == finish_serial_) return;
    finish_serial_ = env_.completer.last_finish_serial;
    if (figures != nullptr) {
      figures->finishes++;
      streak_ = last_finish_ + 1 == now ? streak_ + 1 : 1;
      figures->longest_streak = std::max(figures->longest_streak, streak_);
    }
    last_finish_ = now;
    if (now <= last_out_ + QUIET_CYCLES) return;
    for (unsigned s = 0; s < CFG.streams; ++s) {
      if (static_cast<int>(s) == probe_stream_) continue;
      gfr_ref::DescEntry* head = env_.ref.head(s);
      if (head == nullptr || head->next_beat != 0 || head->flushed || head->doom != gfr_ref::DOOM_NONE) continue;
      if (env_.ref.abort_allowed(s) || env_.ref.func_in_reset(env_.ref.stream_func(s))) continue;
      auto read = head->reads.find(head->desc.addr);
      if (read == head->reads.end() || !read->second.has_outcome) continue;
      auto finished = env_.completer.finished_at.find(read->first);
      if (finished == env_.completer.finished_at.end() || finished->second != now) continue;

      // A first read that leaves its bytes to the next read's first beat cannot be timed alone
      if (read->second.length < std::min(CFG.data_bytes, head->desc.length)) break;
      if (env_.consumer.available(s) < 1) break;
      auto shape = shapes_.find(head->desc.addr);
      Candidate candidate;
      candidate.stream = s;
      candidate.addr = read->first;
      candidate.finish = now;
      candidate.kind = shape == shapes_.end() ? KIND_SINGLE : shape->second.kind;
      candidates_.push_back(candidate);
      break;
    }
  }

  void sample(const Candidate& candidate, uint64_t latency, bool probe) {
    if (round_ == nullptr) return;
    (probe ? round_->probes : round_->samples)++;
    (probe ? probe_samples_ : samples_)++;
    if (latency > LATENCY_TARGET) over_++;
    if (round_->probes + round_->samples == 1 || latency > round_->worst.latency) {
      round_->worst.stream = candidate.stream;
      round_->worst.addr = candidate.addr;
      round_->worst.finish = candidate.finish;
      round_->worst.latency = latency;
      round_->worst.kind = candidate.kind;
      round_->worst.probe = probe;
    }
    if (probe) probe_worst_ = std::max(probe_worst_, latency);
    if (!probe) other_worst_ = std::max(other_worst_, latency);
  }

  //
  // Rounds and results
  //

  RoundFigures& open_round() {
    rounds_.push_back(RoundFigures());
    round_ = &rounds_.back();
    round_late_ = 0;
    round_final_first_ = 0;
    return *round_;
  }

  void close_round(unsigned index) {
    RoundFigures& figures = *round_;
    env_.note("round %u: completion beats in %llu of %llu cycles outside the probes and %llu of %llu during them, %llu "
              "reads finished (up to %llu in consecutive cycles), one-beat runs of one tag up to %u, %llu one-beat "
              "completions right after another tag's, %u run and %u rotation phases, %u bursts",
              index, static_cast<unsigned long long>(figures.beats), static_cast<unsigned long long>(figures.cycles),
              static_cast<unsigned long long>(figures.probe_beats), static_cast<unsigned long long>(figures.probe_cycles),
              static_cast<unsigned long long>(figures.finishes), static_cast<unsigned long long>(figures.longest_streak),
              figures.longest_run, static_cast<unsigned long long>(figures.tag_changes), figures.phases[0],
              figures.phases[1], figures.bursts);
    env_.note("round %u: RESET_DONE %llu cycles after the write, halt seen at +%llu and cleared at +%llu, %u credit "
              "holds (up to %u held streams with a done read at their head), output quiet for a probe within %llu cycles",
              index, static_cast<unsigned long long>(figures.reset_done), static_cast<unsigned long long>(figures.halt),
              static_cast<unsigned long long>(figures.clear), figures.holds, figures.held_done,
              static_cast<unsigned long long>(figures.quiet_worst));
    env_.note("round %u: latency of %u probes and %u other reads, worst %llu cycles (%s, stream %u), %u probes spoiled "
              "or skipped",
              index, figures.probes, figures.samples, static_cast<unsigned long long>(figures.worst.latency),
              figures.worst.probe ? "probe" : "flood read", figures.worst.stream, figures.spoiled);
    if (figures.probes + figures.samples > 0 && figures.worst.latency > LATENCY_TARGET) {
      env_.error("round %u: %s read 0x%llx (%s) at the head of stream %u finished at cycle %llu with the output quiet "
                 "and credit, first beat %llu cycles later (target %llu)",
                 index, figures.worst.probe ? "probe" : "flood", static_cast<unsigned long long>(figures.worst.addr),
                 KIND_NAMES[figures.worst.kind], figures.worst.stream,
                 static_cast<unsigned long long>(figures.worst.finish),
                 static_cast<unsigned long long>(figures.worst.latency), static_cast<unsigned long long>(LATENCY_TARGET));
    }
    round_ = nullptr;
  }

  void summary() {
    const CompleterStats& st = env_.completer.stats;
    uint64_t cycles = 0;
    uint64_t beats = 0;
    uint64_t probe_cycles = 0;
    uint64_t probe_beats = 0;
    uint64_t reset_worst = 0;
    uint64_t quiet_worst = 0;
    unsigned spoiled = 0;
    for (const RoundFigures& figures : rounds_) {
      cycles += figures.cycles;
      beats += figures.beats;
      probe_cycles += figures.probe_cycles;
      probe_beats += figures.probe_beats;
      longest_streak_ = std::max(longest_streak_, figures.longest_streak);
      longest_run_ = std::max(longest_run_, figures.longest_run);
      tag_changes_ += figures.tag_changes;
      held_done_ = std::max(held_done_, figures.held_done);
      reset_worst = std::max(reset_worst, figures.reset_done);
      quiet_worst = std::max(quiet_worst, figures.quiet_worst);
      spoiled += figures.spoiled;
    }
    flood_share_ = cycles == 0 ? 0.0 : static_cast<double>(beats) / cycles;
    env_.note("fed %llu one-completion, %llu one-beat run and %llu multi-beat descriptors",
              static_cast<unsigned long long>(kinds_fed_[KIND_SINGLE]), static_cast<unsigned long long>(kinds_fed_[KIND_RUN]),
              static_cast<unsigned long long>(kinds_fed_[KIND_MULTI]));
    env_.note("planned %llu UR or CA, %llu poisoned, %llu final-first and %zu held first issues (%llu sent), %u aborts, "
              "%u function resets; %llu reissues, %llu completions late",
              static_cast<unsigned long long>(errors_planned_), static_cast<unsigned long long>(poisons_planned_),
              static_cast<unsigned long long>(final_firsts_), held_.size(), static_cast<unsigned long long>(held_released_),
              aborts_, resets_, static_cast<unsigned long long>(st.reissues), static_cast<unsigned long long>(st.late));
    std::printf("[%s] figure: completion beats in %llu of %llu cycles (%.1f %%) outside the probes, %llu of %llu during "
                "them (reported)\n",
                env_.name.c_str(), static_cast<unsigned long long>(beats), static_cast<unsigned long long>(cycles),
                100.0 * flood_share_, static_cast<unsigned long long>(probe_beats),
                static_cast<unsigned long long>(probe_cycles));
    std::printf("[%s] figure: reads finished in up to %llu consecutive cycles, one-beat runs of one tag up to %u, %llu "
                "one-beat completions right after another tag's\n",
                env_.name.c_str(), static_cast<unsigned long long>(longest_streak_), longest_run_,
                static_cast<unsigned long long>(tag_changes_));
    std::printf("[%s] figure: probe latency worst %llu cycles over %llu probes (%u spoiled or skipped), other reads "
                "worst %llu over %llu, %llu over the target of %llu\n",
                env_.name.c_str(), static_cast<unsigned long long>(probe_worst_),
                static_cast<unsigned long long>(probe_samples_), spoiled, static_cast<unsigned long long>(other_worst_),
                static_cast<unsigned long long>(samples_), static_cast<unsigned long long>(over_),
                static_cast<unsigned long long>(LATENCY_TARGET));
    std::printf("[%s] figure: RESET_DONE at most %llu cycles after the write, output quiet for a probe within %llu "
                "cycles (reported)\n",
                env_.name.c_str(), static_cast<unsigned long long>(reset_worst),
                static_cast<unsigned long long>(quiet_worst));
  }

  // Check that the flood reached what it was written for
  void judge_stimulus() {
    const CompleterStats& st = env_.completer.stats;
    if (flood_share_ < 0.9) {
      env_.error("completion beats in only %.1f %% of the cycles outside the probes", 100.0 * flood_share_);
    }
    if (longest_run_ < layout_.longest_run) {
      env_.error("longest run of one-beat completions of one tag is %u, expected %u", longest_run_, layout_.longest_run);
    }
    if (longest_streak_ < STREAK_TARGET) {
      env_.error("reads finished in at most %llu consecutive cycles", static_cast<unsigned long long>(longest_streak_));
    }
    if (tag_changes_ == 0) env_.error("no one-beat completion followed another tag's");
    if (held_done_ == 0) env_.error("no stream with held credit had a done read at its head");
    if (probe_samples_ < layout_.rounds * layout_.probes / 2) {
      env_.error("only %llu probes were timed", static_cast<unsigned long long>(probe_samples_));
    }
    if (st.reissues == 0 || st.late == 0 || final_firsts_ == 0) {
      env_.error("%llu reissues, %llu late completions and %llu final-first reads", static_cast<unsigned long long>(st.reissues),
                 static_cast<unsigned long long>(st.late), static_cast<unsigned long long>(final_firsts_));
    }
    if (aborts_ != layout_.rounds || resets_ != layout_.rounds) {
      env_.error("%u aborts and %u function resets in %u rounds", aborts_, resets_, layout_.rounds);
    }
    bool covered = true;
    for (unsigned cls = 0; cls < ERR_CLASSES; ++cls) {
      for (unsigned pieces : layout_.required_pieces) {
        const uint32_t all = (1u << pieces) - 1;
        const uint32_t seen = covered_[cls][pieces] & all;
        if (seen != all) {
          env_.error("%s completions sent at completions 0x%x of reads of %u completions, expected 0x%x",
                     ERR_CLASS_NAMES[cls], seen, pieces, all);
          covered = false;
        }
      }
    }
    if (covered) env_.note("UR and CA completions sent at every completion of reads of %s completions", pieces_text().c_str());
  }

  std::string pieces_text() const {
    std::string text;
    for (unsigned pieces : layout_.required_pieces) {
      if (!text.empty()) text += ", ";
      text += std::to_string(pieces);
    }
    return text;
  }

  const Layout& layout_;
  Env& env_;
  std::vector<bool> feed_;
  std::map<uint64_t, Shape> shapes_;
  std::vector<ErrPlan> tag_plan_;
  std::vector<std::vector<uint32_t>> covered_;
  std::vector<std::vector<unsigned>> next_piece_;
  std::vector<HeldRead> held_;
  std::vector<Candidate> candidates_;
  std::vector<RoundFigures> rounds_;
  RoundFigures* round_ = nullptr;

  bool feeding_ = true;
  bool resetting_ = false;
  bool order_runs_ = false;
  unsigned mix_ = 0;
  uint64_t phase_end_ = 0;
  uint64_t timeout_cycles_ = 0;
  int abort_stream_ = NO_STREAM;
  int reset_func_ = -1;
  bool trigger_sent_ = false;

  // Burst of held one-completion reads
  enum BurstState : unsigned { BURST_IDLE, BURST_GATHERING, BURST_SENT };
  unsigned burst_state_ = BURST_IDLE;
  std::vector<std::pair<uint64_t, unsigned>> burst_;
  uint64_t burst_start_ = 0;
  uint64_t burst_end_ = 0;

  // Probe train
  int probe_stream_ = NO_STREAM;
  unsigned probe_state_ = PROBE_IDLE;
  unsigned probe_kind_ = 0;
  uint64_t probe_due_ = 0;
  uint64_t probe_start_ = 0;
  uint64_t probe_sent_ = 0;
  uint64_t probe_addr_ = 0;
  uint64_t probe_desc_ = 0;
  bool probe_issued_ = false;
  bool probe_spoiled_ = false;

  // Port watch
  bool in_packet_ = false;
  uint64_t last_one_beat_ = 0;
  unsigned last_tag_ = 0;
  unsigned run_ = 0;
  uint64_t last_finish_ = 0;
  uint64_t finish_serial_ = 0;
  uint64_t streak_ = 0;
  uint64_t last_out_ = 0;

  // Counts
  uint64_t kinds_fed_[KINDS] = {};
  unsigned round_late_ = 0;
  unsigned round_final_first_ = 0;
  uint64_t final_firsts_ = 0;
  uint64_t errors_planned_ = 0;
  uint64_t poisons_planned_ = 0;
  uint64_t expiries_planned_ = 0;
  uint64_t held_released_ = 0;
  unsigned aborts_ = 0;
  unsigned resets_ = 0;
  uint64_t samples_ = 0;
  uint64_t probe_samples_ = 0;
  uint64_t over_ = 0;
  uint64_t probe_worst_ = 0;
  uint64_t other_worst_ = 0;
  double flood_share_ = 0.0;
  uint64_t longest_streak_ = 0;
  unsigned longest_run_ = 0;
  uint64_t tag_changes_ = 0;
  unsigned held_done_ = 0;
};

}  // namespace

// Completion beats in nearly every cycle, in runs of one read and rotations over many, with UR,
// CA, poison, final completions first, expiries, an abort, late completions, a function reset,
// held credits and timed probe reads in every round
bool test_cpl_flood_orders(Env& env) {
  const Layout layout = build_layout();
  Flood flood(env, layout);
  if (!flood.bring_up()) return false;
  env.note("%u rounds of at least %llu cycles", layout.rounds, static_cast<unsigned long long>(layout.round_cycles));
  for (unsigned round = 0; round < layout.rounds; ++round) {
    if (!flood.round(round)) return false;
  }
  return flood.finish();
}

}  // namespace tb
