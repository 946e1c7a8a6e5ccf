// Abort, register range and function reset tests at the ports

#include <algorithm>
#include <cstdio>
#include <functional>
#include <map>
#include <string>
#include <vector>

#include "gfr_regs.h"
#include "tb_bits.h"
#include "tb_env.h"

namespace tb {

namespace {

using gfr_ref::Descriptor;

// Read request fields
constexpr int REQ_FUNC_LSB = 0;
constexpr int REQ_ADDR_LSB = 33;
constexpr int REQ_TAG_LSB = 97;

// Completions held until the test lets them go
constexpr int HOLD_DELAY = 100000000;

// Short timeouts: the tick at the tag count, so 10 us is 10 x tags cycles
constexpr unsigned TIMEOUT_US = 10;
uint64_t tick_cycles() { return CFG.tags; }
uint64_t timeout_cycles() { return TIMEOUT_US * tick_cycles(); }

constexpr unsigned AXI_OKAY = 0;

bool bring_up(Env& env) {
  if (!env.reset_and_init()) return false;
  return env.configure(true);
}

std::vector<unsigned> streams_of(const Env& env, unsigned func) {
  std::vector<unsigned> streams;
  for (unsigned s = 0; s < CFG.streams; ++s) {
    if (env.ref.stream_func(s) == func) streams.push_back(s);
  }
  return streams;
}

// Commit a function's shadow bank. Unlike the environment's commit, earlier errors do not end the
// wait, so a second part of a test still runs.
bool commit(Env& env, unsigned func) {
  env.reg_write(GFR_FN_CTRL(func), (env.ref.func_enabled(func) ? GFR_FN_CTRL_ENABLE : 0) | GFR_FN_CTRL_COMMIT);
  return env.poll_reg(GFR_FN_STATUS(func), [](uint32_t v) { return (v & GFR_FN_STATUS_COMMIT_PENDING) == 0; }, 20000,
                      "end of the commit");
}

bool commit_value(Env& env, unsigned func, uint32_t shadow, uint32_t live, uint32_t value) {
  env.reg_write(shadow, value);
  if (!commit(env, func)) return false;
  const uint32_t seen = env.reg_read(live);
  if (seen != value) {
    env.error("live register 0x%04x of function %u reads %u after committing %u", live, func, seen, value);
    return false;
  }
  return true;
}

// Tick at the tag count and 10 us timeouts on the listed functions
bool short_timeouts(Env& env, const std::vector<unsigned>& funcs, uint32_t quarantine_us) {
  env.reg_write(GFR_TICK_CYCLES, static_cast<uint32_t>(tick_cycles()));
  env.reg_write(GFR_QUAR_TIME_US, quarantine_us);
  for (unsigned f : funcs) {
    if (!commit_value(env, f, GFR_FN_SH_TIMEOUT_US(f), GFR_FN_LIVE_TIMEOUT_US(f), TIMEOUT_US)) return false;
  }
  return true;
}

bool halted(Env& env, unsigned stream) { return (env.reg_read(GFR_ST_STATUS(stream)) & GFR_ST_STATUS_HALTED) != 0; }

bool wait_halted(Env& env, unsigned stream, uint64_t limit) {
  return env.poll_reg(GFR_ST_STATUS(stream), [](uint32_t v) { return (v & GFR_ST_STATUS_HALTED) != 0; }, limit,
                      "halt of the stream");
}

void enable_all_of(Env& env, unsigned func) {
  env.enable_func(func, true);
  for (unsigned s : streams_of(env, func)) env.enable_stream(s, true);
}

// Requests taken and output beats of one stream, sampled at the ports
struct TakenRequest {
  uint64_t cycle = 0;
  unsigned tag = 0;
  uint64_t addr = 0;
  unsigned func = 0;
};

struct StreamBeat {
  uint64_t cycle = 0;
  unsigned err = 0;
  unsigned user = 0;
  unsigned kept = 0;
  bool last = false;
  bool zero = true;
};

class PortWatch {
 public:
  unsigned stream = 0;
  std::vector<TakenRequest> requests;
  std::vector<StreamBeat> beats;
  std::function<void()> also;

  void install(Env& env) {
    env.on_observe = [this, &env] {
      sample(env);
      if (also) also();
    };
  }

  void sample(Env& env) {
    Vgfr_top& top = *env.top;
    if (top.rd_req_valid && top.rd_req_ready) {
      TakenRequest request;
      request.cycle = env.cycle;
      request.tag = static_cast<unsigned>(get_bits(top.rd_req, REQ_TAG_LSB, 10));
      request.addr = get_bits(top.rd_req, REQ_ADDR_LSB, 64);
      request.func = static_cast<unsigned>(get_bits(top.rd_req, REQ_FUNC_LSB, 4));
      requests.push_back(request);
    }
    if (top.m_axis_tvalid && top.m_axis_tready && top.m_axis_tdest == stream) {
      StreamBeat beat;
      beat.cycle = env.cycle;
      beat.err = static_cast<unsigned>(get_bits(top.m_axis_tuser, 0, 3));
      beat.user = static_cast<unsigned>(get_bits(top.m_axis_tuser, 3, 8));
      beat.last = top.m_axis_tlast != 0;
      for (unsigned i = 0; i < CFG.data_bytes; ++i) {
        if (!get_bit(top.m_axis_tkeep, i)) continue;
        beat.kept++;
        beat.zero = beat.zero && get_byte(top.m_axis_tdata, i) == 0;
      }
      beats.push_back(beat);
    }
  }

