// Resets, expiries and latency under a completion flood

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

// Output quiet this long before a probe's completion is sent, so no grant is in flight
constexpr uint64_t QUIET_CYCLES = 8;

// Abort sweep bound: one end in every 9 cycles, a few cycles at each move of the pick to another
// group of 16 tags (the specification gives no figure, 4 is taken), and the reset function's reads
// first, one a cycle. POLL_SLACK covers the register answer and the poll period.
constexpr uint64_t END_SPACING = 9;
constexpr uint64_t GROUP_MOVE_CYCLES = 4;
constexpr unsigned TAG_GROUP = 16;
constexpr uint64_t POLL_SLACK = 16;

// Expiry bound past the deadline: two ticks, or one tick and one pass of the hand over every tag
// where a tick is shorter than the tag count, then the completion pipeline. The specification
// states no depth from an expiry to the reissue's request, so the 64 cycles of its function reset
// rule are taken.
constexpr uint64_t EXPIRY_PIPELINE = 64;

// A probe counts as inside the flood when this many cycles with a completion beat lead up to it
constexpr uint64_t FLOOD_RUN = 32;

// Roles, on four functions with stream s on function s mod 4
constexpr unsigned FUNCS_USED = 4;
constexpr unsigned STREAMS_USED = 16;
constexpr unsigned PROBE_STREAM = 0;
constexpr unsigned RESET_FUNC = 1;
constexpr unsigned ABORT_STREAM = 3;
constexpr unsigned REISSUE_STREAM = 7;
constexpr unsigned ABORT_FUNC = 3;
constexpr unsigned RESET_READ_BYTES = 128;

struct Plan {
  unsigned tick = 0;
  uint32_t abort_timeout_us = 0;
  uint32_t flood_timeout_us = 0;
  unsigned flood_mrrs = GFR_MRRS_512;
  unsigned abort_mrrs = GFR_MRRS_512;
  std::vector<unsigned> flood_streams;
  uint32_t flood_length = 0;
  unsigned flood_offset = 0;
  unsigned rcb = 128;
  unsigned round_trip = 0;
  unsigned flood_window = 8;
  unsigned reset_reads = 0;
  unsigned abort_reads = 0;
  uint32_t abort_read_bytes = 0;
  uint32_t reissue_bytes = 0;
  uint32_t probe_bytes = 0;
  uint64_t reissue_after = 300;
  uint64_t feed_after_reset = 0;
  unsigned probes_before = 0;
  unsigned probes_after = 0;
  uint64_t spacing_before = 0;
  uint64_t spacing_after = 0;

  // Cycles in which the flood's completions are held back so that they pile up, at the start
  // and before the deadline of the first abort read. The pile carries the flood over the output
  // pauses of the probes, because every output beat takes a completion beat's worth of data.
  uint64_t prime_start = 0;
  uint64_t prime_halt = 0;

  // Probes during the sweep, or once the sweep, reset and reissue have been judged
  bool probes_in_sweep = true;
  uint64_t cap = 20000;
};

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

uint64_t late_allowance(unsigned tick) {
  return std::max<uint64_t>(2ull * tick, static_cast<uint64_t>(tick) + CFG.tags);
}

struct Probe {
  Descriptor desc;
  uint64_t released = 0;
  uint64_t finish = 0;
  uint64_t first_beat = 0;
  uint64_t flood_run = 0;
};

// Sends held probe reads one at a time, queued two ahead but none past those armed. For each, the
// flood streams' credits are held until the output has been quiet for QUIET_CYCLES, so the probe
// meets no other grant, while the flood's completions go on. The credits are returned once the
// probe's first beat has left.
class ProbeTrain {
 public:
  ProbeTrain(Env& env, const Plan& plan, const uint64_t& flood_run) : env_(env), plan_(plan), flood_run_(flood_run) {}

  std::vector<Probe> probes;

  // Allow probes up to count in all, the first at first, none started from stop on
  void arm(uint64_t first, uint64_t spacing, size_t count, uint64_t stop) {
    due_ = first;
    spacing_ = spacing;
    limit_ = std::min(count, probes.size());
    stop_ = stop;
  }

  size_t sent() const { return next_; }
  bool done() const { return next_ >= limit_ && !sent_; }

