// Latency shapes and late short copies

#include <algorithm>
#include <cstdio>
#include <functional>
#include <set>
#include <string>
#include <vector>

#include "gfr_regs.h"
#include "tb_bits.h"
#include "tb_env.h"
#include "tb_guard.h"

namespace tb {

namespace {

using gfr_ref::Descriptor;

constexpr uint64_t LATENCY_TARGET = 16;

// Held completions wait until the test sends them
constexpr int HOLD_DELAY = 100000000;

// Output quiet this long before a timed completion is sent
constexpr uint64_t QUIET_CYCLES = 8;

constexpr unsigned DEFAULT_MRRS = 512;

// Reset, initialize and enable every function and stream
bool start(Env& env) {
  if (!env.reset_and_init()) return false;
  return env.configure(true);
}

std::vector<unsigned> streams_of(Env& env, unsigned func) {
  std::vector<unsigned> streams;
  for (unsigned s = 0; s < CFG.streams; ++s) {
    if (env.ref.stream_func(s) == func) streams.push_back(s);
  }
  return streams;
}

// Credit returns of at most 255 beats each
void give_credits(Env& env, unsigned stream, uint64_t beats) {
  while (beats > 0) {
    const unsigned count = static_cast<unsigned>(std::min<uint64_t>(beats, 255));
    env.consumer.give(stream, count);
    beats -= count;
  }
}

uint64_t beats_of(uint32_t bytes) { return (bytes + CFG.data_bytes - 1) / CFG.data_bytes; }

//
// Latency of one descriptor shape
//

struct Shape {
  uint32_t length = 0;
  unsigned offset = 0;
  bool checked = false;
};

struct ShapeResult {
  Shape shape;
  unsigned reads = 0;
  uint32_t timed_bytes = 0;
  uint64_t latency = 0;
};

// Start last read of a descriptor cut at the default MRRS
uint64_t last_read_addr(const Descriptor& desc) {
  const uint64_t last_byte = desc.addr + desc.length - 1;
  return std::max<uint64_t>(desc.addr, last_byte & ~static_cast<uint64_t>(DEFAULT_MRRS - 1));
}

// Send one descriptor with its last read held. Once the bytes ahead of that read have left and
// the output has been quiet, its completions are sent and the next beat of the stream is timed
// from its last completion beat.
bool time_shape(Env& env, const Shape& shape, unsigned stream, ShapeResult& result) {
  const Descriptor desc = shape.checked ? make_checked(env, stream, 1, false, shape.offset)
                                        : env.make_desc(stream, shape.length, shape.offset);
  const uint64_t held_addr = last_read_addr(desc);
  const uint32_t before_bytes = static_cast<uint32_t>(held_addr - desc.addr);
  const uint64_t early_beats = before_bytes / CFG.data_bytes;
  result.shape = shape;
  result.shape.length = desc.length;
  result.reads = 1 + static_cast<unsigned>((held_addr - (desc.addr & ~static_cast<uint64_t>(DEFAULT_MRRS - 1))) /
                                           DEFAULT_MRRS);
  result.timed_bytes = desc.length - before_bytes;

  std::vector<uint64_t> early_reads;
  for (uint64_t addr = desc.addr; addr < held_addr; addr = (addr & ~static_cast<uint64_t>(DEFAULT_MRRS - 1)) + DEFAULT_MRRS) {
    early_reads.push_back(addr);
  }
  bool held = false;
  env.completer.policy = [&](const Request& request, const gfr_ref::RequestView&) {
    FaultPlan plan;
    if (request.addr == held_addr) {
      plan.delay = HOLD_DELAY;
      held = true;
    }
    return plan;
  };
  const uint64_t base = env.stream_beats[stream];
  env.queue_desc(desc);
  auto early_done = [&] {
    for (uint64_t addr : early_reads) {
      if (!env.completer.finished_at.count(addr)) return false;
    }
    return true;
  };
  if (!env.run_until([&] { return held && early_done() && env.stream_beats[stream] - base >= early_beats; }, 20000,
                     "bytes ahead of the timed read")) {
    return false;
  }
  env.run(QUIET_CYCLES + 4);
  if (env.stream_beats[stream] - base != early_beats) {
    env.error("%llu beats of descriptor 0x%llx left before its last read, expected %llu",
              static_cast<unsigned long long>(env.stream_beats[stream] - base), static_cast<unsigned long long>(desc.addr),
              static_cast<unsigned long long>(early_beats));
    return false;
  }
  if (env.consumer.available(stream) < static_cast<int64_t>(beats_of(desc.length) - early_beats)) {
    env.error("stream %u has %lld credits for the timed read", stream,
              static_cast<long long>(env.consumer.available(stream)));
  }

  // Send the held read and catch the next beat of its stream
  uint64_t beat_cycle = 0;
  env.on_observe = [&] {
    if (beat_cycle == 0 && env.stream_beats[stream] > base + early_beats) beat_cycle = env.cycle;
  };
  if (!env.completer.retime(held_addr, 1, env.cycle + 1)) {
    env.error("no held completions of read 0x%llx", static_cast<unsigned long long>(held_addr));
    return false;
  }
  const bool seen = env.run_until([&] { return beat_cycle != 0; }, 20000, "first beat of the timed read");
  env.on_observe = nullptr;
  env.completer.policy = nullptr;
  if (!seen) return false;
  auto finished = env.completer.finished_at.find(held_addr);
  if (finished == env.completer.finished_at.end() || finished->second >= beat_cycle) {
    env.error("beat of read 0x%llx left before its last completion", static_cast<unsigned long long>(held_addr));
    return false;
  }
  result.latency = beat_cycle - finished->second;
  return env.run_until([&] { return env.ref.head(stream) == nullptr && env.completer.idle(); }, 20000,
                       "rest of the descriptor");
}

std::vector<Shape> latency_shapes() {
  const unsigned db = CFG.data_bytes;
  std::vector<uint32_t> lengths = {1, 2, 3, 4, 5, 7, 8, 16, 31, 32, 33, 63, 64, 65, db - 1, db, db + 1, db + 5, 200, 400};
  std::vector<unsigned> offsets = {0, 1, 2, 3, 4, 8, 0x13, db / 2 + 1, db - 4, db - 1, db, db + 1, 64, 0x44};
  std::sort(lengths.begin(), lengths.end());
  lengths.erase(std::unique(lengths.begin(), lengths.end()), lengths.end());
  std::sort(offsets.begin(), offsets.end());
  offsets.erase(std::unique(offsets.begin(), offsets.end()), offsets.end());
  std::vector<Shape> shapes;
  for (unsigned offset : offsets) {
    for (uint32_t length : lengths) shapes.push_back(Shape{length, offset, false});
  }

  // Multi-read descriptors whose last read ends in its first host beat, and longer ones
  const unsigned tails[] = {1, 5, 16, db - 1, db, db + 3};
  for (unsigned offset : {0u, 1u, 8u, 0x13u, db - 1}) {
    for (unsigned tail : tails) shapes.push_back(Shape{DEFAULT_MRRS - offset + tail, offset, false});
    shapes.push_back(Shape{2 * DEFAULT_MRRS - offset + 7, offset, false});
    shapes.push_back(Shape{3 * DEFAULT_MRRS - offset + db, offset, false});
  }

  // Checked one-block descriptors, cut in two reads whose last holds the PI field
  for (unsigned offset : {0u, 1u, 2u, 3u, 8u, 0x13u, 0x40u, db - 1}) shapes.push_back(Shape{0, offset, true});
  return shapes;
}

//
// Latency beside an abort sweep and a function reset
//

struct SweepProbe {
  Descriptor desc;
  uint64_t gap = 0;
  uint64_t finish = 0;
  uint64_t first_beat = 0;
};

// Releases held probe reads one at a time after the trigger, each once the one before has left
// and the output has been quiet, as prompt completions ahead of the flood
class ProbeRelease {
 public:
  ProbeRelease(Env& env, unsigned stream) : env_(env), stream_(stream) {}

