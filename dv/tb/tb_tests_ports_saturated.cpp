// Sweeps and expiries under a saturated completion port

#include <algorithm>
#include <cstdio>
#include <set>
#include <string>
#include <vector>

#include "gfr_regs.h"
#include "tb_bits.h"
#include "tb_env.h"

namespace tb {

namespace {

using gfr_ref::Descriptor;

// Held completions wait until the test sends them
constexpr int HOLD_DELAY = 100000000;

constexpr uint64_t LATENCY_TARGET = 16;
constexpr uint64_t RESET_TARGET = 1000;
constexpr unsigned RESET_READS = 64;
constexpr uint32_t TIMEOUT_US = 10;

// Output quiet this long before a probe's completions are sent, so no grant is in flight
constexpr uint64_t QUIET_CYCLES = 8;

// Abort sweep bound. The specification promises one end in every 9 cycles, plus a few cycles at
// each move of the pick to another group of 16 tags, taken here as 4, and lets a function reset's
// reads go first, one a cycle. POLL_SLACK covers the register answer and the poll period.
constexpr uint64_t END_SPACING = 9;
constexpr uint64_t GROUP_MOVE_CYCLES = 4;
constexpr unsigned TAG_GROUP = 16;
constexpr uint64_t POLL_SLACK = 16;

// Reissue bound: the deadline at most two ticks late, then the completion pipeline, whose depth
// the specification gives as 64 cycles in the function reset rule
constexpr unsigned LATE_TICKS = 2;
constexpr uint64_t REISSUE_PIPELINE = 64;

struct Shape {
  uint32_t length = 0;
  unsigned offset = 0;
};

// Streams and shapes of one build. Every flood completion is one whole bus beat: 512-byte reads
// cut in four 128-byte completions on the large build, and 64-byte reads from offset 32 of a
// 64-byte line on the small one, whose first completion ends on the 64-byte boundary.
struct Layout {
  unsigned probe_stream = 0;
  unsigned reset_func = 1;
  unsigned abort_stream = 2;
  unsigned reissue_stream = 3;
  std::vector<unsigned> flood_streams;
  unsigned abort_reads = 0;
  unsigned abort_step = 0;
  unsigned rcb = 0;
  Shape flood;
  Shape probe;
  Shape reissue;
  unsigned probes = 4;
  unsigned flood_window = 8;
  uint64_t probe_spacing = 0;
  bool probes_in_sweep = false;
  uint64_t probe_reserve = 0;
  uint64_t flood_delay_min = 0;
  uint64_t flood_delay_max = 0;

  // Completions leave in issue order. In random order a stream's head read waits while the done
  // reads behind it hold their blocks, issue stalls and the flood has gaps.
  bool in_order = true;
  uint64_t cap = 0;
  uint64_t check_before = 0;
  unsigned rounds = 0;
};

Layout build_layout() {
  Layout layout;
  if (CFG.build == 0) {
    for (unsigned s = 4; s < 12; ++s) layout.flood_streams.push_back(s);
    layout.abort_reads = 128;
    layout.abort_step = 8;
    layout.rcb = 128;
    layout.flood = Shape{4096, 0};
    layout.probe = Shape{128, 0};
    layout.reissue = Shape{512, 0};
    layout.probe_spacing = 200;
    layout.probes_in_sweep = true;
    layout.flood_delay_min = 100;
    layout.flood_delay_max = 300;
    layout.cap = 6000;
    layout.check_before = 1000;
    layout.rounds = 2;
  } else {
    for (unsigned s = CFG.funcs; s < CFG.streams; s += CFG.funcs) layout.flood_streams.push_back(s);
    layout.abort_reads = 16;
    layout.abort_step = 4;
    layout.rcb = 64;
    layout.flood = Shape{64, 32};
    layout.probe = Shape{64, 32};
    layout.reissue = Shape{64, 32};
    layout.probe_spacing = 100;
    layout.probe_reserve = 800;
    layout.flood_window = 16;
    layout.flood_delay_min = 4;
    layout.flood_delay_max = 8;
    layout.cap = 3000;
    layout.check_before = 500;
    layout.rounds = 3;
  }
  return layout;
}

std::vector<unsigned> streams_of(Env& env, unsigned func) {
  std::vector<unsigned> streams;
  for (unsigned s = 0; s < CFG.streams; ++s) {
    if (env.ref.stream_func(s) == func) streams.push_back(s);
  }
  return streams;
}

uint64_t beats_of(uint32_t bytes) { return (bytes + CFG.data_bytes - 1) / CFG.data_bytes; }

// Credit returns of at most 255 beats each
void give_credits(Env& env, unsigned stream, uint64_t beats) {
  while (beats > 0) {
    const unsigned count = static_cast<unsigned>(std::min<uint64_t>(beats, 255));
    env.consumer.give(stream, count);
    beats -= count;
  }
}

uint64_t last_output_beat(const Env& env) {
  uint64_t last = 0;
  for (unsigned s = 0; s < CFG.streams; ++s) last = std::max(last, env.last_beat_cycle[s]);
  return last;
}

struct Probe {
  Descriptor desc;
  uint64_t finish = 0;
  uint64_t first_beat = 0;
};

// Sends held probe reads one at a time. For each, the flood streams' credits are held until the
// output has been quiet for QUIET_CYCLES, so the probe meets no other grant, while the flood's
// completions go on. The credits are returned once the probe's first beat has left.
class ProbeTrain {
 public:
  ProbeTrain(Env& env, const Layout& layout) : env_(env), layout_(layout) {}