  void sample() {
    feed();
    const unsigned stream = PROBE_STREAM;

    // First beat, then the flood's credits go back
    if (env_.first_beat_cycle[stream] != seen_first_) {
      seen_first_ = env_.first_beat_cycle[stream];
      if (!sent_) {
        env_.error("beat on probe stream %u at cycle %llu with no probe sent", stream,
                   static_cast<unsigned long long>(seen_first_));
        return;
      }
      Probe& probe = probes[next_];
      auto found = env_.completer.finished_at.find(probe.desc.addr);
      if (found == env_.completer.finished_at.end()) {
        env_.error("probe 0x%llx left before its completion", static_cast<unsigned long long>(probe.desc.addr));
      } else {
        probe.finish = found->second;
      }
      probe.first_beat = seen_first_;
      for (unsigned s = 0; s < CFG.streams; ++s) {
        if (s != stream && env_.last_beat_cycle[s] >= probe.released) {
          env_.error("beat of stream %u at cycle %llu, after probe 0x%llx was sent", s,
                     static_cast<unsigned long long>(env_.last_beat_cycle[s]),
                     static_cast<unsigned long long>(probe.desc.addr));
        }
      }
      hold(false);
      sent_ = false;
      due_ = env_.cycle + spacing_;
      next_++;
      return;
    }
    if (sent_) return;
    if (next_ >= limit_ || env_.cycle >= stop_) {
      hold(false);
      return;
    }
    if (env_.cycle < due_) return;

    // Quiet the output, then send the probe's completion ahead of the flood
    Probe& probe = probes[next_];
    hold(true);
    if (env_.cycle < last_output_beat(env_) + QUIET_CYCLES) return;
    if (env_.completer.issued_at.count(probe.desc.addr) == 0) return;
    gfr_ref::DescEntry* head = env_.ref.head(stream);
    if (head == nullptr || head->desc.addr != probe.desc.addr || head->next_beat != 0) {
      env_.error("probe 0x%llx not at the head of stream %u", static_cast<unsigned long long>(probe.desc.addr), stream);
    }
    if (env_.consumer.available(stream) < static_cast<int64_t>(beats_of(probe.desc.length))) {
      env_.error("probe 0x%llx lacks credit", static_cast<unsigned long long>(probe.desc.addr));
    }
    if (!env_.completer.retime(probe.desc.addr, 1, env_.cycle, true)) {
      env_.error("no held completion of probe 0x%llx", static_cast<unsigned long long>(probe.desc.addr));
    }
    probe.released = env_.cycle;
    probe.flood_run = flood_run_;
    sent_ = true;
  }

 private:
  void feed() {
    while (queued_ < limit_ && queued_ < next_ + 2) env_.queue_desc(probes[queued_++].desc);
  }

  void hold(bool on) {
    for (unsigned s : plan_.flood_streams) env_.consumer.hold[s] = on;
  }

  Env& env_;
  const Plan& plan_;
  const uint64_t& flood_run_;
  bool sent_ = false;
  uint64_t due_ = 0;
  uint64_t spacing_ = 0;
  uint64_t stop_ = 0;
  uint64_t seen_first_ = 0;
  size_t limit_ = 0;
  size_t next_ = 0;
  size_t queued_ = 0;
};

struct Figures {
  uint64_t halt_late = 0;
  uint64_t expiry_bound = 0;
  unsigned swept = 0;
  unsigned tag_groups = 0;
  uint64_t sweep = 0;
  uint64_t sweep_bound = 0;
  uint64_t reset = 0;
  int64_t reissue_late = 0;
  uint64_t latency_before = 0;
  uint64_t latency_during = 0;
  uint64_t latency_after = 0;
  unsigned probes_before = 0;
  unsigned probes_during = 0;
  unsigned probes_after = 0;
  unsigned probes_in_flood = 0;
  unsigned flood_before = 0;
  unsigned flood_during = 0;
  uint64_t window = 0;
  uint64_t window_beats = 0;
  uint64_t unbroken = 0;
};

