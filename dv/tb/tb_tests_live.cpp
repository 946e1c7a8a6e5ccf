// Live change tests

#include <algorithm>
#include <cmath>
#include <cstdio>
#include <functional>
#include <set>
#include <vector>

#include "gfr_regs.h"
#include "tb_env.h"

namespace tb {

namespace {

bool start_live(Env& env) {
  if (!env.reset_and_init()) return false;
  return env.configure(true);
}

std::vector<unsigned> func_streams(const Env& env, unsigned func) {
  std::vector<unsigned> streams;
  for (unsigned s = 0; s < CFG.streams; ++s) {
    if (env.ref.stream_func(s) == func) streams.push_back(s);
  }
  return streams;
}

// Read a register until the condition holds. Unlike the environment's poll it keeps waiting after
// an earlier error, so that a run goes on to show later failures.
bool wait_reg(Env& env, uint32_t addr, const std::function<bool(uint32_t)>& done, uint64_t limit, const char* what) {
  return env.run_until([&] { return done(env.reg_read(addr)); }, limit, what);
}

// Commit a function's shadow settings and wait until the commit is no longer pending
bool commit(Env& env, unsigned func) {
  env.reg_write(GFR_FN_CTRL(func), (env.ref.func_enabled(func) ? GFR_FN_CTRL_ENABLE : 0) | GFR_FN_CTRL_COMMIT);
  return wait_reg(env, GFR_FN_STATUS(func), [](uint32_t value) { return !(value & GFR_FN_STATUS_COMMIT_PENDING); }, 20000,
                  "end of a commit");
}

struct ResetTimes {
  uint64_t write = 0;
  uint64_t blocks_back = 0;
  uint64_t done = 0;
};

// Reset one function under traffic and wait for RESET_DONE
bool func_reset(Env& env, unsigned func, ResetTimes& times) {
  for (unsigned s : func_streams(env, func)) env.producer.pending[s].clear();
  times.write = env.cycle;
  env.reset_write(func);
  if (!wait_reg(env, GFR_FN_BLKS_USED(func), [](uint32_t value) { return value == 0; }, 20000,
                "blocks of the function in reset back to zero")) {
    return false;
  }
  times.blocks_back = env.cycle;
  if (!env.wait_reset_done(func)) return false;
  times.done = env.reset_done_cycle(func);
  env.reg_write(GFR_FN_IRQ_STATUS(func), GFR_FIRQ_RESET_DONE);
  return true;
}

void restart_func(Env& env, unsigned func) {
  env.enable_func(func, true);
  for (unsigned s : func_streams(env, func)) env.enable_stream(s, true);
}

//
// Rates
//

// Cumulative beats of one stream at a cycle, interpolated between its beats
double cumulative(const std::vector<uint64_t>& beats, uint64_t when) {
  auto after = std::upper_bound(beats.begin(), beats.end(), when);
  if (after == beats.begin()) return 0.0;
  const size_t index = static_cast<size_t>(after - beats.begin()) - 1;
  if (after == beats.end()) return static_cast<double>(index);
  const double span = static_cast<double>(*after - beats[index]);
  return static_cast<double>(index) + static_cast<double>(when - beats[index]) / span;
}

double rate(const std::vector<uint64_t>& beats, uint64_t from, uint64_t to) {
  return 1000.0 * (cumulative(beats, to) - cumulative(beats, from)) / static_cast<double>(to - from);
}

constexpr uint64_t MIN_WINDOW = 1000;

// Steady traffic: every stream holds descriptors, the consumer paces credits
struct Steady {
  std::vector<std::vector<uint64_t>> beats;
  std::vector<uint64_t> seen;
  std::vector<bool> feed;
  uint32_t length = 4096;
  uint64_t phase = 0;
};

void steady_tick(Env& env, Steady& steady) {
  steady.phase++;
  env.consumer.stall = steady.phase % 4 == 3;
  for (unsigned s = 0; s < CFG.streams; ++s) {
    if (env.consumer.received(s) != steady.seen[s]) {
      steady.seen[s] = env.consumer.received(s);
      steady.beats[s].push_back(env.cycle - 1);
    }
    if (steady.feed[s] && env.producer.pending[s].size() < 2) env.queue_desc(env.make_desc(s, steady.length, 0));
  }
}

// Compare every other stream's rate over the window with an equal window before it
bool compare_rates(Env& env, const Steady& steady, unsigned func, const char* change, uint64_t from, uint64_t back,
                   uint64_t steady_since) {
  // Stretch a short window to the time allowed for the buffer to come back, so that every stream has beats in it
  const uint64_t window = std::max<uint64_t>(back - from, MIN_WINDOW);
  const uint64_t to = from + window;
  env.note("%s: buffer back %llu cycles after the write, rates compared over the %llu cycles from the write (at least "
           "%llu) and the %llu cycles before it",
           change, static_cast<unsigned long long>(back - from), static_cast<unsigned long long>(window),
           static_cast<unsigned long long>(MIN_WINDOW), static_cast<unsigned long long>(window));
  if (from < steady_since + 2 * window) {
    env.error("%s: traffic was steady for only %llu cycles before the write", change,
              static_cast<unsigned long long>(from - steady_since));
    return false;
  }
  double worst = 0.0;
  double worst_control = 0.0;
  unsigned worst_stream = 0;
  env.note("%s: stream, beats per 1000 cycles in the two windows before and in the window, change", change);
  for (unsigned s = 0; s < CFG.streams; ++s) {
    if (env.ref.stream_func(s) == func) continue;
    const double before = rate(steady.beats[s], from - window, from);
    const double during = rate(steady.beats[s], from, to);
    const double earlier = rate(steady.beats[s], from - 2 * window, from - window);
    const double change_pct = before > 0.0 ? 100.0 * (during - before) / before : 100.0;
    const double control_pct = before > 0.0 ? 100.0 * (earlier - before) / before : 100.0;
    env.note("  stream %2u  %7.2f  %7.2f  %7.2f  %+6.2f %%", s, earlier, before, during, change_pct);
    if (std::fabs(change_pct) > std::fabs(worst)) {
      worst = change_pct;
      worst_stream = s;
    }
    if (std::fabs(control_pct) > std::fabs(worst_control)) worst_control = control_pct;
  }
  std::printf("[%s] figure: %s, worst other stream %u changed by %+.2f %% (target 5 %%); two windows before it differ by "
              "up to %+.2f %%\n",
              env.name.c_str(), change, worst_stream, worst, worst_control);

  // Report the longest pause of any other stream, which a rate over the window can hide
  uint64_t gap_before = 0;
  uint64_t gap_during = 0;
  for (unsigned s = 0; s < CFG.streams; ++s) {
    if (env.ref.stream_func(s) == func) continue;
    const std::vector<uint64_t>& beats = steady.beats[s];
    for (size_t i = 1; i < beats.size(); ++i) {
      if (beats[i] <= from - window || beats[i - 1] >= to) continue;
      uint64_t& gap = beats[i] <= from ? gap_before : gap_during;
      gap = std::max(gap, beats[i] - beats[i - 1]);
    }
  }
  env.note("%s: longest gap between two beats of another stream %llu cycles before, %llu during (no target)", change,
           static_cast<unsigned long long>(gap_before), static_cast<unsigned long long>(gap_during));
  if (std::fabs(worst) > 5.0) {
    env.error("%s: stream %u egress rate changed by %+.2f %%", change, worst_stream, worst);
    return false;
  }
  return true;
}


// Random length with a long tail
uint32_t live_length(Env& env) {
  const double pick = env.uniform();
  if (pick < 0.6) return static_cast<uint32_t>(env.range(1, 600));
  if (pick < 0.93) return static_cast<uint32_t>(env.range(600, 8192));
  return static_cast<uint32_t>(env.range(8192, 65536));
}

// Faults at low rates on first issues
FaultPlan live_fault(Env& env, const gfr_ref::RequestView& view, double rate) {
  FaultPlan plan;
  if (view.reissue) return plan;
  const unsigned pieces = std::max<unsigned>(1, view.length / 64);
  const int piece = static_cast<int>(env.range(0, pieces - 1));
  const double pick = env.uniform();
  if (pick < rate) {
    plan.poison_piece = piece;
  } else if (pick < 2 * rate) {
    plan.err_piece = piece;
    plan.err_status = env.uniform() < 0.5 ? STATUS_UR : STATUS_CA;
  } else if (pick < 3 * rate) {
    plan.bogus = static_cast<unsigned>(env.range(BOGUS_WRONG_REQ, BOGUS_UNEXPECTED));
    plan.bogus_piece = piece;
  }
  return plan;
}

}  // namespace

bool test_live_change_rate(Env& env) {
  const unsigned func = 1 % CFG.funcs;
  const unsigned limit = CFG.blocks() / CFG.streams;
  env.controller.initial_limit = 128;
  env.controller.credit_at_forward = true;
  env.controller.ready_prob = 1.0;
  env.completer.cfg.rcb = CFG.build == 0 ? 128 : 64;
  env.completer.cfg.delay_min = 300;
  env.completer.cfg.delay_max = 600;
  env.consumer.window.assign(TDEST_STREAMS, 1024);
  env.consumer.max_chunk = 1;
  env.consumer.ready_prob = 1.0;

  // Pace the credits from reset on, so that no stream starts with a backlog of them
  Steady steady;
  steady.beats.resize(CFG.streams);
  steady.seen.assign(CFG.streams, 0);
  steady.feed.assign(CFG.streams, false);
  env.on_tick = [&env, &steady] { steady_tick(env, steady); };
  if (!start_live(env)) return false;

  // Share the buffer evenly between the streams
  for (unsigned s = 0; s < CFG.streams; ++s) env.reg_write(GFR_ST_SH_LIMIT(s), limit);
  for (unsigned f = 0; f < CFG.funcs; ++f) commit(env, f);
  env.note("every stream holds two descriptors of 4096 bytes in the producer and may use %u blocks", limit);
  env.note("the consumer returns one credit a cycle on three cycles of four, to the streams in turn, so every stream "
           "is paced at one beat in %.1f cycles whatever the others do",
           CFG.streams / 0.75);
  env.note("with pacing every stream's rate is its own, so it cannot rise when the changed function's streams stop");
  env.note("a rate is a stream's beat count interpolated between its beats, in beats per 1000 cycles");

  steady.feed.assign(CFG.streams, true);
  env.watchdog = 40000;
  env.run(4000);
  const uint64_t steady_since = env.cycle;
  env.run(6000);

  // Quota change
  const unsigned tag_quota = 2;
  const unsigned blk_quota = 8;
  env.reg_write(GFR_FN_SH_TAG_QUOTA(func), tag_quota);
  env.reg_write(GFR_FN_SH_BLK_QUOTA(func), blk_quota);
  const uint32_t blocks_before = env.reg_read(GFR_FN_BLKS_USED(func));
  const uint64_t quota_write = env.cycle;
  env.reg_write(GFR_FN_CTRL(func), GFR_FN_CTRL_ENABLE | GFR_FN_CTRL_COMMIT);
  if (!wait_reg(env, GFR_FN_BLKS_USED(func), [blk_quota](uint32_t value) { return value <= blk_quota; }, 20000,
                "blocks of the function under its shrunk quota")) {
    return false;
  }
  const uint64_t quota_back = env.cycle;
  env.note("quota change of function %u: %u blocks in use at the write, back under %u after %llu cycles", func,
           blocks_before, blk_quota, static_cast<unsigned long long>(quota_back - quota_write));
  env.run(3000);
  compare_rates(env, steady, func, "quota change", quota_write, quota_back, steady_since);

  // Give the quotas back and let the traffic settle again
  env.reg_write(GFR_FN_SH_TAG_QUOTA(func), CFG.tags);
  env.reg_write(GFR_FN_SH_BLK_QUOTA(func), CFG.blocks());
  if (!commit(env, func)) return false;
  env.run(4000);
  const uint64_t settled = env.cycle;
  env.run(6000);

  // Function reset
  std::vector<unsigned> streams = func_streams(env, func);
  for (unsigned s : streams) steady.feed[s] = false;
  ResetTimes reset;
  if (!func_reset(env, func, reset)) return false;
  env.note("function reset of function %u, write taken at cycle %llu: blocks back after %llu cycles, reset done after %llu",
           func, static_cast<unsigned long long>(env.reset_write_cycle(func)),
           static_cast<unsigned long long>(reset.blocks_back - reset.write),
           static_cast<unsigned long long>(reset.done - reset.write));
  env.run(3000);
  compare_rates(env, steady, func, "function reset", reset.write, reset.blocks_back, settled);

  // Start the function again, then drain everything
  restart_func(env, func);
  for (unsigned s : streams) steady.feed[s] = true;
  env.run(5000);
  for (unsigned s = 0; s < CFG.streams; ++s) steady.feed[s] = false;
  env.on_tick = nullptr;
  env.consumer.stall = false;
  if (!env.drain(2000000)) return false;
  env.check_counters(true);
  return env.check_pools_idle();
}

bool test_random_live(Env& env) {
  const unsigned total = CFG.build == 0 ? 3000 : 1500;
  env.consumer.ready_prob = 0.7;
  env.consumer.return_prob = 0.5;
  env.consumer.max_chunk = static_cast<unsigned>(env.range(1, 64));
  env.consumer.window.assign(TDEST_STREAMS, 0);
  for (unsigned s = 0; s < TDEST_STREAMS; ++s) env.consumer.window[s] = static_cast<unsigned>(env.range(1, 96));
  env.controller.ready_prob = 0.7;
  env.producer.valid_prob = 0.8;
  env.completer.cfg.rcb = 64;
  env.completer.cfg.max_payload = 256;
  env.completer.cfg.gap_prob = 0.05;
  if (!start_live(env)) return false;

  // Timing as in the other random tests, a third of the streams abort on expiry
  env.reg_write(GFR_TICK_CYCLES, 575);
  env.reg_write(GFR_QUAR_TIME_US, 20);
  std::vector<unsigned> policy(CFG.streams, GFR_POLICY_REISSUE);
  for (unsigned s = 0; s < CFG.streams; s += 3) {
    policy[s] = GFR_POLICY_ABORT;
    env.reg_write(GFR_ST_SH_POLICY(s), GFR_POLICY_ABORT);
  }
  for (unsigned f = 0; f < CFG.funcs; ++f) {
    env.reg_write(GFR_FN_SH_TIMEOUT_US(f), 10);
    env.reg_write(GFR_FN_SH_MRRS(f), static_cast<uint32_t>(env.range(GFR_MRRS_128, GFR_MRRS_4096)));
    if (!commit(env, f)) return false;
    env.ref.set_func_mrrs(f, 128u << env.reg_read(GFR_FN_LIVE_MRRS(f)));
  }

  // Drop the next read of an armed stream, and its reissue too when asked
  std::vector<unsigned> armed(CFG.streams, 0);
  std::set<uint64_t> drop_again;
  uint64_t expiries = 0;
  env.completer.policy = [&](const Request& request, const gfr_ref::RequestView& view) {
    const unsigned stream = view.desc->desc.stream;
    if (view.reissue && drop_again.erase(request.addr) > 0) {
      FaultPlan plan;
      plan.drop = true;
      return plan;
    }
    if (!view.reissue && armed[stream] > 0) {
      FaultPlan plan;
      plan.drop = true;
      if (armed[stream] == 2) drop_again.insert(request.addr);
      armed[stream] = 0;
      expiries++;
      return plan;
    }
    return live_fault(env, view, 0.002);
  };

  // Keep about two descriptors a stream waiting in the producer
  unsigned budget = total;
  std::vector<bool> feed(CFG.streams, true);
  env.on_tick = [&] {
    if (budget == 0 || env.producer.queued() >= 2 * CFG.streams) return;
    const unsigned stream = static_cast<unsigned>(env.range(0, CFG.streams - 1));
    if (!feed[stream]) return;
    env.queue_desc(env.make_desc(stream, live_length(env), static_cast<unsigned>(env.range(0, 4095))));
    budget--;
  };
  env.watchdog = 60000;
  env.note("%u descriptors on %u streams, streams 0, 3, 6 and so on abort on expiry", total, CFG.streams);

  // A stream planned to abort goes through these states. The halt is cleared once the stream's old
  // descriptors have left, because where a descriptor cut part way at the abort resumes after an early
  // clear is not specified.
  enum HaltState : unsigned { HALT_NONE, HALT_ARMED, HALT_DRAINING, HALT_CLEARING };
  std::vector<unsigned> halt(CFG.streams, HALT_NONE);
  std::vector<uint64_t> halted_at(CFG.streams, 0);
  unsigned resets = 0;
  unsigned quota_changes = 0;
  unsigned weight_changes = 0;
  unsigned aborts = 0;
  const uint64_t limit = env.cycle + 30000000;
  auto halts_open = [&halt] {
    return std::any_of(halt.begin(), halt.end(), [](unsigned state) { return state == HALT_DRAINING || state == HALT_CLEARING; });
  };
  while ((budget > 0 || !env.idle() || halts_open()) && env.cycle < limit && !env.error_limit()) {
    env.run(env.range(1500, 5000));

    // Drain each halted stream, then clear its halt
    for (unsigned s = 0; s < CFG.streams; ++s) {
      const bool halted = (env.reg_read(GFR_ST_STATUS(s)) & GFR_ST_STATUS_HALTED) != 0;
      if (halted && halt[s] == HALT_NONE) {
        env.error("stream %u halted with no planned expiry", s);
      } else if (halted && halt[s] == HALT_ARMED) {
        halt[s] = HALT_DRAINING;
        halted_at[s] = env.cycle;
        feed[s] = false;
        aborts++;
      } else if (halt[s] == HALT_DRAINING && env.ref.head(s) == nullptr && env.producer.pending[s].empty()) {
        env.reg_write(GFR_ST_CTRL(s), (env.ref.stream_enabled(s) ? GFR_ST_CTRL_ENABLE : 0) | GFR_ST_CTRL_HALT_CLEAR);
        halt[s] = HALT_CLEARING;
      } else if (!halted && halt[s] == HALT_CLEARING) {
        env.allow_abort(s, false);
        halt[s] = HALT_NONE;
        feed[s] = true;
      } else if (halted && halt[s] != HALT_ARMED && env.cycle - halted_at[s] > 500000) {
        env.error("stream %u still halted %llu cycles after its abort", s,
                  static_cast<unsigned long long>(env.cycle - halted_at[s]));
      }
    }
    if (budget == 0) continue;

    const unsigned func = static_cast<unsigned>(env.range(0, CFG.funcs - 1));
    const double pick = env.uniform();
    if (pick < 0.15) {
      // A reset clears the halts and old descriptors of the function's streams
      const std::vector<unsigned> streams = func_streams(env, func);
      for (unsigned s : streams) feed[s] = false;
      ResetTimes times;
      if (!func_reset(env, func, times)) break;
      for (unsigned s : streams) {
        if (halt[s] != HALT_NONE) env.allow_abort(s, false);
        armed[s] = 0;
        halt[s] = HALT_NONE;
      }

      // Feed the streams again only once every enable write has been answered
      restart_func(env, func);
      for (unsigned s : streams) feed[s] = true;
      resets++;
      env.note("function %u reset, write taken at cycle %llu, blocks back after %llu cycles, done after %llu", func,
               static_cast<unsigned long long>(env.reset_write_cycle(func)),
               static_cast<unsigned long long>(times.blocks_back - times.write),
               static_cast<unsigned long long>(times.done - times.write));
    } else if (pick < 0.35) {
      const unsigned tags = static_cast<unsigned>(env.range(4, CFG.tags));
      const unsigned blocks = static_cast<unsigned>(env.range(40, CFG.blocks()));
      env.reg_write(GFR_FN_SH_TAG_QUOTA(func), tags);
      env.reg_write(GFR_FN_SH_BLK_QUOTA(func), blocks);
      if (!commit(env, func)) break;
      quota_changes++;
    } else if (pick < 0.5) {
      env.reg_write(GFR_FN_SH_WEIGHT(func), static_cast<uint32_t>(env.range(1, 8)));
      if (!commit(env, func)) break;
      weight_changes++;
    } else {
      // A drop aborts a stream of policy 1, and of policy 0 when its reissue is dropped too
      const unsigned stream = static_cast<unsigned>(env.range(0, CFG.streams - 1));
      if (halt[stream] != HALT_NONE || armed[stream] != 0) continue;
      const bool twice = policy[stream] == GFR_POLICY_REISSUE && env.uniform() < 0.5;
      armed[stream] = twice ? 2 : 1;
      if (policy[stream] == GFR_POLICY_ABORT || twice) {
        env.allow_abort(stream, true);
        halt[stream] = HALT_ARMED;
      }
    }
  }
  env.on_tick = nullptr;
  env.note("%u function resets, %u quota changes, %u weight changes, %llu planned expiries, %u aborts cleared", resets,
           quota_changes, weight_changes, static_cast<unsigned long long>(expiries), aborts);
  if (env.error_limit()) return false;
  if (env.cycle >= limit) env.error("random traffic still running after %llu cycles", static_cast<unsigned long long>(limit));
  if (!env.drain(5000000)) return false;
  if (aborts == 0 || resets == 0) env.error("the run saw %u aborts and %u resets", aborts, resets);
  env.check_counters(true);
  return env.check_pools_idle();
}

}  // namespace tb
