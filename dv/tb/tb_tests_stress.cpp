// Function reset and stream abort stress tests

#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <deque>
#include <functional>
#include <set>
#include <vector>

#include "gfr_regs.h"
#include "tb_bits.h"
#include "tb_env.h"

namespace tb {

namespace {

// Completion header tag field
constexpr int HDR_TAG_LSB = 51;

// Cycles a completion may take from the port to its counter, and the slack kept on each side
constexpr uint64_t COUNT_LAG = 64;

// Buffer return bound of a function reset with up to 64 reads outstanding
constexpr uint64_t RESET_RETURN_BOUND = 1000;
constexpr unsigned RESET_BOUND_READS = 64;

// Timing of every storm: one microsecond is 575 cycles, as after reset
constexpr unsigned TICK = 575;
constexpr unsigned TIMEOUT_US = 10;
constexpr unsigned QUARANTINE_US = 20;
constexpr uint64_t TIMEOUT_CYCLES = static_cast<uint64_t>(TIMEOUT_US) * TICK;

std::vector<unsigned> streams_of(const Env& env, unsigned func) {
  std::vector<unsigned> streams;
  for (unsigned s = 0; s < CFG.streams; ++s) {
    if (env.ref.stream_func(s) == func) streams.push_back(s);
  }
  return streams;
}

// Completions per function as the completer classed them
struct Tally {
  uint64_t accepted = 0;
  uint64_t late = 0;
  uint64_t maybe = 0;
};

// Follows every completion on the port to the function of its tag, so each function's
// CPL_ACCEPTED and CPL_LATE counters can be checked while traffic runs. A completion is
// classed when its last beat is taken, so it is read from the port at the start of the
// next tick, with the completer's totals moved by exactly that completion.
class CplTally {
 public:
  CplTally()
      : tag_func_(1024, -1), slow_(1024, false), now_(CFG.funcs), late_shift_(CFG.funcs, 0), accepted_shift_(CFG.funcs, 0) {}

  void on_request(const Request& request) {
    tag_func_[request.tag & 0x3FF] = static_cast<int>(request.func);
    slow_[request.tag & 0x3FF] = false;
  }

  // Completions of an issue delayed past its expiry are late whatever the completer saw,
  // because the completer marks them stale only once the reissue has been requested
  void mark_slow(const Request& request) { slow_[request.tag & 0x3FF] = true; }

  void sample(Env& env) {
    const CompleterStats& st = env.completer.stats;
    if (st.sent != last_.sent) {
      const unsigned tag = static_cast<unsigned>(get_bits(env.top->cpl_hdr, HDR_TAG_LSB, 10));
      const int func = tag_func_[tag];
      const uint64_t accepted = st.good + st.poisoned + st.ur + st.ca;
      const uint64_t accepted_before = last_.good + last_.poisoned + last_.ur + last_.ca;
      if (st.sent != last_.sent + 1) {
        env.error("completion tally lost track: %llu completions sent in one cycle",
                  static_cast<unsigned long long>(st.sent - last_.sent));
      } else if (func < 0 || func >= static_cast<int>(CFG.funcs)) {
        env.error("completion for tag %u, which no request of a function carried", tag);
      } else if (slow_[tag]) {
        now_[func].late++;
      } else {
        now_[func].accepted += accepted - accepted_before;
        now_[func].late += st.late - last_.late;
        now_[func].maybe += st.maybe - last_.maybe;
      }
    }
    last_ = st;
    history_.push_back(now_);
    sent_history_.push_back(st.sent);
    if (history_.size() > COUNT_LAG) history_.pop_front();
    if (sent_history_.size() > COUNT_LAG) sent_history_.pop_front();
  }

  // Every completion sent is accepted, discarded as late or rejected, and counted once. Those sent
  // in the last COUNT_LAG cycles before the reads may not be counted yet, and those sent while the
  // counters are read may be.
  bool check_sum(Env& env, const char* when) {
    const uint64_t low = sent_history_.empty() ? env.completer.stats.sent : sent_history_.front();
    const unsigned bank = GFR_CNT_GLOBAL_BANK;
    const unsigned events[] = {GFR_EVT_CPL_ACCEPTED,    GFR_EVT_CPL_UR,        GFR_EVT_CPL_CA,      GFR_EVT_CPL_LATE,
                               GFR_EVT_CPL_UNEXPECTED,  GFR_EVT_CPL_WRONG_REQ, GFR_EVT_CPL_MISSIZED};
    uint32_t counts[7] = {};
    uint64_t total = 0;
    for (unsigned i = 0; i < 7; ++i) {
      counts[i] = env.counter(bank, events[i]);
      total += counts[i];
    }
    const uint64_t high = env.completer.stats.sent;
    sum_checks++;
    if (total >= low && total <= high) return true;
    env.error("%s: completions accepted %u, UR %u, CA %u, late %u, unexpected %u, wrong requester %u and mis-sized %u "
              "add up to %llu, but %llu to %llu were sent",
              when, counts[0], counts[1], counts[2], counts[3], counts[4], counts[5], counts[6],
              static_cast<unsigned long long>(total), static_cast<unsigned long long>(low),
              static_cast<unsigned long long>(high));
    return false;
  }

  const Tally& now(unsigned func) const { return now_[func]; }
  const Tally& before(unsigned func) const { return history_.empty() ? now_[func] : history_.front()[func]; }

  // Compare one function's counters with the completions classed before and after the reads.
  // A mismatch is reported once, then the count is taken as the nearest bound, so the next
  // check reports only what went wrong after this one.
  bool check(Env& env, unsigned func, const char* when) {
    const Tally low = before(func);
    const int64_t late = static_cast<int64_t>(env.counter(func, GFR_EVT_CPL_LATE)) + late_shift_[func];
    const int64_t accepted = static_cast<int64_t>(env.counter(func, GFR_EVT_CPL_ACCEPTED)) + accepted_shift_[func];
    const Tally high = now(func);
    const int64_t late_low = static_cast<int64_t>(low.late);
    const int64_t late_high = static_cast<int64_t>(high.late + high.maybe + 1);
    const int64_t accepted_low = static_cast<int64_t>(low.accepted);
    const int64_t accepted_high = static_cast<int64_t>(high.accepted + high.maybe + 1);
    bool good = true;
    if (late < late_low || late > late_high) {
      env.error("%s: CPL_LATE of function %u counts %lld, expected %lld to %lld (%llu completions sure to be late, %llu "
                "either way)",
                when, func, static_cast<long long>(late), static_cast<long long>(late_low),
                static_cast<long long>(late_high), static_cast<unsigned long long>(low.late),
                static_cast<unsigned long long>(high.maybe));
      late_shift_[func] += (late < late_low ? late_low : late_high) - late;
      good = false;
    }
    if (accepted < accepted_low || accepted > accepted_high) {
      env.error("%s: CPL_ACCEPTED of function %u counts %lld, expected %lld to %lld (%llu completions sure to be taken, "
                "%llu either way)",
                when, func, static_cast<long long>(accepted), static_cast<long long>(accepted_low),
                static_cast<long long>(accepted_high), static_cast<unsigned long long>(low.accepted),
                static_cast<unsigned long long>(high.maybe));
      accepted_shift_[func] += (accepted < accepted_low ? accepted_low : accepted_high) - accepted;
      good = false;
    }
    checks++;
    return good;
  }

  unsigned checks = 0;
  unsigned sum_checks = 0;