// Four functions on the first 16 streams, stream s on function s mod 4, every other stream off
bool start(Env& env) {
  if (!env.reset_and_init() || !env.configure(false)) return false;
  for (unsigned s = 0; s < STREAMS_USED; ++s) {
    env.reg_write(GFR_ST_FUNC(s), s % FUNCS_USED);
    const uint32_t func = env.reg_read(GFR_ST_FUNC(s));
    if (func != s % FUNCS_USED) env.error("ST_FUNC(%u) reads %u after writing %u", s, func, s % FUNCS_USED);
    env.ref.set_stream_func(s, s % FUNCS_USED);
  }
  for (unsigned f = 0; f < FUNCS_USED; ++f) env.enable_func(f, true);
  for (unsigned s = 0; s < STREAMS_USED; ++s) env.enable_stream(s, true);
  return env.ok();
}

bool run_flood(Env& env, const Plan& plan, Figures& figures) {
  const uint64_t tick = plan.tick;
  const uint64_t timeout_cycles = static_cast<uint64_t>(plan.abort_timeout_us) * tick;
  figures.expiry_bound = late_allowance(plan.tick) + EXPIRY_PIPELINE;

  env.controller.initial_limit = NP_WINDOW;
  env.controller.credit_at_forward = true;
  env.controller.forward_delay = 8;
  env.controller.ready_prob = 1.0;
  env.completer.cfg.rcb = plan.rcb;
  env.completer.cfg.rate = 1.0;
  env.completer.cfg.gap_prob = 0.0;
  env.completer.cfg.in_order = true;
  env.completer.cfg.delay_min = plan.round_trip;
  env.completer.cfg.delay_max = plan.round_trip;
  env.consumer.ready_prob = 1.0;
  env.consumer.return_prob = 1.0;
  env.consumer.window.assign(TDEST_STREAMS, 0);
  env.consumer.window[PROBE_STREAM] = 1024;
  for (unsigned s : plan.flood_streams) env.consumer.window[s] = plan.flood_window;
  if (!start(env)) return false;
  env.regs.ready_prob = 1.0;

  // Set the tick and timeouts, abort on stream 3, reissue on stream 7 and MRRS 128 on the reset
  // function
  env.reg_write(GFR_TICK_CYCLES, plan.tick);
  env.reg_write(GFR_QUAR_TIME_US, plan.abort_timeout_us);
  env.reg_write(GFR_FN_SH_TIMEOUT_US(0), plan.flood_timeout_us);
  env.reg_write(GFR_FN_SH_TIMEOUT_US(2), plan.flood_timeout_us);
  env.reg_write(GFR_FN_SH_TIMEOUT_US(ABORT_FUNC), plan.abort_timeout_us);
  env.reg_write(GFR_ST_SH_POLICY(ABORT_STREAM), GFR_POLICY_ABORT);
  env.reg_write(GFR_ST_SH_POLICY(REISSUE_STREAM), GFR_POLICY_REISSUE);
  if (!env.set_mrrs(0, plan.flood_mrrs) || !env.set_mrrs(2, plan.flood_mrrs) ||
      !env.set_mrrs(RESET_FUNC, GFR_MRRS_128) || !env.set_mrrs(ABORT_FUNC, plan.abort_mrrs)) {
    return false;
  }
  const uint32_t policy = env.reg_read(GFR_ST_LIVE_POLICY(ABORT_STREAM));
  const uint32_t timeout = env.reg_read(GFR_FN_LIVE_TIMEOUT_US(ABORT_FUNC));
  if (policy != GFR_POLICY_ABORT || timeout != plan.abort_timeout_us) {
    env.error("stream %u took policy %u and timeout %u us", ABORT_STREAM, policy, timeout);
  }
  env.reg_write(GFR_FN_IRQ_ENABLE(ABORT_FUNC), GFR_FIRQ_HALTED);
  env.reg_write(GFR_FN_IRQ_ENABLE(RESET_FUNC), GFR_FIRQ_RESET_DONE);
  env.allow_abort(ABORT_STREAM);
  env.note("tick %u cycles, timeout %u us on function %u and %u us on the flood, flood on %zu streams, round trip %u",
           plan.tick, plan.abort_timeout_us, ABORT_FUNC, plan.flood_timeout_us, plan.flood_streams.size(),
           plan.round_trip);

  // Lose the abort stream's reads and stream 7's first issue, hold the reset function's and the
  // probes' completions, and pile up the flood's inside the priming windows
  std::vector<unsigned> abort_tags;
  uint64_t first_abort = 0;
  unsigned reset_held = 0;
  std::vector<uint64_t> reset_addrs;
  uint64_t reissue_first = 0;
  uint64_t reissue_seen = 0;
  std::vector<std::pair<uint64_t, uint64_t>> primes;
  env.completer.policy = [&](const Request& request, const gfr_ref::RequestView& view) {
    FaultPlan fault;
    if (view.desc == nullptr) return fault;
    const unsigned stream = view.desc->desc.stream;
    if (stream == ABORT_STREAM) {
      if (abort_tags.empty()) first_abort = request.cycle;
      abort_tags.push_back(request.tag);
      fault.drop = true;
    } else if (request.func == RESET_FUNC) {
      reset_held++;
      reset_addrs.push_back(view.addr);
      fault.delay = HOLD_DELAY;
    } else if (stream == REISSUE_STREAM) {
      if (view.reissue) {
        reissue_seen = request.cycle;
      } else {
        reissue_first = request.cycle;
        fault.drop = true;
      }
    } else if (stream == PROBE_STREAM) {
      fault.delay = HOLD_DELAY;
    } else {
      for (const auto& window : primes) {
        if (request.cycle >= window.first && request.cycle < window.second) {
          fault.delay = static_cast<int>(std::max<uint64_t>(plan.round_trip, window.second - request.cycle));
        }
      }
    }
    return fault;
  };

  // Watch the completion port and the interrupt lines
  uint64_t flood_run = 0;
  const uint64_t base = env.cycle;
  std::vector<uint8_t> beat_at;
  uint64_t reset_irq = 0;
  uint64_t halt_irq = 0;
  bool reset_written = false;
  env.on_observe = [&] {
    const bool beat = env.top->cpl_valid && env.top->cpl_ready;
    flood_run = beat ? flood_run + 1 : 0;
    beat_at.push_back(beat ? 1 : 0);
    if (halt_irq == 0 && get_bit(env.top->irq_func, ABORT_FUNC)) halt_irq = env.cycle;
    if (reset_written && reset_irq == 0 && get_bit(env.top->irq_func, RESET_FUNC)) reset_irq = env.cycle;
  };

  // Load the reset function's reads, the abort stream's and the probes, and start the flood
  const uint32_t reset_length = plan.reset_reads * RESET_READ_BYTES / 8;
  for (unsigned i = 0; i < 8; ++i) {
    env.queue_desc(env.make_desc(RESET_FUNC + FUNCS_USED * (i % 4), reset_length, 0));
  }
  env.queue_desc(env.make_desc(ABORT_STREAM, plan.abort_reads * plan.abort_read_bytes, 0));
  ProbeTrain train(env, plan, flood_run);
  for (unsigned i = 0; i < plan.probes_before + plan.probes_after; ++i) {
    Probe probe;
    probe.desc = env.make_desc(PROBE_STREAM, plan.probe_bytes, 0);
    train.probes.push_back(probe);
  }
  if (plan.prime_start > 0) primes.push_back(std::make_pair(uint64_t{0}, env.cycle + 100 + plan.prime_start));
  bool feeding = true;
  bool reissue_queued = false;
  bool prime_set = false;
  uint64_t deadline = 0;
  env.on_tick = [&] {
    if (feeding) {
      for (unsigned s : plan.flood_streams) {
        if (env.producer.pending[s].size() < 2) env.queue_desc(env.make_desc(s, plan.flood_length, plan.flood_offset));
      }
    }
    if (first_abort != 0 && !prime_set) {
      deadline = first_abort + timeout_cycles;
      if (plan.prime_halt > 0) primes.push_back(std::make_pair(deadline - plan.prime_halt - 50, deadline - 50));
      prime_set = true;
    }
    if (!reissue_queued && first_abort != 0 && env.cycle >= first_abort + plan.reissue_after) {
      env.queue_desc(env.make_desc(REISSUE_STREAM, plan.reissue_bytes, 0));
      reissue_queued = true;
    }
    train.sample();
  };
  if (!env.run_until([&] { return reset_held >= plan.reset_reads && abort_tags.size() >= plan.abort_reads; }, 20000,
                     "issue of the held and lost reads")) {
    return false;
  }
  if (!env.run_until([&] { return flood_run >= 100; }, 20000, "start of the flood")) return false;

  // Probes before the halt, ending ahead of the priming window or well ahead of the deadline
  const uint64_t quiet_from = deadline - (plan.prime_halt > 0 ? plan.prime_halt + 250 : 400);
  train.arm(env.cycle, plan.spacing_before, plan.probes_before, quiet_from);
  env.note("flood from cycle %llu, first abort read taken at %llu, deadline %llu, probes until %llu",
           static_cast<unsigned long long>(env.cycle - flood_run), static_cast<unsigned long long>(first_abort),
           static_cast<unsigned long long>(deadline), static_cast<unsigned long long>(quiet_from));

  // Halt, judged against the first abort read's deadline
  if (!env.run_until([&] { return halt_irq != 0; }, timeout_cycles + 20 * tick + 4000, "halt of the abort stream")) {
    return false;
  }
  const uint64_t halt = halt_irq;
  figures.halt_late = halt > deadline ? halt - deadline : 0;
  if (halt > deadline + figures.expiry_bound) {
    env.error("abort stream halted at cycle %llu, %llu cycles after the deadline of its first read (bound %llu)",
              static_cast<unsigned long long>(halt), static_cast<unsigned long long>(halt - deadline),
              static_cast<unsigned long long>(figures.expiry_bound));
  }
  if (reissue_first == 0) {
    env.error("stream %u's read was not taken before the halt", REISSUE_STREAM);
    return false;
  }
  const unsigned probes_early = static_cast<unsigned>(train.sent());

  // Reset the other function at once, and probe during the sweep
  env.reset_write(RESET_FUNC);
  reset_written = true;
  const uint64_t reset_write = env.reset_write_cycle(RESET_FUNC);
  const uint64_t feed_stop = reset_write + plan.feed_after_reset;
  const size_t probes_all = probes_early + plan.probes_after;
  if (plan.probes_in_sweep) train.arm(env.cycle + 16, plan.spacing_after, probes_all, UINT64_MAX);

  // Bound of the sweep
  std::set<unsigned> groups;
  for (unsigned tag : abort_tags) groups.insert((tag - TAG_BASE) / TAG_GROUP);
  figures.swept = static_cast<unsigned>(abort_tags.size()) - 1;
  figures.tag_groups = static_cast<unsigned>(groups.size());
  figures.sweep_bound = END_SPACING * figures.swept + GROUP_MOVE_CYCLES * groups.size() + plan.reset_reads + POLL_SLACK;

  // Poll until the sweep has ended every read, the reset has freed the function, the read of
  // stream 7 has been reissued and the probes are done. Stream 7's read holds one tag of the abort
  // function throughout, so the sweep is over when one tag is left. Between that read's expiry and
  // its new tag it holds none, and a sweep that then has one read left is taken as over.
  uint64_t sweep_end = 0;
  bool reset_checked = false;
  uint64_t judged_at = 0;
  while (!(judged_at != 0 && train.done()) && !env.error_limit()) {
    if (judged_at == 0 && sweep_end != 0 && reset_checked && reissue_seen != 0) {
      judged_at = env.cycle;
      if (!plan.probes_in_sweep) train.arm(env.cycle, plan.spacing_after, probes_all, UINT64_MAX);
    }
    if (feeding && env.cycle >= feed_stop) {
      feeding = false;
      env.note("descriptors stopped %llu cycles after the halt", static_cast<unsigned long long>(env.cycle - halt));
    }
    if (env.cycle > halt + plan.cap) {
      env.error(
          "sweep, reset, reissue or probes not over %llu cycles after the halt (sweep %s, reset %s, reissue %s, "
          "%zu probes sent)",
          static_cast<unsigned long long>(env.cycle - halt), sweep_end != 0 ? "over" : "open",
          reset_checked ? "done" : "open", reissue_seen != 0 ? "seen" : "open", train.sent());
      return false;
    }
    if (reset_irq != 0 && !reset_checked) {
      const uint32_t blocks = env.reg_read(GFR_FN_BLKS_USED(RESET_FUNC));
      const uint32_t tags = env.reg_read(GFR_FN_TAGS_USED(RESET_FUNC));
      if (blocks != 0 || tags != 0) {
        env.error("function %u holds %u blocks and %u tags after RESET_DONE", RESET_FUNC, blocks, tags);
      }
      reset_checked = true;
      continue;
    }
    if (sweep_end == 0) {
      if (env.reg_read(GFR_FN_TAGS_USED(ABORT_FUNC)) <= 1) sweep_end = env.cycle;
      continue;
    }
    env.tick();
  }
  const uint64_t window_end = std::min(judged_at, feed_stop);
  feeding = false;
  env.on_tick = nullptr;
  env.on_observe = nullptr;
  if (env.error_limit()) return false;

  // Judge the sweep and the reset
  figures.sweep = sweep_end - halt;
  figures.reset = reset_irq - reset_write;
  if (figures.sweep > figures.sweep_bound) {
    env.error("abort sweep of %u reads in %u tag groups ended %llu cycles after the halt, bound %llu", figures.swept,
              figures.tag_groups, static_cast<unsigned long long>(figures.sweep),
              static_cast<unsigned long long>(figures.sweep_bound));
  }
  if (figures.reset > RESET_TARGET) {
    env.error("RESET_DONE of function %u raised %llu cycles after the write with %u reads outstanding (target %llu)",
              RESET_FUNC, static_cast<unsigned long long>(figures.reset), plan.reset_reads,
              static_cast<unsigned long long>(RESET_TARGET));
  }

  // Judge the reissue against the latest deadline of its first issue
  const uint64_t reissue_deadline = reissue_first + timeout_cycles;
  figures.reissue_late = static_cast<int64_t>(reissue_seen) - static_cast<int64_t>(reissue_deadline);
  if (reissue_seen > reissue_deadline + figures.expiry_bound) {
    env.error(
        "read of stream %u taken at cycle %llu was reissued at cycle %llu, %lld cycles after its deadline (bound "
        "%llu, halt at %llu)",
        REISSUE_STREAM, static_cast<unsigned long long>(reissue_first), static_cast<unsigned long long>(reissue_seen),
        static_cast<long long>(figures.reissue_late), static_cast<unsigned long long>(figures.expiry_bound),
        static_cast<unsigned long long>(halt));
  }

  // Judge the probes, each by when its completion was sent
  for (const Probe& probe : train.probes) {
    if (probe.first_beat == 0) continue;
    const uint64_t latency = probe.first_beat - probe.finish;
    const bool in_flood = probe.flood_run >= FLOOD_RUN;
    if (probe.finish < halt) {
      figures.latency_before = std::max(figures.latency_before, latency);
      figures.probes_before++;
      figures.flood_before += in_flood ? 1 : 0;
    } else if (probe.finish < judged_at) {
      figures.latency_during = std::max(figures.latency_during, latency);
      figures.probes_during++;
      figures.flood_during += in_flood ? 1 : 0;
    } else {
      figures.latency_after = std::max(figures.latency_after, latency);
      figures.probes_after++;
    }
    figures.probes_in_flood += in_flood ? 1 : 0;
    env.note("probe 0x%llx sent %lld cycles from the halt after %llu cycles of flood, first beat %llu cycles later",
             static_cast<unsigned long long>(probe.desc.addr),
             static_cast<long long>(probe.finish) - static_cast<long long>(halt),
             static_cast<unsigned long long>(probe.flood_run), static_cast<unsigned long long>(latency));
    if (latency > LATENCY_TARGET) {
      env.error("probe 0x%llx sent %lld cycles from the halt, first beat %llu cycles later (target %llu)",
                static_cast<unsigned long long>(probe.desc.addr),
                static_cast<long long>(probe.finish) - static_cast<long long>(halt),
                static_cast<unsigned long long>(latency), static_cast<unsigned long long>(LATENCY_TARGET));
    }
  }

  // Check the flood was there: completion beats from the halt until all was judged or the
  // descriptors stopped, and enough probes inside it
  for (uint64_t cycle = halt; cycle < window_end; ++cycle) {
    const bool beat = cycle >= base && cycle - base < beat_at.size() && beat_at[cycle - base];
    if (beat && figures.unbroken == figures.window) figures.unbroken++;
    figures.window++;
    figures.window_beats += beat ? 1 : 0;
  }
  if (figures.window_beats * 10 < figures.window * 9) {
    env.error("completion beats in only %llu of %llu cycles from the halt",
              static_cast<unsigned long long>(figures.window_beats), static_cast<unsigned long long>(figures.window));
  }
  if (figures.flood_before == 0 || (plan.probes_in_sweep && figures.flood_during == 0)) {
    env.error("probes inside the flood: %u of %u before the halt, %u of %u during the sweep", figures.flood_before,
              figures.probes_before, figures.flood_during, figures.probes_during);
  }
  env.note(
      "halt %llu cycles past the deadline, sweep of %u reads over after %llu cycles, RESET_DONE after %llu, reissue "
      "%lld cycles past its deadline, %llu completion beats in %llu cycles from the halt",
      static_cast<unsigned long long>(figures.halt_late), figures.swept, static_cast<unsigned long long>(figures.sweep),
      static_cast<unsigned long long>(figures.reset), static_cast<long long>(figures.reissue_late),
      static_cast<unsigned long long>(figures.window_beats), static_cast<unsigned long long>(figures.window));

  // The stream stays halted and counts one abort
  const uint32_t status = env.reg_read(GFR_ST_STATUS(ABORT_STREAM));
  if (!(status & GFR_ST_STATUS_HALTED)) env.error("stream %u not halted after its abort", ABORT_STREAM);
  env.expect_counter(ABORT_FUNC, GFR_EVT_STREAM_ABORT, 1, "stream_abort of the abort function");

  // Let everything go and check what leaves
  if (!env.wait_reset_done(RESET_FUNC)) return false;
  for (uint64_t addr : reset_addrs) env.completer.retime(addr, 1, env.cycle);
  for (unsigned s : plan.flood_streams) env.consumer.hold[s] = false;
  give_credits(env, ABORT_STREAM, beats_of(plan.abort_reads * plan.abort_read_bytes));
  give_credits(env, REISSUE_STREAM, beats_of(plan.reissue_bytes));
  env.completer.policy = nullptr;
  if (!env.drain(200000)) return false;
  env.expect_counter(GFR_CNT_GLOBAL_BANK, GFR_EVT_STREAM_ABORT, 1, "stream_abort");
  return env.check_counters(true);
}

