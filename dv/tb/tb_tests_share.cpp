// Output share and poison-abort tests

#include <algorithm>
#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <set>
#include <string>
#include <vector>

#include "gfr_regs.h"
#include "tb_bits.h"
#include "tb_env.h"

namespace tb {

namespace {

bool start(Env& env) {
  if (!env.reset_and_init()) return false;
  return env.configure(true);
}

//
// Output shares
//

constexpr unsigned SHARE_FUNCS = 4;
constexpr unsigned QUANTUM_BEATS = 4;
constexpr unsigned READS_PER_STREAM = 4;
constexpr uint64_t WARMUP_BEATS = 3000;
constexpr uint64_t WINDOW_BEATS = 8000;

// Streams that carry traffic: two of each function except the last, which has one
std::vector<unsigned> share_streams() {
  std::vector<unsigned> streams;
  for (unsigned f = 0; f < SHARE_FUNCS; ++f) {
    streams.push_back(f);
    if (f + 1 < SHARE_FUNCS) streams.push_back(f + CFG.funcs);
  }
  return streams;
}

struct ShareTraffic {
  std::vector<unsigned> streams;
  std::vector<bool> feed;
  uint32_t length = 0;
};

// Keep two descriptors waiting for every fed stream
void feed_tick(Env& env, ShareTraffic& traffic) {
  for (unsigned s : traffic.streams) {
    if (traffic.feed[s] && env.producer.pending[s].size() < 2) env.queue_desc(env.make_desc(s, traffic.length, 0));
  }
}

// Whether the stream's next output beat has all its bytes in the buffer
bool head_received(Env& env, unsigned stream) {
  gfr_ref::DescEntry* entry = env.ref.head(stream);
  if (entry == nullptr) return false;
  const uint32_t first = entry->next_beat * CFG.data_bytes;
  const uint32_t last = std::min<uint32_t>(first + CFG.data_bytes, entry->desc.length) - 1;
  for (uint32_t offset : {first, last}) {
    const uint64_t addr = entry->desc.addr + offset;
    auto it = entry->reads.upper_bound(addr);
    if (it == entry->reads.begin()) return false;
    --it;
    if (addr - it->second.addr >= it->second.length || !it->second.has_outcome) return false;
  }
  return true;
}

// Quantum sum of each function over the streams that stay ready
std::vector<uint64_t> function_quanta(const Env& env, const std::vector<unsigned>& ready,
                                      const std::vector<unsigned>& weights) {
  std::vector<uint64_t> quanta(CFG.funcs, 0);
  for (unsigned s : ready) {
    const unsigned func = env.ref.stream_func(s);
    quanta[func] += QUANTUM_BEATS * weights[func];
  }
  return quanta;
}

bool set_weights(Env& env, const std::vector<unsigned>& weights) {
  for (unsigned f = 0; f < SHARE_FUNCS; ++f) env.reg_write(GFR_FN_SH_WEIGHT(f), weights[f]);
  for (unsigned f = 0; f < SHARE_FUNCS; ++f) {
    if (!env.commit_func(f)) return false;
    const uint32_t live = env.reg_read(GFR_FN_LIVE_WEIGHT(f));
    if (live != weights[f]) env.error("FN_LIVE_WEIGHT(%u) reads %u after committing %u", f, live, weights[f]);
  }
  env.note("weights %u, %u, %u and %u committed at cycle %llu", weights[0], weights[1], weights[2], weights[3],
           static_cast<unsigned long long>(env.cycle));
  return !env.error_limit();
}

// Measure a window of output beats and compare every function's share with its quanta
bool check_window(Env& env, const char* what, const std::vector<unsigned>& ready, const std::vector<unsigned>& weights) {
  const std::vector<uint64_t> before(env.stream_beats.begin(), env.stream_beats.end());
  const uint64_t first_beat = env.beats_out;
  const uint64_t first_cycle = env.cycle;
  std::vector<uint64_t> waiting(CFG.streams, 0);
  std::vector<int64_t> least_credit(CFG.streams, 1 << 20);
  auto done = [&env, &ready, &waiting, &least_credit, first_beat] {
    for (unsigned s : ready) {
      waiting[s] += head_received(env, s) ? 0 : 1;
      least_credit[s] = std::min(least_credit[s], env.consumer.available(s));
    }
    return env.beats_out >= first_beat + WINDOW_BEATS;
  };
  if (!env.run_until(done, 40 * WINDOW_BEATS, "end of the share window")) return false;
  for (unsigned s : ready) {
    env.note("%s: stream %u sent %llu beats, waited for data %llu cycles, least credit %lld", what, s,
             static_cast<unsigned long long>(env.stream_beats[s] - before[s]), static_cast<unsigned long long>(waiting[s]),
             static_cast<long long>(least_credit[s]));
  }

  // Check that every stream kept data and credit, or the ready set changed
  for (unsigned s : ready) {
    if (waiting[s] != 0 || least_credit[s] <= 0) {
      env.error("%s: stream %u was short of data or credit, so the window does not measure the arbiter", what, s);
    }
  }
  std::vector<uint64_t> beats(CFG.funcs, 0);
  std::vector<uint64_t> stream_beats(CFG.streams, 0);
  for (unsigned s = 0; s < CFG.streams; ++s) {
    stream_beats[s] = env.stream_beats[s] - before[s];
    beats[env.ref.stream_func(s)] += stream_beats[s];
  }
  const uint64_t cycles = env.cycle - first_cycle;
  env.note("%s: %llu beats in %llu cycles (%.3f a cycle)", what, static_cast<unsigned long long>(WINDOW_BEATS),
           static_cast<unsigned long long>(cycles), static_cast<double>(WINDOW_BEATS) / static_cast<double>(cycles));

  // Check that streams outside the ready set sent nothing
  const std::set<unsigned> ready_set(ready.begin(), ready.end());
  for (unsigned s = 0; s < CFG.streams; ++s) {
    if (!ready_set.count(s) && stream_beats[s] != 0) {
      env.error("%s: stream %u sent %llu beats with no data or no credit", what, s,
                static_cast<unsigned long long>(stream_beats[s]));
    }
  }

  // Compare each function with its quanta, within twice its quanta
  const std::vector<uint64_t> quanta = function_quanta(env, ready, weights);
  uint64_t round = 0;
  for (uint64_t q : quanta) round += q;
  for (unsigned f = 0; f < CFG.funcs; ++f) {
    if (quanta[f] == 0) {
      if (beats[f] != 0) env.error("%s: function %u with no ready stream sent %llu beats", what, f,
                                   static_cast<unsigned long long>(beats[f]));
      continue;
    }
    const double expected = static_cast<double>(WINDOW_BEATS) * static_cast<double>(quanta[f]) / static_cast<double>(round);
    const double deviation = static_cast<double>(beats[f]) - expected;
    const double allowed = 2.0 * static_cast<double>(quanta[f]);
    env.note("%s: function %u weight %u, quanta %llu of %llu: %llu beats, share %.4f, expected %.4f, off by %+.1f beats, "
             "allowed below %.0f",
             what, f, weights[f], static_cast<unsigned long long>(quanta[f]), static_cast<unsigned long long>(round),
             static_cast<unsigned long long>(beats[f]), static_cast<double>(beats[f]) / WINDOW_BEATS,
             static_cast<double>(quanta[f]) / static_cast<double>(round), deviation, allowed);
    if (std::fabs(deviation) >= allowed) {
      env.error("%s: function %u sent %llu beats, expected %.1f within %.0f", what, f,
                static_cast<unsigned long long>(beats[f]), expected, allowed);
    }
  }
  return !env.error_limit();
}

// Beats of one round of the ready streams
uint64_t round_beats(const Env& env, const std::vector<unsigned>& ready, const std::vector<unsigned>& weights) {
  uint64_t round = 0;
  for (uint64_t q : function_quanta(env, ready, weights)) round += q;
  return round;
}

bool run_beats(Env& env, uint64_t beats, const char* what) {
  const uint64_t target = env.beats_out + beats;
  return env.run_until([&env, target] { return env.beats_out >= target; }, 40 * beats + 1000, what);
}

//
// Poison and abort
//

constexpr uint32_t PIECE_BYTES = 64;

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

bool halted(Env& env, unsigned stream) { return (env.reg_read(GFR_ST_STATUS(stream)) & GFR_ST_STATUS_HALTED) != 0; }

// Counters of one function that poison and abort move
struct AbortCounters {
  uint32_t poisoned = 0;
  uint32_t timeouts = 0;
  uint32_t reissues = 0;
  uint32_t aborts = 0;
  uint32_t late = 0;