 private:
  std::vector<int> tag_func_;
  std::vector<bool> slow_;
  std::vector<Tally> now_;
  std::deque<std::vector<Tally>> history_;
  std::deque<uint64_t> sent_history_;
  CompleterStats last_;
  std::vector<int64_t> late_shift_;
  std::vector<int64_t> accepted_shift_;
};

// Random length with a long tail, at any alignment
uint32_t storm_length(Env& env) {
  const double pick = env.uniform();
  if (pick < 0.55) return static_cast<uint32_t>(env.range(1, 600));
  if (pick < 0.93) return static_cast<uint32_t>(env.range(600, 12288));
  return static_cast<uint32_t>(env.range(12288, 65536));
}

// Traffic, faults and function resets shared by both storms
class Storm {
 public:
  explicit Storm(Env& env) : feed(CFG.streams, true), drops_due(CFG.funcs), env_(env) {}

  // A dropped read: when it expires at the latest, and its address
  struct Drop {
    uint64_t due = 0;
    uint64_t addr = 0;
  };

  bool bring_up() {
    env_.completer.cfg.rcb = 64;
    env_.completer.cfg.max_payload = 256;
    env_.completer.cfg.gap_prob = 0.05;
    env_.completer.cfg.delay_min = 200;
    env_.completer.cfg.delay_max = 900;
    env_.controller.ready_prob = 0.8;
    env_.controller.initial_limit = 48;
    env_.producer.valid_prob = 0.8;
    env_.consumer.ready_prob = 0.75;
    env_.consumer.return_prob = 0.6;
    env_.consumer.max_chunk = 32;
    env_.consumer.window.assign(TDEST_STREAMS, 0);
    for (unsigned s = 0; s < TDEST_STREAMS; ++s) env_.consumer.window[s] = static_cast<unsigned>(env_.range(1, 96));
    env_.watchdog = 60000;
    if (!env_.reset_and_init()) return false;
    if (!env_.configure(true)) return false;

    // Set a short timeout, and keep each function under 64 tags so the reset bound applies
    env_.reg_write(GFR_TICK_CYCLES, TICK);
    env_.reg_write(GFR_QUAR_TIME_US, QUARANTINE_US);
    for (unsigned f = 0; f < CFG.funcs; ++f) {
      const unsigned quota = static_cast<unsigned>(env_.range(8, RESET_BOUND_READS - 8));
      const unsigned code = static_cast<unsigned>(env_.range(GFR_MRRS_128, GFR_MRRS_4096));
      env_.reg_write(GFR_FN_SH_TIMEOUT_US(f), TIMEOUT_US);
      env_.reg_write(GFR_FN_SH_TAG_QUOTA(f), quota);
      env_.reg_write(GFR_FN_SH_MRRS(f), code);
      if (!env_.commit_func(f)) return false;
      env_.ref.set_func_mrrs(f, 128u << env_.reg_read(GFR_FN_LIVE_MRRS(f)));
      env_.note("function %u: MRRS %u, tag quota %u", f, 128u << code, quota);
    }
    return env_.ok();
  }

  // Keep about two descriptors waiting on each fed stream. A stream that owes its null beat
  // is skipped unless it is probed, because the engine enables it once the output stage has
  // taken the beat, and no port event tells when that is.
  void feed_tick() {
    finish_probes();
    if (budget == 0 || env_.producer.queued() >= 2 * CFG.streams) return;
    const unsigned stream = static_cast<unsigned>(env_.range(0, CFG.streams - 1));
    if (!feed[stream] || env_.ref.null_owed(stream) || env_.producer.pending[stream].size() >= 2) return;
    env_.queue_desc(env_.make_desc(stream, storm_length(env_), static_cast<unsigned>(env_.range(0, 4095))));
    budget--;
  }

  // Drop a few first issues, so they expire and are reissued, and delay a few past their
  // expiry, so the old tag's completions arrive after the reissue and must be late
  FaultPlan plan(const Request& request, const gfr_ref::RequestView& view, bool slow_ok) {
    tally.on_request(request);
    FaultPlan result;
    if (view.reissue) {
      reissued_.insert(request.addr);
      return result;
    }
    const double pick = env_.uniform();
    if (force_drop_ == static_cast<int>(request.func)) {
      result.drop = true;
      drops++;
      forced_drops++;
      force_drop_ = -1;
      forced_ = Drop{env_.cycle + TIMEOUT_CYCLES + 2 * TICK, request.addr};
    } else if (pick < drop_rate) {
      result.drop = true;
      drops++;
      drops_due[request.func].push_back(Drop{env_.cycle + TIMEOUT_CYCLES + 2 * TICK, request.addr});
    } else if (slow_ok && pick < drop_rate + slow_rate) {
      result.delay = static_cast<int>(TIMEOUT_CYCLES + 3 * TICK + env_.range(200, 2000));
      tally.mark_slow(request);
      slows++;
    }
    return result;
  }

  // Function reset at a moment picked by the mode, then the checks of a finished reset
  bool reset(unsigned func, unsigned mode) {
    static const char* const names[] = {"at a random cycle", "part way through an output descriptor",
                                        "while late completions of its tags arrive", "while a reissue waits for NP credit",
                                        "right after its previous reset"};
    const std::vector<unsigned> streams = streams_of(env_, func);
    bool held = false;
    if (mode == 1) {
      auto mid_output = [this, &streams] {
        if (!env_.top->m_axis_tvalid || !env_.top->m_axis_tready || env_.top->m_axis_tlast) return false;
        return std::find(streams.begin(), streams.end(), env_.top->m_axis_tdest) != streams.end();
      };
      if (!run_until_quiet(mid_output, 20000)) {
        mode = 0;
      } else {
        // Withhold the stream's credit, so its null beat may find none
        const unsigned stream = env_.top->m_axis_tdest;
        env_.consumer.hold[stream] = true;
        credit_held_.insert(stream);
      }
    } else if (mode == 2) {
      auto late_arriving = [this, func] { return tally.now(func).late != func_late_mark_; };
      func_late_mark_ = tally.now(func).late;
      if (!run_until_quiet(late_arriving, 20000)) mode = 0;
    } else if (mode == 3) {
      held = steer_to_waiting_reissue(func);
      if (!held) mode = 0;
    }
    for (unsigned s : streams) {
      feed[s] = false;
      env_.producer.pending[s].clear();
    }
    mode_count[mode]++;

    const uint64_t start = env_.cycle;
    env_.reset_write(func);
    if (held) {
      env_.run(200);
      env_.controller.hold_limit = false;
    }
    const uint64_t written = env_.reset_write_cycle(func);

    // Follow the reset until its buffer is back. Blocks are freed before the busy bit falls,
    // so blocks read after an idle status are an error, and every busy read is compared with
    // the model's view of a reset in progress.
    uint32_t blocks = 0;
    bool caught = false;
    auto buffer_back = [&] {
      const uint32_t status = env_.reg_read(GFR_FN_STATUS(func));
      const bool busy = (status & GFR_FN_STATUS_RESET_BUSY) != 0;
      if (busy && !caught) {
        caught = true;
        check_busy(func, streams);
      }
      blocks = env_.reg_read(GFR_FN_BLKS_USED(func));
      if (!busy && blocks != 0) {
        env_.error("function %u reset %s: FN_STATUS 0x%x reads idle, then FN_BLKS_USED reads %u blocks", func,
                   names[mode], status, blocks);
      }
      return blocks == 0;
    };
    if (!env_.run_until(buffer_back, 20000, "buffer of the function in reset back")) {
      env_.error("function %u reset %s: %u blocks still held", func, names[mode], blocks);
      return false;
    }
    if (caught) busy_caught++;
    const uint64_t back = env_.cycle - written;
    worst_return = std::max(worst_return, back);
    if (back > RESET_RETURN_BOUND) {
      env_.error("function %u reset %s (write taken at cycle %llu): buffer back after %llu cycles, bound %llu with at "
                 "most %u reads outstanding",
                 func, names[mode], static_cast<unsigned long long>(written), static_cast<unsigned long long>(back),
                 static_cast<unsigned long long>(RESET_RETURN_BOUND), RESET_BOUND_READS);
    }
    if (!env_.wait_reset_done(func)) return false;
    env_.reg_write(GFR_FN_IRQ_STATUS(func), GFR_FIRQ_RESET_DONE);
    for (unsigned s : streams) env_.ref.set_halted(s, false);
    env_.note("function %u reset %s: write taken at cycle %llu, buffer back after %llu cycles, done after %llu", func,
              names[mode], static_cast<unsigned long long>(written), static_cast<unsigned long long>(back),
              static_cast<unsigned long long>(env_.reset_done_cycle(func) - start));
    resets++;
    char when[96];
    std::snprintf(when, sizeof when, "after reset %u of function %u", resets, func);
    tally.check(env_, func, when);
    return !env_.error_limit();
  }