void print_figures(Env& env, const Plan& plan, const Figures& figures) {
  const char* name = env.name.c_str();
  std::printf("[%s] figure: halt %llu cycles past the first abort read's deadline (bound %llu)\n", name,
              static_cast<unsigned long long>(figures.halt_late),
              static_cast<unsigned long long>(figures.expiry_bound));
  std::printf("[%s] figure: abort sweep of %u reads in %u tag groups over %llu cycles after the halt (bound %llu)\n",
              name, figures.swept, figures.tag_groups, static_cast<unsigned long long>(figures.sweep),
              static_cast<unsigned long long>(figures.sweep_bound));
  std::printf("[%s] figure: RESET_DONE with %u reads outstanding %llu cycles after the write (target %llu)\n", name,
              plan.reset_reads, static_cast<unsigned long long>(figures.reset),
              static_cast<unsigned long long>(RESET_TARGET));
  std::printf("[%s] figure: reissue presented %lld cycles after its deadline (bound %llu)\n", name,
              static_cast<long long>(figures.reissue_late), static_cast<unsigned long long>(figures.expiry_bound));
  std::printf(
      "[%s] figure: probe latency worst %llu cycles over %u probes before the halt, %llu over %u during the "
      "sweep, %llu over %u after (target %llu), %u probes inside the flood\n",
      name, static_cast<unsigned long long>(figures.latency_before), figures.probes_before,
      static_cast<unsigned long long>(figures.latency_during), figures.probes_during,
      static_cast<unsigned long long>(figures.latency_after), figures.probes_after,
      static_cast<unsigned long long>(LATENCY_TARGET), figures.probes_in_flood);
  std::printf("[%s] figure: completion beats in %llu of %llu cycles from the halt, unbroken for the first %llu\n", name,
              static_cast<unsigned long long>(figures.window_beats), static_cast<unsigned long long>(figures.window),
              static_cast<unsigned long long>(figures.unbroken));
}

