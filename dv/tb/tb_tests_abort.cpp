// Stream abort, halt clear and late completion tests

#include <algorithm>
#include <cstdio>
#include <map>
#include <set>
#include <string>
#include <vector>

#include "gfr_host_mem.h"
#include "gfr_regs.h"
#include "tb_bits.h"
#include "tb_env.h"

namespace tb {

namespace {

using gfr_ref::Descriptor;

// Held completions wait until the test sends them
constexpr int HOLD_DELAY = 100000000;

// Output beat as sampled at the port
struct SeenBeat {
  uint64_t cycle = 0;
  std::vector<uint8_t> data;
  unsigned kept = 0;
  bool last = false;
  unsigned err = 0;
  unsigned user = 0;
};

// Output beats of chosen streams, sampled from the on_tick hook. A beat on the port at the
// start of a tick is taken as sent in that tick when the environment's beat count moves,
// which also confirms that nothing left unseen.
class BeatLog {
 public:
  void watch(unsigned stream) { streams_.insert(stream); }

  void sample(Env& env) {
    if (!started_) {
      started_ = true;
      count_ = env.beats_out;
    }
    if (env.beats_out != count_ + (pending_ ? 1 : 0) && !(pending_ && env.beats_out == count_)) {
      env.error("beat log lost track of the output (%llu beats counted, %llu seen)",
                static_cast<unsigned long long>(env.beats_out), static_cast<unsigned long long>(count_));
    }
    if (pending_ && env.beats_out == count_ + 1 && streams_.count(next_stream_)) beats_[next_stream_].push_back(next_);
    count_ = env.beats_out;
    pending_ = env.top->m_axis_tvalid != 0;
    if (!pending_) return;
    next_stream_ = env.top->m_axis_tdest;
    if (!streams_.count(next_stream_)) return;
    next_ = SeenBeat();
    next_.cycle = env.cycle;
    next_.data.resize(CFG.data_bytes);
    for (unsigned i = 0; i < CFG.data_bytes; ++i) {
      next_.data[i] = get_byte(env.top->m_axis_tdata, i);
      next_.kept += get_bit(env.top->m_axis_tkeep, i) ? 1 : 0;
    }
    next_.last = env.top->m_axis_tlast != 0;
    next_.err = static_cast<unsigned>(get_bits(env.top->m_axis_tuser, 0, 3));
    next_.user = static_cast<unsigned>(get_bits(env.top->m_axis_tuser, 3, 8));
  }

  // Beats of the stream, one group per descriptor
  std::vector<std::vector<SeenBeat>> descriptors(unsigned stream) const {
    std::vector<std::vector<SeenBeat>> groups(1);
    auto it = beats_.find(stream);
    if (it == beats_.end()) return {};
    for (const auto& beat : it->second) {
      groups.back().push_back(beat);
      if (beat.last) groups.emplace_back();
    }
    if (groups.back().empty()) groups.pop_back();
    return groups;
  }

 private:
  std::set<unsigned> streams_;
  std::map<unsigned, std::vector<SeenBeat>> beats_;
  bool started_ = false;
  uint64_t count_ = 0;
  bool pending_ = false;
  unsigned next_stream_ = 0;
  SeenBeat next_;
};

// What each byte of a descriptor must look like on the output
enum ByteKind : uint8_t { BYTE_DATA = 0, BYTE_ABORT = 1, BYTE_EITHER = 2 };

struct Expected {
  Descriptor desc;
  std::vector<uint8_t> kinds;