  std::vector<SweepProbe> probes;

  void arm(uint64_t trigger) {
    armed_ = true;
    trigger_ = trigger;
    base_ = env_.stream_beats[stream_];
    seen_first_ = env_.first_beat_cycle[stream_];
    next_release_ = 0;
    next_first_ = 0;
  }

  bool done() const { return next_first_ == probes.size(); }

  void sample() {
    if (!armed_) return;
    uint64_t last_beat = 0;
    for (unsigned s = 0; s < CFG.streams; ++s) last_beat = std::max(last_beat, env_.last_beat_cycle[s]);

    // First beat of the probe at the head
    if (env_.first_beat_cycle[stream_] != seen_first_) {
      seen_first_ = env_.first_beat_cycle[stream_];
      if (next_first_ >= next_release_) {
        env_.error("beat on probe stream %u at cycle %llu with no probe sent", stream_,
                   static_cast<unsigned long long>(seen_first_));
      } else {
        SweepProbe& probe = probes[next_first_++];
        probe.first_beat = seen_first_;
        auto found = env_.completer.finished_at.find(probe.desc.addr);
        if (found == env_.completer.finished_at.end()) {
          env_.error("probe 0x%llx left before its last completion", static_cast<unsigned long long>(probe.desc.addr));
        } else {
          probe.finish = found->second;
        }
      }
    }

    // Send the next probe
    if (next_release_ >= probes.size()) return;
    uint64_t beats_before = 0;
    for (size_t i = 0; i < next_release_; ++i) beats_before += beats_of(probes[i].desc.length);
    SweepProbe& probe = probes[next_release_];
    const uint64_t earliest = next_release_ == 0 ? trigger_ + probe.gap : released_at_ + probe.gap;
    if (env_.stream_beats[stream_] - base_ < beats_before || env_.cycle < earliest ||
        env_.cycle < last_beat + QUIET_CYCLES) {
      return;
    }
    gfr_ref::DescEntry* head = env_.ref.head(stream_);
    if (head == nullptr || head->desc.addr != probe.desc.addr || head->next_beat != 0) {
      env_.error("probe 0x%llx not at the head of stream %u", static_cast<unsigned long long>(probe.desc.addr), stream_);
    }
    if (env_.consumer.available(stream_) < static_cast<int64_t>(beats_of(probe.desc.length))) {
      env_.error("probe 0x%llx lacks credit", static_cast<unsigned long long>(probe.desc.addr));
    }
    if (!env_.completer.retime(probe.desc.addr, 1, env_.cycle, true)) {
      env_.error("no held completions of probe 0x%llx", static_cast<unsigned long long>(probe.desc.addr));
    }
    released_at_ = env_.cycle;
    next_release_++;
  }

