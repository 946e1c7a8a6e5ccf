// Latency during sweeps and read rate at 128-byte MRRS

#include <algorithm>
#include <cstdio>
#include <vector>

#include "gfr_regs.h"
#include "tb_bits.h"
#include "tb_env.h"

namespace tb {

bool measure_throughput(Env& env, unsigned mrrs_code);

namespace {

using gfr_ref::Descriptor;

// Held completions wait until the test sends them
constexpr int HOLD_DELAY = 100000000;

constexpr uint64_t LATENCY_TARGET = 16;

// Output quiet this long before a probe's completions are sent, so no grant is in flight
constexpr uint64_t QUIET_CYCLES = 8;

// Shift of the first probe after the trigger from one round to the next
constexpr uint64_t STAGGER_STEP = 7;

// Probe reads end this long after the sweep at most to count as inside it
constexpr uint64_t SWEEP_TAIL = 64;

enum SweepKind : unsigned { SWEEP_NONE = 0, SWEEP_ABORT = 1, SWEEP_RESET = 2 };

const char* sweep_name(SweepKind kind) {
  switch (kind) {
    case SWEEP_ABORT:
      return "abort sweep";
    case SWEEP_RESET:
      return "function reset";
    default:
      return "no sweep";
  }
}

// One probe read: a single-read descriptor on the probe stream, held at the completer
struct Probe {
  Descriptor desc;
  unsigned beats = 0;
  uint64_t delay = 0;
  uint64_t finish = 0;
  uint64_t first_beat = 0;
};

// Sends probe completions one read at a time after a trigger and times each first beat. A
// probe is sent only once the one before it has left and the output has been quiet for
// QUIET_CYCLES, and it is checked at its last completion to be at its stream's head with
// credit for every beat.
class ProbeTrain {
 public:
  ProbeTrain(Env& env, unsigned stream) : env_(env), stream_(stream) {}

  std::vector<Probe> probes;

  // Trigger on the rise of a function's interrupt line, or by trigger_now() when irq_func is -1
  void start(int irq_func) {
    active_ = true;
    irq_func_ = irq_func;
    triggered_ = false;
    next_release_ = 0;
    next_finish_ = 0;
    next_first_ = 0;
    beats_base_ = env_.stream_beats[stream_];
    seen_first_ = env_.first_beat_cycle[stream_];
  }

  void trigger_now() {
    triggered_ = true;
    trigger_ = env_.cycle;
  }

  bool triggered() const { return triggered_; }
  uint64_t trigger() const { return trigger_; }
  bool done() const { return next_first_ == probes.size(); }

  void sample() {
    if (!active_) return;
    if (!triggered_ && irq_func_ >= 0 && get_bit(env_.top->irq_func, irq_func_)) trigger_now();
    uint64_t last_beat = 0;
    for (unsigned s = 0; s < CFG.streams; ++s) last_beat = std::max(last_beat, env_.last_beat_cycle[s]);

    // Last completion of each sent probe
    while (next_finish_ < next_release_) {
      Probe& probe = probes[next_finish_];
      auto found = env_.completer.finished_at.find(probe.desc.addr);
      if (found == env_.completer.finished_at.end()) break;
      probe.finish = found->second;
      check_at_finish(probe, last_beat);
      next_finish_++;
    }

    // First beat of the probe at the head
    if (env_.first_beat_cycle[stream_] != seen_first_) {
      seen_first_ = env_.first_beat_cycle[stream_];
      if (next_first_ >= next_finish_) {
        env_.error("first beat on probe stream %u at cycle %llu before the read's last completion", stream_,
                   static_cast<unsigned long long>(seen_first_));
      } else {
        probes[next_first_++].first_beat = seen_first_;
      }
    }

    // Send the next probe
    if (!triggered_ || next_release_ >= probes.size()) return;
    Probe& probe = probes[next_release_];
    uint64_t beats_before = 0;
    for (size_t i = 0; i < next_release_; ++i) beats_before += probes[i].beats;
    const bool previous_gone = env_.stream_beats[stream_] - beats_base_ >= beats_before;
    if (!previous_gone || env_.cycle < trigger_ + probe.delay || env_.cycle < last_beat + QUIET_CYCLES) return;
    if (!env_.completer.retime(probe.desc.addr, 1, env_.cycle)) {
      env_.error("no held completions of probe read 0x%llx", static_cast<unsigned long long>(probe.desc.addr));
    }
    next_release_++;
  }