  Expected(const Descriptor& d, ByteKind kind) : desc(d), kinds(d.length, kind) {}
  void mark(uint32_t from, uint32_t to, ByteKind kind) {
    for (uint32_t k = from; k < std::min(to, desc.length); ++k) kinds[k] = kind;
  }
};

// Compare one descriptor's beats with its expected bytes; report the first bad beat and a count
void check_descriptor(Env& env, const char* what, const std::vector<SeenBeat>& beats, const Expected& expected) {
  const Descriptor& desc = expected.desc;
  const unsigned count = (desc.length + CFG.data_bytes - 1) / CFG.data_bytes;
  if (beats.size() != count) {
    env.error("%s: %zu beats for a descriptor of %u bytes, expected %u", what, beats.size(), desc.length, count);
    return;
  }
  unsigned bad = 0;
  std::string first_problem;
  for (unsigned b = 0; b < count; ++b) {
    const SeenBeat& beat = beats[b];
    const uint32_t first = b * CFG.data_bytes;
    const unsigned bytes = std::min<uint32_t>(CFG.data_bytes, desc.length - first);
    bool any_abort = false;
    bool all_data = true;
    for (unsigned i = 0; i < bytes; ++i) {
      any_abort = any_abort || expected.kinds[first + i] == BYTE_ABORT;
      all_data = all_data && expected.kinds[first + i] == BYTE_DATA;
    }
    char text[200] = "";
    if (beat.kept != bytes || beat.last != (b + 1 == count) || beat.user != desc.user) {
      std::snprintf(text, sizeof text, "beat %u: %u bytes kept, TLAST %u, user 0x%02x, expected %u, %u, 0x%02x", b,
                    beat.kept, beat.last, beat.user, bytes, b + 1 == count, desc.user);
    } else if (any_abort && beat.err != gfr_ref::ERR_ABORT) {
      std::snprintf(text, sizeof text, "beat %u: error code %u, expected abort", b, beat.err);
    } else if (all_data && beat.err != gfr_ref::ERR_NONE) {
      std::snprintf(text, sizeof text, "beat %u: error code %u on bytes that had all arrived before the abort", b,
                    beat.err);
    } else {
      for (unsigned i = 0; i < bytes; ++i) {
        const uint8_t kind = expected.kinds[first + i];
        const uint8_t want = kind == BYTE_ABORT ? 0 : gfr_ref::host_byte(desc.addr + first + i);
        if (kind != BYTE_EITHER && beat.data[i] != want) {
          std::snprintf(text, sizeof text, "beat %u byte %u: 0x%02x, expected 0x%02x (%s)", b, i, beat.data[i], want,
                        kind == BYTE_ABORT ? "abort" : "data");
          break;
        }
      }
    }
    if (text[0] != 0 && bad++ == 0) first_problem = text;
  }
  if (bad > 0) env.error("%s (0x%llx, %u bytes): %u of %u beats wrong, first %s", what,
                         static_cast<unsigned long long>(desc.addr), desc.length, bad, count, first_problem.c_str());
}

// Reset, initialize and enable every function and stream
bool start(Env& env) {
  if (!env.reset_and_init()) return false;
  return env.configure(true);
}

// Tick at the number of tags, 10 us timeouts
void short_timeouts(Env& env, unsigned quarantine_us) {
  env.reg_write(GFR_TICK_CYCLES, CFG.tags);
  env.reg_write(GFR_QUAR_TIME_US, quarantine_us);
  for (unsigned f = 0; f < CFG.funcs; ++f) {
    env.reg_write(GFR_FN_SH_TIMEOUT_US(f), 10);
    env.commit_func(f);
    const uint32_t live = env.reg_read(GFR_FN_LIVE_TIMEOUT_US(f));
    if (live != 10) env.error("FN_LIVE_TIMEOUT_US(%u) reads %u after committing 10", f, live);
  }
}

// Cycles within which a read issued now has expired, with room for the pipeline
uint64_t expiry_bound() { return 13ull * CFG.tags + 2000; }

// Commit a stream's policy and block limit through its function
bool set_stream(Env& env, unsigned stream, unsigned policy, unsigned limit) {
  env.reg_write(GFR_ST_SH_POLICY(stream), policy);
  env.reg_write(GFR_ST_SH_LIMIT(stream), limit);
  if (!env.commit_func(env.ref.stream_func(stream))) return false;
  const uint32_t live_policy = env.reg_read(GFR_ST_LIVE_POLICY(stream));
  const uint32_t live_limit = env.reg_read(GFR_ST_LIVE_LIMIT(stream));
  if (live_policy != policy || live_limit != limit) {
    env.error("stream %u live policy %u and limit %u after committing %u and %u", stream, live_policy, live_limit,
              policy, limit);
  }
  return env.ok();
}

bool halted(Env& env, unsigned stream) { return (env.reg_read(GFR_ST_STATUS(stream)) & GFR_ST_STATUS_HALTED) != 0; }

// Poll the halted bit until it reads as wanted. Earlier errors do not end the wait, so one
// run reports every later step too.
bool wait_halt_state(Env& env, unsigned stream, bool want, uint64_t limit, const char* what) {
  const uint64_t start_cycle = env.cycle;
  while (halted(env, stream) != want) {
    if (env.error_limit()) return false;
    if (env.cycle - start_cycle > limit) {
      env.error("%s on stream %u not seen within %llu cycles", what, stream, static_cast<unsigned long long>(limit));
      return false;
    }
  }
  env.note("%s on stream %u seen %llu cycles after the wait began", what, stream,
           static_cast<unsigned long long>(env.cycle - start_cycle));
  return true;
}

bool wait_halted(Env& env, unsigned stream, uint64_t limit) { return wait_halt_state(env, stream, true, limit, "halt"); }

// Status, line and counters of one function after its stream halted
void check_halt_registers(Env& env, unsigned func, uint32_t timeouts, uint32_t reissues, uint32_t aborts) {
  const uint32_t status = env.reg_read(GFR_FN_IRQ_STATUS(func));
  const uint32_t want = GFR_FIRQ_HALTED | GFR_FIRQ_TIMEOUT;
  if ((status & want) != want) env.error("FN_IRQ_STATUS(%u) reads 0x%x after the halt, expected 0x%x set", func, status, want);
  const uint32_t enable = env.reg_read(GFR_FN_IRQ_ENABLE(func));
  if (get_bit(env.top->irq_func, func) != ((status & enable) != 0)) {
    env.error("interrupt line of function %u does not follow status 0x%x and enable 0x%x", func, status, enable);
  }
  env.expect_counter(func, GFR_EVT_READ_TIMEOUT, timeouts, "read_timeout of the function");
  env.expect_counter(func, GFR_EVT_READ_REISSUED, reissues, "read_reissued of the function");
  env.expect_counter(func, GFR_EVT_STREAM_ABORT, aborts, "stream_abort of the function");
}

// Wait until every descriptor of the stream has left
bool wait_stream_empty(Env& env, unsigned stream, uint64_t limit, const char* what) {
  return env.run_until([&env, stream] { return env.ref.head(stream) == nullptr && env.producer.pending[stream].empty(); },
                       limit, what);
}

// Send the held first issues of reads and count their pieces as late
bool send_late(Env& env, unsigned func, const std::vector<uint64_t>& addrs, uint32_t pieces, uint64_t delay) {
  const uint32_t before = env.counter(func, GFR_EVT_CPL_LATE);
  for (uint64_t addr : addrs) {
    if (!env.completer.retime(addr, 1, env.cycle + delay)) {
      env.error("no held completions of read 0x%llx", static_cast<unsigned long long>(addr));
      return false;
    }
  }
  if (!env.run_until([&env] { return env.completer.idle(); }, 20000 + delay, "late completions sent")) return false;
  env.run(100);
  const uint32_t after = env.counter(func, GFR_EVT_CPL_LATE);
  if (after - before != pieces) {
    env.error("cpl_late of function %u rose by %u for %u late completions", func, after - before, pieces);
  }
  return true;
}

// Refuse a memory read for a descriptor that a halted stream must flush
void check_not_read(Env& env, const std::set<uint64_t>& flushed, const gfr_ref::RequestView& view) {
  if (view.desc != nullptr && flushed.count(view.desc->desc.addr)) {
    env.error("read at 0x%llx for descriptor 0x%llx, which the halted stream must flush",
              static_cast<unsigned long long>(view.addr), static_cast<unsigned long long>(view.desc->desc.addr));
  }
}

}  // namespace

// Policy 1: one read loses its completions and the stream halts. A second stream loses only
// the last completion of a read, which arrives first and is discarded as out of order.
bool test_abort_policy(Env& env) {
  env.completer.cfg.rcb = 64;
  env.completer.cfg.delay_min = 40;
  env.completer.cfg.delay_max = 80;
  env.consumer.window.assign(TDEST_STREAMS, 512);
  if (!start(env)) return false;
  short_timeouts(env, 1000);
  const unsigned stream = 1;
  const unsigned other = 2;
  const unsigned partial = 3;
  const unsigned func = env.ref.stream_func(stream);
  const unsigned partial_func = env.ref.stream_func(partial);

  // Six blocks hold three 512-byte reads, so the descriptors behind the first stay queued
  if (!set_stream(env, stream, GFR_POLICY_ABORT, 6)) return false;
  if (!set_stream(env, partial, GFR_POLICY_ABORT, 4)) return false;
  env.reg_write(GFR_FN_IRQ_ENABLE(func), GFR_FIRQ_HALTED | GFR_FIRQ_TIMEOUT);
  env.reg_write(GFR_FN_IRQ_ENABLE(partial_func), GFR_FIRQ_HALTED | GFR_FIRQ_TIMEOUT);
  env.allow_reissue = false;
  env.allow_abort(stream);
  env.allow_abort(partial);
  BeatLog log;
  log.watch(stream);
  log.watch(partial);
  env.on_tick = [&env, &log] { log.sample(env); };

  // Bytes 448 to 511 of the partial stream's first read never arrive
  Expected partial_desc(env.make_desc(partial, 1024, 0), BYTE_DATA);
  partial_desc.mark(0, 448, BYTE_EITHER);
  partial_desc.mark(448, 512, BYTE_ABORT);
  const uint64_t cut_short = partial_desc.desc.addr;

  // Hold back every completion of the second read of the first descriptor
  std::vector<Expected> expected;
  expected.emplace_back(env.make_desc(stream, 2048, 0), BYTE_DATA);
  expected.emplace_back(env.make_desc(stream, 1500, 0x35), BYTE_ABORT);
  expected.emplace_back(env.make_desc(stream, 700, 0x100), BYTE_ABORT);
  expected[0].mark(512, 1024, BYTE_ABORT);
  const uint64_t lost = expected[0].desc.addr + 512;
  std::set<uint64_t> flushed = {expected[1].desc.addr, expected[2].desc.addr};
  env.completer.policy = [&env, &flushed, lost, cut_short](const Request& request, const gfr_ref::RequestView& view) {
    FaultPlan plan;
    check_not_read(env, flushed, view);
    if (request.addr == lost) {
      plan.late = true;
      plan.delay = HOLD_DELAY;
    }
    if (request.addr == cut_short) plan.final_first = true;
    return plan;
  };
  for (const auto& item : expected) env.queue_desc(item.desc);
  env.queue_desc(partial_desc.desc);
  for (unsigned i = 0; i < 3; ++i) env.queue_desc(env.make_desc(other, 1200, 0x40 * i));

  // Halt, status and counters
  if (!wait_halted(env, stream, expiry_bound())) return false;
  if (!wait_halted(env, partial, expiry_bound())) return false;
  check_halt_registers(env, func, 1, 0, 1);
  check_halt_registers(env, partial_func, 1, 0, 1);
  env.expect_counter(GFR_CNT_GLOBAL_BANK, GFR_EVT_STREAM_ABORT, 2, "stream_abort");

  // Descriptors that arrive while halted leave as abort without a memory read
  expected.emplace_back(env.make_desc(stream, 1000, 0), BYTE_ABORT);
  expected.emplace_back(env.make_desc(stream, 5000, 0x7), BYTE_ABORT);
  for (size_t i = 3; i < expected.size(); ++i) {
    flushed.insert(expected[i].desc.addr);
    env.queue_desc(expected[i].desc);
  }
  if (!wait_stream_empty(env, stream, 100000, "output of the halted stream")) return false;
  if (!halted(env, stream)) env.error("stream %u no longer halted with no halt clear written", stream);

  // Late completions of the lost read
  if (!send_late(env, func, {lost}, 512 / 64, 10)) return false;
  env.on_tick = nullptr;

  // Output of every descriptor of the stream
  const auto groups = log.descriptors(stream);
  if (groups.size() != expected.size()) env.error("%zu descriptors seen on stream %u, expected %zu", groups.size(), stream, expected.size());
  for (size_t i = 0; i < std::min(groups.size(), expected.size()); ++i) {
    char what[64];
    std::snprintf(what, sizeof what, "stream %u descriptor %zu", stream, i);
    check_descriptor(env, what, groups[i], expected[i]);
  }
  const auto partial_groups = log.descriptors(partial);
  if (partial_groups.size() != 1) {
    env.error("%zu descriptors seen on stream %u, expected 1", partial_groups.size(), partial);
  } else {
    check_descriptor(env, "stream with a missing last completion", partial_groups[0], partial_desc);
  }

  // Clearing the status leaves the stream halted
  env.reg_write(GFR_FN_IRQ_STATUS(func), GFR_FIRQ_HALTED | GFR_FIRQ_TIMEOUT);
  env.run(4);
  if (env.reg_read(GFR_FN_IRQ_STATUS(func)) & (GFR_FIRQ_HALTED | GFR_FIRQ_TIMEOUT)) env.error("FN_IRQ_STATUS(%u) not cleared", func);
  if (get_bit(env.top->irq_func, func)) env.error("interrupt line of function %u still high after clearing", func);
  if (!halted(env, stream)) env.error("stream %u lost its halt when the status was cleared", stream);

  if (!env.drain(200000)) return false;
  env.expect_counter(GFR_CNT_GLOBAL_BANK, GFR_EVT_READ_TIMEOUT, 2, "read_timeout");
  env.expect_counter(GFR_CNT_GLOBAL_BANK, GFR_EVT_READ_REISSUED, 0, "read_reissued");
  env.expect_counter(GFR_CNT_GLOBAL_BANK, GFR_EVT_CPL_LATE, env.completer.stats.late, "cpl_late");
  return env.check_counters(false);
}

// Policy 0: the reissue of an expired read loses its completions too
bool test_abort_second(Env& env) {
  env.completer.cfg.rcb = 64;
  env.completer.cfg.delay_min = 40;
  env.completer.cfg.delay_max = 80;
  env.consumer.window.assign(TDEST_STREAMS, 512);
  if (!start(env)) return false;
  short_timeouts(env, 1000);
  const unsigned stream = 1;
  const unsigned func = env.ref.stream_func(stream);
  if (!set_stream(env, stream, GFR_POLICY_REISSUE, 4)) return false;
  env.reg_write(GFR_FN_IRQ_ENABLE(func), GFR_FIRQ_HALTED | GFR_FIRQ_TIMEOUT);
  env.allow_abort(stream);
  BeatLog log;
  log.watch(stream);
  env.on_tick = [&env, &log] { log.sample(env); };

  // First issue held, reissue dropped
  std::vector<Expected> expected;
  expected.emplace_back(env.make_desc(stream, 1024, 0), BYTE_DATA);
  expected.emplace_back(env.make_desc(stream, 600, 0x21), BYTE_ABORT);
  expected[0].mark(0, 512, BYTE_ABORT);
  const uint64_t lost = expected[0].desc.addr;
  std::set<uint64_t> flushed = {expected[1].desc.addr};
  unsigned reissues = 0;
  env.completer.policy = [&env, &flushed, &reissues, lost](const Request& request, const gfr_ref::RequestView& view) {
    FaultPlan plan;
    check_not_read(env, flushed, view);
    if (request.addr != lost) return plan;
    if (view.reissue) {
      reissues++;
      plan.drop = true;
    } else {
      plan.late = true;
      plan.delay = HOLD_DELAY;
    }
    return plan;
  };
  for (const auto& item : expected) env.queue_desc(item.desc);

  // Two expiries, one reissue, one abort
  if (!wait_halted(env, stream, 2 * expiry_bound())) return false;
  if (reissues != 1) env.error("read 0x%llx reissued %u times before the halt", static_cast<unsigned long long>(lost), reissues);
  check_halt_registers(env, func, 2, 1, 1);

  expected.emplace_back(env.make_desc(stream, 300, 0x3), BYTE_ABORT);
  flushed.insert(expected.back().desc.addr);
  env.queue_desc(expected.back().desc);
  if (!wait_stream_empty(env, stream, 100000, "output of the halted stream")) return false;
  if (!send_late(env, func, {lost}, 512 / 64, 10)) return false;
  env.on_tick = nullptr;

  const auto groups = log.descriptors(stream);
  if (groups.size() != expected.size()) env.error("%zu descriptors seen on stream %u, expected %zu", groups.size(), stream, expected.size());
  for (size_t i = 0; i < std::min(groups.size(), expected.size()); ++i) {
    char what[64];
    std::snprintf(what, sizeof what, "stream %u descriptor %zu", stream, i);
    check_descriptor(env, what, groups[i], expected[i]);
  }
  if (!halted(env, stream)) env.error("stream %u no longer halted with no halt clear written", stream);
  if (!env.drain(200000)) return false;
  env.expect_counter(GFR_CNT_GLOBAL_BANK, GFR_EVT_READ_TIMEOUT, 2, "read_timeout");
  env.expect_counter(GFR_CNT_GLOBAL_BANK, GFR_EVT_READ_REISSUED, 1, "read_reissued");
  env.expect_counter(GFR_CNT_GLOBAL_BANK, GFR_EVT_STREAM_ABORT, 1, "stream_abort");
  env.expect_counter(GFR_CNT_GLOBAL_BANK, GFR_EVT_CPL_LATE, env.completer.stats.late, "cpl_late");
  return env.check_counters(false);
}

// HALT_CLEAR written while old reads remain, then after they have left
bool test_halt_clear(Env& env) {
  const unsigned stream = 1;
  env.completer.cfg.rcb = 64;
  env.completer.cfg.delay_min = 40;
  env.completer.cfg.delay_max = 80;
  env.consumer.window.assign(TDEST_STREAMS, 512);
  env.consumer.window[stream] = 0;
  if (!start(env)) return false;
  short_timeouts(env, 1000);
  const unsigned func = env.ref.stream_func(stream);
  if (!set_stream(env, stream, GFR_POLICY_ABORT, 4)) return false;
  env.allow_reissue = false;
  env.consumer.hold[stream] = true;
  BeatLog log;
  log.watch(stream);
  env.on_tick = [&env, &log] { log.sample(env); };

  std::set<uint64_t> lost;
  std::set<uint64_t> flushed;
  std::set<uint64_t> requested;
  env.completer.policy = [&](const Request& request, const gfr_ref::RequestView& view) {
    FaultPlan plan;
    check_not_read(env, flushed, view);
    if (view.desc != nullptr) requested.insert(view.desc->desc.addr);
    if (lost.count(request.addr)) {
      plan.late = true;
      plan.delay = HOLD_DELAY;
    }
    return plan;
  };
  std::vector<Expected> expected;
  auto queue = [&](uint32_t length, unsigned offset, ByteKind kind) {
    expected.emplace_back(env.make_desc(stream, length, offset), kind);
    if (kind == BYTE_ABORT) flushed.insert(expected.back().desc.addr);
    env.queue_desc(expected.back().desc);
    return expected.back().desc.addr;
  };

  // Halt with no consumer credit, so the old reads stay in the stream's list
  env.allow_abort(stream);
  expected.emplace_back(env.make_desc(stream, 1024, 0), BYTE_DATA);
  expected.back().mark(512, 1024, BYTE_ABORT);
  lost.insert(expected.back().desc.addr + 512);
  env.queue_desc(expected.back().desc);
  queue(700, 0x44, BYTE_ABORT);
  if (!wait_halted(env, stream, expiry_bound())) return false;

  // An early clear is remembered while the old reads wait for credit
  env.reg_write(GFR_ST_CTRL(stream), GFR_ST_CTRL_ENABLE | GFR_ST_CTRL_HALT_CLEAR);
  for (unsigned i = 0; i < 20; ++i) {
    env.run(100);
    if (!halted(env, stream)) {
      env.error("HALT_CLEAR took effect with reads from before the abort still on stream %u", stream);
      break;
    }
  }
  if (!(env.reg_read(GFR_ST_CTRL(stream)) & GFR_ST_CTRL_ENABLE)) env.error("ST_CTRL(%u) lost its enable", stream);
  queue(900, 0x10, BYTE_ABORT);
  env.run(200);
  env.note("early clear written on stream %u, returning credit", stream);

  // Credit lets the old reads leave, then the clear acts
  env.consumer.hold[stream] = false;
  env.consumer.give(stream, 64);
  if (!wait_stream_empty(env, stream, 100000, "output of the old descriptors")) return false;
  if (!wait_halt_state(env, stream, false, 2000, "effect of the early HALT_CLEAR")) return false;
  env.allow_abort(stream, false);

  // New descriptors are read from memory again
  const uint64_t fresh_a = queue(1500, 0x5, BYTE_DATA);
  const uint64_t fresh_b = queue(4096, 0, BYTE_DATA);
  if (!wait_stream_empty(env, stream, 100000, "output after the first clear")) return false;
  if (!requested.count(fresh_a) || !requested.count(fresh_b)) env.error("descriptors after the clear were not read from memory");

  // Second halt, cleared only once the old reads have left. The descriptor starts at 0x80,
  // so its reads hold bytes 0 to 383, 384 to 895 (lost) and 896 to 1023.
  env.allow_abort(stream);
  expected.emplace_back(env.make_desc(stream, 1024, 0x80), BYTE_DATA);
  expected.back().mark(384, 896, BYTE_ABORT);
  lost.insert(expected.back().desc.addr + 384);
  env.queue_desc(expected.back().desc);
  if (!wait_halted(env, stream, expiry_bound())) return false;
  if (!wait_stream_empty(env, stream, 100000, "output of the second halt")) return false;
  queue(333, 0x9, BYTE_ABORT);
  if (!wait_stream_empty(env, stream, 100000, "output of a descriptor sent while halted")) return false;
  env.run(200);
  if (!halted(env, stream)) env.error("stream %u lost its halt with no clear written", stream);
  env.reg_write(GFR_ST_CTRL(stream), GFR_ST_CTRL_ENABLE | GFR_ST_CTRL_HALT_CLEAR);
  if (!wait_halt_state(env, stream, false, 500, "effect of a HALT_CLEAR with no old reads left")) return false;
  env.allow_abort(stream, false);

  // Normal traffic resumes, then the held completions arrive late
  for (unsigned i = 0; i < 6; ++i) queue(static_cast<uint32_t>(env.range(1, 3000)), static_cast<unsigned>(env.range(0, 4095)), BYTE_DATA);
  if (!wait_stream_empty(env, stream, 200000, "output after the second clear")) return false;
  if (!send_late(env, func, std::vector<uint64_t>(lost.begin(), lost.end()), 2 * 512 / 64, 10)) return false;
  env.on_tick = nullptr;

  const auto groups = log.descriptors(stream);
  if (groups.size() != expected.size()) env.error("%zu descriptors seen on stream %u, expected %zu", groups.size(), stream, expected.size());
  for (size_t i = 0; i < std::min(groups.size(), expected.size()); ++i) {
    char what[64];
    std::snprintf(what, sizeof what, "stream %u descriptor %zu", stream, i);
    check_descriptor(env, what, groups[i], expected[i]);
  }
  if (!env.drain(200000)) return false;
  env.expect_counter(GFR_CNT_GLOBAL_BANK, GFR_EVT_STREAM_ABORT, 2, "stream_abort");
  env.expect_counter(GFR_CNT_GLOBAL_BANK, GFR_EVT_READ_TIMEOUT, lost.size(), "read_timeout");
  env.expect_counter(GFR_CNT_GLOBAL_BANK, GFR_EVT_CPL_LATE, env.completer.stats.late, "cpl_late");
  return env.check_counters(false);
}

// A halted stream with no credit and four 1 MiB descriptors leaves the others their rate
bool test_abort_flush_slots(Env& env) {
  const unsigned halted_stream = 0;
  env.completer.cfg.rcb = 128;
  env.completer.cfg.delay_min = 100;
  env.completer.cfg.delay_max = 200;
  env.controller.ready_prob = 1.0;
  env.controller.initial_limit = NP_WINDOW;
  env.controller.credit_at_forward = true;
  env.consumer.window.assign(TDEST_STREAMS, 2048);
  env.consumer.window[halted_stream] = 0;
  if (!start(env)) return false;
  short_timeouts(env, 1000);
  if (!set_stream(env, halted_stream, GFR_POLICY_ABORT, 8)) return false;
  env.consumer.hold[halted_stream] = true;
  env.allow_abort(halted_stream);

  // Every other stream gets a 512-byte descriptor at a fixed period, half the output in all
  const uint32_t length = 512;
  const unsigned others = CFG.streams - 1;
  const uint64_t period = 2ull * others * (length / CFG.data_bytes);
  env.on_tick = [&env, period, length] {
    const uint64_t phase = env.cycle % period;
    for (unsigned s = 1; s < CFG.streams; ++s) {
      if (phase == (s * period) / CFG.streams) env.queue_desc(env.make_desc(s, length, 0));
    }
  };
  std::set<uint64_t> flushed;
  uint64_t lost = 0;
  env.completer.policy = [&](const Request& request, const gfr_ref::RequestView& view) {
    FaultPlan plan;
    check_not_read(env, flushed, view);
    if (request.addr == lost) plan.drop = true;
    return plan;
  };
  auto window_beats = [&env](uint64_t cycles) {
    const std::vector<uint64_t> before = env.stream_beats;
    env.run(cycles);
    std::vector<uint64_t> beats(CFG.streams);
    for (unsigned s = 0; s < CFG.streams; ++s) beats[s] = env.stream_beats[s] - before[s];
    return beats;
  };
  const uint64_t window = 40000;
  env.run(5000);
  const std::vector<uint64_t> before = window_beats(window);

  // Halt the stream, then queue four 1 MiB descriptors on it
  const Descriptor first = env.make_desc(halted_stream, 1024, 0);
  lost = first.addr + 512;
  env.queue_desc(first);
  if (!wait_halted(env, halted_stream, expiry_bound())) return false;
  for (unsigned i = 0; i < 4; ++i) {
    const Descriptor big = env.make_desc(halted_stream, DESC_LEN_MAX, 0);
    flushed.insert(big.addr);
    env.queue_desc(big);
  }
  env.run(3000);
  const std::vector<uint64_t> after = window_beats(window);

  // Each other stream within 5 % of its rate before
  double worst = 2.0;
  unsigned worst_stream = 0;
  for (unsigned s = 1; s < CFG.streams; ++s) {
    const double ratio = before[s] == 0 ? 0.0 : static_cast<double>(after[s]) / before[s];
    if (ratio < worst) {
      worst = ratio;
      worst_stream = s;
    }
    if (ratio < 0.95) {
      env.error("stream %u sent %llu beats in the window after the halt against %llu before", s,
                static_cast<unsigned long long>(after[s]), static_cast<unsigned long long>(before[s]));
    }
  }
  std::printf("[%s] figure: worst other stream %u at %.4f of its rate before the halt (target at least 0.95)\n",
              env.name.c_str(), worst_stream, worst);
  if (after[halted_stream] != 0) env.error("halted stream sent %llu beats with no credit", static_cast<unsigned long long>(after[halted_stream]));

  // Credit lets the four descriptors leave as abort in full
  env.on_tick = nullptr;
  const uint64_t flushed_beats = 4ull * DESC_LEN_MAX / CFG.data_bytes;
  const uint64_t start_beats = env.stream_beats[halted_stream];
  env.consumer.hold[halted_stream] = false;
  for (unsigned i = 0; i < 200; ++i) env.consumer.give(halted_stream, 255);
  if (!wait_stream_empty(env, halted_stream, 4 * flushed_beats + 100000, "flush of the four descriptors")) return false;
  const uint64_t sent = env.stream_beats[halted_stream] - start_beats;
  const uint64_t first_beats = (first.length + CFG.data_bytes - 1) / CFG.data_bytes;
  env.note("halted stream sent %llu beats once credit came", static_cast<unsigned long long>(sent));
  if (sent != flushed_beats + first_beats) {
    env.error("halted stream sent %llu beats, expected %llu", static_cast<unsigned long long>(sent),
              static_cast<unsigned long long>(flushed_beats + first_beats));
  }
  if (!env.drain(2000000)) return false;
  env.expect_counter(GFR_CNT_GLOBAL_BANK, GFR_EVT_STREAM_ABORT, 1, "stream_abort");
  return env.check_counters(false);
}

// Late completions for an old tag while its reissue is in flight
bool test_abort_late_reissue(Env& env) {
  env.completer.cfg.rcb = 64;
  env.completer.cfg.delay_min = 40;
  env.completer.cfg.delay_max = 80;
  env.consumer.window.assign(TDEST_STREAMS, 512);
  if (!start(env)) return false;
  short_timeouts(env, 1000);
  const unsigned clean_stream = 0;
  const unsigned abort_stream = 1;
  const unsigned clean_func = env.ref.stream_func(clean_stream);
  const unsigned abort_func = env.ref.stream_func(abort_stream);
  if (!set_stream(env, abort_stream, GFR_POLICY_REISSUE, 4)) return false;
  env.allow_abort(abort_stream);
  BeatLog log;
  log.watch(abort_stream);
  env.on_tick = [&env, &log] { log.sample(env); };

  // The old completions of both reads arrive interleaved with their reissues. The reissue on
  // the abort stream is dropped, so only a discarded old completion stands between it and a
  // halt.
  const Descriptor clean = env.make_desc(clean_stream, 1024, 0x20);
  Expected aborted(env.make_desc(abort_stream, 1024, 0), BYTE_DATA);
  aborted.mark(0, 512, BYTE_ABORT);
  const uint64_t clean_lost = clean.addr;
  const uint64_t abort_lost = aborted.desc.addr;
  env.completer.policy = [&](const Request& request, const gfr_ref::RequestView& view) {
    FaultPlan plan;
    if (request.addr != clean_lost && request.addr != abort_lost) return plan;
    if (!view.reissue) {
      plan.late = true;
      plan.delay = HOLD_DELAY;
      return plan;
    }
    plan.delay = 150;
    if (!env.completer.retime(request.addr, view.read->issues - 1, env.cycle + 150)) {
      env.error("no held completions for read 0x%llx", static_cast<unsigned long long>(request.addr));
    }
    if (request.addr == abort_lost) plan.drop = true;
    return plan;
  };
  const uint32_t clean_late = env.counter(clean_func, GFR_EVT_CPL_LATE);
  const uint32_t abort_late = env.counter(abort_func, GFR_EVT_CPL_LATE);
  env.queue_desc(clean);
  env.queue_desc(aborted.desc);

  // The clean stream finishes on its reissue, the other halts
  if (!wait_halted(env, abort_stream, 2 * expiry_bound())) return false;
  if (!wait_stream_empty(env, clean_stream, 100000, "output of the reissued read")) return false;
  if (!wait_stream_empty(env, abort_stream, 100000, "output of the halted stream")) return false;
  if (halted(env, clean_stream)) env.error("stream %u halted after a late completion", clean_stream);
  const uint32_t clean_pieces = (512 - 0x20) / 64 + 1;
  const uint32_t abort_pieces = 512 / 64;
  env.expect_counter(clean_func, GFR_EVT_CPL_LATE, clean_late + clean_pieces, "cpl_late of the reissuing function");
  env.expect_counter(abort_func, GFR_EVT_CPL_LATE, abort_late + abort_pieces, "cpl_late of the halting function");
  env.expect_counter(abort_func, GFR_EVT_STREAM_ABORT, 1, "stream_abort of the halting function");
  env.expect_counter(abort_func, GFR_EVT_READ_TIMEOUT, 2, "read_timeout of the halting function");
  env.expect_counter(clean_func, GFR_EVT_READ_TIMEOUT, 1, "read_timeout of the reissuing function");
  env.expect_counter(clean_func, GFR_EVT_STREAM_ABORT, 0, "stream_abort of the reissuing function");
  env.on_tick = nullptr;
  const auto groups = log.descriptors(abort_stream);
  if (groups.size() != 1) {
    env.error("%zu descriptors seen on stream %u, expected 1", groups.size(), abort_stream);
  } else {
    check_descriptor(env, "halted stream", groups[0], aborted);
  }
  if (!env.drain(100000) || !env.check_counters(false)) return false;

  // A late completion while the reissue waits for NP credit
  env.note("second case: one NP credit, the reissue waits for the old read's credit");
  env.controller.initial_limit = 1;
  env.completer.policy = nullptr;
  if (!start(env)) return false;
  short_timeouts(env, 1000);
  const Descriptor waiting = env.make_desc(clean_stream, 512, 0);
  env.completer.policy = [&env, &waiting](const Request& request, const gfr_ref::RequestView& view) {
    FaultPlan plan;
    if (request.addr == waiting.addr && !view.reissue) {
      plan.late = true;
      plan.delay = HOLD_DELAY;
    }
    return plan;
  };
  env.queue_desc(waiting);
  if (!env.poll_reg(GFR_CNT(GFR_CNT_GLOBAL_BANK, GFR_EVT_READ_TIMEOUT), [](uint32_t value) { return value == 1; },
                    expiry_bound(), "expiry of the read")) {
    return false;
  }
  env.run(200);
  if (env.completer.stats.reissues != 0) env.error("reissue sent with no NP credit left");
  if (!send_late(env, clean_func, {waiting.addr}, 512 / 64, 10)) return false;
  if (!env.drain(100000)) return false;
  if (env.completer.stats.reissues != 1) env.error("%llu reissues, expected 1", static_cast<unsigned long long>(env.completer.stats.reissues));
  return env.check_counters(true);
}


// A copy of a completion for a read that an abort has quarantined is discarded as late. Its lower
// address does not fit the read, so it leaves the tag's count of 128 bytes alone, and the read's
// two completions are late too and free the tag.
bool test_abort_late_copy(Env& env) {
  env.completer.cfg.rcb = 64;
  env.completer.cfg.delay_min = 40;
  env.completer.cfg.delay_max = 80;
  env.consumer.window.assign(TDEST_STREAMS, 512);
  if (!start(env)) return false;
  short_timeouts(env, 1000);
  const unsigned stream = 1;
  const unsigned func = env.ref.stream_func(stream);
  if (!set_stream(env, stream, GFR_POLICY_ABORT, 4)) return false;
  env.allow_reissue = false;
  env.allow_abort(stream);

  // Hold both completions of the read, behind a copy of the first at a wrong lower address
  const Descriptor read = env.make_desc(stream, 128, 0);
  unsigned tag = 0;
  bool issued = false;
  env.completer.policy = [&](const Request& request, const gfr_ref::RequestView&) {
    FaultPlan plan;
    if (request.addr != read.addr) return plan;
    plan.late = true;
    plan.delay = HOLD_DELAY;
    plan.bogus = BOGUS_LOWER_ADDR;
    plan.bogus_piece = 0;
    tag = request.tag;
    issued = true;
    return plan;
  };
  env.queue_desc(read);

  // The read expires, the stream halts and the read leaves marked abort
  if (!wait_halted(env, stream, expiry_bound())) return false;
  check_halt_registers(env, func, 1, 0, 1);
  if (!wait_stream_empty(env, stream, 100000, "output of the halted stream")) return false;
  if (!issued) {
    env.error("read 0x%llx was never requested", static_cast<unsigned long long>(read.addr));
    return false;
  }
  env.note("read 0x%llx on tag %u ended by the abort, sending its copy and completions", static_cast<unsigned long long>(read.addr),
           tag);

  // Send the copy and both completions
  const uint32_t late_before = env.counter(func, GFR_EVT_CPL_LATE);
  const uint32_t unexpected_before = env.counter(GFR_CNT_GLOBAL_BANK, GFR_EVT_CPL_UNEXPECTED);
  const uint32_t missized_before = env.counter(GFR_CNT_GLOBAL_BANK, GFR_EVT_CPL_MISSIZED);
  if (!env.completer.retime(read.addr, 1, env.cycle + 10)) {
    env.error("no held completions of read 0x%llx", static_cast<unsigned long long>(read.addr));
    return false;
  }
  if (!env.run_until([&env] { return env.completer.idle(); }, 20000, "held completions sent")) return false;
  env.run(100);
  env.expect_counter(func, GFR_EVT_CPL_LATE, late_before + 3, "cpl_late of the copy and both completions");
  env.expect_counter(GFR_CNT_GLOBAL_BANK, GFR_EVT_CPL_UNEXPECTED, unexpected_before, "cpl_unexpected");
  env.expect_counter(GFR_CNT_GLOBAL_BANK, GFR_EVT_CPL_MISSIZED, missized_before, "cpl_missized");

  // Nothing is captured, because late completions never are
  const uint32_t info = env.reg_read(GFR_CPL_CAP_INFO);
  if (info & GFR_CAP_VALID) env.error("CPL_CAP_INFO 0x%08x after late completions only, expected no capture", info);

  // Probe the tag long before its quarantine deadline, so only the count can have freed it
  env.note("probing tag %u with one more completion", tag);
  env.completer.inject_unexpected(env, tag, env.cycle + 10);
  if (!env.run_until([&env] { return env.completer.idle(); }, 20000, "probe sent")) return false;
  env.run(100);
  env.expect_counter(func, GFR_EVT_CPL_LATE, late_before + 3, "cpl_late after the probe");
  env.expect_counter(GFR_CNT_GLOBAL_BANK, GFR_EVT_CPL_UNEXPECTED, unexpected_before + 1, "cpl_unexpected of the probe");
  const uint32_t probe_info = env.reg_read(GFR_CPL_CAP_INFO);
  if (!(probe_info & GFR_CAP_VALID) || GFR_CAP_CAUSE(probe_info) != 1) {
    env.error("CPL_CAP_INFO 0x%08x after the probe, expected valid with cause 1", probe_info);
  }
  const uint64_t header = completion_header(env.completer.last_bogus);
  for (unsigned i = 0; i < 2; ++i) {
    const uint32_t want = static_cast<uint32_t>(header >> (32 * i));
    const uint32_t value = env.reg_read(GFR_CPL_CAP_DATA(i));
    if (value != want) env.error("CPL_CAP_DATA(%u) 0x%08x, expected 0x%08x", i, value, want);
  }

  // Run a read of the same function on another stream to the end
  unsigned other = stream == 0 ? 1 : 0;
  for (unsigned s = 0; s < CFG.streams; ++s) {
    if (s != stream && env.ref.stream_func(s) == func) {
      other = s;
      break;
    }
  }
  env.note("sending a new read on stream %u", other);
  const uint32_t done_before = env.counter(GFR_CNT_GLOBAL_BANK, GFR_EVT_DESC_DONE);
  env.queue_desc(env.make_desc(other, 128, 0));
  if (!env.drain(100000)) return false;
  env.expect_counter(GFR_CNT_GLOBAL_BANK, GFR_EVT_DESC_DONE, done_before + 1, "desc_done of the new read");
  return env.check_counters(false);
}

}  // namespace tb