// Flood streams 2, 4, ..., 14, on functions 0 and 2
std::vector<unsigned> even_streams() {
  std::vector<unsigned> streams;
  for (unsigned s = 2; s < STREAMS_USED; s += 2) streams.push_back(s);
  return streams;
}

}  // namespace

// Aligned 4 KiB descriptors on seven streams give one-beat completions in every cycle, of which
// one in four finishes a read on the large build and one in two on the small one. Inside the
// flood a stream of 32 lost reads (16 small) aborts, a function with 64 reads outstanding is
// reset, a read of the aborting function is reissued and probe reads are timed.
bool test_flood_reset_expiry(Env& env) {
  Plan plan;
  plan.tick = 128;
  plan.abort_timeout_us = 16;
  plan.flood_timeout_us = 64;
  plan.flood_streams = even_streams();
  plan.reset_reads = 64;
  plan.probe_bytes = CFG.data_bytes;
  if (CFG.build == 0) {
    plan.flood_length = 4096;
    plan.rcb = 128;
    plan.round_trip = 200;
    plan.abort_reads = 32;
    plan.abort_read_bytes = 512;
    plan.reissue_bytes = 512;
    plan.feed_after_reset = 3000;
    plan.probes_before = 4;
    plan.probes_after = 8;
    plan.spacing_before = 300;
    plan.spacing_after = 100;
  } else {
    plan.flood_length = 64;
    plan.flood_offset = 32;
    plan.rcb = 64;
    plan.round_trip = 30;
    plan.flood_window = 16;
    plan.abort_mrrs = GFR_MRRS_128;
    plan.abort_reads = 16;
    plan.abort_read_bytes = 128;
    plan.reissue_bytes = 128;
    plan.feed_after_reset = 2000;
    plan.probes_before = 4;
    plan.probes_after = 2;
    plan.spacing_before = 250;
    plan.spacing_after = 100;
    plan.prime_halt = 100;

    // The small build has too few tags for a pile of completions that outlasts a probe's output
    // pause. The gap that follows would let the sweep through, so the probes wait for the judgement.
    plan.probes_in_sweep = false;
  }
  Figures figures;
  const bool completed = run_flood(env, plan, figures);
  print_figures(env, plan, figures);
  return completed && env.ok();
}