 private:
  void check_at_finish(const Probe& probe, uint64_t last_beat) {
    gfr_ref::DescEntry* head = env_.ref.head(stream_);
    if (head == nullptr || head->desc.addr != probe.desc.addr || head->next_beat != 0) {
      env_.error("probe read 0x%llx not at the head of stream %u when its last completion arrived",
                 static_cast<unsigned long long>(probe.desc.addr), stream_);
    }
    if (env_.consumer.available(stream_) < static_cast<int64_t>(probe.beats)) {
      env_.error("probe read 0x%llx has %lld credits for %u beats", static_cast<unsigned long long>(probe.desc.addr),
                 static_cast<long long>(env_.consumer.available(stream_)), probe.beats);
    }
    if (last_beat + QUIET_CYCLES > probe.finish) {
      env_.error("output beat at cycle %llu, within %llu cycles of probe 0x%llx's last completion",
                 static_cast<unsigned long long>(last_beat), static_cast<unsigned long long>(QUIET_CYCLES),
                 static_cast<unsigned long long>(probe.desc.addr));
    }
  }

  Env& env_;
  unsigned stream_;
  bool active_ = false;
  int irq_func_ = -1;
  bool triggered_ = false;
  uint64_t trigger_ = 0;
  size_t next_release_ = 0;
  size_t next_finish_ = 0;
  size_t next_first_ = 0;
  uint64_t beats_base_ = 0;
  uint64_t seen_first_ = 0;
};

struct SweepPlan {
  unsigned victim_stream = 1;
  unsigned probe_stream = 2;
  unsigned rounds = 1;
  unsigned probes_per_round = 1;
  unsigned victim_reads = 64;
};

struct PhaseFigures {
  SweepKind kind = SWEEP_NONE;
  std::vector<uint64_t> latency;
  std::vector<uint64_t> outside;
  uint64_t offset_min = ~0ull;
  uint64_t offset_max = 0;
  uint64_t sweep_min = ~0ull;
  uint64_t sweep_max = 0;

