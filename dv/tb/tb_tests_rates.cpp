// Issue, grant and timer event rates

#include <algorithm>
#include <cstdio>
#include <vector>

#include "gfr_regs.h"
#include "tb_env.h"

namespace tb {

namespace {

// Targets of one a cycle pass at this fraction. A pipeline that keeps up loses no cycle once
// warm, so the margin covers only counting at the window's edges and a rare idle cycle of
// the completer.
constexpr double STEADY_SHARE = 0.99;

// Controller and completer that never hold the engine back
void ample_resources(Env& env, unsigned delay_min, unsigned delay_max) {
  env.controller.initial_limit = NP_WINDOW;
  env.controller.credit_at_forward = true;
  env.controller.forward_delay = 8;
  env.controller.ready_prob = 1.0;
  env.completer.cfg.rate = 1.0;
  env.completer.cfg.delay_min = delay_min;
  env.completer.cfg.delay_max = delay_max;
  env.consumer.ready_prob = 1.0;
  env.consumer.return_prob = 1.0;
}

void report_rate(Env& env, const char* what, double rate, double target, double bound, uint64_t window) {
  std::printf("[%s] figure: %s %.4f a cycle over %llu cycles (target %.2f, fails below %.3f)\n", env.name.c_str(), what,
              rate, static_cast<unsigned long long>(window), target, bound);
  std::fflush(stdout);
  if (rate < bound) env.error("%s %.4f a cycle, below %.3f", what, rate, bound);
}

// Rate between the first and last of a run of event cycles
double span_rate(const std::vector<uint64_t>& cycles, size_t first, size_t last) {
  if (last <= first || last >= cycles.size() || cycles[last] == cycles[first]) return 0.0;
  return static_cast<double>(last - first) / static_cast<double>(cycles[last] - cycles[first]);
}

}  // namespace

// Every stream on function 0, one bus beat per read. Reads are counted both as they are
// requested and as their beat leaves, because while tags are still filling the requests
// can run ahead of what the engine sustains.
bool test_split_rate_func(Env& env) {
  ample_resources(env, 40, 80);
  env.completer.cfg.rcb = 128;
  env.consumer.window.assign(TDEST_STREAMS, 4096);
  if (!env.reset_and_init() || !env.configure(false)) return false;

  // Move every stream to function 0 while the streams are disabled
  for (unsigned s = 0; s < CFG.streams; ++s) {
    env.reg_write(GFR_ST_FUNC(s), 0);
    const uint32_t func = env.reg_read(GFR_ST_FUNC(s));
    if (func != 0) env.error("ST_FUNC(%u) reads %u after writing 0 to a disabled stream", s, func);
    env.ref.set_stream_func(s, 0);
  }
  env.enable_func(0, true);
  for (unsigned s = 0; s < CFG.streams; ++s) env.enable_stream(s, true);
  if (!env.set_mrrs(0, GFR_MRRS_128)) return false;
  if (!env.ok()) return false;

  // Reads of 128 bytes fill one beat of the large build; the small build needs 32-byte descriptors
  const uint32_t length = CFG.build == 0 ? 4096 : CFG.data_bytes;
  env.note("%u streams on function 0, descriptors of %u bytes, reads of %u bytes", CFG.streams, length,
           std::min<uint32_t>(length, 128));
  uint64_t in_flight_sum = 0;
  bool measuring = false;
  env.on_tick = [&env, &in_flight_sum, &measuring, length] {
    for (unsigned s = 0; s < CFG.streams; ++s) {
      if (env.producer.pending[s].size() < 2) env.queue_desc(env.make_desc(s, length, 0));
    }
    if (measuring) in_flight_sum += env.completer.stats.requests - env.beats_out;
  };
  std::vector<uint64_t> issued;
  std::vector<uint64_t> stream_reads(CFG.streams, 0);
  env.completer.policy = [&issued, &stream_reads, &measuring](const Request& request, const gfr_ref::RequestView& view) {
    issued.push_back(request.cycle);
    if (measuring && view.desc != nullptr) stream_reads[view.desc->desc.stream]++;
    return FaultPlan();
  };

  // Measure after the pipeline has filled
  const uint64_t warmup = 3000;
  const uint64_t window = 20000;
  env.run(warmup);
  const uint64_t requests_before = env.completer.stats.requests;
  const uint64_t beats_before = env.beats_out;
  env.note("measuring cycles %llu to %llu", static_cast<unsigned long long>(env.cycle),
           static_cast<unsigned long long>(env.cycle + window));
  measuring = true;
  env.run(window);
  measuring = false;
  const uint64_t requests = env.completer.stats.requests - requests_before;
  const uint64_t beats = env.beats_out - beats_before;
  env.on_tick = nullptr;
  const uint32_t tags = env.reg_read(GFR_FN_TAGS_USED(0));
  const uint32_t blocks = env.reg_read(GFR_FN_BLKS_USED(0));
  const double rate_out = static_cast<double>(beats) / window;
  const double in_flight = static_cast<double>(in_flight_sum) / window;
  std::printf("[%s] figure: reads in flight from request to beat, mean %.1f, held %.0f cycles each; %u tags and %u "
              "blocks in use at the end (reported, no target)\n",
              env.name.c_str(), in_flight, rate_out > 0.0 ? in_flight / rate_out : 0.0, tags, blocks);

  // Every stream must have been served, or the figure is not the rate with every stream busy
  const uint64_t least = *std::min_element(stream_reads.begin(), stream_reads.end());
  const uint64_t most = *std::max_element(stream_reads.begin(), stream_reads.end());
  env.note("reads a stream in the window: %llu to %llu", static_cast<unsigned long long>(least),
           static_cast<unsigned long long>(most));
  if (least * 2 * CFG.streams < requests) {
    env.error("a stream issued %llu reads in the window, under half of its share of %llu",
              static_cast<unsigned long long>(least), static_cast<unsigned long long>(requests / CFG.streams));
  }
  report_rate(env, "read requests", static_cast<double>(requests) / window, 1.0, STEADY_SHARE, window);
  report_rate(env, "reads leaving as output beats", rate_out, 1.0, STEADY_SHARE, window);

  // Rate before the tags could run short, to tell the splitter from what follows it
  const size_t early = CFG.tags / 2;
  std::printf("[%s] figure: read requests %.4f a cycle over the first %zu reads (reported, no target)\n", env.name.c_str(),
              span_rate(issued, 16, early), early);

  if (!env.drain(2000000)) return false;
  return env.check_counters(true);
}

// One stream of single-read descriptors
bool test_split_rate_single(Env& env) {
  ample_resources(env, 40, 80);
  env.completer.cfg.rcb = 128;
  env.consumer.window.assign(TDEST_STREAMS, 0);
  env.consumer.window[0] = 8192;
  if (!env.reset_and_init() || !env.configure(true)) return false;

  // The buffer holds this many 512-byte reads with half of it to spare
  const unsigned stream = 0;
  const unsigned measured = CFG.blocks() / 4;
  const unsigned descs = measured + 16;
  std::vector<uint64_t> issued;
  env.completer.policy = [&issued](const Request& request, const gfr_ref::RequestView&) {
    issued.push_back(request.cycle);
    return FaultPlan();
  };
  env.note("stream %u, %u descriptors of 512 bytes at MRRS 512, measured over reads 4 to %u", stream, descs,
           measured);
  for (unsigned i = 0; i < descs; ++i) env.queue_desc(env.make_desc(stream, 512, 0));
  env.run_until([&issued, measured] { return issued.size() > measured; }, 200000, "issue of the measured reads");
  const double rate = span_rate(issued, 4, measured);
  const uint64_t window = issued.size() > measured ? issued[measured] - issued[4] : 0;
  report_rate(env, "read requests of one stream", rate, 0.5, 0.5, window);

  if (!env.drain(2000000)) return false;
  if (issued.size() != descs) env.error("%zu reads issued for %u single-read descriptors", issued.size(), descs);
  return env.check_counters(true);
}

// One stream, reads of one output beat each, all done before credit comes
bool test_grant_rate_single(Env& env) {
  const unsigned stream = 0;
  const unsigned rounds = 3;
  const uint32_t length = CFG.build == 0 ? 4096 : CFG.data_bytes;
  const unsigned reads_per_desc = length / std::min<uint32_t>(length, 128);
  const unsigned descs = (CFG.tags * 3 / 4) / reads_per_desc;
  const unsigned beats = descs * reads_per_desc;
  ample_resources(env, 40, 80);
  env.completer.cfg.rcb = 128;
  env.consumer.window.assign(TDEST_STREAMS, 0);
  env.consumer.window[stream] = beats;
  env.consumer.stall = true;
  if (!env.reset_and_init() || !env.configure(true)) return false;
  if (CFG.build == 0 && !env.set_mrrs(0, GFR_MRRS_128)) return false;

  // Stall the consumer again once a round's credits have all been returned
  uint64_t granted_target = 0;
  std::vector<uint64_t> beat_cycles;
  uint64_t seen_beats = 0;
  env.on_tick = [&] {
    const uint64_t granted = env.consumer.available(stream) + env.consumer.received(stream);
    if (!env.consumer.stall && granted >= granted_target) env.consumer.stall = true;
    if (env.beats_out != seen_beats) {
      seen_beats = env.beats_out;
      beat_cycles.push_back(env.cycle);
    }
  };

  double worst = 1.0;
  uint64_t total_beats = 0;
  uint64_t total_cycles = 0;
  for (unsigned round = 0; round < rounds && env.ok(); ++round) {
    // Load the stream and wait for every completion
    for (unsigned i = 0; i < descs; ++i) env.queue_desc(env.make_desc(stream, length, 0));
    env.run_until([&env] { return env.producer.idle() && env.completer.idle(); }, 200000, "every completion of the round");
    env.run(200);
    if (env.beats_out != static_cast<uint64_t>(round) * beats) {
      env.error("round %u: %llu beats left before its credit was returned", round,
                static_cast<unsigned long long>(env.beats_out - static_cast<uint64_t>(round) * beats));
    }
    const uint32_t credits = env.reg_read(GFR_ST_CREDITS(stream));
    if (credits != 0) env.error("round %u: ST_CREDITS reads %u with the consumer stalled", round, credits);

    // Return a round of credit and time the beats
    beat_cycles.clear();
    granted_target += beats;
    env.consumer.stall = false;
    env.run_until([&] { return beat_cycles.size() >= beats; }, 100000, "every beat of the round");
    const size_t edge = 16;
    const double rate = span_rate(beat_cycles, edge, beats - 1 - edge);
    if (beat_cycles.size() >= beats) {
      total_beats += beats - 1 - 2 * edge;
      total_cycles += beat_cycles[beats - 1 - edge] - beat_cycles[edge];
    }
    env.note("round %u: %u beats, %.4f beats a cycle between beat %zu and beat %zu", round, beats, rate, edge,
             beats - 1 - edge);
    worst = std::min(worst, rate);
  }
  env.on_tick = nullptr;
  env.consumer.stall = false;
  const double rate = total_cycles == 0 ? 0.0 : static_cast<double>(total_beats) / total_cycles;
  std::printf("[%s] figure: worst round %.4f beats a cycle\n", env.name.c_str(), worst);
  report_rate(env, "output beats of one stream", rate, 1.0, STEADY_SHARE, total_cycles);

  if (!env.drain(2000000)) return false;
  return env.check_counters(true);
}

// Timer events in nearly every cycle while 4 KiB completions arrive back to back
bool test_rptq_events(Env& env) {
  if (CFG.build != 1) {
    env.note("the report queue case is sized for the small build");
    return true;
  }
  ample_resources(env, 20, 40);
  env.completer.cfg.rcb = 4096;
  env.completer.cfg.in_order = true;
  env.consumer.window.assign(TDEST_STREAMS, 1024);
  if (!env.reset_and_init() || !env.configure(true)) return false;

  // Shortest tick the specification allows, short timeouts except for the 4 KiB function.
  // Completions come back in request order and at most two 4 KiB reads are in flight, so
  // a reissue never waits long enough to expire a second time.
  const unsigned big_func = CFG.funcs - 1;
  const unsigned big_blocks = 2 * 4096 / CFG.block_bytes;
  const unsigned timeout_us = 10;
  const uint64_t timeout_cycles = static_cast<uint64_t>(timeout_us) * CFG.tags;
  const unsigned abort_stream = 0;
  env.reg_write(GFR_ST_SH_POLICY(abort_stream), GFR_POLICY_ABORT);
  env.reg_write(GFR_TICK_CYCLES, CFG.tags);
  env.reg_write(GFR_QUAR_TIME_US, timeout_us);
  for (unsigned f = 0; f < CFG.funcs; ++f) {
    env.reg_write(GFR_FN_SH_TIMEOUT_US(f), f == big_func ? 64000 : timeout_us);
    env.reg_write(GFR_FN_SH_MRRS(f), f == big_func ? GFR_MRRS_4096 : GFR_MRRS_128);
    if (f == big_func) env.reg_write(GFR_FN_SH_BLK_QUOTA(f), big_blocks);
    if (!env.commit_func(f)) return false;
    env.ref.set_func_mrrs(f, f == big_func ? 4096 : 128);
    const uint32_t mrrs = env.reg_read(GFR_FN_LIVE_MRRS(f));
    const uint32_t timeout = env.reg_read(GFR_FN_LIVE_TIMEOUT_US(f));
    if (mrrs != (f == big_func ? GFR_MRRS_4096 : GFR_MRRS_128) || timeout != (f == big_func ? 64000u : timeout_us)) {
      env.error("function %u live MRRS code %u and timeout %u after the commit", f, mrrs, timeout);
    }
  }
  if (env.reg_read(GFR_ST_LIVE_POLICY(abort_stream)) != GFR_POLICY_ABORT) env.error("stream %u did not take policy 1", abort_stream);
  if (!env.ok()) return false;

  // Drop the first issue of most short reads, never a 4 KiB read or a reissue. The first
  // 4 KiB reads of a round are held until just before the short reads expire, so their
  // completions arrive back to back through the burst of expiries.
  const double drop_share = 0.9;
  uint64_t dropped = 0;
  uint64_t dropped_abort = 0;
  uint64_t round_start = 0;
  env.completer.policy = [&](const Request&, const gfr_ref::RequestView& view) {
    FaultPlan plan;
    plan.burst = true;
    if (view.length == 4096) {
      const uint64_t burst = round_start + timeout_cycles - 64;
      const uint64_t delay = env.range(20, 40);
      plan.delay = static_cast<int>(env.cycle + delay < burst ? burst - env.cycle : delay);
    }
    if (view.reissue || view.length > 128) return plan;
    if (env.uniform() < drop_share) {
      plan.drop = true;
      dropped++;
      if (view.desc->desc.stream == abort_stream) dropped_abort++;
    }
    return plan;
  };

  // Sample the timeout counter to find the densest tick
  std::vector<std::pair<uint64_t, uint32_t>> samples;
  auto sample_timeouts = [&env, &samples](uint64_t cycles) {
    const uint64_t end = env.cycle + cycles;
    while (env.cycle < end && env.ok()) {
      samples.push_back(std::make_pair(env.cycle, env.counter(GFR_CNT_GLOBAL_BANK, GFR_EVT_READ_TIMEOUT)));
    }
  };

  // Short reads take one block each and leave room for the two 4 KiB reads
  std::vector<unsigned> short_streams;
  std::vector<unsigned> big_streams;
  for (unsigned s = 0; s < CFG.streams; ++s) (env.ref.stream_func(s) == big_func ? big_streams : short_streams).push_back(s);
  const uint32_t short_length = 128 * ((CFG.blocks() - big_blocks) / static_cast<unsigned>(short_streams.size()));
  env.note("%zu streams of %u-byte descriptors in 128-byte reads, %zu streams of 4 KiB reads", short_streams.size(),
           short_length, big_streams.size());
  const unsigned rounds = 3;
  unsigned aborts = 0;
  env.regs.ready_prob = 1.0;
  for (unsigned round = 0; round < rounds && env.ok(); ++round) {
    // Start the short reads and the 4 KiB streams together
    const uint64_t dropped_before = dropped;
    const uint64_t dropped_abort_before = dropped_abort;
    round_start = env.cycle;
    env.allow_abort(abort_stream);
    for (unsigned s : short_streams) env.queue_desc(env.make_desc(s, short_length, 0));
    env.on_tick = [&env, &big_streams] {
      for (unsigned s : big_streams) {
        if (env.producer.pending[s].empty() && env.producer.slots(s) == static_cast<int>(CFG.desc_depth)) {
          env.queue_desc(env.make_desc(s, 16384, 0));
        }
      }
    };

    // Run through the expiries, the reissues and the end of quarantine
    sample_timeouts(timeout_cycles * 3);
    env.on_tick = nullptr;
    env.note("round %u: %llu short reads dropped, %llu completions sent so far", round,
             static_cast<unsigned long long>(dropped - dropped_before),
             static_cast<unsigned long long>(env.completer.stats.sent));
    if (!env.drain(2000000)) return false;

    // The policy 1 stream halts on its first lost read, then its halt is cleared
    const bool lost = dropped_abort != dropped_abort_before;
    const bool halted = (env.reg_read(GFR_ST_STATUS(abort_stream)) & GFR_ST_STATUS_HALTED) != 0;
    if (halted != lost) env.error("stream %u halted %u after losing %llu reads", abort_stream, halted,
                                  static_cast<unsigned long long>(dropped_abort - dropped_abort_before));
    aborts += lost ? 1 : 0;
    if (halted) {
      env.reg_write(GFR_ST_CTRL(abort_stream), GFR_ST_CTRL_ENABLE | GFR_ST_CTRL_HALT_CLEAR);
      env.poll_reg(GFR_ST_STATUS(abort_stream), [](uint32_t value) { return (value & GFR_ST_STATUS_HALTED) == 0; }, 2000,
                   "halt clear of the policy 1 stream");
    }
    env.allow_abort(abort_stream, false);
  }

  // Densest tick of expiries
  uint32_t peak = 0;
  for (size_t i = 0, j = 0; i < samples.size(); ++i) {
    while (samples[i].first - samples[j].first > CFG.tags) ++j;
    peak = std::max(peak, samples[i].second - samples[j].second);
  }
  std::printf("[%s] figure: up to %u read expiries within one tick of %u cycles (reported, no target)\n",
              env.name.c_str(), peak, CFG.tags);

  // Every dropped read of policy 0 was reissued once, and each of the others expired at most once
  const uint64_t reissued = dropped - dropped_abort;
  env.note("%llu reads dropped, %llu of them on the policy 1 stream, %llu reissues, %u aborts",
           static_cast<unsigned long long>(dropped), static_cast<unsigned long long>(dropped_abort),
           static_cast<unsigned long long>(env.completer.stats.reissues), aborts);
  if (env.completer.stats.reissues != reissued) {
    env.error("%llu reads dropped under policy 0 but %llu reissued", static_cast<unsigned long long>(reissued),
              static_cast<unsigned long long>(env.completer.stats.reissues));
  }
  env.expect_counter(GFR_CNT_GLOBAL_BANK, GFR_EVT_STREAM_ABORT, aborts, "stream_abort");
  env.expect_counter_range(GFR_CNT_GLOBAL_BANK, GFR_EVT_READ_TIMEOUT, reissued + aborts, dropped, "read_timeout");
  for (unsigned f = 0; f < CFG.funcs; ++f) {
    const uint32_t tags = env.reg_read(GFR_FN_TAGS_USED(f));
    const uint32_t blocks = env.reg_read(GFR_FN_BLKS_USED(f));
    if (tags != 0 || blocks != 0) env.error("function %u holds %u tags and %u blocks after the drain", f, tags, blocks);
  }
  return env.check_counters(true);
}

}  // namespace tb