  // Function whose dropped read expires next, or the given one when none is due
  unsigned next_expiry_func(unsigned fallback) {
    unsigned best = fallback;
    uint64_t earliest = UINT64_MAX;
    for (unsigned f = 0; f < CFG.funcs; ++f) {
      std::deque<Drop>& due = drops_due[f];
      while (!due.empty() && due.front().due < env_.cycle + 2 * TICK + 1500) due.pop_front();
      if (!due.empty() && due.front().due < earliest) {
        earliest = due.front().due;
        best = f;
      }
    }
    return best;
  }

  void restart(unsigned func) {
    const std::vector<unsigned> streams = streams_of(env_, func);
    for (unsigned s : streams) env_.producer.pending[s].clear();
    env_.enable_func(func, true);
    for (unsigned s : streams) env_.enable_stream(s, true);
    for (unsigned s : streams) {
      feed[s] = true;

      // A stream that owes its null beat and has no credit for it stays disabled, so a
      // descriptor sent now must be dropped with cause 6. Credit is held back until the
      // descriptor's slot has come back.
      if (env_.ref.null_owed(s) && env_.consumer.available(s) == 0 && env_.producer.slots(s) > 0) {
        env_.consumer.hold[s] = true;
        credit_held_.erase(s);
        probing_.insert(s);
        env_.queue_desc(env_.make_desc(s, storm_length(env_), static_cast<unsigned>(env_.range(0, 4095))));
        probes_sent++;
      } else if (credit_held_.erase(s) > 0) {
        env_.consumer.hold[s] = false;
      }
    }
  }

  bool probing(unsigned stream) const { return probing_.count(stream) != 0; }

  // Give credit back to a probed stream once its descriptor's slot has returned
  void finish_probes() {
    for (auto it = probing_.begin(); it != probing_.end();) {
      const unsigned s = *it;
      if (env_.producer.pending[s].empty() && !env_.producer.holding(s) &&
          env_.producer.slots(s) == CFG.desc_depth) {
        if (!env_.ref.null_owed(s)) env_.error("stream %u sent its null beat with its credit held back", s);
        env_.consumer.hold[s] = false;
        probes_done++;
        it = probing_.erase(it);
      } else {
        ++it;
      }
    }
  }

  // Check every function's completion counters, and that the totals add up to the completions sent
  void check_all(const char* when) {
    for (unsigned f = 0; f < CFG.funcs; ++f) tally.check(env_, f, when);
    tally.check_sum(env_, when);
  }

  void summary() {
    env_.note("%u of %u function resets caught busy at a status read (%u descriptors sent to their streams while busy), "
              "%u descriptors sent to a stream owing its null beat without credit (%u slots back)",
              busy_caught, resets, busy_descs, probes_sent, probes_done);
    env_.note("%u function resets (%u at a random cycle, %u mid-descriptor, %u with late completions arriving, %u with a "
              "reissue waiting, %u back to back), worst buffer return %llu cycles (bound %llu)",
              resets, mode_count[0], mode_count[1], mode_count[2], mode_count[3], mode_count[4],
              static_cast<unsigned long long>(worst_return), static_cast<unsigned long long>(RESET_RETURN_BOUND));
    const CompleterStats& st = env_.completer.stats;
    env_.note("%u reads dropped to reach a waiting reissue, %u attempts repeated", forced_drops, steer_retries);
    env_.note("%llu reads dropped, %llu delayed past expiry, %llu reissues, %llu completions late, %llu either way, %u "
              "counter checks, %u sum checks, %llu null beats",
              static_cast<unsigned long long>(drops), static_cast<unsigned long long>(slows),
              static_cast<unsigned long long>(st.reissues), static_cast<unsigned long long>(st.late),
              static_cast<unsigned long long>(st.maybe), tally.checks, tally.sum_checks,
              static_cast<unsigned long long>(env_.null_beats));
  }

  CplTally tally;
  std::vector<bool> feed;
  std::vector<std::deque<Drop>> drops_due;
  // Descriptors left to send
  unsigned budget = 1000000;
  double drop_rate = 0.004;
  double slow_rate = 0.004;
  uint64_t drops = 0;
  uint64_t slows = 0;
  unsigned resets = 0;
  unsigned mode_count[5] = {};
  uint64_t worst_return = 0;
  unsigned busy_caught = 0;
  unsigned busy_descs = 0;
  unsigned probes_sent = 0;
  unsigned probes_done = 0;
  unsigned forced_drops = 0;
  unsigned steer_retries = 0;

 private:
  // Cycles before a dropped read can expire from which NP credit is withheld, so the engine has
  // spent what it had when the read expires
  static constexpr uint64_t HOLD_LEAD = 3000;
  static constexpr unsigned STEER_TRIES = 4;

  // Bring the function to a dropped read that has expired, with its reissue waiting for NP
  // credit, and return with the credit held. A dropped read due in time is used, else the
  // function's next read is dropped. An attempt whose reissue still found credit is repeated.
  bool steer_to_waiting_reissue(unsigned func) {
    for (unsigned attempt = 0; attempt < STEER_TRIES && !env_.error_limit(); ++attempt) {
      Drop drop;
      std::deque<Drop>& due = drops_due[func];
      while (!due.empty() && (due.front().due < env_.cycle + 2 * TICK + HOLD_LEAD || !live_first_issue(due.front().addr))) {
        due.pop_front();
      }
      if (!due.empty() && due.front().due < env_.cycle + 20000) {
        drop = due.front();
        due.pop_front();
      } else {
        force_drop_ = static_cast<int>(func);
        if (!run_until_quiet([this] { return force_drop_ < 0; }, 3000)) feed_function(func);
        if (!run_until_quiet([this] { return force_drop_ < 0; }, 20000)) {
          force_drop_ = -1;
          env_.note("no read of function %u to drop for a waiting reissue", func);
          return false;
        }
        drop = forced_;
      }

      // Withhold NP credit from well before the earliest expiry
      const uint64_t earliest = drop.due - 2 * TICK;
      if (earliest > env_.cycle + HOLD_LEAD) env_.run(earliest - HOLD_LEAD - env_.cycle);
      env_.controller.hold_limit = true;

      // Wait until the read has expired with no credit left, or its reissue has left
      const uint32_t timeouts = env_.counter(func, GFR_EVT_READ_TIMEOUT);
      uint32_t seen = timeouts;
      bool waiting = false;
      while (env_.cycle < drop.due + 500 && reissued_.count(drop.addr) == 0 && !env_.error_limit()) {
        seen = env_.counter(func, GFR_EVT_READ_TIMEOUT);
        if (env_.controller.window() == 0 && seen != timeouts) {
          waiting = true;
          break;
        }
        env_.run(20);
      }
      if (waiting && live_first_issue(drop.addr)) return true;
      env_.controller.hold_limit = false;
      steer_retries++;
      env_.note("function %u: read 0x%llx due by cycle %llu %s (%u NP credits left, %u timeouts counted), trying again",
                func, static_cast<unsigned long long>(drop.addr), static_cast<unsigned long long>(drop.due),
                reissued_.count(drop.addr) != 0 ? "was reissued" : "has no reissue waiting", env_.controller.window(),
                seen - timeouts);
    }
    return false;
  }