  // Requests for a read's address taken from a cycle on
  std::vector<TakenRequest> taken(uint64_t addr, uint64_t from = 0) const {
    std::vector<TakenRequest> found;
    for (const auto& request : requests) {
      if (request.addr == addr && request.cycle >= from) found.push_back(request);
    }
    return found;
  }
};

// Every byte of the descriptors leaves as zero marked abort, in full beats up to TLAST
void check_all_abort(Env& env, const std::vector<StreamBeat>& beats, const std::vector<Descriptor>& descs) {
  size_t next = 0;
  for (const auto& desc : descs) {
    const uint32_t count = (desc.length + CFG.data_bytes - 1) / CFG.data_bytes;
    for (uint32_t b = 0; b < count; ++b, ++next) {
      if (next >= beats.size()) {
        env.error("descriptor 0x%llx: beat %u of %u never left", static_cast<unsigned long long>(desc.addr), b, count);
        return;
      }
      const StreamBeat& beat = beats[next];
      const unsigned bytes = std::min<uint32_t>(CFG.data_bytes, desc.length - b * CFG.data_bytes);
      const bool last = b + 1 == count;
      if (beat.err != gfr_ref::ERR_ABORT || !beat.zero || beat.kept != bytes || beat.last != last ||
          beat.user != desc.user) {
        env.error("descriptor 0x%llx beat %u at cycle %llu: error code %u, %s data, %u bytes, TLAST %u, user 0x%02x; "
                  "expected code %u, zero data, %u bytes, TLAST %u, user 0x%02x",
                  static_cast<unsigned long long>(desc.addr), b, static_cast<unsigned long long>(beat.cycle), beat.err,
                  beat.zero ? "zero" : "nonzero", beat.kept, beat.last, beat.user, gfr_ref::ERR_ABORT, bytes, last,
                  desc.user);
      }
    }
  }
  if (next != beats.size()) env.error("%zu beats on the stream, expected %zu", beats.size(), next);
}

//
// A reissue that waits for NP credit or skid room when its stream aborts
//

// Read A expires and its reissue takes the only credit (or the last room before the skid fills).
// Read B, cut three ticks later, expires and its reissue waits. A's reissue expires too, so the
// stream aborts, and B's waiting reissue must be cancelled.
bool reissue_wait_form(Env& env, bool skid_full) {
  const unsigned stream = 0;
  const unsigned other = 1;
  env.note("%s", skid_full ? "form 2: the skid held full by another function's requests"
                           : "form 1: one NP credit, held by the first reissue");
  env.completer.policy = nullptr;
  env.on_observe = nullptr;
  env.completer.cfg.rcb = 64;
  env.completer.cfg.delay_min = 40;
  env.completer.cfg.delay_max = 80;
  env.consumer.window.assign(TDEST_STREAMS, 512);
  env.controller.ready_prob = 1.0;
  env.controller.refuse_func = -1;
  env.controller.hold_limit = false;
  env.controller.initial_limit = skid_full ? 32 : 1;
  if (!bring_up(env)) return false;
  const unsigned func = env.ref.stream_func(stream);
  const unsigned other_func = env.ref.stream_func(other);
  if (!short_timeouts(env, {func, other_func}, 1000)) return false;
  if (!commit_value(env, func, GFR_ST_SH_POLICY(stream), GFR_ST_LIVE_POLICY(stream), GFR_POLICY_REISSUE)) return false;
  env.allow_abort(stream);
  PortWatch watch;
  watch.stream = stream;
  watch.install(env);

  // A's first issue is lost and its reissue held, B's first issue is lost
  const Descriptor a = env.make_desc(stream, 128, 0);
  const Descriptor b = env.make_desc(stream, 128, 0);
  uint64_t a_first = 0;
  uint64_t a_again = 0;
  uint64_t b_first = 0;
  env.completer.policy = [&](const Request& request, const gfr_ref::RequestView& view) {
    FaultPlan plan;
    if (request.addr == a.addr && !view.reissue) {
      a_first = env.cycle;
      plan.drop = true;
    } else if (request.addr == a.addr) {
      a_again = env.cycle;
      plan.late = true;
      plan.delay = HOLD_DELAY;
    } else if (request.addr == b.addr && !view.reissue) {
      b_first = env.cycle;
      plan.drop = true;
    }
    return plan;
  };
  env.queue_desc(a);
  if (!env.run_until([&] { return a_first != 0; }, 5000, "read A taken")) return false;
  env.run(3 * tick_cycles());
  env.queue_desc(b);
  if (!env.run_until([&] { return b_first != 0; }, 5000, "read B taken")) return false;
  if (!env.run_until([&] { return a_again != 0; }, 2 * timeout_cycles() + 3000, "reissue of read A taken")) return false;
  env.note("read A taken at cycle %llu, B at %llu, A's reissue at %llu", static_cast<unsigned long long>(a_first),
           static_cast<unsigned long long>(b_first), static_cast<unsigned long long>(a_again));

  // Block B's reissue: no credit is left, or two requests of another function fill the skid
  if (skid_full) {
    env.controller.refuse_func = static_cast<int>(other_func);
    env.queue_desc(env.make_desc(other, 256, 0));
    env.queue_desc(env.make_desc(other, 256, 0));
    if (!env.run_until([&] { return env.top->rd_req_valid && get_bits(env.top->rd_req, REQ_FUNC_LSB, 4) == other_func; },
                       3000, "another function's request held on the port")) {
      return false;
    }
    env.run(300);
  } else if (env.controller.window() != 0) {
    env.error("setup: %u NP credits left after A's reissue, expected none", env.controller.window());
  }

  // A's reissue expires, so the stream aborts with B's reissue still waiting
  if (!wait_halted(env, stream, 2 * timeout_cycles() + 4000)) return false;
  const uint64_t halt_seen = env.cycle;
  env.note("stream %u halted by cycle %llu", stream, static_cast<unsigned long long>(halt_seen));
  if (watch.taken(b.addr).size() != 1) env.error("setup: read B requested %zu times before the halt", watch.taken(b.addr).size());
  env.expect_counter(func, GFR_EVT_READ_TIMEOUT, 3, "read_timeout of the function at the halt (A, B, A's reissue)");

  // Give credit and room back well after the abort
  env.run(2 * tick_cycles());
  env.note("returning credit and skid room at cycle %llu", static_cast<unsigned long long>(env.cycle));
  if (skid_full) {
    env.controller.refuse_func = -1;
  } else {
    env.controller.give_now(4);
  }
  if (!env.completer.retime(a.addr, 2, env.cycle + 10)) env.error("no held completions of A's reissue");
  env.run(3 * tick_cycles() + 2000);

  // No request of the halted stream is taken after the abort
  for (const uint64_t addr : {a.addr, b.addr}) {
    for (const auto& request : watch.taken(addr, halt_seen)) {
      env.error("request for read 0x%llx of the halted stream, tag %u, taken at cycle %llu after the stream had halted "
                "by cycle %llu",
                static_cast<unsigned long long>(addr), request.tag, static_cast<unsigned long long>(request.cycle),
                static_cast<unsigned long long>(halt_seen));
    }
  }
  if (watch.taken(a.addr).size() != 2 || watch.taken(b.addr).size() != 1) {
    env.error("read A requested %zu times and B %zu times, expected 2 and 1", watch.taken(a.addr).size(),
              watch.taken(b.addr).size());
  }

  // Both reads leave as zero bytes marked abort from offset zero, since neither received a byte
  if (!env.run_until([&env, stream] { return env.ref.head(stream) == nullptr; }, 20000, "output of the halted stream")) {
    return false;
  }
  check_all_abort(env, watch.beats, {a, b});
  if (!halted(env, stream)) env.error("stream %u no longer halted with no halt clear written", stream);

  // Counters: three expiries, one abort, and only A's reissue counted late
  if (!env.run_until([&env] { return env.completer.idle(); }, 20000, "completer idle")) return false;
  env.run(100);
  env.expect_counter(func, GFR_EVT_READ_TIMEOUT, 3, "read_timeout of the function");
  env.expect_counter(func, GFR_EVT_STREAM_ABORT, 1, "stream_abort of the function");
  env.expect_counter_range(func, GFR_EVT_READ_REISSUED, 1, 2, "read_reissued of the function");
  env.expect_counter_range(func, GFR_EVT_READ_ISSUED, 2, 3, "read_issued of the function");
  env.expect_counter(func, GFR_EVT_CPL_LATE, 128 / 64, "cpl_late of the function (A's reissue)");
  env.expect_counter(func, GFR_EVT_CPL_ACCEPTED, 0, "cpl_accepted of the function");
  if (skid_full) env.expect_counter(other_func, GFR_EVT_READ_ISSUED, 2, "read_issued of the other function");
  if (!env.drain(200000)) return false;
  return env.check_counters(false);
}

//
// Range clamps of the shadow and live registers
//

struct RangedReg {
  std::string name;
  uint32_t shadow = 0;
  uint32_t live = 0;
  uint32_t low = 0;
  uint32_t high = 0;
  unsigned func = 0;
};

uint32_t clamp_into(uint32_t value, uint32_t low, uint32_t high) { return std::max(low, std::min(high, value)); }

uint32_t strobe_mask(unsigned strobe) {
  uint32_t mask = 0;
  for (unsigned i = 0; i < 4; ++i) {
    if (strobe & (1u << i)) mask |= 0xFFu << (8 * i);
  }
  return mask;
}

// Wrong read-backs of one register, reported as one error with the first few
struct Mismatches {
  unsigned checked = 0;
  unsigned wrong = 0;
  std::string first;

