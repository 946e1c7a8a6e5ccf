// Testbench environment around gfr_top

#include "tb_env.h"

#include <cstdarg>
#include <cstdio>
#include <cstring>

#include "gfr_host_mem.h"
#include "gfr_regs.h"
#include "tb_bits.h"
#include "verilated.h"
#if VM_TRACE
#include "verilated_vcd_c.h"
#endif

namespace tb {

namespace {

constexpr unsigned MAX_ERRORS_SHOWN = 25;
constexpr uint64_t REG_TIMEOUT = 5000;

const char* plusarg(int argc, char** argv, const char* key) {
  const size_t length = std::strlen(key);
  for (int i = 1; i < argc; ++i) {
    if (std::strncmp(argv[i], key, length) == 0) return argv[i] + length;
  }
  return nullptr;
}

}  // namespace

Env::Env(int argc, char** argv, const std::string& test_name)
    : name(test_name), ref(CFG.data_bytes, CFG.streams, CFG.funcs) {
  context_.reset(new VerilatedContext);
  context_->commandArgs(argc, argv);
  if (const char* value = plusarg(argc, argv, "+seed=")) seed = std::strtoull(value, nullptr, 0);
  if (plusarg(argc, argv, "+no_status_faults") != nullptr) no_status_faults = true;
  if (const char* value = plusarg(argc, argv, "+report=")) report_every_ = std::strtoull(value, nullptr, 0);
  next_report_ = report_every_;
  rng.seed(seed * 0x9E3779B97F4A7C15ull + 7);
  top = new Vgfr_top(context_.get());
#if VM_TRACE
  if (const char* value = plusarg(argc, argv, "+vcd=")) {
    context_->traceEverOn(true);
    trace_ = new VerilatedVcdC;
    top->trace(trace_, 99);
    trace_->open(value);
  }
#endif
  if (const char* value = plusarg(argc, argv, "+ports=")) port_log_ = std::fopen(value, "w");

  // Start with reset high so asserting it is an edge the asynchronous reset sees
  top->rst_n = 1;
  top->clk = 0;
  top->eval();

  req_id.resize(CFG.funcs);
  for (unsigned f = 0; f < CFG.funcs; ++f) req_id[f] = 0x100 + f;
  first_beat_cycle.assign(TDEST_STREAMS, 0);
  last_beat_cycle.assign(TDEST_STREAMS, 0);
  next_addr_ = 0x0000'4000'0000'0000ull + (range(0, 0xFFFF) << 24);
  controller.reset();
  completer.reset();
  consumer.reset();
  producer.reset();
  regs.reset();
  std::printf("[%s] build %s, seed %llu\n", name.c_str(), CFG.name, static_cast<unsigned long long>(seed));
}

Env::~Env() {
#if VM_TRACE
  if (trace_ != nullptr) {
    trace_->close();
    delete trace_;
  }
#endif
  if (port_log_ != nullptr) std::fclose(port_log_);
  top->final();
  delete top;
}

//
// Clocking
//

void Env::tick() {
  if (on_tick) on_tick();
  if (rst_n_ && !top->rst_n) reset_release_ = cycle;
  top->rst_n = rst_n_;
  controller.drive(*this);
  completer.drive(*this);
  consumer.drive(*this);
  producer.drive(*this);
  regs.drive(*this);

  top->clk = 0;
  top->eval();
#if VM_TRACE
  if (trace_ != nullptr) trace_->dump(cycle * 2);
#endif

  // The simulator applies an asynchronous reset on an edge only, so a flop whose reset net
  // started low is reset at the first clock. Check the ports from the second reset cycle on.
  if (!rst_n_) {
    if (reset_cycles_++ > 0) check_quiet_in_reset();
  } else {
    if (top->cpl_ready) {
      init_seen = true;
      cpl_ready_seen_ = true;
    } else if (cpl_ready_seen_) {
      error("completion ready dropped after initialization");
      cpl_ready_seen_ = false;
    }
    if (check_init_ports && !init_seen && !early_ready_reported_ && (top->s_desc_tready || top->rd_req_valid || top->m_axis_tvalid)) {
      error("port active before completion ready rose, %llu cycles after reset (tready %u, request %u, output %u)",
            static_cast<unsigned long long>(cycle - reset_release_), top->s_desc_tready, top->rd_req_valid,
            top->m_axis_tvalid);
      early_ready_reported_ = true;
    }
    controller.observe(*this);
    completer.observe(*this);
    producer.observe(*this);
    observe_output();
    regs.observe(*this);
  }

  top->clk = 1;
  top->eval();
#if VM_TRACE
  if (trace_ != nullptr) trace_->dump(cycle * 2 + 1);
#endif
  cycle++;

  // Watchdog
  const bool busy = ref.outstanding() > 0 || !producer.idle();
  if (!busy) last_progress_ = cycle;
  if (rst_n_ && busy && cycle - last_progress_ > watchdog) {
    error("watchdog: no progress for %llu cycles", static_cast<unsigned long long>(watchdog));
    dump_state();
    last_progress_ = cycle;
  }
  if (cycle >= next_report_) {
    next_report_ += report_every_;
    std::printf("[%s] cycle %llu: %llu beats out, %llu descriptors done, %zu in flight, %llu requests\n", name.c_str(),
                static_cast<unsigned long long>(cycle), static_cast<unsigned long long>(beats_out),
                static_cast<unsigned long long>(ref.descs_done()), ref.outstanding(),
                static_cast<unsigned long long>(completer.stats.requests));
    std::fflush(stdout);
  }
}

void Env::run(uint64_t cycles) {
  for (uint64_t i = 0; i < cycles && errors_ < MAX_ERRORS_SHOWN; ++i) tick();
}

bool Env::run_until(const std::function<bool()>& done, uint64_t limit, const char* what) {
  const uint64_t start = cycle;
  while (!done()) {
    if (cycle - start >= limit) {
      error("%s not reached within %llu cycles", what, static_cast<unsigned long long>(limit));
      return false;
    }
    if (errors_ >= MAX_ERRORS_SHOWN) return false;
    tick();
  }
  return true;
}

void Env::hold_reset(unsigned cycles) {
  rst_n_ = false;
  reset_cycles_ = 0;
  init_seen = false;
  early_ready_reported_ = false;
  cpl_ready_seen_ = false;
  out_hold_ = false;
  req_hold_ = false;
  controller.reset();
  completer.reset();
  consumer.reset();
  producer.reset();
  regs.reset();
  ref.clear();
  for (auto& queue : producer.pending) queue.clear();
  producer.loose.clear();
  completer.stats = CompleterStats();
  expect = Expect();
  for (unsigned f = 0; f < CFG.funcs; ++f) req_id[f] = 0x100 + f;
  for (unsigned i = 0; i < cycles; ++i) tick();
}

bool Env::wait_init() {
  const bool seen = run_until([this] { return init_seen; }, 20000, "end of initialization");
  note("initialization ended %llu cycles after reset", static_cast<unsigned long long>(cycle - reset_release_));
  const uint32_t status = reg_read(GFR_STATUS);
  if (!(status & GFR_STATUS_INIT_DONE)) error("STATUS.INIT_DONE low after completion ready rose (0x%08x)", status);
  return seen;
}

bool Env::reset_and_init(unsigned cycles) {
  hold_reset(cycles);
  release_reset();
  return wait_init();
}

void Env::check_quiet_in_reset() {
  if (top->s_desc_tready || top->cpl_ready || top->s_axil_awready || top->s_axil_wready || top->s_axil_arready) {
    error("a ready is high in reset (desc %u, cpl %u, aw %u, w %u, ar %u)", top->s_desc_tready, top->cpl_ready,
          top->s_axil_awready, top->s_axil_wready, top->s_axil_arready);
  }
  if (top->rd_req_valid || top->m_axis_tvalid || top->desc_ret_valid || top->s_axil_bvalid || top->s_axil_rvalid) {
    error("a valid is high in reset (request %u, output %u, slot return %u, b %u, r %u)", top->rd_req_valid,
          top->m_axis_tvalid, top->desc_ret_valid, top->s_axil_bvalid, top->s_axil_rvalid);
  }
}

//
// Output stream and scoreboard
//

void Env::observe_output() {
  Vgfr_top& out = *top;

  // Check valid held and beat stable until ready
  const unsigned words = (CFG.data_bytes + 3) / 4;
  std::vector<uint32_t> snapshot(words + 4);
  for (unsigned i = 0; i < CFG.data_bytes; ++i) {
    snapshot[i / 4] |= static_cast<uint32_t>(get_byte(out.m_axis_tdata, i)) << ((i % 4) * 8);
  }
  for (unsigned i = 0; i < CFG.data_bytes; ++i) snapshot[words + i / 32] |= get_bit(out.m_axis_tkeep, i) ? 1u << (i % 32) : 0;
  snapshot[words + 3] = (out.m_axis_tdest << 16) | (out.m_axis_tlast << 15) | out.m_axis_tuser;
  if (out_hold_ && (!out.m_axis_tvalid || snapshot != out_hold_data_)) error("output beat withdrawn or changed before TREADY");
  out_hold_ = out.m_axis_tvalid && !out.m_axis_tready;
  out_hold_data_ = snapshot;
  if (!out.m_axis_tvalid || !out.m_axis_tready) return;

  progress();
  beats_out++;
  const unsigned stream = out.m_axis_tdest;
  const unsigned err = static_cast<unsigned>(get_bits(out.m_axis_tuser, 0, 3));
  const unsigned user = static_cast<unsigned>(get_bits(out.m_axis_tuser, 3, 8));
  const bool last = out.m_axis_tlast;
  unsigned kept = 0;
  for (unsigned i = 0; i < CFG.data_bytes; ++i) kept += get_bit(out.m_axis_tkeep, i) ? 1 : 0;
  if (kept == CFG.data_bytes) full_beats_out++;
  if (port_log_ != nullptr) {
    std::fprintf(port_log_, "%llu out stream %u keep %u last %u err %u user %u\n",
                 static_cast<unsigned long long>(cycle), stream, kept, last, err, user);
  }
  if (stream >= CFG.streams) {
    error("output beat on TDEST %u, outside the build's streams", stream);
    return;
  }
  consumer.on_beat(*this, stream);
  if (err == gfr_ref::ERR_RESET) {
    null_beats++;
    error("null beat on stream %u with no function reset", stream);
    return;
  }

  gfr_ref::Beat expected;
  std::string why;
  gfr_ref::DescEntry* desc = ref.head(stream);
  if (!ref.predict(stream, expected, why)) {
    error("stream %u beat at cycle %llu: %s", stream, static_cast<unsigned long long>(cycle), why.c_str());
    if (desc != nullptr) ref.advance(stream);
    return;
  }
  const unsigned beat_index = desc->next_beat;
  const uint64_t desc_addr = desc->desc.addr;
  const uint64_t desc_id = desc->id;

  // Compare with the reference model
  std::string mismatch;
  char text[200];
  if (last != expected.last) {
    std::snprintf(text, sizeof text, " TLAST %u expected %u;", last, expected.last);
    mismatch += text;
  }
  if (err != expected.err) {
    std::snprintf(text, sizeof text, " error %u expected %u;", err, expected.err);
    mismatch += text;
  }
  if (user != expected.user) {
    std::snprintf(text, sizeof text, " user 0x%02x expected 0x%02x;", user, expected.user);
    mismatch += text;
  }
  for (unsigned i = 0; i < CFG.data_bytes; ++i) {
    const bool keep = get_bit(out.m_axis_tkeep, i);
    if (keep != (expected.keep[i] != 0)) {
      std::snprintf(text, sizeof text, " TKEEP byte %u is %u;", i, keep);
      mismatch += text;
      break;
    }
  }
  for (unsigned i = 0; i < CFG.data_bytes; ++i) {
    if (!expected.keep[i]) continue;
    const uint8_t value = get_byte(out.m_axis_tdata, i);
    if (value != expected.data[i]) {
      std::snprintf(text, sizeof text, " byte %u is 0x%02x expected 0x%02x;", i, value, expected.data[i]);
      mismatch += text;
      break;
    }
  }

  // Check clean beats against host memory
  if (err == gfr_ref::ERR_NONE) {
    for (unsigned i = 0; i < CFG.data_bytes; ++i) {
      if (!get_bit(out.m_axis_tkeep, i)) continue;
      const uint64_t addr = desc_addr + static_cast<uint64_t>(beat_index) * CFG.data_bytes + i;
      if (get_byte(out.m_axis_tdata, i) != gfr_ref::host_byte(addr)) {
        std::snprintf(text, sizeof text, " byte %u differs from memory at 0x%llx;", i,
                      static_cast<unsigned long long>(addr));
        mismatch += text;
        break;
      }
    }
  }
  if (!mismatch.empty()) {
    error("stream %u descriptor %llu (0x%llx) beat %u:%s", stream, static_cast<unsigned long long>(desc_id),
          static_cast<unsigned long long>(desc_addr), beat_index, mismatch.c_str());
  }
  if (beat_index == 0) first_beat_cycle[stream] = cycle;
  last_beat_cycle[stream] = cycle;
  if (expected.last) expect.desc_done++;
  ref.advance(stream);
}

void Env::on_request(const Request& request) {
  if (port_log_ != nullptr) {
    std::fprintf(port_log_, "%llu request tag %u addr 0x%llx length %u func %u\n",
                 static_cast<unsigned long long>(cycle), request.tag, static_cast<unsigned long long>(request.addr),
                 request.length, request.func);
  }
  completer.accept(*this, request);
}

void Env::on_descriptor(const gfr_ref::Descriptor& desc) {
  const unsigned cause = ref.validate(desc);
  if (port_log_ != nullptr) {
    std::fprintf(port_log_, "%llu descriptor addr 0x%llx length %u stream %u func %u cause %u\n",
                 static_cast<unsigned long long>(cycle), static_cast<unsigned long long>(desc.addr), desc.length,
                 desc.stream, desc.func, cause);
  }
  if (cause == gfr_ref::DESC_OK) {
    ref.accept(desc);
    expect.desc_accepted++;
  } else {
    expect.desc_malformed++;
  }
}

//
// Registers
//

uint32_t Env::reg_read(uint32_t addr, unsigned* resp) {
  auto op = regs.start(false, addr, 0);
  run_until([&op] { return op->done; }, REG_TIMEOUT, "register read");
  if (resp != nullptr) *resp = op->resp;
  if (port_log_ != nullptr) {
    std::fprintf(port_log_, "%llu read 0x%04x = 0x%08x resp %u\n", static_cast<unsigned long long>(cycle), addr,
                 op->data, op->resp);
  }
  return op->data;
}

void Env::reg_write(uint32_t addr, uint32_t data, unsigned* resp) {
  auto op = regs.start(true, addr, data);
  run_until([&op] { return op->done; }, REG_TIMEOUT, "register write");
  if (resp != nullptr) *resp = op->resp;
  if (port_log_ != nullptr) {
    std::fprintf(port_log_, "%llu write 0x%04x = 0x%08x resp %u\n", static_cast<unsigned long long>(cycle), addr, data,
                 op->resp);
  }
}

bool Env::configure(bool enable_all) {
  const uint32_t id = reg_read(GFR_ID);
  if (id != GFR_ID_VALUE) error("ID reads 0x%08x", id);
  const uint32_t build = reg_read(GFR_BUILD);
  if (GFR_BUILD_DATA_BYTES(build) != CFG.data_bytes || GFR_BUILD_STREAMS(build) != CFG.streams ||
      GFR_BUILD_FUNCS(build) != CFG.funcs || GFR_BUILD_LOG2_TAGS(build) != CFG.log2_tags()) {
    error("BUILD reads 0x%08x for the %s build", build, CFG.name);
  }
  for (unsigned f = 0; f < CFG.funcs; ++f) {
    const uint32_t value = reg_read(GFR_FN_REQ_ID(f));
    if (value != 0x100 + f) error("FN_REQ_ID(%u) resets to 0x%04x", f, value);
    req_id[f] = value & 0xFFFF;
  }
  if (enable_all) {
    for (unsigned f = 0; f < CFG.funcs; ++f) enable_func(f, true);
    for (unsigned s = 0; s < CFG.streams; ++s) enable_stream(s, true);
  }
  return true;
}

void Env::enable_stream(unsigned stream, bool on) {
  reg_write(GFR_ST_CTRL(stream), on ? GFR_ST_CTRL_ENABLE : 0);
  ref.set_stream_enable(stream, on);
}

void Env::enable_func(unsigned func, bool on) {
  reg_write(GFR_FN_CTRL(func), on ? GFR_FN_CTRL_ENABLE : 0);
  ref.set_func_enable(func, on);
}

bool Env::commit_func(unsigned func) {
  reg_write(GFR_FN_CTRL(func), (ref.func_enabled(func) ? GFR_FN_CTRL_ENABLE : 0) | GFR_FN_CTRL_COMMIT);
  const uint64_t start = cycle;
  while (cycle - start < 20000) {
    const uint32_t status = reg_read(GFR_FN_STATUS(func));
    const uint32_t ctrl = reg_read(GFR_FN_CTRL(func));
    if (!(status & GFR_FN_STATUS_COMMIT_PENDING) && !(ctrl & GFR_FN_CTRL_COMMIT)) return true;
    if (!ok()) return false;
  }
  error("commit of function %u still pending after 20000 cycles", func);
  return false;
}

bool Env::set_mrrs(unsigned func, unsigned code) {
  reg_write(GFR_FN_SH_MRRS(func), code);
  if (!commit_func(func)) return false;
  const uint32_t live = reg_read(GFR_FN_LIVE_MRRS(func));
  if (live != code) {
    error("FN_LIVE_MRRS(%u) reads %u after committing %u", func, live, code);
    return false;
  }
  ref.set_func_mrrs(func, 128u << code);
  return true;
}

uint32_t Env::counter(unsigned bank, unsigned event) { return reg_read(GFR_CNT(bank, event)); }

bool Env::expect_counter(unsigned bank, unsigned event, uint64_t expected, const char* what) {
  const uint32_t value = counter(bank, event);
  if (value != static_cast<uint32_t>(expected)) {
    error("counter %s (bank %u) reads %u, expected %llu", what, bank, value, static_cast<unsigned long long>(expected));
    return false;
  }
  return true;
}

bool Env::check_counters(bool exact_reads) {
  const CompleterStats& st = completer.stats;
  const unsigned bank = GFR_CNT_GLOBAL_BANK;
  const uint64_t reads = st.requests - st.reissues;
  std::printf("[%s] checking counters: %llu descriptors, %llu reads, %llu reissues\n", name.c_str(),
              static_cast<unsigned long long>(expect.desc_accepted), static_cast<unsigned long long>(reads),
              static_cast<unsigned long long>(st.reissues));
  expect_counter(bank, GFR_EVT_DESC_ACCEPTED, expect.desc_accepted, "desc_accepted");
  expect_counter(bank, GFR_EVT_DESC_MALFORMED, expect.desc_malformed, "desc_malformed");
  expect_counter(bank, GFR_EVT_DESC_DONE, expect.desc_done, "desc_done");
  expect_counter(bank, GFR_EVT_CPL_UR, st.ur, "cpl_ur");
  expect_counter(bank, GFR_EVT_CPL_CA, st.ca, "cpl_ca");
  expect_counter(bank, GFR_EVT_CPL_POISONED, st.poisoned, "cpl_poisoned");
  expect_counter(bank, GFR_EVT_CPL_UNEXPECTED, st.bogus[BOGUS_UNEXPECTED], "cpl_unexpected");
  expect_counter(bank, GFR_EVT_CPL_WRONG_REQ, st.bogus[BOGUS_WRONG_REQ], "cpl_wrong_req");
  const uint64_t missized = st.bogus[BOGUS_BYTE_COUNT] + st.bogus[BOGUS_LOWER_ADDR] + st.bogus[BOGUS_LENGTH] +
                            st.bogus[BOGUS_BOUNDARY] + st.bogus[BOGUS_OUT_OF_ORDER];
  expect_counter(bank, GFR_EVT_CPL_MISSIZED, missized, "cpl_missized");
  if (exact_reads) {
    expect_counter(bank, GFR_EVT_READ_REISSUED, st.reissues, "read_reissued");
    expect_counter(bank, GFR_EVT_READ_TIMEOUT, st.reissues, "read_timeout");
    expect_counter(bank, GFR_EVT_CPL_LATE, st.late, "cpl_late");
  }
  const uint32_t issued = counter(bank, GFR_EVT_READ_ISSUED);
  if (issued != static_cast<uint32_t>(reads) && issued != static_cast<uint32_t>(st.requests)) {
    error("counter read_issued reads %u, expected %llu reads (%llu requests)", issued,
          static_cast<unsigned long long>(reads), static_cast<unsigned long long>(st.requests));
  }
  expect_counter(bank, GFR_EVT_READ_RELEASED, reads, "read_released");
  // Without exact reads, completions that raced an expiry may have been discarded
  const uint32_t accepted = counter(bank, GFR_EVT_CPL_ACCEPTED);
  const uint32_t lowest = exact_reads ? static_cast<uint32_t>(st.good) : 0;
  if (accepted < lowest || accepted > static_cast<uint32_t>(st.good + st.poisoned + st.ur + st.ca)) {
    error("counter cpl_accepted reads %u, expected %llu to %llu", accepted, static_cast<unsigned long long>(st.good),
          static_cast<unsigned long long>(st.good + st.poisoned + st.ur + st.ca));
  }

  // Per-function banks add up to the totals
  const unsigned events[] = {GFR_EVT_DESC_ACCEPTED, GFR_EVT_READ_ISSUED, GFR_EVT_CPL_ACCEPTED, GFR_EVT_DESC_DONE};
  for (unsigned event : events) {
    uint32_t sum = 0;
    for (unsigned f = 0; f < CFG.funcs; ++f) sum += counter(f, event);
    const uint32_t total = counter(bank, event);
    if (sum != total) error("counter %u of the functions adds up to %u, total reads %u", event, sum, total);
  }
  return ok();
}

//
// Traffic
//

uint64_t Env::alloc_addr(uint32_t length, unsigned offset) {
  const uint64_t gap = range(0, 3) * 4096;
  next_addr_ = ((next_addr_ + gap + 4095) & ~4095ull) + offset;
  const uint64_t addr = next_addr_;
  next_addr_ += length;
  return addr;
}

gfr_ref::Descriptor Env::make_desc(unsigned stream, uint32_t length, unsigned offset) {
  gfr_ref::Descriptor desc;
  desc.addr = alloc_addr(length, offset);
  desc.length = length;
  desc.stream = stream;
  desc.func = ref.stream_func(stream);
  desc.irq_on_done = false;
  desc.user = static_cast<uint8_t>(range(0, 255));
  return desc;
}

bool Env::idle() const { return ref.outstanding() == 0 && producer.idle(); }

bool Env::drain(uint64_t limit) {
  std::printf("[%s] draining %zu descriptors\n", name.c_str(), ref.outstanding() + producer.queued());
  const bool drained = run_until([this] { return idle() && completer.idle(); }, limit, "drain of every stream");
  if (!drained) dump_state();
  run(200);
  return drained;
}

void Env::dump_state() {
  std::printf("[%s] state at cycle %llu: NP limit %u, %u requests outstanding at the controller\n", name.c_str(),
              static_cast<unsigned long long>(cycle), controller.limit(), controller.outstanding());
  for (unsigned s = 0; s < CFG.streams; ++s) {
    gfr_ref::DescEntry* desc = ref.head(s);
    if (desc == nullptr && producer.pending[s].empty()) continue;
    std::printf("  stream %u: head 0x%llx len %u beat %u/%u, %zu reads cut, credits %lld, %zu waiting, %u slots\n", s,
                desc ? static_cast<unsigned long long>(desc->desc.addr) : 0ull, desc ? desc->desc.length : 0,
                desc ? desc->next_beat : 0, desc ? desc->beats : 0, desc ? desc->reads.size() : 0,
                static_cast<long long>(consumer.available(s)), producer.pending[s].size(), producer.slots(s));
  }
  std::printf("%s", completer.describe().c_str());
}

//
// Results
//

void Env::error(const char* fmt, ...) {
  errors_++;
  if (errors_ > MAX_ERRORS_SHOWN) return;
  char text[1024];
  va_list args;
  va_start(args, fmt);
  std::vsnprintf(text, sizeof text, fmt, args);
  va_end(args);
  std::printf("[%s] ERROR cycle %llu: %s\n", name.c_str(), static_cast<unsigned long long>(cycle), text);
  if (errors_ == MAX_ERRORS_SHOWN) std::printf("[%s] further errors not shown\n", name.c_str());
  std::fflush(stdout);
}

void Env::note(const char* fmt, ...) {
  char text[1024];
  va_list args;
  va_start(args, fmt);
  std::vsnprintf(text, sizeof text, fmt, args);
  va_end(args);
  std::printf("[%s] %s\n", name.c_str(), text);
  std::fflush(stdout);
}

int Env::finish() {
  if (errors_ == 0) {
    std::printf("PASS %s\n", name.c_str());
  } else {
    std::printf("[%s] %u errors\n", name.c_str(), errors_);
    std::printf("FAIL %s\n", name.c_str());
  }
  std::fflush(stdout);
  return errors_ == 0 ? 0 : 1;
}

}  // namespace tb