 private:
  Env& env_;
  unsigned stream_;
  bool armed_ = false;
  uint64_t trigger_ = 0;
  uint64_t base_ = 0;
  uint64_t seen_first_ = 0;
  uint64_t released_at_ = 0;
  size_t next_release_ = 0;
  size_t next_first_ = 0;
};

struct SweepFigures {
  std::vector<std::string> over;
  std::vector<uint64_t> inside;
  std::vector<uint64_t> outside;
  uint64_t sweep_max = 0;
  uint64_t flood_beats = 0;
  uint64_t flood_cycles = 0;
};

uint64_t worst_of(const std::vector<uint64_t>& values) {
  return values.empty() ? 0 : *std::max_element(values.begin(), values.end());
}

// One round: load, trigger on the abort's halt, reset the other function at once, flood the
// completion port and time the probes
bool sweep_round(Env& env, unsigned round, SweepFigures& figures) {
  const bool large = CFG.build == 0;
  const unsigned probe_stream = 0;
  const unsigned reset_func = 1;
  const unsigned abort_stream = 2;
  const unsigned flood_stream = 3;
  const unsigned abort_func = env.ref.stream_func(abort_stream);
  const unsigned reset_descs = large ? 16 : 8;
  const uint32_t reset_length = large ? 2048 : 1024;
  const unsigned flood_reads = large ? 32 : 8;
  const unsigned abort_reads = large ? 32 : 20;
  const unsigned probes = 12;

  env.controller.initial_limit = NP_WINDOW;
  env.controller.credit_at_forward = true;
  env.controller.forward_delay = 8;
  env.controller.ready_prob = 1.0;
  env.completer.cfg.rcb = 128;
  env.completer.cfg.rate = 1.0;
  env.completer.cfg.gap_prob = 0.0;
  env.completer.cfg.in_order = false;
  env.completer.cfg.delay_min = 40;
  env.completer.cfg.delay_max = 80;
  env.consumer.ready_prob = 1.0;
  env.consumer.return_prob = 1.0;
  env.consumer.window.assign(TDEST_STREAMS, 0);
  env.consumer.window[probe_stream] = 1024;
  env.allow_reissue = false;
  if (!start(env)) return false;
  env.regs.ready_prob = 1.0;
  if (env.ref.stream_func(probe_stream) == reset_func || abort_func == reset_func ||
      env.ref.stream_func(flood_stream) == reset_func || env.ref.stream_func(flood_stream) == abort_func) {
    env.error("streams of the sweep test share functions");
    return false;
  }

  // Abort on the first expiry of the abort stream, with ticks as short as allowed
  env.reg_write(GFR_TICK_CYCLES, CFG.tags);
  env.reg_write(GFR_QUAR_TIME_US, 10);
  env.reg_write(GFR_FN_SH_TIMEOUT_US(abort_func), 10);
  env.reg_write(GFR_ST_SH_POLICY(abort_stream), GFR_POLICY_ABORT);
  if (!env.set_mrrs(abort_func, GFR_MRRS_128)) return false;
  if (env.reg_read(GFR_ST_LIVE_POLICY(abort_stream)) != GFR_POLICY_ABORT) {
    env.error("stream %u did not take the abort policy", abort_stream);
  }
  env.reg_write(GFR_FN_IRQ_ENABLE(abort_func), GFR_FIRQ_HALTED);
  env.allow_abort(abort_stream);

  // Hold every read but the abort stream's, which are lost
  std::vector<uint64_t> flood;
  std::set<uint64_t> probe_addrs;
  unsigned lost = 0;
  env.completer.policy = [&](const Request&, const gfr_ref::RequestView& view) {
    FaultPlan plan;
    if (view.desc == nullptr) return plan;
    if (view.desc->desc.stream == abort_stream) {
      plan.drop = true;
      lost++;
      return plan;
    }
    plan.delay = HOLD_DELAY;
    if (!probe_addrs.count(view.addr)) flood.push_back(view.addr);
    return plan;
  };

  // Probes first, then the reset function's reads and the flood stream's, all held
  ProbeRelease release(env, probe_stream);
  for (unsigned i = 0; i < probes; ++i) {
    SweepProbe probe;
    probe.desc = env.make_desc(probe_stream, 166, 0);
    probe.gap = i == 0 ? (round * 7) % 40 : env.range(0, 24);
    probe_addrs.insert(probe.desc.addr);
    release.probes.push_back(probe);
    env.queue_desc(probe.desc);
  }
  const std::vector<unsigned> reset_streams = streams_of(env, reset_func);
  for (unsigned i = 0; i < reset_descs; ++i) {
    env.queue_desc(env.make_desc(reset_streams[i % reset_streams.size()], reset_length, 0));
  }
  env.queue_desc(env.make_desc(flood_stream, flood_reads * DEFAULT_MRRS, 0));
  const size_t held_reads = reset_descs * reset_length / DEFAULT_MRRS + flood_reads;
  if (!env.run_until([&] { return flood.size() >= held_reads && env.completer.stats.requests >= held_reads + probes; },
                     40000, "issue of the held reads")) {
    return false;
  }
  env.queue_desc(env.make_desc(abort_stream, abort_reads * 128, 0));
  if (!env.run_until([&] { return lost >= abort_reads; }, 40000, "issue of the lost reads")) return false;

  // Trigger on the halt
  env.on_tick = [&release] { release.sample(); };
  const uint64_t tick = CFG.tags;
  if (!env.run_until([&] { return get_bit(env.top->irq_func, abort_func) != 0; }, 20 * tick + 4000, "halt of the abort stream")) {
    return false;
  }
  const uint64_t trigger = env.cycle;
  env.reset_write(reset_func);
  for (size_t i = 0; i < flood.size(); ++i) {
    if (!env.completer.retime(flood[i], 1, env.cycle)) {
      env.error("no held completions of read 0x%llx", static_cast<unsigned long long>(flood[i]));
    }
  }
  release.arm(trigger);

  // Count flood beats while the sweeps run
  uint64_t flood_beats = 0;
  uint64_t flood_cycles = 0;
  bool sweeping = true;
  env.on_observe = [&] {
    if (!sweeping) return;
    flood_cycles++;
    if (env.top->cpl_valid && env.top->cpl_ready) flood_beats++;
  };
  if (!env.poll_reg(GFR_FN_TAGS_USED(abort_func), [](uint32_t value) { return value == 0; }, 20000, "abort sweep")) {
    return false;
  }
  const uint64_t abort_end = env.cycle;
  if (!env.wait_reset_done(reset_func)) return false;
  const uint64_t sweep_end = std::max(abort_end, env.reset_done_cycle(reset_func));
  sweeping = false;
  figures.flood_beats += flood_beats;
  figures.flood_cycles += flood_cycles;
  figures.sweep_max = std::max(figures.sweep_max, sweep_end - trigger);
  if (!env.run_until([&release] { return release.done(); }, 40000, "first beat of every probe")) return false;
  env.on_tick = nullptr;
  env.on_observe = nullptr;

  // Judge each probe
  unsigned inside = 0;
  for (const SweepProbe& probe : release.probes) {
    const uint64_t latency = probe.first_beat - probe.finish;
    const bool in_sweep = probe.finish <= sweep_end;
    (in_sweep ? figures.inside : figures.outside).push_back(latency);
    inside += in_sweep ? 1 : 0;
    if (latency > LATENCY_TARGET) {
      char text[200];
      std::snprintf(text, sizeof text, "round %u: probe 0x%llx finished %llu cycles after the halt (%s), first beat %llu "
                    "cycles later", round, static_cast<unsigned long long>(probe.desc.addr),
                    static_cast<unsigned long long>(probe.finish - trigger), in_sweep ? "inside the sweeps" : "after them",
                    static_cast<unsigned long long>(latency));
      env.note("%s", text);
      figures.over.push_back(text);
    }
  }
  env.note("round %u: halt at cycle %llu, abort sweep over after %llu cycles, reset after %llu, %llu completion beats in "
           "%llu cycles, %u of %u probes inside",
           round, static_cast<unsigned long long>(trigger), static_cast<unsigned long long>(abort_end - trigger),
           static_cast<unsigned long long>(env.reset_done_cycle(reset_func) - trigger),
           static_cast<unsigned long long>(flood_beats), static_cast<unsigned long long>(flood_cycles), inside, probes);

  // Let the held streams go and check what they leave
  give_credits(env, abort_stream, beats_of(abort_reads * 128));
  give_credits(env, flood_stream, beats_of(flood_reads * DEFAULT_MRRS));
  env.completer.policy = nullptr;
  if (!env.drain(200000)) return false;
  env.expect_counter(GFR_CNT_GLOBAL_BANK, GFR_EVT_STREAM_ABORT, 1, "stream_abort");
  return env.check_counters(false);
}

//
// Late short copies
//

// Copy of a completion one DW short, which stops 4 bytes before its 64-byte boundary
void shorten(Packet& packet) {
  packet.length_dw -= 1;
  packet.bytes -= 4;
  packet.final_piece = false;
  packet.bogus = BOGUS_BOUNDARY;
}

struct LateCounts {
  uint32_t late = 0;
  uint32_t unexpected = 0;
  uint32_t missized = 0;
  uint32_t accepted = 0;
};

LateCounts read_late_counts(Env& env, unsigned func) {
  LateCounts counts;
  counts.late = env.counter(func, GFR_EVT_CPL_LATE);
  counts.unexpected = env.counter(GFR_CNT_GLOBAL_BANK, GFR_EVT_CPL_UNEXPECTED);
  counts.missized = env.counter(GFR_CNT_GLOBAL_BANK, GFR_EVT_CPL_MISSIZED);
  counts.accepted = env.counter(GFR_CNT_GLOBAL_BANK, GFR_EVT_CPL_ACCEPTED);
  return counts;
}

void expect_late_counts(Env& env, unsigned func, const LateCounts& before, uint32_t late, const char* when) {
  char what[160];
  std::snprintf(what, sizeof what, "cpl_late of function %u %s", func, when);
  env.expect_counter(func, GFR_EVT_CPL_LATE, before.late + late, what);
  std::snprintf(what, sizeof what, "cpl_unexpected %s", when);
  env.expect_counter(GFR_CNT_GLOBAL_BANK, GFR_EVT_CPL_UNEXPECTED, before.unexpected, what);
  std::snprintf(what, sizeof what, "cpl_missized %s", when);
  env.expect_counter(GFR_CNT_GLOBAL_BANK, GFR_EVT_CPL_MISSIZED, before.missized, what);
  std::snprintf(what, sizeof what, "cpl_accepted %s", when);
  env.expect_counter(GFR_CNT_GLOBAL_BANK, GFR_EVT_CPL_ACCEPTED, before.accepted, what);
}

// Run until the completer has sent count more completions, then let the counters settle
bool send_and_settle(Env& env, uint64_t count, const char* what) {
  const uint64_t target = env.completer.stats.sent + count;
  if (!env.run_until([&env, target] { return env.completer.stats.sent >= target; }, 20000, what)) return false;
  env.run(100);
  return true;
}

// Expire one read with its first issue held, and wait until its reissue has left
bool expire_held(Env& env, const Descriptor& desc, unsigned& tag) {
  bool held = false;
  env.completer.policy = [&](const Request& request, const gfr_ref::RequestView& view) {
    FaultPlan plan;
    if (request.addr == desc.addr && !view.reissue) {
      plan.late = true;
      plan.delay = HOLD_DELAY;
      tag = request.tag;
      held = true;
    }
    return plan;
  };
  env.queue_desc(desc);
  const bool left = env.run_until(
      [&] { return held && env.completer.stats.reissues == 1 && env.ref.head(desc.stream) == nullptr; }, 40000,
      "reissue of the expired read");
  env.completer.policy = nullptr;
  if (left) {
    env.note("read 0x%llx on tag %u expired and left on its reissue", static_cast<unsigned long long>(desc.addr), tag);
  }
  return left;
}

// Timing for the late tests: microsecond ticks of 575 cycles, 10 us timeouts, and a quarantine
// deadline far beyond the test, so only the count can end a quarantine
bool late_setup(Env& env, int short_func) {
  env.completer.cfg.rcb = 256;
  env.completer.cfg.in_order = true;
  env.completer.cfg.delay_min = 40;
  env.completer.cfg.delay_max = 80;
  env.controller.initial_limit = NP_WINDOW;
  env.controller.credit_at_forward = true;
  env.controller.ready_prob = 1.0;
  env.consumer.window.assign(TDEST_STREAMS, 256);

  // Judge the set-up by its own errors, so a round still runs after an earlier one failed
  const unsigned errors_before = env.errors();
  start(env);
  env.reg_write(GFR_TICK_CYCLES, 575);
  env.reg_write(GFR_QUAR_TIME_US, 64000);
  for (unsigned f = 0; f < CFG.funcs; ++f) {
    if (short_func >= 0 && f != static_cast<unsigned>(short_func)) continue;
    env.reg_write(GFR_FN_SH_TIMEOUT_US(f), 10);
    env.commit_func(f);
  }
  return env.errors() == errors_before;
}

// Run reads of 4 KiB on the streams of other functions until twice the tags have been issued.
// A read that takes the quarantined tag fails the test and ends the cycle, so one fault is not
// reported over and over.
bool cycle_pool(Env& env, unsigned skip_func, unsigned quarantined_tag) {
  const uint64_t reads = 2ull * CFG.tags;
  const uint64_t target = env.completer.stats.requests + reads;
  unsigned stream = 0;
  bool reused = false;
  env.note("cycling the tag pool with %llu reads", static_cast<unsigned long long>(reads));
  env.completer.policy = [&](const Request& request, const gfr_ref::RequestView&) {
    if (request.tag == quarantined_tag && !reused) {
      env.error("tag %u given to a new read while its last late completion could still come", quarantined_tag);
      reused = true;
    }
    return FaultPlan();
  };
  env.on_tick = [&] {
    if (reused || env.completer.stats.requests >= target || env.producer.queued() >= 8) return;
    stream = (stream + 1) % CFG.streams;
    if (env.ref.stream_func(stream) != skip_func) env.queue_desc(env.make_desc(stream, 4096, 0));
  };
  const bool issued =
      env.run_until([&] { return reused || env.completer.stats.requests >= target; }, 400000, "reads of the pool cycle");
  env.on_tick = nullptr;
  env.completer.policy = nullptr;
  if (!issued) return false;
  if (!env.run_until([&env] { return env.idle(); }, 100000, "end of the pool cycle")) return false;
  env.run(200);
  return true;
}

// Round 1: a 512-byte read with two 256-byte completions, each behind a short copy; the pool
// is cycled before the last completion comes
bool late_round_counts(Env& env) {
  env.note("round 1: two short copies, then the first completion, a pool cycle and the last completion");
  const unsigned stream = 1;
  const unsigned func = stream % CFG.funcs;
  if (!late_setup(env, static_cast<int>(func))) return false;
  const Descriptor desc = env.make_desc(stream, 512, 0);
  unsigned tag = 0;
  if (!expire_held(env, desc, tag)) return false;

  const LateCounts before = read_late_counts(env, func);
  const uint64_t now = env.cycle;
  bool found = env.completer.send_held(desc.addr, 1, 0, now + 5, shorten);
  found = found && env.completer.send_held(desc.addr, 1, 1, now + 10, shorten);
  found = found && env.completer.send_held(desc.addr, 1, 0, now + 15);
  if (!found) {
    env.error("held completions of read 0x%llx missing", static_cast<unsigned long long>(desc.addr));
    return false;
  }
  if (!send_and_settle(env, 3, "short copies and first completion")) return false;
  expect_late_counts(env, func, before, 3, "after the copies and the first completion");

  if (!cycle_pool(env, func, tag)) return false;
  const LateCounts cycled = read_late_counts(env, func);
  if (!env.completer.retime(desc.addr, 1, env.cycle + 5)) {
    env.error("last completion of read 0x%llx missing", static_cast<unsigned long long>(desc.addr));
    return false;
  }
  if (!send_and_settle(env, 1, "last completion")) return false;
  expect_late_counts(env, func, cycled, 1, "after the last completion");
  const uint32_t info = env.reg_read(GFR_CPL_CAP_INFO);
  if (info & GFR_CAP_VALID) {
    env.error("CPL_CAP_INFO 0x%08x after late completions only, expected no capture (cause %u)", info, GFR_CAP_CAUSE(info));
  }
  if (!env.drain(100000)) return false;
  return env.check_counters(true);
}

// Round 2: a 288-byte read whose first completion follows a short copy of it. The pool is
// cycled, then held 32-byte reads take every tag they can get before the last completion of
// 32 bytes comes, which fits such a read exactly.
bool late_round_reuse(Env& env) {
  env.note("round 2: a short copy and the first completion, then every free tag held by a 32-byte read");
  const unsigned stream = 1;
  const unsigned func = stream % CFG.funcs;
  if (!late_setup(env, static_cast<int>(func))) return false;
  const Descriptor desc = env.make_desc(stream, 288, 0);
  unsigned tag = 0;
  if (!expire_held(env, desc, tag)) return false;

  const LateCounts before = read_late_counts(env, func);
  const uint64_t now = env.cycle;
  bool found = env.completer.send_held(desc.addr, 1, 0, now + 5, shorten);
  found = found && env.completer.send_held(desc.addr, 1, 0, now + 10);
  if (!found) {
    env.error("held completions of read 0x%llx missing", static_cast<unsigned long long>(desc.addr));
    return false;
  }
  if (!send_and_settle(env, 2, "short copy and first completion")) return false;
  expect_late_counts(env, func, before, 2, "after the copy and the first completion");
  if (!cycle_pool(env, func, tag)) return false;

  // Take every tag with held reads of the same function, whose requester ID the last completion
  // carries. A longer timeout for them leaves the quarantine deadline as it was stamped.
  env.reg_write(GFR_FN_SH_TIMEOUT_US(func), 1000);
  env.commit_func(func);
  std::vector<uint64_t> takers;
  std::set<unsigned> taken_tags;
  env.completer.policy = [&](const Request& request, const gfr_ref::RequestView&) {
    FaultPlan plan;
    plan.delay = HOLD_DELAY;
    takers.push_back(request.addr);
    taken_tags.insert(request.tag);
    return plan;
  };
  unsigned next_stream = 0;
  const size_t want = CFG.tags;
  size_t queued = 0;
  env.on_tick = [&] {
    if (queued >= want || env.producer.queued() >= 8) return;
    next_stream = (next_stream + 1) % CFG.streams;
    if (env.ref.stream_func(next_stream) != func || next_stream == stream) return;
    env.queue_desc(env.make_desc(next_stream, 32, 0));
    queued++;
  };
  uint64_t last_count = 0;
  uint64_t still_since = env.cycle;
  const bool settled = env.run_until(
      [&] {
        if (takers.size() != last_count) {
          last_count = takers.size();
          still_since = env.cycle;
        }
        return last_count > 0 && env.cycle - still_since > 500;
      },
      200000, "held reads taking the free tags");
  env.on_tick = nullptr;
  if (!settled) return false;
  env.note("%zu held 32-byte reads took tags, old tag %u %s among them", takers.size(), tag,
           taken_tags.count(tag) ? "is" : "is not");
  if (taken_tags.count(tag)) env.error("tag %u given to a new read while its last completion could still come", tag);

  // Send the last completion, then the held reads
  const LateCounts held = read_late_counts(env, func);
  if (!env.completer.retime(desc.addr, 1, env.cycle + 5)) {
    env.error("last completion of read 0x%llx missing", static_cast<unsigned long long>(desc.addr));
    return false;
  }
  if (!send_and_settle(env, 1, "last completion")) return false;
  expect_late_counts(env, func, held, 1, "after the last completion");
  env.completer.policy = nullptr;
  for (size_t i = 0; i < takers.size(); ++i) env.completer.retime(takers[i], 1, env.cycle + 10 + i);
  if (!env.drain(400000)) return false;
  return env.check_counters(true);
}

// Round 3: random traffic in which some first issues are held past their expiry, each with a
// short copy of one of its completions, and sent after the reissue
bool late_round_random(Env& env) {
  const unsigned total = CFG.build == 0 ? 240 : 160;
  env.note("round 3: %u random descriptors, a fifth of the first issues late with a short copy", total);
  if (!late_setup(env, -1)) return false;
  env.completer.cfg.rcb = env.uniform() < 0.5 ? 64 : 128;
  env.completer.cfg.in_order = false;
  env.consumer.ready_prob = 0.8;
  unsigned held_reads = 0;
  env.completer.policy = [&](const Request& request, const gfr_ref::RequestView& view) {
    FaultPlan plan;
    if (view.reissue) {
      env.completer.retime(request.addr, view.read->issues - 1, env.cycle + env.range(20, 1500));
      return plan;
    }
    if (env.uniform() < 0.2) {
      plan.late = true;
      plan.delay = HOLD_DELAY;
      plan.bogus = BOGUS_BOUNDARY;
      plan.bogus_piece = static_cast<int>(env.range(0, std::max<uint32_t>(1, view.length / 64) - 1));
      held_reads++;
    }
    return plan;
  };
  unsigned budget = total;
  uint64_t copies = 0;
  uint64_t last_copy = 0;
  env.on_observe = [&] {
    const Packet& copy = env.completer.last_bogus;
    if (copy.bogus == BOGUS_BOUNDARY && copy.serial != last_copy) copies++;
    last_copy = copy.serial;
  };
  env.on_tick = [&] {
    if (budget == 0 || env.producer.queued() >= 2 * CFG.streams) return;
    const unsigned stream = static_cast<unsigned>(env.range(0, CFG.streams - 1));
    const uint32_t length = static_cast<uint32_t>(env.uniform() < 0.7 ? env.range(1, 1200) : env.range(1200, 6000));
    env.queue_desc(env.make_desc(stream, length, static_cast<unsigned>(env.range(0, 4095))));
    budget--;
  };
  env.watchdog = 40000;
  const bool fed = env.run_until([&] { return budget == 0; }, 4000000, "random descriptors");
  env.on_tick = nullptr;
  const bool drained = fed && env.drain(4000000);
  env.on_observe = nullptr;
  if (!drained) return false;
  env.note("%u first issues held past their expiry, %llu reissues, %llu short copies sent, %llu completions late",
           held_reads, static_cast<unsigned long long>(env.completer.stats.reissues),
           static_cast<unsigned long long>(copies), static_cast<unsigned long long>(env.completer.stats.late));
  if (env.completer.stats.reissues == 0 || copies == 0) env.error("no read was reissued behind a short copy");
  env.completer.policy = nullptr;
  return env.check_counters(true);
}

//
// First beat that holds bytes of a late first read
//

// Cycles between the earlier completions and the one that finishes the timed beat
constexpr uint64_t LATE_GAP = 150;

enum class CplOrder { ISSUE, FIRST_LAST, REVERSED };

const char* order_name(CplOrder order) {
  switch (order) {
    case CplOrder::ISSUE:
      return "issue";
    case CplOrder::FIRST_LAST:
      return "first-last";
    default:
      return "reversed";
  }
}

struct OrderShape {
  const char* group = "";
  uint32_t length = 0;