  // Whether a dropped read is still wanted and has not been reissued, since a reset in between
  // cancels it
  bool live_first_issue(uint64_t addr) {
    const gfr_ref::DescEntry* desc = env_.ref.find(addr);
    return desc != nullptr && desc->doom == gfr_ref::DOOM_NONE && reissued_.count(addr) == 0;
  }

  // Queue a descriptor on a stream of the function that takes one
  void feed_function(unsigned func) {
    for (unsigned s : streams_of(env_, func)) {
      if (!env_.ref.stream_enabled(s) || env_.ref.null_owed(s) || env_.producer.slots(s) == 0) continue;
      if (!env_.producer.pending[s].empty()) return;
      env_.queue_desc(env_.make_desc(s, 4096, static_cast<unsigned>(env_.range(0, 4095))));
      return;
    }
  }

  // Compare a reset seen busy with the model: the model holds the function in reset, the
  // enables read zero, and a descriptor sent to one of its streams now is dropped
  void check_busy(unsigned func, const std::vector<unsigned>& streams) {
    if (!env_.ref.func_in_reset(func)) env_.error("function %u reads reset busy, which the model has not started", func);
    const uint32_t ctrl = env_.reg_read(GFR_FN_CTRL(func));
    if (!(ctrl & GFR_FN_CTRL_RESET) || (ctrl & GFR_FN_CTRL_ENABLE)) {
      env_.error("FN_CTRL(%u) reads 0x%x while its reset is busy", func, ctrl);
    }
    if (streams.empty()) return;
    const unsigned stream = streams[env_.range(0, streams.size() - 1)];
    const uint32_t st_ctrl = env_.reg_read(GFR_ST_CTRL(stream));
    if (st_ctrl & GFR_ST_CTRL_ENABLE) env_.error("ST_CTRL(%u) reads 0x%x while function %u is in reset", stream, st_ctrl, func);
    if (env_.producer.slots(stream) > 0 && env_.producer.pending[stream].empty()) {
      env_.queue_desc(env_.make_desc(stream, storm_length(env_), static_cast<unsigned>(env_.range(0, 4095))));
      busy_descs++;
    }
  }

  // Wait for a condition without reporting an error when it never comes
  bool run_until_quiet(const std::function<bool()>& done, uint64_t limit) {
    for (uint64_t i = 0; i < limit; ++i) {
      if (done()) return true;
      if (env_.error_limit()) return false;
      env_.tick();
    }
    return false;
  }

