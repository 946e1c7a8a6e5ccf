// Latency beside other streams' finishing reads

#include <algorithm>
#include <cstdio>
#include <string>
#include <vector>

#include "tb_env.h"

namespace tb {

namespace {

using gfr_ref::Descriptor;

constexpr uint64_t LATENCY_TARGET = 16;

// Completions wait until the test sends them at an exact cycle
constexpr int HOLD_DELAY = 100000000;

// The beatless read ends 9 bytes short of a 4 KiB boundary, so all its bytes share the
// descriptor's first beat with the next read
constexpr unsigned BEATLESS_OFFSET = 4096 - 9;
constexpr uint32_t BEATLESS_LENGTH = 41;

// The timed read and every filler are one completion of one beat
constexpr unsigned TIMED_OFFSET = 0x40;
constexpr uint32_t TIMED_LENGTH = 8;
constexpr uint32_t FILLER_LENGTH = 16;

constexpr unsigned TIMED_STREAM = 0;
constexpr unsigned BEATLESS_STREAM = 1;
constexpr unsigned FILLER_FIRST_STREAM = 2;
constexpr unsigned FILLER_READS = 48;

// Cycles from the send decision to the first filler, and from there to the earlier of the
// beatless and the timed completion
constexpr uint64_t SEND_LEAD = 32;
constexpr uint64_t FILLER_LEAD = 24;

// Offsets of the timed read's finish from the beatless read's finish
constexpr int OFFSET_MIN = -6;
constexpr int OFFSET_MAX = 12;

// Consumer window of each filler stream. Its credit is used up before a sweep without credit,
// unless the window is zero.
constexpr unsigned FILLER_WINDOW = 8;

// What shares the completion port with the two reads. With held heads every filler stream has a
// read at its head whose completion is held, so the fillers finish behind it and no filler
// stream is ready. Without credit the filler streams have no consumer credit left.
enum Fill : unsigned { FILL_NONE = 0, FILL_BLOCKED, FILL_NO_CREDIT, FILLS };
const char* const FILL_NAMES[FILLS] = {"alone", "among reads finishing behind held heads",
                                       "among done reads of streams without credit"};

// Beats that every stream but the timed one has sent
uint64_t other_beats(const Env& env) {
  uint64_t beats = 0;
  for (unsigned s = 0; s < CFG.streams; ++s) beats += s == TIMED_STREAM ? 0 : env.stream_beats[s];
  return beats;
}

FaultPlan hold_all(const Request&, const gfr_ref::RequestView&) {
  FaultPlan plan;
  plan.delay = HOLD_DELAY;
  return plan;
}

// Time a one-beat read at its stream's head while another stream's read, whose bytes all go into
// its descriptor's next read, finishes a few cycles before or after it, in each of the given
// sweeps. One-beat fillers take every remaining cycle of the completion port, but none of their
// streams can be granted, so the timed read's beat is the only one that can leave.
bool time_neighbours(Env& env, unsigned filler_window, const std::vector<unsigned>& fills) {
  env.controller.ready_prob = 1.0;
  env.controller.initial_limit = NP_WINDOW;
  env.controller.credit_at_forward = true;
  env.controller.forward_delay = 8;
  env.consumer.window.assign(TDEST_STREAMS, 256);
  for (unsigned s = FILLER_FIRST_STREAM; s < CFG.streams; ++s) env.consumer.window[s] = filler_window;
  env.completer.cfg.rcb = 64;
  env.completer.policy = hold_all;
  if (!env.reset_and_init() || !env.configure(true)) return false;

  std::vector<uint64_t> worst(FILLS, 0);
  std::vector<int> worst_offset(FILLS, 0);
  for (unsigned fill : fills) {
    env.note("sweep %s", FILL_NAMES[fill]);

    // Keep the filler streams' returns back and use up their credit
    for (unsigned s = FILLER_FIRST_STREAM; fill == FILL_NO_CREDIT && s < CFG.streams; ++s) env.consumer.hold[s] = true;
    if (fill == FILL_NO_CREDIT && filler_window > 0) {
      for (unsigned s = FILLER_FIRST_STREAM; s < CFG.streams; ++s) {
        for (unsigned k = 0; k < filler_window; ++k) env.queue_desc(env.make_desc(s, FILLER_LENGTH, 0));
      }
      env.completer.policy = nullptr;
      if (!env.drain(20000)) return false;
      for (unsigned s = FILLER_FIRST_STREAM; s < CFG.streams; ++s) {
        if (env.consumer.available(s) != 0) {
          env.error("stream %u keeps %lld credits", s, static_cast<long long>(env.consumer.available(s)));
        }
      }
      env.completer.policy = hold_all;
    }
    std::string line;
    for (int offset = OFFSET_MIN; offset <= OFFSET_MAX; ++offset) {
      if (offset == 0) continue;

      // Queue the heads held in the last sweep, the two reads and the fillers
      std::vector<uint64_t> heads;
      for (unsigned s = FILLER_FIRST_STREAM; fill == FILL_BLOCKED && s < CFG.streams; ++s) {
        const Descriptor head = env.make_desc(s, FILLER_LENGTH, 0);
        env.queue_desc(head);
        heads.push_back(head.addr);
      }
      const Descriptor beatless = env.make_desc(BEATLESS_STREAM, BEATLESS_LENGTH, BEATLESS_OFFSET);
      const Descriptor timed = env.make_desc(TIMED_STREAM, TIMED_LENGTH, TIMED_OFFSET);
      const uint64_t next_read = beatless.addr + (4096 - BEATLESS_OFFSET);
      env.queue_desc(beatless);
      env.queue_desc(timed);
      std::vector<uint64_t> fillers;
      std::vector<unsigned> filler_beats(CFG.streams, 0);
      for (unsigned k = 0; fill != FILL_NONE && k < FILLER_READS; ++k) {
        const unsigned stream = FILLER_FIRST_STREAM + k % (CFG.streams - FILLER_FIRST_STREAM);
        const Descriptor filler = env.make_desc(stream, FILLER_LENGTH, 0);
        env.queue_desc(filler);
        fillers.push_back(filler.addr);
        filler_beats[stream]++;
      }

      // Wait until every read is requested
      std::vector<uint64_t> reads = fillers;
      reads.insert(reads.end(), heads.begin(), heads.end());
      reads.push_back(beatless.addr);
      reads.push_back(next_read);
      reads.push_back(timed.addr);
      auto requested = [&env, &reads] {
        for (uint64_t addr : reads) {
          if (env.completer.issued_at.count(addr) == 0) return false;
        }
        return true;
      };
      if (!env.run_until(requested, 5000, "requests of the reads of one sample")) return false;

      // Send the fillers in a row, and the beatless and the timed completion the given cycles
      // apart ahead of them
      const uint64_t base = env.cycle + SEND_LEAD + FILLER_LEAD + static_cast<uint64_t>(std::max(0, -offset));
      const uint64_t timed_at = static_cast<uint64_t>(static_cast<int64_t>(base) + offset);
      const uint64_t last_first_beat = env.first_beat_cycle[TIMED_STREAM];
      const uint64_t others_before = other_beats(env);
      bool found = env.completer.retime(beatless.addr, 1, base, true) && env.completer.retime(timed.addr, 1, timed_at, true);
      for (size_t k = 0; k < fillers.size(); ++k) found = env.completer.retime(fillers[k], 1, base - FILLER_LEAD + k) && found;
      if (!found) {
        env.error("held completions of the sample at offset %d not found", offset);
        return false;
      }
      auto left = [&env, last_first_beat] { return env.first_beat_cycle[TIMED_STREAM] != last_first_beat; };
      if (!env.run_until(left, 2000, "first beat of the timed read")) return false;
      if (other_beats(env) != others_before) env.error("offset %d: another stream's beat left during the sample", offset);

      // Check the two reads finished as placed, then time the beat
      auto beatless_end = env.completer.finished_at.find(beatless.addr);
      auto timed_end = env.completer.finished_at.find(timed.addr);
      if (beatless_end == env.completer.finished_at.end() || timed_end == env.completer.finished_at.end()) {
        env.error("offset %d: a read left before its completion was sent", offset);
        return false;
      }
      const int64_t apart = static_cast<int64_t>(timed_end->second) - static_cast<int64_t>(beatless_end->second);
      if (apart != offset) env.error("offset %d: reads finished %lld cycles apart", offset, static_cast<long long>(apart));
      const uint64_t latency = env.first_beat_cycle[TIMED_STREAM] - timed_end->second;
      env.note("timed read finished %+d cycles from the beatless read %s, first beat %llu cycles later", offset,
               FILL_NAMES[fill], static_cast<unsigned long long>(latency));
      line += (line.empty() ? "" : ", ") + std::to_string(offset) + ": " + std::to_string(latency);
      if (latency > worst[fill]) {
        worst[fill] = latency;
        worst_offset[fill] = offset;
      }

      // Release the rest, give the fillers of the last sweep their credit and drain
      found = env.completer.retime(next_read, 1, env.cycle + 1, true);
      for (uint64_t addr : heads) found = env.completer.retime(addr, 1, env.cycle + 1) && found;
      if (!found) {
        env.error("held completions of the sample at offset %d not found for its release", offset);
        return false;
      }
      for (unsigned s = FILLER_FIRST_STREAM; fill == FILL_NO_CREDIT && s < CFG.streams; ++s) {
        if (filler_beats[s] > 0) env.consumer.give(s, filler_beats[s]);
      }
      if (!env.drain(20000)) return false;
    }
    std::printf("[%s] figure: first-beat latency %s by offset from the beatless read's finish (%s) (target %llu)\n",
                env.name.c_str(), FILL_NAMES[fill], line.c_str(), static_cast<unsigned long long>(LATENCY_TARGET));
  }
  for (unsigned fill : fills) {
    if (worst[fill] <= LATENCY_TARGET) continue;
    env.error("first beat %llu cycles after the finishing completion %s, the timed read finishing %+d cycles from "
              "the beatless read (target %llu)",
              static_cast<unsigned long long>(worst[fill]), FILL_NAMES[fill], worst_offset[fill],
              static_cast<unsigned long long>(LATENCY_TARGET));
  }
  return env.check_counters(true);
}

}  // namespace

// Sweeps with credit on every stream, then with the filler streams' credit used up
bool test_latency_neighbours(Env& env) {
  return time_neighbours(env, FILLER_WINDOW, {FILL_NONE, FILL_BLOCKED, FILL_NO_CREDIT});
}

// One sweep in which the filler streams have had no credit since the reset
bool test_latency_no_credit(Env& env) { return time_neighbours(env, 0, {FILL_NO_CREDIT}); }

}  // namespace tb