  // Offset in its 4 KiB page
  unsigned offset = 0;
  CplOrder order = CplOrder::ISSUE;
};

struct OrderResult {
  OrderShape shape;
  unsigned reads = 0;
  unsigned first_reads = 0;
  unsigned timed_read = 0;
  uint64_t latency = 0;
};

// Start addresses of a descriptor's reads at the default MRRS
std::vector<uint64_t> read_starts(const Descriptor& desc) {
  std::vector<uint64_t> starts;
  const uint64_t end = desc.addr + desc.length;
  for (uint64_t addr = desc.addr; addr < end; addr = (addr & ~static_cast<uint64_t>(DEFAULT_MRRS - 1)) + DEFAULT_MRRS) {
    starts.push_back(addr);
  }
  return starts;
}

// Send one descriptor with every read held, then send the reads' completions one at a time in the
// shape's order, each after the one before has been taken, with LATE_GAP cycles before the
// completion that should finish the first output beat. The first beat is timed from the finish of
// the latest read whose bytes it holds.
bool time_order(Env& env, const OrderShape& shape, unsigned stream, OrderResult& result) {
  const Descriptor desc = env.make_desc(stream, shape.length, shape.offset);
  const std::vector<uint64_t> starts = read_starts(desc);
  const uint64_t first_end = desc.addr + std::min<uint32_t>(desc.length, CFG.data_bytes);
  result.shape = shape;
  result.reads = static_cast<unsigned>(starts.size());
  result.first_reads = 0;
  while (result.first_reads < starts.size() && starts[result.first_reads] < first_end) result.first_reads++;

  // Release order, and cycles to wait after the finish of the read before
  std::vector<size_t> order;
  std::vector<uint64_t> gaps;
  const size_t count = starts.size();
  switch (shape.order) {
    case CplOrder::ISSUE:
      for (size_t i = 0; i < count; ++i) {
        order.push_back(i);
        gaps.push_back(i == 1 ? LATE_GAP : 0);
      }
      break;
    case CplOrder::FIRST_LAST:
      for (size_t i = 1; i < count; ++i) {
        order.push_back(i);
        gaps.push_back(0);
      }
      order.push_back(0);
      gaps.push_back(LATE_GAP);
      break;
    case CplOrder::REVERSED:
      for (size_t i = count; i-- > 1;) {
        order.push_back(i);
        gaps.push_back(env.range(0, 40));
      }
      order.push_back(0);
      gaps.push_back(LATE_GAP);
      break;
  }

  // Hold every read of the descriptor until all of them are issued
  const std::set<uint64_t> own(starts.begin(), starts.end());
  size_t held = 0;
  env.completer.policy = [&](const Request& request, const gfr_ref::RequestView&) {
    FaultPlan plan;
    if (!own.count(request.addr)) {
      env.error("read 0x%llx outside the timed descriptor", static_cast<unsigned long long>(request.addr));
      return plan;
    }
    plan.delay = HOLD_DELAY;
    held++;
    return plan;
  };
  const uint64_t base = env.stream_beats[stream];
  env.queue_desc(desc);
  if (!env.run_until([&] { return held == count; }, 20000, "issue of the held reads")) return false;
  env.run(QUIET_CYCLES);
  if (env.stream_beats[stream] != base) {
    env.error("stream %u sent a beat of descriptor 0x%llx before any completion", stream,
              static_cast<unsigned long long>(desc.addr));
    return false;
  }
  if (env.consumer.available(stream) < static_cast<int64_t>(beats_of(desc.length))) {
    env.error("stream %u has %lld credits for the timed descriptor", stream,
              static_cast<long long>(env.consumer.available(stream)));
  }

  // Send the completions in order and catch the first beat
  size_t next = 0;
  uint64_t beat_cycle = 0;
  env.on_tick = [&] {
    if (next >= order.size()) return;
    if (next > 0) {
      auto found = env.completer.finished_at.find(starts[order[next - 1]]);
      if (found == env.completer.finished_at.end() || env.cycle < found->second + gaps[next]) return;
    }
    if (!env.completer.retime(starts[order[next]], 1, env.cycle)) {
      env.error("no held completion of read 0x%llx", static_cast<unsigned long long>(starts[order[next]]));
    }
    next++;
  };
  env.on_observe = [&] {
    if (beat_cycle == 0 && env.stream_beats[stream] > base) beat_cycle = env.cycle;
  };
  const bool seen = env.run_until([&] { return beat_cycle != 0; }, 20000, "first beat of the descriptor");
  const bool left = seen && env.run_until([&] { return env.ref.head(stream) == nullptr && env.completer.idle(); },
                                          20000, "rest of the descriptor");
  env.on_tick = nullptr;
  env.on_observe = nullptr;
  env.completer.policy = nullptr;
  if (!left) return false;

  // Check the order the completions were taken in
  uint64_t previous = 0;
  for (size_t i = 0; i < order.size(); ++i) {
    auto found = env.completer.finished_at.find(starts[order[i]]);
    if (found == env.completer.finished_at.end() || found->second <= previous) {
      env.error("read %zu of descriptor 0x%llx not finished in its place in the %s order", order[i],
                static_cast<unsigned long long>(desc.addr), order_name(shape.order));
      return false;
    }
    previous = found->second;
  }

  // Time from the latest read in the first beat
  uint64_t finish = 0;
  for (unsigned i = 0; i < result.first_reads; ++i) {
    const uint64_t at = env.completer.finished_at[starts[i]];
    if (at >= beat_cycle) {
      env.error("first beat of descriptor 0x%llx left before read %u finished",
                static_cast<unsigned long long>(desc.addr), i);
      return false;
    }
    if (at > finish) {
      finish = at;
      result.timed_read = i;
    }
  }
  result.latency = beat_cycle - finish;
  env.run(QUIET_CYCLES);
  return true;
}

// Descriptors whose first read sits in the last host beat below an MRRS boundary, with the
// given shapes first, then a sweep of offsets and lengths, each in both orders
std::vector<OrderShape> order_shapes(Env& env) {
  const unsigned db = CFG.data_bytes;
  const bool large = CFG.build == 0;
  std::vector<OrderShape> shapes;
  auto both = [&](const char* group, uint32_t length, unsigned offset) {
    shapes.push_back(OrderShape{group, length, offset, CplOrder::FIRST_LAST});
    shapes.push_back(OrderShape{group, length, offset, CplOrder::ISSUE});
  };

  // Shapes seen to miss the target
  if (large) {
    for (uint32_t length : {128u, 145u, 600u}) both("given", length, 385);
    for (uint32_t length : {65u, 128u}) both("given", length, 448);
  } else {
    for (uint32_t length : {32u, 49u, 600u}) both("given", length, 481);
    for (uint32_t length : {17u, 32u, 49u}) both("given", length, 496);
  }

  // Offsets across the last host beat below the boundary, in blocks across the page
  std::vector<unsigned> steps = {1, 2, 3, 4, 7, 8, 13, db / 2 - 1, db / 2, db / 2 + 1, db - 4, db - 1};
  if (large) {
    for (unsigned step : {31u, 33u, 96u}) steps.push_back(step);
  }
  std::sort(steps.begin(), steps.end());
  steps.erase(std::unique(steps.begin(), steps.end()), steps.end());
  const uint32_t tails[] = {1, 2, 5, db / 2, db - 1, db, db + 1, DEFAULT_MRRS, DEFAULT_MRRS + 3,
                            2 * DEFAULT_MRRS + db + 7};
  unsigned block = 0;
  for (unsigned step : steps) {
    const unsigned head = db - step;
    for (uint32_t tail : tails) {
      const unsigned offset = (block++ % (4096 / DEFAULT_MRRS)) * DEFAULT_MRRS + DEFAULT_MRRS - head;
      both("sweep", head + tail, offset);
    }
  }

  // Random unaligned descriptors of two reads or more, completions last read first
  shapes.push_back(OrderShape{"random", 289, 0x5ca, CplOrder::REVERSED});
  shapes.push_back(OrderShape{"random", 16, 0x3f6, CplOrder::REVERSED});
  for (unsigned i = 0; i < 16; ++i) {
    unsigned offset = 0;
    do {
      offset = static_cast<unsigned>(env.range(0, 4095));
    } while (offset % db == 0);
    const uint32_t to_boundary = DEFAULT_MRRS - offset % DEFAULT_MRRS;
    const uint32_t length = to_boundary + static_cast<uint32_t>(env.range(1, 3 * DEFAULT_MRRS));
    shapes.push_back(OrderShape{"random", length, offset, CplOrder::REVERSED});
  }
  return shapes;
}

}  // namespace

// First-beat latency of descriptor shapes, each alone at its stream's head with credit and an
// idle output
bool test_latency_shapes(Env& env) {
  env.completer.cfg.rcb = 64;
  env.completer.cfg.in_order = true;
  env.completer.cfg.delay_min = 40;
  env.completer.cfg.delay_max = 40;
  env.controller.ready_prob = 1.0;
  env.consumer.window.assign(TDEST_STREAMS, 256);
  env.consumer.ready_prob = 1.0;
  if (!start(env)) return false;
  const std::vector<Shape> shapes = latency_shapes();
  env.note("timing %zu shapes", shapes.size());
  std::printf("[%s] %8s %8s %7s %6s %10s %8s\n", env.name.c_str(), "length", "offset", "checked", "reads", "timed B",
              "latency");
  std::vector<ShapeResult> over;
  uint64_t worst = 0;
  for (size_t i = 0; i < shapes.size(); ++i) {
    ShapeResult result;
    if (!time_shape(env, shapes[i], static_cast<unsigned>(i % CFG.streams), result)) return false;
    std::printf("[%s] %8u %#8x %7s %6u %10u %8llu%s\n", env.name.c_str(), result.shape.length, result.shape.offset,
                result.shape.checked ? "yes" : "no", result.reads, result.timed_bytes,
                static_cast<unsigned long long>(result.latency), result.latency > LATENCY_TARGET ? "  over" : "");
    worst = std::max(worst, result.latency);
    if (result.latency > LATENCY_TARGET) over.push_back(result);
  }
  std::printf("[%s] figure: latency over %zu shapes, worst %llu cycles, %zu over the target (target 16)\n",
              env.name.c_str(), shapes.size(), static_cast<unsigned long long>(worst), over.size());
  for (const auto& result : over) {
    env.error("%u bytes at offset %#x (%s, %u reads, last read %u bytes): first beat %llu cycles after the finishing "
              "completion",
              result.shape.length, result.shape.offset, result.shape.checked ? "checked" : "unchecked", result.reads,
              result.timed_bytes, static_cast<unsigned long long>(result.latency));
  }
  if (!env.drain(100000)) return false;
  return env.check_counters(true);
}

// First-beat latency of a stream's read while another stream's abort sweep and a function reset
// run, with completion beats of other reads offered in every cycle
bool test_sweep_cpl_latency(Env& env) {
  const unsigned rounds = CFG.build == 0 ? 8 : 12;
  SweepFigures figures;
  for (unsigned round = 0; round < rounds; ++round) {
    if (!sweep_round(env, round, figures)) return false;
  }
  std::printf("[%s] figure: latency beside an abort sweep and a function reset under a completion flood: worst %llu "
              "cycles over %zu probes inside the sweeps, worst %llu over %zu after them (target 16)\n",
              env.name.c_str(), static_cast<unsigned long long>(worst_of(figures.inside)), figures.inside.size(),
              static_cast<unsigned long long>(worst_of(figures.outside)), figures.outside.size());
  std::printf("[%s] figure: sweeps over within %llu cycles of the halt, %llu completion beats in %llu cycles of sweep\n",
              env.name.c_str(), static_cast<unsigned long long>(figures.sweep_max),
              static_cast<unsigned long long>(figures.flood_beats), static_cast<unsigned long long>(figures.flood_cycles));
  for (const std::string& text : figures.over) env.error("first beat over %llu cycles, %s", static_cast<unsigned long long>(LATENCY_TARGET), text.c_str());
  if (figures.inside.size() < 16) env.error("only %zu probes finished inside the sweeps", figures.inside.size());
  if (figures.flood_beats * 10 < figures.flood_cycles * 9) {
    env.error("completion beats in only %llu of %llu sweep cycles", static_cast<unsigned long long>(figures.flood_beats),
              static_cast<unsigned long long>(figures.flood_cycles));
  }
  return env.ok();
}

// Late completions of an expired read that follow short copies of them keep its tag quarantined
// until the last of them
bool test_late_short_copy(Env& env) {
  // Run every round, as each starts from a hardware reset
  const bool counts = late_round_counts(env);
  const bool reuse = !env.error_limit() && late_round_reuse(env);
  const bool random = !env.error_limit() && late_round_random(env);
  return counts && reuse && random;
}

// First-beat latency of descriptors whose first beat holds the first read's bytes and the next
// read's, with the first read's completion sent last, in issue order, and reversed for random
// descriptors
bool test_latency_late_first(Env& env) {
  env.completer.cfg.rcb = DEFAULT_MRRS;
  env.completer.cfg.in_order = true;
  env.completer.cfg.delay_min = 40;
  env.completer.cfg.delay_max = 40;
  env.controller.ready_prob = 1.0;
  env.consumer.window.assign(TDEST_STREAMS, 256);
  env.consumer.ready_prob = 1.0;
  if (!start(env)) return false;
  for (unsigned f = 0; f < CFG.funcs; ++f) {
    if (env.ref.func_mrrs(f) != DEFAULT_MRRS) env.error("function %u starts at MRRS %u", f, env.ref.func_mrrs(f));
  }
  const std::vector<OrderShape> shapes = order_shapes(env);
  env.note("timing %zu shapes, one completion per read", shapes.size());
  std::printf("[%s] %-6s %6s %6s %-10s %5s %5s %5s %7s\n", env.name.c_str(), "group", "length", "offset", "order",
              "reads", "first", "timed", "latency");
  std::vector<OrderResult> results;
  for (size_t i = 0; i < shapes.size(); ++i) {
    OrderResult result;
    if (!time_order(env, shapes[i], static_cast<unsigned>(i % CFG.streams), result)) return false;
    std::printf("[%s] %-6s %6u %#6x %-10s %5u %5u %5u %7llu%s\n", env.name.c_str(), result.shape.group,
                result.shape.length, result.shape.offset, order_name(result.shape.order), result.reads,
                result.first_reads, result.timed_read, static_cast<unsigned long long>(result.latency),
                result.latency > LATENCY_TARGET ? "  over" : "");
    results.push_back(result);
  }

  // Summarize by group and order
  for (const char* group : {"given", "sweep", "random"}) {
    for (CplOrder order : {CplOrder::FIRST_LAST, CplOrder::ISSUE, CplOrder::REVERSED}) {
      size_t count = 0;
      size_t shared = 0;
      size_t over = 0;
      uint64_t worst = 0;
      for (const auto& result : results) {
        if (result.shape.group != std::string(group) || result.shape.order != order) continue;
        count++;
        if (result.first_reads > 1) shared++;
        if (result.latency > LATENCY_TARGET) over++;
        worst = std::max(worst, result.latency);
      }
      if (count == 0) continue;
      std::printf("[%s] %s shapes, %s order: %zu run, %zu with two reads in the first beat, worst %llu cycles, %zu "
                  "over\n",
                  env.name.c_str(), group, order_name(order), count, shared, static_cast<unsigned long long>(worst),
                  over);
    }
  }
  uint64_t worst = 0;
  size_t over = 0;
  for (const auto& result : results) {
    worst = std::max(worst, result.latency);
    if (result.latency > LATENCY_TARGET) over++;
  }
  std::printf("[%s] figure: first-beat latency over %zu shapes, worst %llu cycles, %zu over the target (target 16)\n",
              env.name.c_str(), results.size(), static_cast<unsigned long long>(worst), over);

  // Check the counters before the latency errors, which can pass the error limit
  const bool counted = env.drain(100000) && env.check_counters(true);
  for (const auto& result : results) {
    if (result.latency <= LATENCY_TARGET) continue;
    env.error("%u bytes at page offset %#x (%s order, %u reads, %u in the first beat): first beat %llu cycles after "
              "read %u finished",
              result.shape.length, result.shape.offset, order_name(result.shape.order), result.reads,
              result.first_reads, static_cast<unsigned long long>(result.latency), result.timed_read);
  }
  return counted && over == 0;
}

}  // namespace tb