  Env& env_;
  int force_drop_ = -1;
  Drop forced_;
  uint64_t func_late_mark_ = 0;
  std::set<uint64_t> reissued_;
  std::set<unsigned> credit_held_;
  std::set<unsigned> probing_;
};

// Report a null beat still owed on a stream with credit, then drain and check the totals.
// An expiry whose reissue a reset cancelled counts as a timeout without a reissue, so the
// timeouts are checked here against the reads that could expire.
bool finish_storm(Env& env, Storm& storm, uint64_t aborts_low, uint64_t aborts_high) {
  if (!env.run_until([&env] {
        for (unsigned s = 0; s < CFG.streams; ++s) {
          if (env.ref.null_owed(s) && env.consumer.available(s) > 0) return false;
        }
        return true;
      }, 5000, "null beats owed on streams with credit")) {
    return false;
  }
  if (storm.resets > 0 && storm.busy_caught == 0) {
    env.error("none of %u function resets was still busy at its first status read", storm.resets);
  }
  if (!env.drain(5000000)) return false;
  storm.check_all("after the drain");
  env.check_counters(false);
  const CompleterStats& st = env.completer.stats;
  env.note("after the drain: %llu reads dropped, %llu delayed past expiry, %llu reissues",
           static_cast<unsigned long long>(st.drops), static_cast<unsigned long long>(storm.slows),
           static_cast<unsigned long long>(st.reissues));
  const unsigned bank = GFR_CNT_GLOBAL_BANK;
  env.expect_counter(bank, GFR_EVT_READ_REISSUED, st.reissues, "read_reissued");
  env.expect_counter_range(bank, GFR_EVT_READ_TIMEOUT, st.reissues, st.drops + storm.slows, "read_timeout");
  env.expect_counter_range(bank, GFR_EVT_STREAM_ABORT, aborts_low, aborts_high, "stream_abort");
  return env.check_pools_idle();
}

// Streams that take credit returns before initialization has ended
struct EarlyCredits {
  unsigned reset_only = 0;
  unsigned init_only = 0;
  unsigned edge = 0;
  std::vector<unsigned> reset_streams;
  std::vector<unsigned> init_streams;
};

// Credits returned in the cycle in which the readies rise, which count
constexpr unsigned EDGE_CREDITS = 5;

// Cycles the probe streams are watched once their reads have all their data
constexpr uint64_t EARLY_IDLE_WAIT = 3000;

EarlyCredits pick_early_streams(const Env& env) {
  const std::vector<unsigned> first = streams_of(env, 0);
  const std::vector<unsigned> second = streams_of(env, 1 % CFG.funcs);
  const std::vector<unsigned> third = streams_of(env, 2 % CFG.funcs);
  EarlyCredits early;
  early.reset_only = first[0];
  early.init_only = first[1];
  early.edge = first[2];
  early.reset_streams = {first[0], first[3], second.front()};
  early.init_streams = {first[1], first[3], third.front()};
  return early;
}

// Apply the hardware reset with a credit return in every cycle of the reset and of
// initialization, one more in the cycle in which cpl_ready rises, and check ST_CREDITS
bool reset_with_early_credits(Env& env, const EarlyCredits& early) {
  for (unsigned s : {early.reset_only, early.init_only, early.edge}) env.consumer.window[s] = 0;
  unsigned turn = 0;
  uint64_t in_reset = 0;
  uint64_t in_init = 0;
  uint64_t edge_cycle = 0;
  bool edge_sent = false;
  unsigned edge_readies = 0;
  env.consumer.early = [&](unsigned& stream, unsigned& count) {
    if (!env.in_reset() && env.top->cpl_ready) {
      stream = early.edge;
      count = EDGE_CREDITS;
      edge_cycle = env.cycle;
      edge_sent = true;
      edge_readies = env.top->s_desc_tready + env.top->s_axil_awready + env.top->s_axil_wready + env.top->s_axil_arready;
      return true;
    }
    const std::vector<unsigned>& streams = env.in_reset() ? early.reset_streams : early.init_streams;
    stream = streams[turn++ % streams.size()];
    count = static_cast<unsigned>(env.range(1, 32));
    (env.in_reset() ? in_reset : in_init)++;
    return true;
  };
  const bool ready = env.reset_and_init();
  env.consumer.early = nullptr;
  if (!ready) return false;

  // Hold the probe streams' own returns until the probe ends
  for (unsigned s : {early.reset_only, early.init_only, early.edge}) env.consumer.hold[s] = true;
  env.note("%llu credit returns in reset, %llu during initialization, %u credits on stream %u at cycle %llu as "
           "cpl_ready rose (%u of the other four readies high)",
           static_cast<unsigned long long>(in_reset), static_cast<unsigned long long>(in_init), EDGE_CREDITS, early.edge,
           static_cast<unsigned long long>(edge_cycle), edge_readies);
  if (in_reset == 0 || in_init == 0) env.error("no credit return was driven in reset or during initialization");
  if (!edge_sent) {
    env.error("no credit return was driven in the cycle in which cpl_ready rose");
  } else if (edge_cycle != env.init_cycle) {
    env.error("credit return meant for the cycle cpl_ready rose came at cycle %llu, cpl_ready rose at %llu",
              static_cast<unsigned long long>(edge_cycle), static_cast<unsigned long long>(env.init_cycle));
  }

  // Let the consumer return every other window, then compare each stream's count
  env.run(2 * CFG.streams + 16);
  for (unsigned s = 0; s < CFG.streams; ++s) {
    const int64_t held = env.reg_read(GFR_ST_CREDITS(s)) & 0xFFFF;
    if (held != env.consumer.available(s)) {
      env.error("ST_CREDITS(%u) reads %lld after initialization, the consumer returned %lld since it ended", s,
                static_cast<long long>(held), static_cast<long long>(env.consumer.available(s)));
    }
  }
  return true;
}

// Send reads on the probe streams and check that only the credits of the edge cycle are spent,
// then return credit and let every descriptor leave
bool probe_early_credits(Env& env, const EarlyCredits& early) {
  const std::vector<unsigned> probes = {early.reset_only, early.init_only, early.edge};
  std::vector<uint64_t> addrs;
  std::vector<uint64_t> beats_before;
  for (unsigned s : probes) {
    beats_before.push_back(env.stream_beats[s]);
    for (unsigned i = 0; i < 2; ++i) {
      const gfr_ref::Descriptor desc =
          env.make_desc(s, static_cast<uint32_t>(env.range(1200, 2000)), static_cast<unsigned>(env.range(0, 4095)));
      addrs.push_back(desc.addr);
      env.queue_desc(desc);
    }
  }

  // Wait until every read has all its data; a descriptor no longer in the model has left
  auto reads_done = [&env, &addrs] {
    if (!env.producer.idle() || !env.completer.idle()) return false;
    for (uint64_t addr : addrs) {
      const gfr_ref::DescEntry* entry = env.ref.find(addr);
      if (entry == nullptr) continue;
      if (!entry->cut_done) return false;
      for (const auto& item : entry->reads) {
        if (item.second.delivered != item.second.length) return false;
      }
    }
    return true;
  };
  if (!env.run_until(reads_done, 100000, "every read of the probe streams complete")) return false;
  env.note("reads of streams %u, %u and %u complete at cycle %llu", early.reset_only, early.init_only, early.edge,
           static_cast<unsigned long long>(env.cycle));
  env.run(EARLY_IDLE_WAIT);

  // Only the edge cycle's credits may have been spent
  for (unsigned i = 0; i < probes.size(); ++i) {
    const unsigned s = probes[i];
    const uint64_t sent = env.stream_beats[s] - beats_before[i];
    const uint64_t allowed = s == early.edge ? EDGE_CREDITS : 0;
    if (sent != allowed) {
      env.error("stream %u sent %llu beats on the credits returned before initialization ended, expected %llu", s,
                static_cast<unsigned long long>(sent), static_cast<unsigned long long>(allowed));
    }
    const uint32_t held = env.reg_read(GFR_ST_CREDITS(s)) & 0xFFFF;
    if (held != 0) env.error("ST_CREDITS(%u) reads %u with no credit left to it", s, held);
  }
  env.note("%llu cycles after the reads completed: %llu, %llu and %llu beats out on streams %u, %u and %u",
           static_cast<unsigned long long>(EARLY_IDLE_WAIT),
           static_cast<unsigned long long>(env.stream_beats[early.reset_only] - beats_before[0]),
           static_cast<unsigned long long>(env.stream_beats[early.init_only] - beats_before[1]),
           static_cast<unsigned long long>(env.stream_beats[early.edge] - beats_before[2]), early.reset_only,
           early.init_only, early.edge);

  // Return a window of 64 beats and let the descriptors leave
  for (unsigned s : probes) {
    env.consumer.hold[s] = false;
    env.consumer.give(s, s == early.edge ? 64 - EDGE_CREDITS : 64);
  }
  auto left = [&env, &probes] {
    for (unsigned s : probes) {
      if (env.ref.head(s) != nullptr) return false;
    }
    return true;
  };
  if (!env.run_until(left, 100000, "every descriptor of the probe streams out")) return false;
  env.note("probe descriptors out at cycle %llu", static_cast<unsigned long long>(env.cycle));
  return true;
}

}  // namespace

bool test_func_reset_storm(Env& env) {
  Storm storm(env);
  const unsigned rounds = CFG.build == 0 ? 40 : 60;
  if (!storm.bring_up()) return false;
  env.completer.policy = [&storm](const Request& request, const gfr_ref::RequestView& view) {
    return storm.plan(request, view, true);
  };
  env.on_tick = [&env, &storm] {
    storm.tally.sample(env);
    storm.feed_tick();
  };
  storm.drop_rate = 0.012;
  storm.slow_rate = 0.015;
  env.note("traffic on %u streams through %u rounds of a function reset", CFG.streams, rounds);

  for (unsigned round = 0; round < rounds && !env.error_limit(); ++round) {
    env.run(env.range(300, 3000));
    const unsigned mode = static_cast<unsigned>(env.range(0, 3));
    unsigned func = static_cast<unsigned>(env.range(0, CFG.funcs - 1));
    if (mode == 3) func = storm.next_expiry_func(func);
    if (!storm.reset(func, mode)) break;

    // Reset it again at once now and then, while its quarantined tags still take late completions
    if (env.uniform() < 0.2 && !storm.reset(func, 4)) break;

    // Leave it disabled a while now and then
    if (env.uniform() < 0.5) env.run(env.range(0, 1500));
    storm.restart(func);
    if (round % 8 == 7) {
      char when[64];
      std::snprintf(when, sizeof when, "round %u", round + 1);
      storm.check_all(when);
      env.note("round %u of %u at cycle %llu", round + 1, rounds, static_cast<unsigned long long>(env.cycle));
    }
  }
  storm.budget = 0;
  env.on_tick = [&env, &storm] {
    storm.tally.sample(env);
    storm.finish_probes();
  };
  storm.summary();
  if (env.error_limit()) return false;
  if (storm.mode_count[1] == 0 || storm.mode_count[2] == 0 || storm.mode_count[3] == 0 || storm.mode_count[4] == 0) {
    env.error("not every reset moment was reached (%u mid-descriptor, %u with late completions, %u with a reissue "
              "waiting, %u back to back)",
              storm.mode_count[1], storm.mode_count[2], storm.mode_count[3], storm.mode_count[4]);
  }
  return finish_storm(env, storm, 0, 0);
}

bool test_abort_storm(Env& env) {
  Storm storm(env);
  const uint64_t run_cycles = CFG.build == 0 ? 200000 : 400000;
  if (!storm.bring_up()) return false;

  // Pick each stream's policy
  std::vector<unsigned> policy(CFG.streams, GFR_POLICY_REISSUE);
  for (unsigned s = 0; s < CFG.streams; ++s) {
    if (env.uniform() < 0.5) policy[s] = GFR_POLICY_ABORT;
    env.reg_write(GFR_ST_SH_POLICY(s), policy[s]);
  }
  for (unsigned f = 0; f < CFG.funcs; ++f) {
    if (!env.commit_func(f)) return false;
  }
  for (unsigned s = 0; s < CFG.streams; ++s) {
    if (env.reg_read(GFR_ST_LIVE_POLICY(s)) != policy[s]) env.error("ST_LIVE_POLICY(%u) does not read %u", s, policy[s]);
  }

  // A stream planned to abort goes through these states
  enum HaltState : unsigned { HALT_NONE, HALT_ARMED, HALT_SEEN, HALT_CLEARING, HALT_DRAINING };
  std::vector<unsigned> halt(CFG.streams, HALT_NONE);
  std::vector<unsigned> armed(CFG.streams, 0);
  std::vector<uint64_t> since(CFG.streams, 0);
  std::set<uint64_t> drop_again;
  unsigned aborts = 0;
  unsigned planned = 0;

  // Aborts per function seen as halts, and planned ones that a reset or the end of traffic left
  // unseen, which may or may not have happened
  std::vector<unsigned> seen_aborts(CFG.funcs, 0);
  std::vector<unsigned> unseen_aborts(CFG.funcs, 0);
  unsigned early_clears = 0;
  unsigned repeat_clears = 0;
  unsigned idle_clears = 0;
  unsigned holds = 0;

  // Drop the next first issue of an armed stream, and its reissue too when asked. Slow reads
  // go only to reissue streams with nothing planned, so no unplanned abort comes of them.
  storm.drop_rate = 0.0;
  env.completer.policy = [&](const Request& request, const gfr_ref::RequestView& view) {
    const unsigned stream = view.desc->desc.stream;
    if (view.desc->flushed) {
      env.error("read 0x%llx requested for a descriptor of stream %u accepted while the stream read halted",
                static_cast<unsigned long long>(request.addr), stream);
    }
    if (view.reissue && drop_again.erase(request.addr) > 0) {
      storm.tally.on_request(request);
      FaultPlan plan;
      plan.drop = true;
      return plan;
    }
    if (!view.reissue && armed[stream] > 0) {
      storm.tally.on_request(request);
      FaultPlan plan;
      plan.drop = true;
      if (armed[stream] == 2) drop_again.insert(request.addr);
      armed[stream] = 0;

      // Time the expected abort from the drop, since a stream can wait long for its next read
      since[stream] = env.cycle;
      storm.drops++;
      return plan;
    }
    const bool slow_ok = policy[stream] == GFR_POLICY_REISSUE && halt[stream] == HALT_NONE;
    return storm.plan(request, view, slow_ok);
  };
  env.on_tick = [&env, &storm] {
    storm.tally.sample(env);
    storm.feed_tick();
  };
  env.note("traffic on %u streams for %llu cycles: aborts under both policies, HALT_CLEAR at random moments, credits "
           "withheld and function resets",
           CFG.streams, static_cast<unsigned long long>(run_cycles));

  const uint64_t end = env.cycle + run_cycles;
  uint64_t next_report = env.cycle + 50000;
  while (env.cycle < end && !env.error_limit()) {
    env.run(env.range(500, 2500));

    // Follow each stream's halt
    for (unsigned s = 0; s < CFG.streams; ++s) {
      const bool halted = (env.reg_read(GFR_ST_STATUS(s)) & GFR_ST_STATUS_HALTED) != 0;
      switch (halt[s]) {
        case HALT_NONE:
          if (halted) env.error("stream %u halted with no planned expiry", s);
          break;
        case HALT_ARMED:
          if (halted) {
            // From here on a descriptor of the stream must leave flushed, with no read requested
            env.ref.set_halted(s, true);
            halt[s] = HALT_SEEN;
            since[s] = env.cycle;
            aborts++;
            seen_aborts[env.ref.stream_func(s)]++;
          }
          break;
        case HALT_SEEN:
          if (!halted) {
            env.error("stream %u no longer halted before HALT_CLEAR was written", s);
          } else if (env.uniform() < 0.35) {
            // Clear at a random moment, early ones while old reads are still in the list
            if (env.ref.head(s) != nullptr) early_clears++;
            env.ref.set_halted(s, false);
            env.reg_write(GFR_ST_CTRL(s), (env.ref.stream_enabled(s) ? GFR_ST_CTRL_ENABLE : 0) | GFR_ST_CTRL_HALT_CLEAR);
            if (env.uniform() < 0.5) storm.feed[s] = false;
            halt[s] = HALT_CLEARING;
            since[s] = env.cycle;
          }
          break;
        case HALT_CLEARING:
          // The clear waits for an empty queue, so feeding stops a round after the write at most
          storm.feed[s] = false;
          if (!halted) {
            halt[s] = HALT_DRAINING;
          } else if (env.ref.head(s) == nullptr && env.producer.pending[s].empty() && env.cycle - since[s] > 20000) {
            env.error("stream %u still halted %llu cycles after HALT_CLEAR with nothing left in it", s,
                      static_cast<unsigned long long>(env.cycle - since[s]));
            env.reg_write(GFR_ST_CTRL(s), (env.ref.stream_enabled(s) ? GFR_ST_CTRL_ENABLE : 0) | GFR_ST_CTRL_HALT_CLEAR);
            repeat_clears++;
            since[s] = env.cycle;
          }
          break;
        case HALT_DRAINING:
          // Descriptors from before the clear took effect may still leave flushed
          if (halted) env.error("stream %u halted again after its clear took effect", s);
          if (env.ref.head(s) == nullptr && env.producer.pending[s].empty()) {
            env.allow_abort(s, false);
            halt[s] = HALT_NONE;
            storm.feed[s] = true;
          }
          break;
        default:
          break;
      }
      if (halt[s] != HALT_NONE && halt[s] != HALT_ARMED && env.cycle - since[s] > 600000) {
        env.error("stream %u stuck in halt state %u for %llu cycles", s, halt[s],
                  static_cast<unsigned long long>(env.cycle - since[s]));
        since[s] = env.cycle;
      }
    }

    // Withhold credits of a few random streams for a few rounds
    for (unsigned s = 0; s < CFG.streams; ++s) {
      if (storm.probing(s)) continue;
      if (!env.consumer.hold[s] && env.uniform() < 0.03) {
        env.consumer.hold[s] = true;
        holds++;
      } else if (env.consumer.hold[s] && env.uniform() < 0.3) {
        env.consumer.hold[s] = false;
      }
    }

    const double pick = env.uniform();
    if (pick < 0.08) {
      // A function reset ends the halts of its streams
      const unsigned func = static_cast<unsigned>(env.range(0, CFG.funcs - 1));
      const std::vector<unsigned> streams = streams_of(env, func);
      const unsigned mode = static_cast<unsigned>(env.range(0, 1));
      if (!storm.reset(func, mode)) break;
      for (unsigned s : streams) {
        if (halt[s] == HALT_ARMED) unseen_aborts[func]++;
        if (halt[s] != HALT_NONE) env.allow_abort(s, false);
        armed[s] = 0;
        halt[s] = HALT_NONE;
      }
      storm.restart(func);
    } else if (pick < 0.15) {
      // HALT_CLEAR of a stream that is not halted has no effect
      const unsigned s = static_cast<unsigned>(env.range(0, CFG.streams - 1));
      if (halt[s] == HALT_NONE && armed[s] == 0) {
        env.reg_write(GFR_ST_CTRL(s), (env.ref.stream_enabled(s) ? GFR_ST_CTRL_ENABLE : 0) | GFR_ST_CTRL_HALT_CLEAR);
        idle_clears++;
      }
    } else if (pick < 0.75) {
      // Arm an expiry: one drop aborts an abort stream, a dropped reissue aborts a reissue stream
      const unsigned s = static_cast<unsigned>(env.range(0, CFG.streams - 1));
      if (halt[s] == HALT_NONE && armed[s] == 0 && !env.ref.func_in_reset(env.ref.stream_func(s))) {
        const bool twice = policy[s] == GFR_POLICY_REISSUE && env.uniform() < 0.6;
        armed[s] = twice ? 2 : 1;
        if (policy[s] == GFR_POLICY_ABORT || twice) {
          env.allow_abort(s, true);
          halt[s] = HALT_ARMED;
          since[s] = env.cycle;
          planned++;
        }
      }
    }
    if (env.cycle >= next_report) {
      next_report += 50000;
      storm.check_all("periodic check");
      env.note("cycle %llu: %u aborts seen, %u early clears, %u resets", static_cast<unsigned long long>(env.cycle), aborts,
               early_clears, storm.resets);
    }
  }

  // Let every open halt finish before the drain
  storm.budget = 0;
  for (unsigned s = 0; s < CFG.streams; ++s) {
    env.consumer.hold[s] = false;
    armed[s] = 0;
  }
  const uint64_t close_start = env.cycle;
  while (!env.error_limit() && env.cycle - close_start < 2000000) {
    bool open = false;
    env.run(2000);
    for (unsigned s = 0; s < CFG.streams; ++s) {
      if (halt[s] == HALT_NONE) continue;
      const bool halted = (env.reg_read(GFR_ST_STATUS(s)) & GFR_ST_STATUS_HALTED) != 0;
      if (halt[s] == HALT_ARMED && !halted && env.cycle - since[s] > 4 * TIMEOUT_CYCLES) {
        // The armed drop never came because the stream had no more reads
        env.note("stream %u: no expiry %llu cycles after its arm or drop, abort no longer expected", s,
                 static_cast<unsigned long long>(env.cycle - since[s]));
        env.allow_abort(s, false);
        halt[s] = HALT_NONE;
        unseen_aborts[env.ref.stream_func(s)]++;
        continue;
      }
      if (halted && (halt[s] == HALT_ARMED || halt[s] == HALT_SEEN)) {
        if (halt[s] == HALT_ARMED) {
          aborts++;
          seen_aborts[env.ref.stream_func(s)]++;
        }
        env.ref.set_halted(s, false);
        env.reg_write(GFR_ST_CTRL(s), (env.ref.stream_enabled(s) ? GFR_ST_CTRL_ENABLE : 0) | GFR_ST_CTRL_HALT_CLEAR);
        halt[s] = HALT_CLEARING;
        since[s] = env.cycle;
      } else if (halt[s] == HALT_CLEARING && !halted) {
        halt[s] = HALT_DRAINING;
      } else if (halt[s] == HALT_DRAINING && env.ref.head(s) == nullptr) {
        env.allow_abort(s, false);
        halt[s] = HALT_NONE;
      }
      open = open || halt[s] != HALT_NONE;
    }
    if (!open) break;
  }
  env.on_tick = [&env, &storm] {
    storm.tally.sample(env);
    storm.finish_probes();
  };
  storm.summary();
  env.note("%u aborts seen, %u HALT_CLEAR writes while old reads remained, %u repeated, %u to streams not halted, %u "
           "credit holds, %llu marked reads checked against their received offsets",
           aborts, early_clears, repeat_clears, idle_clears, holds, static_cast<unsigned long long>(env.ref.abort_checks()));
  if (env.error_limit()) return false;
  for (unsigned s = 0; s < CFG.streams; ++s) {
    if (halt[s] != HALT_NONE) env.error("stream %u left in halt state %u", s, halt[s]);
  }
  if (aborts < 4 || early_clears == 0) env.error("the run saw %u aborts and %u early clears", aborts, early_clears);
  const bool finished = finish_storm(env, storm, aborts, planned);

  // Tie every abort a function counted to a stream of it that the test armed
  unsigned unseen = 0;
  for (unsigned f = 0; f < CFG.funcs && !env.error_limit(); ++f) {
    const uint32_t counted = env.counter(f, GFR_EVT_STREAM_ABORT);
    unseen += unseen_aborts[f];
    if (counted < seen_aborts[f] || counted > seen_aborts[f] + unseen_aborts[f]) {
      env.error("function %u counted %u stream aborts, but %u were seen halted and %u more armed ones may have gone "
                "unseen", f, counted, seen_aborts[f], unseen_aborts[f]);
    }
  }
  env.note("stream aborts tied to armed streams: %u seen halted, %u armed and left unseen", aborts, unseen);
  return finished && env.ok();
}

// Credit returns ignored in the hardware reset and initialization, then register corners of a
// function reset under traffic: RESET and ENABLE in one write, a second RESET, enable, ST_FUNC
// and requester ID writes while the reset runs, and a new requester ID while the old tags still
// take late completions
bool test_reset_corners(Env& env) {
  const unsigned func = 1;
  const unsigned other = 2 % CFG.funcs;
  env.completer.cfg.rcb = 64;
  env.completer.cfg.delay_min = 200;
  env.completer.cfg.delay_max = 600;
  env.consumer.window.assign(TDEST_STREAMS, 64);
  const EarlyCredits early = pick_early_streams(env);
  if (!reset_with_early_credits(env, early)) return false;
  if (!env.configure(true)) return false;
  env.regs.ready_prob = 1.0;
  if (!probe_early_credits(env, early)) return false;
  if (!env.set_mrrs(func, GFR_MRRS_4096)) return false;
  const std::vector<unsigned> own = streams_of(env, func);
  const std::vector<unsigned> foreign = streams_of(env, other);
  const unsigned spare = foreign.back();

  // Hold a share of the function's completions, so some are still to come after the reset
  uint64_t held = 0;
  env.completer.policy = [&env, &held, func](const Request& request, const gfr_ref::RequestView&) {
    FaultPlan plan;
    if (request.func == func && env.uniform() < 0.4) {
      plan.delay = static_cast<int>(env.range(3000, 8000));
      held++;
    }
    return plan;
  };
  std::vector<bool> feed(CFG.streams, true);
  feed[spare] = false;
  env.on_tick = [&env, &feed] {
    for (unsigned s = 0; s < CFG.streams; ++s) {
      if (feed[s] && env.producer.pending[s].size() < 2) {
        env.queue_desc(env.make_desc(s, static_cast<uint32_t>(env.range(1, 20000)), static_cast<unsigned>(env.range(0, 4095))));
      }
    }
  };
  env.run(4000);

  // Free a stream of another function for the ST_FUNC writes
  if (!env.run_until([&env, spare] { return env.ref.head(spare) == nullptr && env.producer.pending[spare].empty(); }, 200000,
                     "drain of the spare stream")) {
    return false;
  }
  env.enable_stream(spare, false);
  env.note("stream %u of function %u drained and disabled", spare, other);

  // Wait for a beat of the function at the output, then stall the output under it. A granted
  // beat must leave before the reset frees the function, so the reset stays busy until TREADY.
  const uint32_t tags = env.reg_read(GFR_FN_TAGS_USED(func));
  env.note("function %u holds %u tags, %llu reads held so far", func, tags, static_cast<unsigned long long>(held));
  auto own_beat = [&env, &own] {
    if (!env.top->m_axis_tvalid) return false;
    return std::find(own.begin(), own.end(), static_cast<unsigned>(env.top->m_axis_tdest)) != own.end();
  };
  if (!env.run_until(own_beat, 200000, "a beat of the function at the output")) return false;
  env.consumer.ready_prob = 0.0;
  const unsigned held_stream = env.top->m_axis_tdest;
  for (unsigned s : own) {
    feed[s] = false;
    env.producer.pending[s].clear();
  }
  env.run(4);
  if (!own_beat() || env.top->m_axis_tdest != held_stream) {
    env.error("beat of stream %u left the stalled output before the reset write", held_stream);
    return false;
  }
  env.note("beat of stream %u held at the stalled output at cycle %llu", held_stream, static_cast<unsigned long long>(env.cycle));
  env.reset_write(func, GFR_FN_CTRL_ENABLE);
  const uint32_t status_start = env.reg_read(GFR_FN_STATUS(func));
  if (!(status_start & GFR_FN_STATUS_RESET_BUSY)) env.error("reset of function %u not busy after its write", func);

  // Writes while the reset runs
  env.reg_write(GFR_FN_CTRL(func), GFR_FN_CTRL_ENABLE);
  env.reg_write(GFR_ST_CTRL(own.front()), GFR_ST_CTRL_ENABLE);
  env.reg_write(GFR_FN_CTRL(func), GFR_FN_CTRL_RESET);
  env.reg_write(GFR_ST_FUNC(own.front()), other);
  env.reg_write(GFR_ST_FUNC(spare), func);
  env.reg_write(GFR_FN_REQ_ID(func), 0x0300 + func);

  // Tags still in use after the requester ID write mean it was refused
  const uint32_t tags_after = env.reg_read(GFR_FN_TAGS_USED(func));
  const uint32_t id_during = env.reg_read(GFR_FN_REQ_ID(func));
  const uint32_t irq_during = env.reg_read(GFR_FN_IRQ_STATUS(func));
  if (tags_after > 0) {
    if (id_during != env.req_id[func]) {
      env.error("FN_REQ_ID(%u) reads 0x%04x after a write with %u tags in use", func, id_during, tags_after);
    }
    if (!(irq_during & GFR_FIRQ_REQ_ID_REJECT)) env.error("requester ID write with %u tags in use not reported", tags_after);
  } else {
    env.note("function %u had no tag in use when the requester ID write was checked, so its refusal is not judged", func);
  }
  env.reg_write(GFR_FN_IRQ_STATUS(func), GFR_FIRQ_REQ_ID_REJECT);
  if (id_during != env.req_id[func]) env.req_id[func] = id_during;
  const uint32_t ctrl = env.reg_read(GFR_FN_CTRL(func));
  const uint32_t st_ctrl = env.reg_read(GFR_ST_CTRL(own.front()));
  const uint32_t status = env.reg_read(GFR_FN_STATUS(func));
  const uint32_t own_func = env.reg_read(GFR_ST_FUNC(own.front()));
  const uint32_t spare_func = env.reg_read(GFR_ST_FUNC(spare));
  if (!(status & GFR_FN_STATUS_RESET_BUSY)) env.error("reset of function %u ended before the writes under it were checked", func);
  if (!own_beat() || env.top->m_axis_tdest != held_stream) env.error("held beat of stream %u left the stalled output", held_stream);
  if (ctrl & GFR_FN_CTRL_ENABLE) env.error("FN_CTRL(%u) reads 0x%x, enabled, during its reset", func, ctrl);
  if (st_ctrl & GFR_ST_CTRL_ENABLE) env.error("ST_CTRL(%u) reads 0x%x, enabled, during the reset of its function", own.front(), st_ctrl);
  if (own_func != func) env.error("ST_FUNC(%u) moved to %u while its function %u was in reset", own.front(), own_func, func);
  if (spare_func != other) env.error("ST_FUNC(%u) moved to %u, a function in reset", spare, spare_func);
  env.note("during the reset: FN_CTRL 0x%x, ST_CTRL 0x%x, FN_STATUS 0x%x, ST_FUNC %u and %u, %u tags in use after the "
           "requester ID write",
           ctrl, st_ctrl, status, own_func, spare_func, tags_after);
  env.consumer.ready_prob = 1.0;
  if (!env.wait_reset_done(func)) return false;
  env.reg_write(GFR_FN_IRQ_STATUS(func), GFR_FIRQ_RESET_DONE);

  // A new requester ID while old completions still arrive: they must be late, not wrong-requester
  const uint64_t late_before = env.completer.stats.late;
  const unsigned new_id = 0x0400 + func;
  env.reg_write(GFR_FN_REQ_ID(func), new_id);
  const uint32_t id = env.reg_read(GFR_FN_REQ_ID(func));
  if (id != new_id) env.error("FN_REQ_ID(%u) reads 0x%04x after a write to a disabled function without tags", func, id);
  if (env.reg_read(GFR_FN_IRQ_STATUS(func)) & GFR_FIRQ_REQ_ID_REJECT) env.error("requester ID write reported as refused");
  env.req_id[func] = new_id;

  // The second RESET write was ignored, so no other reset follows
  for (unsigned i = 0; i < 20; ++i) {
    const uint32_t value = env.reg_read(GFR_FN_STATUS(func));
    if (value & GFR_FN_STATUS_RESET_BUSY) {
      env.error("function %u in reset again after its reset ended (FN_STATUS 0x%x)", func, value);
      break;
    }
    env.run(100);
  }
  const uint32_t irq = env.reg_read(GFR_FN_IRQ_STATUS(func));
  if (irq & GFR_FIRQ_RESET_DONE) env.error("RESET_DONE of function %u raised again after it was cleared", func);
  const uint32_t ctrl_after = env.reg_read(GFR_FN_CTRL(func));
  if (ctrl_after & GFR_FN_CTRL_ENABLE) env.error("FN_CTRL(%u) reads 0x%x after a reset written with ENABLE", func, ctrl_after);

  // Move the spare stream to the function and back, now that neither is in reset
  env.reg_write(GFR_ST_FUNC(spare), func);
  if (env.reg_read(GFR_ST_FUNC(spare)) != func) env.error("ST_FUNC(%u) write refused with no function in reset", spare);
  env.reg_write(GFR_ST_FUNC(spare), other);
  if (env.reg_read(GFR_ST_FUNC(spare)) != other) env.error("ST_FUNC(%u) did not move back to %u", spare, other);

  env.enable_func(func, true);
  for (unsigned s : own) env.enable_stream(s, true);
  for (unsigned s : own) feed[s] = true;
  env.run(6000);
  env.note("%llu completions of the old tags arrived late after the requester ID changed",
           static_cast<unsigned long long>(env.completer.stats.late - late_before));
  if (env.completer.stats.late == late_before) env.error("no late completion came after the requester ID change");

  for (unsigned s = 0; s < CFG.streams; ++s) feed[s] = false;
  env.enable_stream(spare, true);
  env.on_tick = nullptr;
  if (!env.drain(4000000)) return false;
  env.check_counters(true);
  return env.check_pools_idle();
}

}  // namespace tb