  void read(Env& env, unsigned func) {
    poisoned = env.counter(func, GFR_EVT_CPL_POISONED);
    timeouts = env.counter(func, GFR_EVT_READ_TIMEOUT);
    reissues = env.counter(func, GFR_EVT_READ_REISSUED);
    aborts = env.counter(func, GFR_EVT_STREAM_ABORT);
    late = env.counter(func, GFR_EVT_CPL_LATE);
  }
};

// Error codes of one stream's output beats, sampled from the on_tick hook. A beat on the port at the
// start of a tick was taken in that tick when the environment's beat count moves.
struct CodeLog {
  unsigned stream = 0;
  uint64_t count = 0;
  bool pending = false;
  unsigned code = 0;
  std::string codes;

  void sample(Env& env) {
    if (pending && env.beats_out != count) codes += static_cast<char>('0' + code);
    count = env.beats_out;
    pending = env.top->m_axis_tvalid && env.top->m_axis_tdest == stream;
    code = static_cast<unsigned>(get_bits(env.top->m_axis_tuser, 0, 3));
  }
};

void expect_delta(Env& env, const char* what, uint32_t before, uint32_t after, uint32_t delta) {
  if (after - before != delta) env.error("%s rose by %u, expected %u", what, after - before, delta);
}

// One read gets a poisoned completion, the rest of it never comes, and its stream aborts. With
// the reissue policy the reissue is poisoned and cut short the same way and expires again.
bool poison_abort_case(Env& env, unsigned stream, unsigned policy) {
  const unsigned func = env.ref.stream_func(stream);
  const bool reissue = policy == GFR_POLICY_REISSUE;
  const unsigned poison_piece = 2;
  const unsigned received_pieces = 5;
  const unsigned first_issue_pieces = reissue ? 2 : received_pieces;
  env.note("stream %u of function %u, %s policy", stream, func, reissue ? "reissue" : "abort");

  // Set the policy and interrupts
  env.reg_write(GFR_ST_SH_POLICY(stream), policy);
  if (!env.commit_func(func)) return false;
  const uint32_t live_policy = env.reg_read(GFR_ST_LIVE_POLICY(stream));
  if (live_policy != policy) env.error("ST_LIVE_POLICY(%u) reads %u after committing %u", stream, live_policy, policy);
  const uint32_t irq_bits = GFR_FIRQ_POISON | GFR_FIRQ_TIMEOUT | GFR_FIRQ_HALTED;
  env.reg_write(GFR_FN_IRQ_ENABLE(func), irq_bits);
  env.reg_write(GFR_FN_IRQ_STATUS(func), 0xFFFFFFFF);
  AbortCounters before;
  before.read(env, func);
  const uint32_t total_aborts = env.counter(GFR_CNT_GLOBAL_BANK, GFR_EVT_STREAM_ABORT);
  env.allow_reissue = reissue;

  // Cut the second of five reads short and let the others complete
  const gfr_ref::Descriptor desc = env.make_desc(stream, 2048, 0x30);
  const uint64_t target = desc.addr - 0x30 + 0x200;
  std::set<uint64_t> flushed;
  unsigned target_requests = 0;
  env.completer.policy = [&, reissue](const Request& request, const gfr_ref::RequestView& view) {
    FaultPlan plan;
    if (view.desc != nullptr && flushed.count(view.desc->desc.addr)) {
      env.error("read at 0x%llx for a descriptor that the halted stream must flush",
                static_cast<unsigned long long>(request.addr));
    }
    if (request.addr != target) return plan;
    target_requests++;
    if (view.reissue || !reissue) plan.poison_piece = static_cast<int>(poison_piece);
    plan.hold_from = static_cast<int>(view.reissue ? received_pieces : first_issue_pieces);
    return plan;
  };
  CodeLog log;
  log.stream = stream;
  log.count = env.beats_out;
  env.on_tick = [&env, &log] { log.sample(env); };
  env.queue_desc(desc);

  // Wait until the read has every piece it will get and the other reads are complete
  const unsigned issue = reissue ? 2 : 1;
  auto settled = [&env, &desc, target, issue, received_pieces] {
    gfr_ref::DescEntry* entry = env.ref.find(desc.addr);
    if (entry == nullptr || !entry->cut_done) return false;
    for (const auto& item : entry->reads) {
      const gfr_ref::ReadEntry& read = item.second;
      if (read.addr == target) {
        if (read.issues != issue || read.delivered != received_pieces * PIECE_BYTES) return false;
      } else if (!read.has_outcome) {
        return false;
      }
    }
    return true;
  };
  if (!env.run_until(settled, (reissue ? 2 : 1) * expiry_bound(), "last received piece of the cut-short read")) {
    return false;
  }
  env.note("read 0x%llx has %u bytes in, issue %u, at cycle %llu", static_cast<unsigned long long>(target),
           received_pieces * PIECE_BYTES, issue, static_cast<unsigned long long>(env.cycle));
  if (halted(env, stream)) env.error("stream %u halted before its read expired", stream);
  env.ref.abort_stream(stream);

  // Check the halt, status, line and counters
  const uint64_t wait_start = env.cycle;
  if (!env.run_until([&env, stream] { return halted(env, stream); }, expiry_bound(), "halt of the stream")) return false;
  env.note("stream %u halted %llu cycles after the last received piece", stream,
           static_cast<unsigned long long>(env.cycle - wait_start));
  const uint32_t status = env.reg_read(GFR_FN_IRQ_STATUS(func));
  if ((status & irq_bits) != irq_bits) env.error("FN_IRQ_STATUS(%u) reads 0x%x, expected 0x%x set", func, status, irq_bits);
  if (!get_bit(env.top->irq_func, func)) env.error("interrupt line of function %u low with status 0x%x", func, status);
  AbortCounters after;
  after.read(env, func);
  expect_delta(env, "cpl_poisoned of the function", before.poisoned, after.poisoned, 1);
  expect_delta(env, "read_timeout of the function", before.timeouts, after.timeouts, reissue ? 2 : 1);
  expect_delta(env, "read_reissued of the function", before.reissues, after.reissues, reissue ? 1 : 0);
  expect_delta(env, "stream_abort of the function", before.aborts, after.aborts, 1);
  expect_delta(env, "stream_abort of the totals", total_aborts, env.counter(GFR_CNT_GLOBAL_BANK, GFR_EVT_STREAM_ABORT), 1);
  if (target_requests != issue) env.error("read 0x%llx requested %u times, expected %u", static_cast<unsigned long long>(target),
                                          target_requests, issue);

  // Send a descriptor while halted, which leaves flushed
  const gfr_ref::Descriptor late_desc = env.make_desc(stream, 700, 0x11);
  flushed.insert(late_desc.addr);
  env.queue_desc(late_desc);
  if (!env.run_until([&env, stream] { return env.ref.head(stream) == nullptr && env.producer.pending[stream].empty(); },
                     100000, "output of the halted stream")) {
    return false;
  }
  env.run(4);
  env.on_tick = nullptr;
  const uint32_t beats = (desc.length + CFG.data_bytes - 1) / CFG.data_bytes;
  env.note("error codes of the %u beats of the cut-short descriptor: %s", beats, log.codes.substr(0, beats).c_str());
  env.note("error codes of the flushed descriptor: %s", log.codes.substr(std::min<size_t>(beats, log.codes.size())).c_str());
  const std::string read_codes = log.codes.substr(0, beats);
  if (read_codes.find('1') == std::string::npos || read_codes.find('4') == std::string::npos) {
    env.error("the cut-short descriptor shows no beat with the poison code or none with the abort code");
  }

  // Send the held pieces, which are discarded as late
  for (unsigned i = 1; i <= issue; ++i) {
    if (!env.completer.retime(target, i, env.cycle + 10)) {
      env.error("no held pieces of issue %u of read 0x%llx", i, static_cast<unsigned long long>(target));
    }
  }
  if (!env.run_until([&env] { return env.completer.idle(); }, 20000, "late pieces sent")) return false;
  env.run(100);
  const uint32_t read_pieces = 512 / PIECE_BYTES;
  const uint32_t late_pieces = (read_pieces - received_pieces) + (reissue ? read_pieces - first_issue_pieces : 0);
  expect_delta(env, "cpl_late of the function", before.late, env.counter(func, GFR_EVT_CPL_LATE), late_pieces);
  expect_delta(env, "cpl_poisoned of the function", before.poisoned, env.counter(func, GFR_EVT_CPL_POISONED), 1);
  if (!halted(env, stream)) env.error("stream %u no longer halted with no halt clear written", stream);

  // Clear the status and check that the line drops
  env.reg_write(GFR_FN_IRQ_STATUS(func), irq_bits);
  env.run(4);
  if (env.reg_read(GFR_FN_IRQ_STATUS(func)) & irq_bits) env.error("FN_IRQ_STATUS(%u) not cleared", func);
  if (get_bit(env.top->irq_func, func)) env.error("interrupt line of function %u still high after clearing", func);
  env.completer.policy = nullptr;
  return !env.error_limit();
}

}  // namespace

// Output shares of four functions by weight, across a weight commit and a stream out of credit
bool test_drr_weights(Env& env) {
  const unsigned mrrs_code = CFG.build == 0 ? GFR_MRRS_4096 : GFR_MRRS_1024;
  const uint32_t mrrs = 128u << mrrs_code;
  env.consumer.window.assign(TDEST_STREAMS, 256);
  env.consumer.ready_prob = 0.5;
  env.controller.ready_prob = 1.0;
  env.controller.initial_limit = 64;
  env.controller.credit_at_forward = true;
  env.completer.cfg.rcb = std::max(64u, CFG.data_bytes);
  env.completer.cfg.delay_min = 20;
  env.completer.cfg.delay_max = 60;
  if (!start(env)) return false;

  // Limit each stream to four reads of buffer, so no stream holds another's space
  ShareTraffic traffic;
  traffic.streams = share_streams();
  traffic.feed.assign(TDEST_STREAMS, false);
  traffic.length = READS_PER_STREAM * mrrs;
  const unsigned limit = READS_PER_STREAM * mrrs / CFG.block_bytes;
  for (unsigned s : traffic.streams) env.reg_write(GFR_ST_SH_LIMIT(s), limit);
  std::vector<unsigned> weights = {1, 2, 4, 8};
  if (!set_weights(env, weights)) return false;
  for (unsigned f = 0; f < SHARE_FUNCS; ++f) {
    if (!env.set_mrrs(f, mrrs_code)) return false;
  }
  for (unsigned s : traffic.streams) {
    const uint32_t live = env.reg_read(GFR_ST_LIVE_LIMIT(s));
    if (live != limit) env.error("ST_LIVE_LIMIT(%u) reads %u after committing %u", s, live, limit);
  }

  // Saturate the output
  for (unsigned s : traffic.streams) traffic.feed[s] = true;
  env.on_tick = [&env, &traffic] { feed_tick(env, traffic); };
  env.note("%zu streams fed with %u-byte descriptors, output ready half the cycles", traffic.streams.size(),
           traffic.length);
  if (!run_beats(env, WARMUP_BEATS, "warm-up")) return false;
  std::vector<unsigned> ready = traffic.streams;
  if (!check_window(env, "weights 1, 2, 4, 8", ready, weights)) return false;

  // Change the weights through the shadow registers and let one round settle
  const std::vector<unsigned> old_weights = weights;
  weights = {8, 1, 2, 4};
  if (!set_weights(env, weights)) return false;
  if (!run_beats(env, round_beats(env, ready, old_weights) + round_beats(env, ready, weights), "settling after the commit")) {
    return false;
  }
  if (!check_window(env, "weights 8, 1, 2, 4", ready, weights)) return false;

  // Hold the credit of the second stream of function 2 until it runs out
  const unsigned starved = traffic.streams[5];
  env.consumer.hold[starved] = true;
  if (!env.run_until([&env, starved] { return env.consumer.available(starved) == 0; }, 200000,
                     "credits of the held stream used up")) {
    return false;
  }
  const uint32_t credits = env.reg_read(GFR_ST_CREDITS(starved));
  if (credits != 0) env.error("ST_CREDITS(%u) reads %u with every returned credit used", starved, credits);
  env.note("stream %u out of credit at cycle %llu", starved, static_cast<unsigned long long>(env.cycle));
  ready.erase(std::find(ready.begin(), ready.end(), starved));
  if (!run_beats(env, round_beats(env, ready, weights), "settling after the credit ran out")) return false;
  if (!check_window(env, "one stream of function 2 without credit", ready, weights)) return false;

  // Stop feeding, give the credit back and drain
  for (unsigned s : traffic.streams) traffic.feed[s] = false;
  env.on_tick = nullptr;
  env.consumer.hold[starved] = false;
  env.consumer.ready_prob = 1.0;
  if (!env.drain(2000000)) return false;
  env.note("%llu cycles run", static_cast<unsigned long long>(env.cycle));
  return env.check_counters(true);
}

// Poison part way through a read, then an abort by policy and by a second expiry
bool test_poison_abort(Env& env) {
  env.completer.cfg.rcb = PIECE_BYTES;
  env.completer.cfg.delay_min = 40;
  env.completer.cfg.delay_max = 80;
  env.consumer.window.assign(TDEST_STREAMS, 512);
  if (!start(env)) return false;
  short_timeouts(env, 1000);
  env.expect.abort_used = true;
  if (!poison_abort_case(env, 1, GFR_POLICY_ABORT)) return false;
  if (!poison_abort_case(env, 2, GFR_POLICY_REISSUE)) return false;
  if (!env.drain(200000)) return false;
  env.note("%llu cycles run", static_cast<unsigned long long>(env.cycle));
  if (env.completer.stats.poisoned != 2) {
    env.error("%llu poisoned completions counted by the completer, expected 2",
              static_cast<unsigned long long>(env.completer.stats.poisoned));
  }
  return env.check_counters(false);
}

}  // namespace tb