  std::vector<Probe> probes;

  void arm(uint64_t first) {
    armed_ = true;
    due_ = first;
    seen_first_ = env_.first_beat_cycle[layout_.probe_stream];
  }

  bool done() const { return next_ == probes.size(); }

  void sample() {
    if (!armed_ || done()) return;
    const unsigned stream = layout_.probe_stream;
    Probe& probe = probes[next_];

    // First beat, then the flood's credits go back
    if (env_.first_beat_cycle[stream] != seen_first_) {
      seen_first_ = env_.first_beat_cycle[stream];
      if (!sent_) {
        env_.error("beat on probe stream %u at cycle %llu with no probe sent", stream,
                   static_cast<unsigned long long>(seen_first_));
        return;
      }
      auto found = env_.completer.finished_at.find(probe.desc.addr);
      if (found == env_.completer.finished_at.end()) {
        env_.error("probe 0x%llx left before its last completion", static_cast<unsigned long long>(probe.desc.addr));
      } else {
        probe.finish = found->second;
      }
      probe.first_beat = seen_first_;
      for (unsigned s = 0; s < CFG.streams; ++s) {
        if (s != stream && env_.last_beat_cycle[s] >= released_) {
          env_.error("beat of stream %u at cycle %llu, after probe 0x%llx was sent", s,
                     static_cast<unsigned long long>(env_.last_beat_cycle[s]),
                     static_cast<unsigned long long>(probe.desc.addr));
        }
      }
      hold(false);
      sent_ = false;
      due_ = env_.cycle + layout_.probe_spacing;
      next_++;
      return;
    }
    if (sent_ || env_.cycle < due_) return;

    // Quiet the output, then send the probe's completions ahead of the flood
    hold(true);
    if (env_.cycle < last_output_beat(env_) + QUIET_CYCLES) return;
    gfr_ref::DescEntry* head = env_.ref.head(stream);
    if (head == nullptr || head->desc.addr != probe.desc.addr || head->next_beat != 0) {
      env_.error("probe 0x%llx not at the head of stream %u", static_cast<unsigned long long>(probe.desc.addr), stream);
    }
    if (env_.consumer.available(stream) < static_cast<int64_t>(beats_of(probe.desc.length))) {
      env_.error("probe 0x%llx lacks credit", static_cast<unsigned long long>(probe.desc.addr));
    }
    if (!env_.completer.retime(probe.desc.addr, 1, env_.cycle, true)) {
      env_.error("no held completions of probe 0x%llx", static_cast<unsigned long long>(probe.desc.addr));
    }
    sent_ = true;
    released_ = env_.cycle;
  }

 private:
  void hold(bool on) {
    for (unsigned s : layout_.flood_streams) env_.consumer.hold[s] = on;
  }