  uint64_t worst() const { return latency.empty() ? 0 : *std::max_element(latency.begin(), latency.end()); }
  uint64_t worst_outside() const { return outside.empty() ? 0 : *std::max_element(outside.begin(), outside.end()); }
  double mean() const {
    uint64_t total = 0;
    for (uint64_t value : latency) total += value;
    return latency.empty() ? 0.0 : static_cast<double>(total) / latency.size();
  }
};

uint64_t other_beats(const Env& env, unsigned stream) {
  uint64_t total = 0;
  for (unsigned s = 0; s < CFG.streams; ++s) total += s == stream ? 0 : env.stream_beats[s];
  return total;
}

std::vector<unsigned> streams_of(Env& env, unsigned func) {
  std::vector<unsigned> streams;
  for (unsigned s = 0; s < CFG.streams; ++s) {
    if (env.ref.stream_func(s) == func) streams.push_back(s);
  }
  return streams;
}

// Credit returns of at most 255 beats each
void give_credits(Env& env, unsigned stream, unsigned beats) {
  while (beats > 0) {
    const unsigned count = std::min(beats, 255u);
    env.consumer.give(stream, count);
    beats -= count;
  }
}

bool wait_stream_empty(Env& env, unsigned stream, uint64_t limit, const char* what) {
  return env.run_until([&env, stream] { return env.ref.head(stream) == nullptr && env.producer.pending[stream].empty(); },
                       limit, what);
}

// Bring up the engine for one phase and load nothing yet
bool phase_setup(Env& env, const SweepPlan& plan, SweepKind kind) {
  const unsigned victim_func = plan.victim_stream % CFG.funcs;
  env.controller.initial_limit = NP_WINDOW;
  env.controller.credit_at_forward = true;
  env.controller.forward_delay = 8;
  env.controller.ready_prob = 1.0;
  env.completer.cfg.rcb = 128;
  env.completer.cfg.rate = 1.0;
  env.completer.cfg.delay_min = 40;
  env.completer.cfg.delay_max = 80;
  env.consumer.ready_prob = 1.0;
  env.consumer.return_prob = 1.0;
  env.consumer.window.assign(TDEST_STREAMS, 0);
  env.consumer.window[plan.probe_stream] = 1024;
  env.allow_reissue = false;
  if (!env.reset_and_init() || !env.configure(true)) return false;
  env.consumer.hold[plan.victim_stream] = true;
  env.regs.ready_prob = 1.0;
  if (env.ref.stream_func(plan.probe_stream) == victim_func) {
    env.error("probe stream %u shares function %u with the victim stream", plan.probe_stream, victim_func);
    return false;
  }
  if (!env.set_mrrs(victim_func, GFR_MRRS_128)) return false;

  // Abort on the first expiry, with ticks as short as allowed
  if (kind == SWEEP_ABORT) {
    env.reg_write(GFR_TICK_CYCLES, CFG.tags);
    env.reg_write(GFR_QUAR_TIME_US, 10);
    env.reg_write(GFR_FN_SH_TIMEOUT_US(victim_func), 10);
    env.reg_write(GFR_ST_SH_POLICY(plan.victim_stream), GFR_POLICY_ABORT);
    if (!env.commit_func(victim_func)) return false;
    if (env.reg_read(GFR_ST_LIVE_POLICY(plan.victim_stream)) != GFR_POLICY_ABORT ||
        env.reg_read(GFR_FN_LIVE_TIMEOUT_US(victim_func)) != 10) {
      env.error("stream %u did not take policy 1 with a 10 us timeout", plan.victim_stream);
    }
    env.reg_write(GFR_FN_IRQ_ENABLE(victim_func), GFR_FIRQ_HALTED);
    env.allow_abort(plan.victim_stream);
  }
  return env.ok();
}

// Load, trigger and probe one round
bool phase_round(Env& env, const SweepPlan& plan, SweepKind kind, unsigned round, ProbeTrain& train,
                 std::vector<uint64_t>& victims, PhaseFigures& figures) {
  const unsigned victim_func = plan.victim_stream % CFG.funcs;
  const unsigned reads = kind == SWEEP_RESET ? 64 : plan.victim_reads;
  const uint64_t tick = kind == SWEEP_ABORT ? CFG.tags : 575;
  const uint64_t load_limit = 40 * tick + 20000;

  // Probe reads first, all issued and held
  train.probes.clear();
  for (unsigned i = 0; i < plan.probes_per_round; ++i) {
    Probe probe;
    const bool aligned = i % 2 == 0;
    probe.desc = env.make_desc(plan.probe_stream, aligned ? 512 : 400, aligned ? 0 : 0x13);
    probe.beats = (probe.desc.length + CFG.data_bytes - 1) / CFG.data_bytes;
    probe.delay = i == 0 ? (round * STAGGER_STEP) % 32 : 0;
    train.probes.push_back(probe);
    env.queue_desc(probe.desc);
  }
  const uint64_t requests_before = env.completer.stats.requests;
  if (!env.run_until([&] { return env.completer.stats.requests - requests_before >= plan.probes_per_round; }, 20000,
                     "issue of the probe reads")) {
    return false;
  }

  // Victim reads, held or lost
  victims.clear();
  env.queue_desc(env.make_desc(plan.victim_stream, reads * 128, 0));
  if (!env.run_until([&] { return victims.size() >= reads; }, load_limit, "issue of the victim reads")) return false;
  env.run(200);
  const uint32_t credits = env.reg_read(GFR_ST_CREDITS(plan.victim_stream));
  const uint32_t tags = env.reg_read(GFR_FN_TAGS_USED(victim_func));
  if (credits != 0) env.error("victim stream %u holds %u credits before the sweep", plan.victim_stream, credits);
  if (tags != reads) env.error("function %u holds %u tags, expected %u victim reads", victim_func, tags, reads);
  const uint64_t others_before = other_beats(env, plan.probe_stream);

  // Trigger
  train.start(kind == SWEEP_ABORT ? static_cast<int>(victim_func) : -1);
  if (kind == SWEEP_ABORT) {
    if (!env.run_until([&train] { return train.triggered(); }, 16 * tick + 2000, "halt interrupt of the victim")) {
      return false;
    }
  } else {
    train.trigger_now();
    if (kind == SWEEP_RESET) env.reset_write(victim_func);
  }

  // Sweep ends when no tag is charged to the victim's function
  uint64_t sweep = 0;
  if (kind != SWEEP_NONE) {
    if (!env.poll_reg(GFR_FN_TAGS_USED(victim_func), [](uint32_t value) { return value == 0; }, 20000,
                      "victim tags released")) {
      return false;
    }
    sweep = env.cycle - train.trigger();
    figures.sweep_min = std::min(figures.sweep_min, sweep);
    figures.sweep_max = std::max(figures.sweep_max, sweep);
  }
  if (!env.run_until([&train] { return train.done(); }, 20000 + 200ull * plan.probes_per_round, "first beat of every probe")) {
    return false;
  }
  const uint64_t others_after = other_beats(env, plan.probe_stream);
  if (others_after != others_before) {
    env.error("%llu beats of other streams left while the probes ran",
              static_cast<unsigned long long>(others_after - others_before));
  }

  // Probes whose last completion came before the sweep ended
  unsigned inside = 0;
  for (const Probe& probe : train.probes) {
    const uint64_t latency = probe.first_beat - probe.finish;
    const uint64_t offset = probe.finish - train.trigger();
    const bool in_sweep = kind == SWEEP_NONE || offset <= sweep + SWEEP_TAIL;
    if (latency > LATENCY_TARGET) {
      env.note("%s round %u: probe 0x%llx finished %llu cycles after the trigger, first beat %llu cycles later",
               sweep_name(kind), round, static_cast<unsigned long long>(probe.desc.addr),
               static_cast<unsigned long long>(offset), static_cast<unsigned long long>(latency));
    }
    (in_sweep ? figures.latency : figures.outside).push_back(latency);
    inside += in_sweep ? 1 : 0;
    if (in_sweep) {
      figures.offset_min = std::min(figures.offset_min, offset);
      figures.offset_max = std::max(figures.offset_max, offset);
    }
  }
  env.note("%s round %u: trigger at cycle %llu, sweep over within %llu cycles, %u of %zu probes inside", sweep_name(kind),
           round, static_cast<unsigned long long>(train.trigger()), static_cast<unsigned long long>(sweep), inside,
           train.probes.size());

  // Release what the victim holds and return to idle
  const unsigned victim_beats = reads * 128 / CFG.data_bytes;
  if (kind == SWEEP_NONE || kind == SWEEP_RESET) {
    for (size_t i = 0; i < victims.size(); ++i) {
      if (!env.completer.retime(victims[i], 1, env.cycle + i)) {
        env.error("no held completions of victim read 0x%llx", static_cast<unsigned long long>(victims[i]));
      }
    }
  }
  if (kind == SWEEP_NONE || kind == SWEEP_ABORT) {
    give_credits(env, plan.victim_stream, victim_beats);
    if (!wait_stream_empty(env, plan.victim_stream, 100000, "output of the victim stream")) return false;
  }
  if (kind == SWEEP_ABORT) {
    env.reg_write(GFR_ST_CTRL(plan.victim_stream), GFR_ST_CTRL_ENABLE | GFR_ST_CTRL_HALT_CLEAR);
    if (!env.poll_reg(GFR_ST_STATUS(plan.victim_stream), [](uint32_t value) { return (value & GFR_ST_STATUS_HALTED) == 0; },
                      4000, "halt clear of the victim stream")) {
      return false;
    }
    env.reg_write(GFR_FN_IRQ_STATUS(victim_func), GFR_FIRQ_HALTED | GFR_FIRQ_TIMEOUT);
    env.run(4);
    if (get_bit(env.top->irq_func, victim_func)) env.error("interrupt line of function %u high after clearing", victim_func);
  }
  if (kind == SWEEP_RESET) {
    if (!env.wait_reset_done(victim_func)) return false;
    env.enable_func(victim_func, true);
    for (unsigned s : streams_of(env, victim_func)) env.enable_stream(s, true);
  }
  if (!env.run_until([&env] { return env.completer.idle(); }, 20000, "victim completions sent")) return false;
  return env.ok();
}

bool run_phase(Env& env, const SweepPlan& plan, SweepKind kind, PhaseFigures& figures) {
  figures.kind = kind;
  env.note("phase: %s, %u rounds of %u probes on stream %u, victim stream %u", sweep_name(kind), plan.rounds,
           plan.probes_per_round, plan.probe_stream, plan.victim_stream);
  if (!phase_setup(env, plan, kind)) return false;

  // Hold the probe reads; hold the victim's, or lose them when the sweep is an abort
  std::vector<uint64_t> victims;
  env.completer.policy = [&env, &plan, &victims, kind](const Request&, const gfr_ref::RequestView& view) {
    FaultPlan fault;
    if (view.desc == nullptr) return fault;
    if (view.desc->desc.stream == plan.victim_stream) {
      victims.push_back(view.addr);
      if (kind == SWEEP_ABORT) {
        fault.drop = true;
      } else {
        fault.delay = HOLD_DELAY;
      }
    } else if (view.desc->desc.stream == plan.probe_stream) {
      fault.delay = HOLD_DELAY;
    }
    return fault;
  };
  ProbeTrain train(env, plan.probe_stream);
  env.on_tick = [&train] { train.sample(); };
  bool passed = true;
  for (unsigned round = 0; round < plan.rounds && passed; ++round) {
    passed = phase_round(env, plan, kind, round, train, victims, figures);
  }
  env.on_tick = nullptr;
  env.completer.policy = nullptr;
  if (!passed) return false;
  if (!env.drain(200000)) return false;
  if (kind == SWEEP_ABORT) env.expect_counter(GFR_CNT_GLOBAL_BANK, GFR_EVT_STREAM_ABORT, plan.rounds, "stream_abort");
  if (!env.check_counters(kind != SWEEP_ABORT)) return false;
  return env.check_pools_idle();
}

void report_phase(Env& env, const PhaseFigures& phase) {
  std::printf("[%s] figure: latency of another stream's read, %s: worst %llu, mean %.1f cycles over %zu probes "
              "(target 16)\n",
              env.name.c_str(), sweep_name(phase.kind), static_cast<unsigned long long>(phase.worst()), phase.mean(),
              phase.latency.size());
  if (phase.kind != SWEEP_NONE) {
    std::printf("[%s] figure: %s over within %llu to %llu cycles of its trigger, probes inside finishing %llu to %llu "
                "cycles after it, %zu probes after it with a worst latency of %llu cycles (reported)\n",
                env.name.c_str(), sweep_name(phase.kind), static_cast<unsigned long long>(phase.sweep_min),
                static_cast<unsigned long long>(phase.sweep_max), static_cast<unsigned long long>(phase.offset_min),
                static_cast<unsigned long long>(phase.offset_max), phase.outside.size(),
                static_cast<unsigned long long>(phase.worst_outside()));
  }
  std::fflush(stdout);
}

}  // namespace

// First-beat latency of another stream's reads with no sweep, during an abort sweep and
// during a function reset
bool test_sweep_latency(Env& env) {
  SweepPlan plan;
  plan.victim_stream = 1;
  plan.probe_stream = 2;
  plan.probes_per_round = 16;
  plan.victim_reads = CFG.build == 0 ? 256 : 64;
  const SweepKind kinds[] = {SWEEP_NONE, SWEEP_ABORT, SWEEP_RESET};
  const unsigned rounds[] = {4, 16, 16};
  PhaseFigures figures[3];
  for (unsigned i = 0; i < 3; ++i) {
    plan.rounds = rounds[i];
    if (!run_phase(env, plan, kinds[i], figures[i])) return false;
    report_phase(env, figures[i]);
  }

  // Each phase against the target, and the sweeps against the phase without one
  for (const auto& phase : figures) {
    if (phase.latency.size() < 24) {
      env.error("%s: only %zu probes finished inside the sweep", sweep_name(phase.kind), phase.latency.size());
    }
    const uint64_t worst = std::max(phase.worst(), phase.worst_outside());
    if (worst > LATENCY_TARGET) {
      env.error("%s: first beat %llu cycles after the finishing completion, over %llu", sweep_name(phase.kind),
                static_cast<unsigned long long>(worst), static_cast<unsigned long long>(LATENCY_TARGET));
    }
    if (phase.kind != SWEEP_NONE && worst > figures[0].worst()) {
      env.error("%s: worst latency %llu cycles, above %llu with no sweep", sweep_name(phase.kind),
                static_cast<unsigned long long>(worst), static_cast<unsigned long long>(figures[0].worst()));
    }
  }
  return env.ok();
}

// Throughput conditions with every read one output beat
bool test_throughput_mrrs128(Env& env) {
  if (CFG.build != 0) {
    env.note("throughput target applies to the large build only");
    return true;
  }
  return measure_throughput(env, GFR_MRRS_128);
}

}  // namespace tb