// Every completion is one bus beat that finishes its read: 128-byte reads at MRRS 128 on the
// large build, 32-byte descriptors on the small one, on seven streams of two functions.
bool test_flood_short_reads(Env& env) {
  Plan plan;
  plan.tick = CFG.tags;
  plan.abort_timeout_us = 10;
  plan.flood_timeout_us = 64;
  plan.flood_mrrs = GFR_MRRS_128;
  plan.abort_mrrs = GFR_MRRS_128;
  plan.flood_streams = even_streams();
  plan.abort_read_bytes = 128;
  plan.probe_bytes = CFG.data_bytes;
  plan.rcb = 128;
  if (CFG.build == 0) {
    plan.flood_length = 4096;
    plan.round_trip = 100;
    plan.reset_reads = 64;
    plan.abort_reads = 32;
    plan.reissue_bytes = 128;
    plan.feed_after_reset = 3000;
    plan.probes_before = 3;
    plan.probes_after = 4;
    plan.spacing_before = 300;
    plan.spacing_after = 100;
    plan.prime_start = 300;
    plan.prime_halt = 400;
  } else {
    plan.flood_length = 32;
    plan.round_trip = 30;
    plan.flood_window = 16;
    plan.reset_reads = 16;
    plan.abort_reads = 16;
    plan.reissue_bytes = 32;
    plan.feed_after_reset = 2000;
    plan.probes_before = 2;
    plan.probes_after = 2;
    plan.spacing_before = 250;
    plan.spacing_after = 100;
    plan.prime_start = 60;
    plan.prime_halt = 80;

    // As in the test above, no probe on the small build while the sweep runs
    plan.probes_in_sweep = false;
  }
  Figures figures;
  const bool completed = run_flood(env, plan, figures);
  print_figures(env, plan, figures);
  return completed && env.ok();
}

}  // namespace tb