  Env& env_;
  const Layout& layout_;
  bool armed_ = false;
  bool sent_ = false;
  uint64_t due_ = 0;
  uint64_t released_ = 0;
  uint64_t seen_first_ = 0;
  size_t next_ = 0;
};

// What one round saw
struct RoundFigures {
  unsigned abort_reads = 0;
  unsigned tag_groups = 0;
  uint64_t abort_bound = 0;
  uint64_t abort_end = 0;
  uint64_t reset_done = 0;
  uint64_t reissue_bound = 0;
  uint64_t reissue_late = 0;
  uint64_t window = 0;
  uint64_t idle = 0;
  uint64_t longest_gap = 0;
  uint64_t worst_latency = 0;
  uint64_t probe_cycles = 0;
  uint64_t probe_idle = 0;
  unsigned probes = 0;
  bool abort_over = false;
  bool reset_over = false;
  bool reissue_over = false;
};

bool saturated_round(Env& env, const Layout& layout, unsigned round, RoundFigures& figures) {
  const unsigned tick = CFG.tags;
  const unsigned reset_func = layout.reset_func;

  // Vary the abort's size and the reissue's deadline from round to round
  const unsigned abort_reads = layout.abort_reads + layout.abort_step * round;
  const uint64_t reissue_delay = 2 * tick + 50 + 97 * round;

  env.controller.initial_limit = NP_WINDOW;
  env.controller.credit_at_forward = true;
  env.controller.forward_delay = 8;
  env.controller.ready_prob = 1.0;
  env.completer.cfg.rcb = layout.rcb;
  env.completer.cfg.rate = 1.0;
  env.completer.cfg.gap_prob = 0.0;
  env.completer.cfg.in_order = layout.in_order;
  env.completer.cfg.delay_min = static_cast<unsigned>(layout.flood_delay_min);
  env.completer.cfg.delay_max = static_cast<unsigned>(layout.flood_delay_max);
  env.consumer.ready_prob = 1.0;
  env.consumer.return_prob = 1.0;
  env.consumer.window.assign(TDEST_STREAMS, 0);
  env.consumer.window[layout.probe_stream] = 1024;
  for (unsigned s : layout.flood_streams) env.consumer.window[s] = layout.flood_window;
  if (!env.reset_and_init() || !env.configure(true)) return false;
  env.regs.ready_prob = 1.0;

  // Check that the four roles have functions of their own. The flood may share only the probe's.
  const unsigned abort_func = env.ref.stream_func(layout.abort_stream);
  const unsigned reissue_func = env.ref.stream_func(layout.reissue_stream);
  const unsigned probe_func = env.ref.stream_func(layout.probe_stream);
  const std::set<unsigned> roles = {reset_func, abort_func, reissue_func, probe_func};
  bool shared = roles.size() != 4;
  for (unsigned s : layout.flood_streams) {
    const unsigned func = env.ref.stream_func(s);
    shared = shared || (func != probe_func && roles.count(func) != 0);
  }
  if (shared) {
    env.error("streams of the saturated test share functions");
    return false;
  }

  // Ticks as short as allowed, abort on the first expiry, reissue on the other stream
  env.reg_write(GFR_TICK_CYCLES, tick);
  env.reg_write(GFR_QUAR_TIME_US, TIMEOUT_US);
  env.reg_write(GFR_FN_SH_TIMEOUT_US(abort_func), TIMEOUT_US);
  env.reg_write(GFR_ST_SH_POLICY(layout.abort_stream), GFR_POLICY_ABORT);
  if (!env.set_mrrs(abort_func, GFR_MRRS_128)) return false;
  env.reg_write(GFR_FN_SH_TIMEOUT_US(reissue_func), TIMEOUT_US);
  env.reg_write(GFR_ST_SH_POLICY(layout.reissue_stream), GFR_POLICY_REISSUE);
  if (!env.commit_func(reissue_func)) return false;
  if (!env.set_mrrs(reset_func, GFR_MRRS_128)) return false;
  if (env.reg_read(GFR_ST_LIVE_POLICY(layout.abort_stream)) != GFR_POLICY_ABORT) {
    env.error("stream %u did not take the abort policy", layout.abort_stream);
  }
  env.reg_write(GFR_FN_IRQ_ENABLE(abort_func), GFR_FIRQ_HALTED);
  env.reg_write(GFR_FN_IRQ_ENABLE(reset_func), GFR_FIRQ_RESET_DONE);
  env.allow_abort(layout.abort_stream);

  // Lose the abort stream's reads and the reissue stream's first issue, hold the reset
  // function's and the probes' completions
  std::vector<unsigned> abort_tags;
  std::vector<uint64_t> reset_held;
  uint64_t first_abort = 0;
  uint64_t reissue_first = 0;
  uint64_t reissue_seen = 0;
  env.completer.policy = [&](const Request& request, const gfr_ref::RequestView& view) {
    FaultPlan plan;
    if (view.desc == nullptr) return plan;
    const unsigned stream = view.desc->desc.stream;
    if (stream == layout.abort_stream) {
      if (abort_tags.empty()) first_abort = request.cycle;
      abort_tags.push_back(request.tag);
      plan.drop = true;
    } else if (request.func == reset_func) {
      reset_held.push_back(view.addr);
      plan.delay = HOLD_DELAY;
    } else if (stream == layout.reissue_stream) {
      if (view.reissue) {
        reissue_seen = request.cycle;
      } else {
        reissue_first = request.cycle;
        plan.drop = true;
      }
    } else if (stream == layout.probe_stream) {
      plan.delay = HOLD_DELAY;
    }
    return plan;
  };

  // Load 64 reads of the reset function, the abort stream's reads and the probes
  const std::vector<unsigned> reset_streams = streams_of(env, reset_func);
  const uint32_t reset_length = RESET_READS * 128 / (2 * static_cast<uint32_t>(reset_streams.size()));
  for (unsigned i = 0; i < 2 * reset_streams.size(); ++i) {
    env.queue_desc(env.make_desc(reset_streams[i % reset_streams.size()], reset_length, 0));
  }
  ProbeTrain train(env, layout);
  for (unsigned i = 0; i < layout.probes; ++i) {
    Probe probe;
    probe.desc = env.make_desc(layout.probe_stream, layout.probe.length, layout.probe.offset);
    train.probes.push_back(probe);
    env.queue_desc(probe.desc);
  }
  if (!env.run_until([&] { return reset_held.size() >= RESET_READS; }, 20000, "issue of the reset function's reads")) {
    return false;
  }
  env.queue_desc(env.make_desc(layout.abort_stream, abort_reads * 128, 0));
  if (!env.run_until([&] { return abort_tags.size() >= abort_reads; }, 20000, "issue of the abort stream's reads")) {
    return false;
  }

  // Flood from now on. The reissue stream's read is cut two ticks after the first abort read, so
  // its deadline falls after the halt.
  bool feeding = true;
  bool reissue_queued = false;
  env.on_tick = [&] {
    if (feeding) {
      for (unsigned s : layout.flood_streams) {
        if (env.producer.pending[s].size() < 2) env.queue_desc(env.make_desc(s, layout.flood.length, layout.flood.offset));
      }
    }
    if (!reissue_queued && env.cycle >= first_abort + reissue_delay) {
      env.queue_desc(env.make_desc(layout.reissue_stream, layout.reissue.length, layout.reissue.offset));
      reissue_queued = true;
    }
    train.sample();
  };

  // Watch the completion port and the reset's interrupt line
  std::vector<uint64_t> idle_cycles;
  const uint64_t flood_start = env.cycle;
  uint64_t reset_irq = 0;
  bool reset_written = false;
  env.on_observe = [&] {
    if (!(env.top->cpl_valid && env.top->cpl_ready) && feeding) idle_cycles.push_back(env.cycle);
    if (reset_written && reset_irq == 0 && get_bit(env.top->irq_func, reset_func)) reset_irq = env.cycle;
  };

  // Halt, then reset the other function at once and start the probes
  const uint64_t halt_limit = first_abort + (TIMEOUT_US + LATE_TICKS) * tick + REISSUE_PIPELINE;
  if (!env.run_until([&] { return get_bit(env.top->irq_func, abort_func); }, 20 * tick + 4000, "halt of the abort stream")) {
    return false;
  }
  const uint64_t halt = env.cycle;
  if (halt > halt_limit) {
    env.error("round %u: abort stream halted at cycle %llu, its first read was taken at %llu and could expire until %llu",
              round, static_cast<unsigned long long>(halt), static_cast<unsigned long long>(first_abort),
              static_cast<unsigned long long>(halt_limit));
  }
  env.reset_write(reset_func);
  reset_written = true;
  const uint64_t reset_write = env.reset_write_cycle(reset_func);
  const uint64_t cap = halt + layout.cap;
  uint64_t probe_start = 0;
  if (layout.probes_in_sweep) {
    probe_start = env.cycle + 16 + 8 * round;
    train.arm(probe_start);
  }

  // Bounds
  std::set<unsigned> groups;
  for (unsigned tag : abort_tags) groups.insert((tag - TAG_BASE) / TAG_GROUP);
  figures.abort_reads = static_cast<unsigned>(abort_tags.size());
  figures.tag_groups = static_cast<unsigned>(groups.size());
  figures.abort_bound = END_SPACING * abort_tags.size() + GROUP_MOVE_CYCLES * groups.size() + RESET_READS + POLL_SLACK;

  // Poll until the sweep has ended every read, the reset has freed the function and the read
  // has been reissued, then until the probes are done, with the flood cut off at the cap. A small
  // build's buffer cannot take the output pauses of the probes without gaps in the flood, so
  // there the probes start once the rest is judged, or early enough to end before the cap.
  uint64_t abort_end = 0;
  bool reset_checked = false;
  uint64_t judged_at = 0;
  uint64_t probes_done = 0;
  while (!(judged_at != 0 && train.done()) && !env.error_limit()) {
    if (judged_at == 0 && abort_end != 0 && reset_checked && reissue_seen != 0) judged_at = env.cycle;
    if (probes_done == 0 && train.done()) probes_done = env.cycle;
    if (probe_start == 0 && (judged_at != 0 || env.cycle + layout.probe_reserve >= cap)) {
      probe_start = env.cycle;
      train.arm(probe_start);
    }
    if (feeding && env.cycle >= cap) {
      feeding = false;
      env.note("round %u: flood stopped at the cap, %llu cycles after the halt", round,
               static_cast<unsigned long long>(env.cycle - halt));
    }
    if (env.cycle > halt + layout.cap + 40000) {
      env.error("round %u: sweep, reset, reissue or probes not over %llu cycles after the halt", round,
                static_cast<unsigned long long>(env.cycle - halt));
      return false;
    }
    if (reset_irq != 0 && !reset_checked) {
      const uint32_t blocks = env.reg_read(GFR_FN_BLKS_USED(reset_func));
      const uint32_t tags = env.reg_read(GFR_FN_TAGS_USED(reset_func));
      if (blocks != 0 || tags != 0) {
        env.error("round %u: function %u holds %u blocks and %u tags after RESET_DONE", round, reset_func, blocks, tags);
      }
      reset_checked = true;
      continue;
    }
    if (abort_end == 0) {
      if (env.reg_read(GFR_FN_TAGS_USED(abort_func)) == 0) abort_end = env.cycle;
      continue;
    }
    env.tick();
  }
  if (probes_done == 0) probes_done = env.cycle;
  uint64_t window_end = std::min(judged_at, cap);
  if (!layout.probes_in_sweep) window_end = std::min(window_end, probe_start);
  const uint64_t flood_end = feeding ? env.cycle : cap;
  feeding = false;
  if (env.error_limit()) return false;

  // Judge the sweep, the reset and the reissue
  figures.abort_end = abort_end - halt;
  figures.reset_done = reset_irq - reset_write;
  figures.abort_over = figures.abort_end > figures.abort_bound;
  figures.reset_over = figures.reset_done > RESET_TARGET;
  if (figures.abort_over) {
    env.error("round %u: abort sweep of %u reads in %u tag groups ended %llu cycles after the halt, bound %llu", round,
              figures.abort_reads, figures.tag_groups, static_cast<unsigned long long>(figures.abort_end),
              static_cast<unsigned long long>(figures.abort_bound));
  }
  if (figures.reset_over) {
    env.error("round %u: RESET_DONE of function %u raised %llu cycles after the write with %u reads outstanding (target %llu)",
              round, reset_func, static_cast<unsigned long long>(figures.reset_done), RESET_READS,
              static_cast<unsigned long long>(RESET_TARGET));
  }
  figures.reissue_bound = reissue_first + (TIMEOUT_US + LATE_TICKS) * tick + REISSUE_PIPELINE;
  figures.reissue_over = reissue_seen > figures.reissue_bound;
  figures.reissue_late = figures.reissue_over ? reissue_seen - figures.reissue_bound : 0;
  if (figures.reissue_over) {
    env.error("round %u: read of stream %u taken at cycle %llu was reissued at cycle %llu, %llu cycles after its latest "
              "expiry plus pipeline (cycle %llu, halt at %llu)",
              round, layout.reissue_stream, static_cast<unsigned long long>(reissue_first),
              static_cast<unsigned long long>(reissue_seen), static_cast<unsigned long long>(figures.reissue_late),
              static_cast<unsigned long long>(figures.reissue_bound), static_cast<unsigned long long>(halt));
  }

  // Judge the probes
  for (const Probe& probe : train.probes) {
    const uint64_t latency = probe.first_beat - probe.finish;
    figures.worst_latency = std::max(figures.worst_latency, latency);
    figures.probes++;
    if (latency > LATENCY_TARGET) {
      env.error("round %u: probe 0x%llx finished %lld cycles after the halt, first beat %llu cycles later", round,
                static_cast<unsigned long long>(probe.desc.addr),
                static_cast<long long>(probe.finish) - static_cast<long long>(halt),
                static_cast<unsigned long long>(latency));
    }
  }

  // Every cycle of the window carries an accepted completion beat
  const uint64_t window_start = std::max(flood_start, halt > layout.check_before ? halt - layout.check_before : 0);
  figures.window = window_end - window_start;
  uint64_t run = 0;
  uint64_t previous = 0;
  uint64_t first_idle = 0;
  for (uint64_t cycle : idle_cycles) {
    if (cycle < window_start || cycle >= window_end) continue;
    if (figures.idle == 0) first_idle = cycle;
    figures.idle++;
    run = cycle == previous + 1 ? run + 1 : 1;
    previous = cycle;
    figures.longest_gap = std::max(figures.longest_gap, run);
  }

  // Completion beats while the probes ran, reported only, as the probes' output pauses leave
  // gaps on the small build
  const uint64_t probe_end = std::min(probes_done, flood_end);
  figures.probe_cycles = probe_end > probe_start ? probe_end - probe_start : 0;
  for (uint64_t cycle : idle_cycles) {
    if (cycle >= probe_start && cycle < probe_end) figures.probe_idle++;
  }
  env.note("round %u: probes from %lld to %lld cycles after the halt, flood until %lld, no completion beat in %llu of "
           "those cycles",
           round, static_cast<long long>(probe_start - halt), static_cast<long long>(probes_done - halt),
           static_cast<long long>(flood_end - halt), static_cast<unsigned long long>(figures.probe_idle));
  if (figures.idle > 0) {
    env.error("round %u: no completion beat in %llu of %llu cycles of the window, the first %lld cycles from the halt, "
              "longest gap %llu",
              round, static_cast<unsigned long long>(figures.idle), static_cast<unsigned long long>(figures.window),
              static_cast<long long>(first_idle) - static_cast<long long>(halt),
              static_cast<unsigned long long>(figures.longest_gap));
  }
  env.note("round %u: halt at cycle %llu, abort sweep of %u reads over after %llu cycles (bound %llu), RESET_DONE %llu "
           "cycles after the write, reissue %lld cycles from its bound, %llu cycles of flood from %lld before the halt",
           round, static_cast<unsigned long long>(halt), figures.abort_reads,
           static_cast<unsigned long long>(figures.abort_end), static_cast<unsigned long long>(figures.abort_bound),
           static_cast<unsigned long long>(figures.reset_done),
           static_cast<long long>(reissue_seen) - static_cast<long long>(figures.reissue_bound),
           static_cast<unsigned long long>(figures.window), static_cast<long long>(halt - window_start));

  // The stream stays halted and counts one abort
  const uint32_t status = env.reg_read(GFR_ST_STATUS(layout.abort_stream));
  if (!(status & GFR_ST_STATUS_HALTED)) env.error("round %u: stream %u not halted after its abort", round, layout.abort_stream);
  env.expect_counter(abort_func, GFR_EVT_STREAM_ABORT, 1, "stream_abort of the abort function");

  // Let everything go and check what leaves
  env.on_tick = nullptr;
  env.on_observe = nullptr;
  if (!env.wait_reset_done(reset_func)) return false;
  for (uint64_t addr : reset_held) env.completer.retime(addr, 1, env.cycle);
  for (unsigned s : layout.flood_streams) env.consumer.hold[s] = false;
  give_credits(env, layout.abort_stream, beats_of(abort_reads * 128));
  give_credits(env, layout.reissue_stream, beats_of(layout.reissue.length));
  env.completer.policy = nullptr;
  if (!env.drain(200000)) return false;
  env.expect_counter(GFR_CNT_GLOBAL_BANK, GFR_EVT_STREAM_ABORT, 1, "stream_abort");
  return env.check_counters(true);
}

}  // namespace

// An abort sweep, a function reset, a reissue and probe reads, each inside a window in which
// the completion port takes a one-beat completion of a live read in every cycle
bool test_sweep_saturated(Env& env) {
  const Layout layout = build_layout();
  std::vector<RoundFigures> rounds;
  for (unsigned round = 0; round < layout.rounds; ++round) {
    RoundFigures figures;
    const bool completed = saturated_round(env, layout, round, figures);
    if (!completed && (env.error_limit() || figures.probes == 0)) return false;
    rounds.push_back(figures);
  }
  uint64_t abort_worst = 0;
  uint64_t abort_bound = 0;
  uint64_t reset_worst = 0;
  uint64_t reissue_late = 0;
  uint64_t latency = 0;
  uint64_t idle = 0;
  uint64_t window = 0;
  uint64_t probe_idle = 0;
  uint64_t probe_cycles = 0;
  unsigned probes = 0;
  for (const RoundFigures& figures : rounds) {
    abort_worst = std::max(abort_worst, figures.abort_end);
    abort_bound = std::max(abort_bound, figures.abort_bound);
    reset_worst = std::max(reset_worst, figures.reset_done);
    reissue_late = std::max(reissue_late, figures.reissue_late);
    latency = std::max(latency, figures.worst_latency);
    idle += figures.idle;
    window += figures.window;
    probes += figures.probes;
    probe_idle += figures.probe_idle;
    probe_cycles += figures.probe_cycles;
  }
  std::printf("[%s] figure: abort sweeps of %u to %u reads over within %llu cycles of the halt (bound %llu)\n",
              env.name.c_str(), rounds.front().abort_reads, rounds.back().abort_reads,
              static_cast<unsigned long long>(abort_worst), static_cast<unsigned long long>(abort_bound));
  std::printf("[%s] figure: RESET_DONE with %u reads outstanding within %llu cycles of the write (target %llu)\n",
              env.name.c_str(), RESET_READS, static_cast<unsigned long long>(reset_worst),
              static_cast<unsigned long long>(RESET_TARGET));
  std::printf("[%s] figure: reissue at most %llu cycles past two late ticks and %llu cycles of pipeline\n",
              env.name.c_str(), static_cast<unsigned long long>(reissue_late),
              static_cast<unsigned long long>(REISSUE_PIPELINE));
  std::printf("[%s] figure: probe latency worst %llu cycles over %u probes (target %llu)\n", env.name.c_str(),
              static_cast<unsigned long long>(latency), probes, static_cast<unsigned long long>(LATENCY_TARGET));
  std::printf("[%s] figure: completion beats in %llu of %llu window cycles\n", env.name.c_str(),
              static_cast<unsigned long long>(window - idle), static_cast<unsigned long long>(window));
  std::printf("[%s] figure: completion beats in %llu of %llu cycles while the probes ran (reported)\n", env.name.c_str(),
              static_cast<unsigned long long>(probe_cycles - probe_idle), static_cast<unsigned long long>(probe_cycles));
  return env.ok();
}

}  // namespace tb