  void report(Env& env, const std::string& name) {
    if (wrong == 0) {
      env.note("%s: %u checks as specified", name.c_str(), checked);
      return;
    }
    env.error("%s: %u of %u checks wrong:%s", name.c_str(), wrong, checked, first.c_str());
    wrong = 0;
    checked = 0;
    first.clear();
  }

  void add(const char* text) {
    if (wrong++ < 4) first += std::string(" ") + text + ";";
  }
};

// One write, then the register must read back as given
void write_expect(Env& env, Mismatches& log, uint32_t addr, uint32_t data, unsigned strobe, uint32_t expected) {
  unsigned resp = 0;
  if (strobe == 0xF) {
    env.reg_write(addr, data, &resp);
  } else {
    env.reg_write_strobe(addr, data, strobe, &resp);
  }
  const uint32_t seen = env.reg_read(addr);
  log.checked++;
  if (resp != AXI_OKAY || seen != expected) {
    char text[160];
    std::snprintf(text, sizeof text, "0x%08x with strobes 0x%x answered %u, reads 0x%08x, expected 0x%08x", data, strobe,
                  resp, seen, expected);
    log.add(text);
  }
}

void sweep_range(Env& env, const RangedReg& reg) {
  Mismatches log;
  // Full writes below, at, inside and above the range
  std::vector<uint32_t> values = {0u, reg.low, reg.low + 1, reg.low + (reg.high - reg.low) / 2, reg.high - 1, reg.high,
                                  reg.high + 1, reg.high + 2, 2 * reg.high, 0x100u, 0x10000u + reg.low, 0x7FFFFFFFu,
                                  0x80000000u, 0xFFFFFFFEu, 0xFFFFFFFFu};
  if (reg.low > 1) values.push_back(reg.low - 1);
  for (uint32_t value : values) write_expect(env, log, reg.shadow, value, 0xF, clamp_into(value, reg.low, reg.high));

  // Partial writes, clamped after the merge
  struct Partial {
    unsigned strobe;
    uint32_t data;
  };
  const Partial partials[] = {{0x0, 0xFFFFFFFFu}, {0x1, 0x00000000u}, {0x1, 0x000000FFu}, {0x2, 0x0000FF00u},
                              {0x2, 0x00000000u}, {0x4, 0x00010000u}, {0x8, 0x80000000u}, {0x3, 0x0000FFFFu},
                              {0x1, 0x00000002u}, {0xE, 0x00000000u}};
  for (uint32_t base : {reg.low, reg.low + (reg.high - reg.low) / 2, reg.high}) {
    for (const auto& partial : partials) {
      env.reg_write(reg.shadow, base);
      const uint32_t old = env.reg_read(reg.shadow);
      const uint32_t mask = strobe_mask(partial.strobe);
      const uint32_t merged = (old & ~mask) | (partial.data & mask);
      write_expect(env, log, reg.shadow, partial.data, partial.strobe, clamp_into(merged, reg.low, reg.high));
    }
  }
  log.report(env, reg.name);

  // The live copy is read-only, and a commit copies the clamped value
  const uint32_t live_before = env.reg_read(reg.live);
  write_expect(env, log, reg.live, 0xFFFFFFFFu, 0xF, live_before);
  for (uint32_t value : {0xFFFFFFFEu, 0u, reg.high + 1, 2u}) {
    env.reg_write(reg.shadow, value);
    if (!commit(env, reg.func)) return;
    const uint32_t live = env.reg_read(reg.live);
    const uint32_t want = clamp_into(value, reg.low, reg.high);
    log.checked++;
    if (live != want) {
      char text[160];
      std::snprintf(text, sizeof text, "live copy 0x%08x after committing a write of 0x%08x, expected 0x%08x", live, value,
                    want);
      log.add(text);
    }
  }
  log.report(env, reg.name + " live copy");
}

// Registers that keep their low 16 bits and are not clamped
void sweep_low_bits(Env& env, const char* name, uint32_t addr, uint32_t restore) {
  Mismatches log;
  for (uint32_t value : {0x00012345u, 0xFFFF0007u, 0x0000FFFFu, 0x80000000u}) {
    write_expect(env, log, addr, value, 0xF, value & 0xFFFFu);
  }
  env.reg_write(addr, 0x1234);
  write_expect(env, log, addr, 0xABCDEF00u, 0x2, 0xEF34);
  write_expect(env, log, addr, 0xFFFFFFFFu, 0xC, 0xEF34);
  env.reg_write(addr, restore);
  log.report(env, name);
}

// A stream's function takes only functions of the build; others are refused
void sweep_stream_func(Env& env, unsigned stream) {
  char name[48];
  std::snprintf(name, sizeof name, "ST_FUNC(%u)", stream);
  const uint32_t old = env.reg_read(GFR_ST_FUNC(stream));
  env.enable_stream(stream, false);
  const uint32_t spare = CFG.funcs - 1 - old;
  Mismatches log;
  for (uint32_t value : {static_cast<uint32_t>(CFG.funcs), static_cast<uint32_t>(CFG.funcs) + spare, 0xFFu, 0x100u + spare,
                         0xFFFFFFFFu}) {
    write_expect(env, log, GFR_ST_FUNC(stream), value, 0xF, old);
  }
  write_expect(env, log, GFR_ST_FUNC(stream), spare, 0xF, spare);
  write_expect(env, log, GFR_ST_FUNC(stream), old, 0xF, old);
  env.enable_stream(stream, true);
  log.report(env, name);
}

//
// Function reset against a descriptor of the function
//

// Fate of one descriptor from the counters and the capture armed before it: 0 when accepted,
// else its cause
struct DescProbe {
  unsigned func = 0;
  uint32_t accepted = 0;
  uint32_t malformed = 0;

  void arm(Env& env, unsigned f) {
    func = f;
    env.reg_write(GFR_DESC_CAP_INFO, GFR_CAP_VALID);
    accepted = env.counter(func, GFR_EVT_DESC_ACCEPTED);
    malformed = env.counter(GFR_CNT_GLOBAL_BANK, GFR_EVT_DESC_MALFORMED);
  }

  int fate(Env& env) {
    const uint32_t taken = env.counter(func, GFR_EVT_DESC_ACCEPTED) - accepted;
    const uint32_t dropped = env.counter(GFR_CNT_GLOBAL_BANK, GFR_EVT_DESC_MALFORMED) - malformed;
    const uint32_t info = env.reg_read(GFR_DESC_CAP_INFO);
    if (taken + dropped != 1) {
      env.error("descriptor counted %u times accepted and %u times malformed, expected once", taken, dropped);
      return -1;
    }
    if (taken == 1) {
      if (info & GFR_CAP_VALID) env.error("accepted descriptor left a capture 0x%08x", info);
      return 0;
    }
    if (!(info & GFR_CAP_VALID)) {
      env.error("malformed descriptor left no capture");
      return -1;
    }
    return static_cast<int>(GFR_CAP_CAUSE(info));
  }
};

std::string fate_text(int cause) {
  if (cause < 0) return "unknown";
  if (cause == 0) return "accepted";
  return "cause " + std::to_string(cause);
}

// Sweep a descriptor from a few cycles before the reset write's handshake to 12 after it. Two
// register reads queued ahead of the write delay its handshake, so a descriptor can be placed
// before it; the delay is measured in a first round without a descriptor.
void sweep_reset_start(Env& env, unsigned func, unsigned stream, std::map<int, int>& table) {
  uint64_t desc_cycle = 0;
  PortWatch watch;
  watch.stream = CFG.streams;
  watch.also = [&env, &desc_cycle] {
    if (env.top->s_desc_tvalid && env.top->s_desc_tready) desc_cycle = env.cycle;
  };
  watch.install(env);
  int64_t lead = -1;
  for (int planned = -7; planned <= 12 && !env.error_limit(); ++planned) {
    const bool calibrate = lead < 0;
    DescProbe probe;
    probe.arm(env, func);
    const Descriptor desc = env.make_desc(stream, 256, 0);
    desc_cycle = 0;
    bool queued = false;
    const uint64_t call = env.cycle;
    if (!calibrate) {
      const uint64_t when = static_cast<uint64_t>(static_cast<int64_t>(call) + lead + planned);
      env.on_tick = [&env, &queued, &desc, when] {
        if (!queued && env.cycle >= when) {
          env.queue_loose(desc);
          queued = true;
        }
      };
    }
    env.regs.start(false, GFR_ID, 0);
    env.regs.start(false, GFR_ID, 0);
    env.reset_write(func);
    const uint64_t taken = env.reset_taken_cycle(func);
    const uint64_t answer = env.reset_answer_cycle(func);
    if (calibrate) {
      lead = static_cast<int64_t>(taken - call);
      env.note("reset write taken %lld cycles after it was queued, answered %llu cycles after its handshake",
               static_cast<long long>(lead), static_cast<unsigned long long>(answer - taken));
      --planned;
    } else {
      env.run_until([&desc_cycle] { return desc_cycle != 0; }, 500, "descriptor handshake");
    }
    env.on_tick = nullptr;
    if (!env.wait_reset_done(func)) return;
    if (!calibrate) {
      const int cause = probe.fate(env);
      const int offset = static_cast<int>(static_cast<int64_t>(desc_cycle) - static_cast<int64_t>(taken));
      const int after_answer = static_cast<int>(static_cast<int64_t>(desc_cycle) - static_cast<int64_t>(answer));
      table[offset] = cause;
      env.note("descriptor %+d cycles from the reset write's handshake (%+d from its answer): %s", offset, after_answer,
               fate_text(cause).c_str());
      if (cause != 0 && cause != static_cast<int>(GFR_DCAP_STREAM_RESET)) {
        env.error("descriptor %+d cycles from the reset write's handshake: %s, expected accepted or cause %u", offset,
                  fate_text(cause).c_str(), GFR_DCAP_STREAM_RESET);
      } else if (after_answer > 0 && cause != static_cast<int>(GFR_DCAP_STREAM_RESET)) {
        env.error("descriptor %d cycles after the reset write's answer: %s, expected cause %u", after_answer,
                  fate_text(cause).c_str(), GFR_DCAP_STREAM_RESET);
      }
    }
    enable_all_of(env, func);
  }
  env.on_observe = nullptr;
}

// Sweep a descriptor around the end of the reset. A beat of the function is held on the output
// port, so the reset cannot finish until the port is let go; the delay from there to the
// RESET_DONE interrupt line is measured in a first round. Offsets count from the first cycle in
// which the line is seen high. Before the end the descriptor meets a stream in reset (cause 7),
// after it a disabled stream (cause 6). The specification does not give the cycle in which the
// line rises against the end of the reset, so the last END_SLACK cycles ahead of it may give
// either cause, but once a descriptor has met a disabled stream no later one may meet the reset.
constexpr int END_SLACK = 8;

void sweep_reset_end(Env& env, unsigned func, unsigned stream, unsigned probe_stream, std::map<int, int>& table) {
  env.reg_write(GFR_FN_IRQ_ENABLE(func), GFR_FIRQ_RESET_DONE);
  uint64_t desc_cycle = 0;
  uint64_t line_cycle = 0;
  bool hold = false;
  PortWatch watch;
  watch.stream = CFG.streams;
  watch.also = [&] {
    if (env.top->s_desc_tvalid && env.top->s_desc_tready) desc_cycle = env.cycle;
    if (line_cycle == 0 && get_bit(env.top->irq_func, func)) line_cycle = env.cycle;
    if (hold && env.top->m_axis_tvalid && env.top->m_axis_tdest == stream) {
      env.consumer.ready_prob = 0.0;
      hold = false;
    }
  };
  watch.install(env);
  int64_t lag = -1;
  unsigned held_rounds = 0;
  for (int planned = -12; planned <= 3 && !env.error_limit(); ++planned) {
    const bool calibrate = lag < 0;
    env.reg_write(GFR_FN_IRQ_STATUS(func), 0xFFFFFFFFu);
    env.queue_desc(env.make_desc(stream, 2 * CFG.data_bytes, 0));
    hold = true;
    if (!env.run_until([&env] { return env.consumer.ready_prob == 0.0; }, 20000, "a beat of the function on the port")) {
      return;
    }
    env.run(8);
    line_cycle = 0;
    env.reset_write(func);
    env.run(2 * tick_cycles());
    const bool busy = (env.reg_read(GFR_FN_STATUS(func)) & GFR_FN_STATUS_RESET_BUSY) != 0;
    if (busy) held_rounds++;
    if (!busy) env.note("the reset ended with a beat of the function held on the port");

    DescProbe probe;
    probe.arm(env, func);
    const Descriptor desc = env.make_desc(probe_stream, 256, 0);
    desc_cycle = 0;
    bool queued = false;
    const uint64_t release = env.cycle + 2;
    const uint64_t when = calibrate ? 0 : static_cast<uint64_t>(static_cast<int64_t>(release) + lag + planned);
    env.on_tick = [&env, &queued, &desc, release, when, calibrate] {
      if (env.cycle == release) env.consumer.ready_prob = 1.0;
      if (!calibrate && !queued && env.cycle >= when) {
        env.queue_loose(desc);
        queued = true;
      }
    };
    if (!env.run_until([&] { return line_cycle != 0 && (calibrate || desc_cycle != 0); }, 20000,
                       "RESET_DONE line and descriptor")) {
      return;
    }
    env.on_tick = nullptr;
    if (calibrate) {
      lag = static_cast<int64_t>(line_cycle) - static_cast<int64_t>(release);
      if (lag < 0) lag = 0;
      env.note("RESET_DONE line rose %lld cycles after the output was let go", static_cast<long long>(lag));
      --planned;
    }
    if (!env.wait_reset_done(func)) return;
    if (!calibrate) {
      const int cause = probe.fate(env);
      const int offset = static_cast<int>(static_cast<int64_t>(desc_cycle) - static_cast<int64_t>(line_cycle));
      table[offset] = cause;
      env.note("descriptor %+d cycles from the RESET_DONE line: %s", offset, fate_text(cause).c_str());
      const bool before = offset < -END_SLACK;
      const bool after = offset >= 0;
      const int reset_cause = static_cast<int>(GFR_DCAP_STREAM_RESET);
      const int disabled_cause = static_cast<int>(GFR_DCAP_STREAM_DISABLED);
      if ((before && cause != reset_cause) || (after && cause != disabled_cause) ||
          (!before && !after && cause != reset_cause && cause != disabled_cause)) {
        env.error("descriptor %+d cycles from the RESET_DONE line: %s, expected %s", offset, fate_text(cause).c_str(),
                  before ? "cause 7" : after ? "cause 6" : "cause 6 or 7");
      }
    }
    if (!env.run_until([&env, stream] { return env.ref.head(stream) == nullptr && !env.ref.null_owed(stream); }, 20000,
                       "the held stream closed")) {
      return;
    }
    enable_all_of(env, func);
  }
  env.on_observe = nullptr;
  env.consumer.ready_prob = 1.0;
  bool reached_before = false;
  bool reached_after = false;
  for (const auto& entry : table) {
    reached_before = reached_before || entry.first < 0;
    reached_after = reached_after || entry.first >= 0;
  }
  env.note("the output held the reset open in %u rounds", held_rounds);
  int last_reset = -1000000;
  int first_disabled = 1000000;
  for (const auto& entry : table) {
    if (entry.second == static_cast<int>(GFR_DCAP_STREAM_RESET)) last_reset = std::max(last_reset, entry.first);
    if (entry.second == static_cast<int>(GFR_DCAP_STREAM_DISABLED)) first_disabled = std::min(first_disabled, entry.first);
  }
  if (last_reset > first_disabled) {
    env.error("a descriptor %+d cycles from the RESET_DONE line met the reset after one at %+d met a disabled stream",
              last_reset, first_disabled);
  }
  if (!reached_before || !reached_after) {
    env.error("the end of the reset was not bracketed: no descriptor %s the RESET_DONE line",
              reached_before ? "at or after" : "before");
  }
}

// Sweep a descriptor around the FN_CTRL enable write that follows a reset, with the function's
// streams already enabled. Before the handshake the function is disabled (cause 6), and from the
// cycle after the answer on the descriptor is accepted. The cycles between are not judged.
void sweep_enable(Env& env, unsigned func, unsigned stream, std::map<int, int>& table) {
  uint64_t desc_cycle = 0;
  uint64_t address_cycle = 0;
  uint64_t data_cycle = 0;
  uint64_t answer = 0;
  PortWatch watch;
  watch.stream = CFG.streams;
  watch.also = [&] {
    Vgfr_top& top = *env.top;
    if (top.s_desc_tvalid && top.s_desc_tready) desc_cycle = env.cycle;
    if (top.s_axil_awvalid && top.s_axil_awready && top.s_axil_awaddr == GFR_FN_CTRL(func)) address_cycle = env.cycle;
    if (top.s_axil_wvalid && top.s_axil_wready && top.s_axil_wdata == GFR_FN_CTRL_ENABLE) data_cycle = env.cycle;
    if (top.s_axil_bvalid && top.s_axil_bready && address_cycle != 0 && answer == 0) answer = env.cycle;
  };
  watch.install(env);
  int64_t lead = -1;
  const int offsets[] = {0, -3, -2, -1, 5, 6, 9};
  for (size_t i = 0; i < sizeof offsets / sizeof offsets[0] && !env.error_limit(); ++i) {
    const bool calibrate = lead < 0;
    const int planned = offsets[i];
    if (!env.function_reset(func)) return;
    for (unsigned s : streams_of(env, func)) env.enable_stream(s, true);
    DescProbe probe;
    probe.arm(env, func);
    const Descriptor desc = env.make_desc(stream, 256, 0);
    desc_cycle = 0;
    bool queued = false;
    const uint64_t call = env.cycle;
    if (!calibrate) {
      const uint64_t when = static_cast<uint64_t>(static_cast<int64_t>(call) + lead + planned);
      env.on_tick = [&env, &queued, &desc, when] {
        if (!queued && env.cycle >= when) {
          env.queue_loose(desc);
          queued = true;
        }
      };
    }

    // The model takes the enable when the write is answered
    address_cycle = 0;
    data_cycle = 0;
    answer = 0;
    env.regs.start(false, GFR_ID, 0);
    env.regs.start(false, GFR_ID, 0);
    env.enable_func(func, true);
    const uint64_t taken = std::max(address_cycle, data_cycle);
    if (calibrate) {
      lead = static_cast<int64_t>(taken - call);
      env.on_tick = nullptr;
      continue;
    }
    env.run_until([&desc_cycle] { return desc_cycle != 0; }, 500, "descriptor handshake");
    env.on_tick = nullptr;
    const int cause = probe.fate(env);
    const int offset = static_cast<int>(static_cast<int64_t>(desc_cycle) - static_cast<int64_t>(taken));
    const int after_answer = static_cast<int>(static_cast<int64_t>(desc_cycle) - static_cast<int64_t>(answer));
    table[offset] = cause;
    env.note("descriptor %+d cycles from the FN_CTRL enable handshake (%+d from its answer): %s", offset, after_answer,
             fate_text(cause).c_str());
    if (offset < 0 && cause != static_cast<int>(GFR_DCAP_STREAM_DISABLED)) {
      env.error("descriptor %d cycles before the enable write: %s, expected cause %u", -offset, fate_text(cause).c_str(),
                GFR_DCAP_STREAM_DISABLED);
    }
    if (after_answer > 0 && cause != 0) {
      env.error("descriptor %d cycles after the enable write's answer: %s, expected accepted", after_answer,
                fate_text(cause).c_str());
    }
    if (!env.run_until([&env, stream] { return env.ref.head(stream) == nullptr; }, 20000, "the accepted descriptor out")) return;
  }
  env.on_observe = nullptr;
}

}  // namespace

// A reissue waiting for NP credit, then for skid room, when its stream aborts
bool test_abort_reissue_wait(Env& env) {
  const bool credit_form = reissue_wait_form(env, false);
  env.note("form 1 %s", credit_form ? "passed" : "failed");
  if (env.error_limit()) return false;
  const bool skid_form = reissue_wait_form(env, true);
  env.note("form 2 %s", skid_form ? "passed" : "failed");
  return credit_form && skid_form;
}

// Shadow writes outside their range, full and partial, then a policy written as 2 under traffic
bool test_policy_clamp(Env& env) {
  env.completer.cfg.rcb = 64;
  env.completer.cfg.delay_min = 40;
  env.completer.cfg.delay_max = 80;
  env.consumer.window.assign(TDEST_STREAMS, 512);
  if (!bring_up(env)) return false;
  unsigned mrrs_top = 0;
  while ((128u << (mrrs_top + 1)) <= CFG.max_mrrs) mrrs_top++;

  std::vector<RangedReg> regs;
  for (unsigned f : {0u, CFG.funcs - 1}) {
    char name[48];
    auto add = [&](const char* what, uint32_t shadow, uint32_t live, uint32_t low, uint32_t high) {
      std::snprintf(name, sizeof name, "%s(%u)", what, f);
      regs.push_back({name, shadow, live, low, high, f});
    };
    add("FN_SH_TAG_QUOTA", GFR_FN_SH_TAG_QUOTA(f), GFR_FN_LIVE_TAG_QUOTA(f), 1, CFG.tags);
    add("FN_SH_BLK_QUOTA", GFR_FN_SH_BLK_QUOTA(f), GFR_FN_LIVE_BLK_QUOTA(f), 1, CFG.blocks());
    add("FN_SH_MRRS", GFR_FN_SH_MRRS(f), GFR_FN_LIVE_MRRS(f), 0, mrrs_top);
    add("FN_SH_WEIGHT", GFR_FN_SH_WEIGHT(f), GFR_FN_LIVE_WEIGHT(f), 1, 255);
    add("FN_SH_TIMEOUT_US", GFR_FN_SH_TIMEOUT_US(f), GFR_FN_LIVE_TIMEOUT_US(f), 10, 64000);
  }
  for (unsigned s : {0u, CFG.streams - 1}) {
    const unsigned f = env.ref.stream_func(s);
    char name[48];
    std::snprintf(name, sizeof name, "ST_SH_LIMIT(%u)", s);
    regs.push_back({name, GFR_ST_SH_LIMIT(s), GFR_ST_LIVE_LIMIT(s), 1, CFG.blocks(), f});
    std::snprintf(name, sizeof name, "ST_SH_POLICY(%u)", s);
    regs.push_back({name, GFR_ST_SH_POLICY(s), GFR_ST_LIVE_POLICY(s), 0, 1, f});
  }
  for (const auto& reg : regs) {
    sweep_range(env, reg);
    if (env.error_limit()) return false;
  }
  sweep_low_bits(env, "TICK_CYCLES", GFR_TICK_CYCLES, 575);
  sweep_low_bits(env, "QUAR_TIME_US", GFR_QUAR_TIME_US, 64000);
  sweep_stream_func(env, CFG.streams - 1);
  env.note("register sweep done with %u errors", env.errors());

  // A policy written as 2 commits as abort
  const unsigned stream = 1;
  const unsigned func = env.ref.stream_func(stream);
  if (!bring_up(env)) return false;
  if (!short_timeouts(env, {func}, 1000)) return false;
  env.reg_write(GFR_ST_SH_POLICY(stream), 2);
  if (!commit(env, func)) return false;
  const uint32_t live = env.reg_read(GFR_ST_LIVE_POLICY(stream));
  if (live != GFR_POLICY_ABORT) env.error("ST_LIVE_POLICY(%u) reads %u after committing a write of 2, expected 1", stream, live);
  env.allow_reissue = false;
  env.allow_abort(stream);
  PortWatch watch;
  watch.stream = stream;
  watch.install(env);
  const Descriptor lost = env.make_desc(stream, 512, 0);
  const Descriptor behind = env.make_desc(stream, 700, 0x10);
  env.completer.policy = [&lost](const Request& request, const gfr_ref::RequestView&) {
    FaultPlan plan;
    if (request.addr == lost.addr) plan.drop = true;
    return plan;
  };
  const uint32_t reissued_before = env.counter(func, GFR_EVT_READ_REISSUED);
  env.queue_desc(lost);
  if (!env.run_until([&] { return !watch.taken(lost.addr).empty(); }, 5000, "the read taken")) return false;
  if (!wait_halted(env, stream, 2 * timeout_cycles() + 4000)) return false;
  env.note("stream %u halted", stream);

  // A descriptor that arrives while the stream is halted leaves flushed
  env.queue_desc(behind);
  env.run(2 * timeout_cycles());
  if (watch.taken(lost.addr).size() != 1) {
    env.error("the expired read was requested %zu times, expected once (no reissue under the abort policy)",
              watch.taken(lost.addr).size());
  }
  env.expect_counter(func, GFR_EVT_READ_REISSUED, reissued_before, "read_reissued of the function");
  env.expect_counter(func, GFR_EVT_READ_TIMEOUT, 1, "read_timeout of the function");
  env.expect_counter(func, GFR_EVT_STREAM_ABORT, 1, "stream_abort of the function");
  if (!env.run_until([&env, stream] { return env.ref.head(stream) == nullptr && env.producer.pending[stream].empty(); },
                     20000, "output of the halted stream")) {
    return false;
  }
  check_all_abort(env, watch.beats, {lost, behind});
  env.on_observe = nullptr;
  if (!env.drain(200000)) return false;
  return env.check_counters(false);
}

// A descriptor of the function around the start and the end of its reset
bool test_reset_write_desc(Env& env) {
  const unsigned func = 1 % CFG.funcs;
  const std::vector<unsigned> own = streams_of(env, func);
  env.completer.cfg.rcb = 64;
  env.completer.cfg.delay_min = 40;
  env.completer.cfg.delay_max = 80;
  env.consumer.window.assign(TDEST_STREAMS, 512);
  if (!bring_up(env)) return false;

  // Exact register timing: every response taken as soon as it is offered
  env.regs.ready_prob = 1.0;
  std::map<int, int> start_table;
  sweep_reset_start(env, func, own[0], start_table);
  std::map<int, int> end_table;
  sweep_reset_end(env, func, own[0], own[1], end_table);
  std::map<int, int> enable_table;
  sweep_enable(env, func, own[0], enable_table);
  std::string line;
  for (const auto& entry : start_table) line += " " + std::to_string(entry.first) + ":" + fate_text(entry.second);
  env.note("from the reset write's handshake:%s", line.c_str());
  line.clear();
  for (const auto& entry : end_table) line += " " + std::to_string(entry.first) + ":" + fate_text(entry.second);
  env.note("from the RESET_DONE line:%s", line.c_str());
  line.clear();
  for (const auto& entry : enable_table) line += " " + std::to_string(entry.first) + ":" + fate_text(entry.second);
  env.note("from the enable write's handshake:%s", line.c_str());
  if (env.error_limit()) return false;
  if (!env.drain(200000)) return false;
  return env.check_counters(true);
}

// Short rounds, each a function reset with the function's first reads, which hold the lowest
// tags, outstanding among other functions' traffic, dropped and slow completions
bool test_reset_traffic_asserts(Env& env) {
  const unsigned rounds = CFG.build == 0 ? 40 : 60;
  env.completer.cfg.rcb = 64;
  env.completer.cfg.delay_min = 60;
  env.completer.cfg.delay_max = 600;
  env.consumer.window.assign(TDEST_STREAMS, 256);
  unsigned modes[3] = {0, 0, 0};
  for (unsigned round = 0; round < rounds && !env.error_limit(); ++round) {
    env.completer.policy = nullptr;
    env.on_tick = nullptr;
    if (!bring_up(env)) return false;
    const unsigned func = static_cast<unsigned>(env.range(0, CFG.funcs - 1));
    std::vector<unsigned> funcs;
    for (unsigned f = 0; f < CFG.funcs; ++f) funcs.push_back(f);
    if (!short_timeouts(env, funcs, 30)) return false;
    const bool last = round + 1 == rounds;

    // Lose or slow a share of the function's reads, and a few of everyone else's
    uint64_t first_request = 0;
    const double drop_share = env.uniform() * 0.3;
    const double slow_share = env.uniform() * 0.3;
    env.completer.policy = [&env, func, drop_share, slow_share, &first_request](const Request& request,
                                                                                const gfr_ref::RequestView& view) {
      FaultPlan plan;
      const bool own = request.func == func;
      if (own && first_request == 0) first_request = env.cycle;

      // Other functions lose first issues only, so none of their streams aborts
      if (!own && view.reissue) return plan;
      const double draw = env.uniform();
      if (draw < (own ? drop_share : 0.01)) {
        plan.drop = true;
      } else if (draw < (own ? drop_share + slow_share : 0.02)) {
        plan.delay = static_cast<int>(timeout_cycles() + env.range(0, 3 * tick_cycles()));
      }
      return plan;
    };

    // The function's reads go first, so they take the lowest tags. Its streams may abort on a
    // second expiry before the reset.
    for (unsigned s : streams_of(env, func)) env.allow_abort(s);
    for (unsigned s : streams_of(env, func)) {
      const unsigned count = static_cast<unsigned>(env.range(0, 3));
      for (unsigned i = 0; i < count; ++i) {
        env.queue_desc(env.make_desc(s, static_cast<uint32_t>(env.range(1, 2048)), static_cast<unsigned>(env.range(0, 4095))));
      }
    }
    env.queue_desc(env.make_desc(streams_of(env, func)[0], static_cast<uint32_t>(env.range(64, 1024)), 0));
    if (!env.run_until([&first_request] { return first_request != 0; }, 5000, "the function's first read")) return false;
    bool feed = true;
    env.on_tick = [&env, &feed, func] {
      if (!feed) return;
      for (unsigned s = 0; s < CFG.streams; ++s) {
        if (env.ref.stream_func(s) == func || env.producer.pending[s].size() >= 2) continue;
        env.queue_desc(env.make_desc(s, static_cast<uint32_t>(env.range(1, 4096)), static_cast<unsigned>(env.range(0, 4095))));
      }
    };

    // Reset soon, after some completions, or after expiries
    const unsigned mode = static_cast<unsigned>(env.range(0, 2));
    modes[mode]++;
    const uint64_t wait = mode == 0 ? env.range(0, 120) : mode == 1 ? env.range(200, 1500)
                                                                     : timeout_cycles() + env.range(0, 3 * tick_cycles());
    env.run(wait);
    env.note("round %u: function %u reset %llu cycles after its first read (%s)", round + 1, func,
             static_cast<unsigned long long>(env.cycle - first_request),
             mode == 0 ? "reads in flight" : mode == 1 ? "completions returning" : "after expiries");
    if (!env.function_reset(func, 5000)) return false;
    if (env.uniform() < 0.3 && !env.function_reset(func, 5000)) return false;
    enable_all_of(env, func);
    for (unsigned s : streams_of(env, func)) env.queue_desc(env.make_desc(s, static_cast<uint32_t>(env.range(1, 3000)), 0x20));
    env.run(env.range(300, 1200));
    if (last) {
      feed = false;
      if (!env.drain(400000)) return false;
      if (!env.check_counters(false)) return false;
      if (!env.check_pools_idle()) return false;
    }
  }
  env.on_tick = nullptr;
  env.note("%u resets with reads in flight, %u with completions returning, %u after expiries", modes[0], modes[1],
           modes[2]);
  return env.ok();
}

}  // namespace tb
