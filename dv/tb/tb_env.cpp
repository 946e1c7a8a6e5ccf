// Testbench environment around gfr_top

#include "tb_env.h"

#include <algorithm>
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
#if VM_COVERAGE
#include "verilated_cov.h"
#endif

namespace tb {

namespace {

constexpr unsigned MAX_ERRORS_SHOWN = 25;
constexpr uint64_t REG_TIMEOUT = 5000;

// Cycles after RESET_DONE is read in which beats already in the output stage may still leave
constexpr uint64_t RESET_GRACE = 16;


const char* plusarg(int argc, char** argv, const char* key) {
  const size_t length = std::strlen(key);
  for (int i = 1; i < argc; ++i) {
    if (std::strncmp(argv[i], key, length) == 0) return argv[i] + length;
  }
  return nullptr;
}

}  // namespace

Env::Env(int argc, char** argv, const std::string& test_name)
    : name(test_name), ref(CFG.data_bytes, CFG.streams, CFG.funcs), guard(CFG.streams, CFG.funcs) {
  context_.reset(new VerilatedContext);
  context_->commandArgs(argc, argv);
  if (const char* value = plusarg(argc, argv, "+seed=")) seed = std::strtoull(value, nullptr, 0);
  if (plusarg(argc, argv, "+no_status_faults") != nullptr) no_status_faults = true;
  if (const char* value = plusarg(argc, argv, "+report=")) report_every_ = std::strtoull(value, nullptr, 0);
  if (const char* value = plusarg(argc, argv, "+guard_share=")) guard_mix.share = std::strtod(value, nullptr);
  if (const char* value = plusarg(argc, argv, "+guard_damage=")) guard_mix.damage = std::strtod(value, nullptr);
  if (const char* value = plusarg(argc, argv, "+guard_escape=")) guard_mix.escape = std::strtod(value, nullptr);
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
  stream_beats.assign(TDEST_STREAMS, 0);
  fence_.assign(CFG.funcs, FENCE_OPEN);
  fence_base_.assign(CFG.funcs, 0);
  reset_write_cycle_.assign(CFG.funcs, 0);
  reset_done_cycle_.assign(CFG.funcs, 0);
  reset_answer_cycle_.assign(CFG.funcs, 0);
  reset_op_.assign(CFG.funcs, nullptr);
  reset_grace_end_.assign(CFG.funcs, 0);
  guard_marks.status.assign(CFG.funcs, 0);
  next_addr_ = 0x0000'4000'0000'0000ull + (range(0, 0xFFFF) << 24);
  controller.reset();
  completer.reset();
  consumer.reset();
  producer.reset();
  regs.reset();

  // Tell the model when each read's current issue can expire at the earliest
  ref.expiry_from = [this](const gfr_ref::ReadEntry& read) {
    const IssueRecord* record = expiry.latest(read.addr);
    if (record == nullptr || record->issue != read.issues) return gfr_ref::RefModel::NO_CYCLE;
    if (expiry.safe(*record)) return gfr_ref::RefModel::NO_CYCLE;
    return expiry.expiry_low(*record, cycle);
  };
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
#if VM_COVERAGE
  context_->coveragep()->write();
#endif
  delete top;
}

//
// Clocking
//

void Env::tick() {
  ref.now = cycle;
  if (on_tick) on_tick();
  if (rst_n_ && !top->rst_n) reset_release_ = cycle;
  top->rst_n = rst_n_;
  controller.drive(*this);
  completer.drive(*this);
  consumer.drive(*this);
  producer.drive(*this);
  regs.drive(*this);
  top->s_axil_wstrb = write_strobe_;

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
      if (!init_seen) init_cycle = cycle;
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
    if (on_observe) on_observe();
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
  guard.clear();
  guard_marks.capture = 0;
  guard_marks.status.assign(CFG.funcs, 0);
  for (auto& queue : producer.pending) queue.clear();
  producer.loose.clear();
  completer.stats = CompleterStats();
  expect = Expect();
  expiry.clear(cycle);
  ledger.clear();
  for (unsigned f = 0; f < CFG.funcs; ++f) req_id[f] = 0x100 + f;
  fence_.assign(CFG.funcs, FENCE_OPEN);
  reset_op_.assign(CFG.funcs, nullptr);
  fence_base_.assign(CFG.funcs, 0);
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
  const bool guard_bit = get_bit(out.m_axis_tuser, TUSER_GUARD_BIT);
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
  stream_beats[stream]++;

  // Null beat closing a stream at a function reset
  if (err == gfr_ref::ERR_RESET) {
    null_beats++;
    expect.null_beats++;
    last_beat_cycle[stream] = cycle;
    bool data_zero = true;
    for (unsigned i = 0; i < CFG.data_bytes; ++i) data_zero = data_zero && get_byte(out.m_axis_tdata, i) == 0;
    if (kept != 0 || !last || user != 0 || !data_zero || guard_bit) {
      error("null beat on stream %u: %u bytes kept, TLAST %u, user 0x%02x, guard %u, data %s", stream, kept, last, user,
            guard_bit, data_zero ? "zero" : "not zero");
    }
    guard.on_null_beat(stream);
    std::string why;
    if (!ref.take_null_beat(stream, why)) error("%s", why.c_str());
    return;
  }
  if (ref.null_owed(stream)) {
    error("stream %u sent a data beat after its reset ended with a null beat still owed", stream);
    return;
  }

  // Streams that may abort are checked by the prefix rule
  if (ref.abort_mode(stream)) {
    gfr_ref::DescEntry* head = ref.head(stream);
    gfr_ref::Beat seen;
    seen.data.assign(CFG.data_bytes, 0);
    seen.keep.assign(CFG.data_bytes, 0);
    for (unsigned i = 0; i < CFG.data_bytes; ++i) {
      seen.data[i] = get_byte(out.m_axis_tdata, i);
      seen.keep[i] = get_bit(out.m_axis_tkeep, i) ? 1 : 0;
    }
    seen.last = last;
    seen.err = err;
    seen.user = user;
    seen.dest = stream;
    std::string why;
    if (head == nullptr) {
      error("stream %u beat at cycle %llu: no descriptor expected on this stream", stream,
            static_cast<unsigned long long>(cycle));
      return;
    }
    const unsigned beat_index = head->next_beat;
    std::vector<uint8_t> codes;
    if (!ref.match_abort(stream, seen, why, &codes)) {
      error("stream %u descriptor %llu (0x%llx) beat %u: %s", stream, static_cast<unsigned long long>(head->id),
            static_cast<unsigned long long>(head->desc.addr), beat_index, why.c_str());
    }
    if (guard.on_beat(*head, beat_index, seen.data, codes, kept, err, cycle) != guard_bit) {
      error("stream %u descriptor %llu (0x%llx) beat %u: guard bit %u expected %u", stream,
            static_cast<unsigned long long>(head->id), static_cast<unsigned long long>(head->desc.addr), beat_index,
            guard_bit, !guard_bit);
    }
    if (beat_index == 0) first_beat_cycle[stream] = cycle;
    last_beat_cycle[stream] = cycle;
    if (last) expect.desc_done++;
    ref.advance(stream);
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
  unsigned expected_count = 0;
  for (unsigned i = 0; i < CFG.data_bytes; ++i) expected_count += expected.keep[i] ? 1 : 0;
  expected.guard = guard.on_beat(*desc, beat_index, expected.data, expected.codes, expected_count, expected.err, cycle);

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
  if (guard_bit != expected.guard) {
    std::snprintf(text, sizeof text, " guard %u expected %u;", guard_bit, expected.guard);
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

  // After the reset write's answer only reads that were already in the skid may follow, and the
  // skid hands them out ahead of any read that entered after the reset
  if (request.func < CFG.funcs && fence_[request.func] != FENCE_OPEN) {
    const unsigned func = request.func;
    const uint64_t place = completer.stats.requests - fence_base_[func];
    if (fence_[func] == FENCE_CLOSED && place >= REQ_SKID_DEPTH) {
      error("read request tag %u addr 0x%llx of function %u sent after its reset write, as request %llu taken after "
            "the answer (taken at cycle %llu, answered at %llu)",
            request.tag, static_cast<unsigned long long>(request.addr), func, static_cast<unsigned long long>(place + 1),
            static_cast<unsigned long long>(reset_write_cycle_[func]), static_cast<unsigned long long>(reset_answer_cycle_[func]));
    }
    expect.reads_unsure++;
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
  } else if (cause == gfr_ref::DESC_STREAM_RESET && ref.reset_window(desc.func)) {
    // Taken or dropped depending on when the reset write lands; either way it never leaves
    gfr_ref::DescEntry& entry = ref.accept(desc);
    entry.doom = gfr_ref::DOOM_UNSURE;
    expect.desc_unsure++;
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

void Env::reg_write_strobe(uint32_t addr, uint32_t data, unsigned strobe, unsigned* resp) {
  write_strobe_ = strobe & 0xF;
  reg_write(addr, data, resp);
  write_strobe_ = 0xF;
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
  if (on && !ref.func_in_reset(func)) fence_[func] = FENCE_OPEN;
}

//
// Function reset and stream abort
//

void Env::reset_write(unsigned func, uint32_t extra) {
  note("function reset of function %u at cycle %llu", func, static_cast<unsigned long long>(cycle));
  expect.reads_unsure += ref.reset_begin(func);
  expect.resets++;
  fence_[func] = FENCE_WINDOW;
  auto op = regs.start(true, GFR_FN_CTRL(func), GFR_FN_CTRL_RESET | extra);
  reset_op_[func] = op;
  run_until([&op] { return op->done; }, REG_TIMEOUT, "function reset write");
  reset_write_cycle_[func] = op->accept_cycle;
  reset_answer_cycle_[func] = op->done_cycle;
  reset_grace_end_[func] = op->done_cycle + RESET_DROP_CYCLES;
  if (op->resp != 0) error("FN_CTRL(%u) reset write answered %u", func, op->resp);
  if (port_log_ != nullptr) {
    std::fprintf(port_log_, "%llu reset of function %u taken at %llu\n", static_cast<unsigned long long>(cycle), func,
                 static_cast<unsigned long long>(op->accept_cycle));
  }
  ref.reset_written(func);

  // Count the requests taken so far, so that those still in the skid can be told apart
  fence_[func] = FENCE_CLOSED;
  fence_base_[func] = completer.stats.requests;
}

bool Env::wait_reset_done(unsigned func, uint64_t limit) {
  const uint64_t start = cycle;
  bool busy_seen = false;
  bool ctrl_idle_seen = false;
  while (true) {
    const uint32_t ctrl = reg_read(GFR_FN_CTRL(func));
    const uint32_t status = reg_read(GFR_FN_STATUS(func));
    const bool ctrl_busy = (ctrl & GFR_FN_CTRL_RESET) != 0;
    const bool busy = (status & GFR_FN_STATUS_RESET_BUSY) != 0;
    if (ctrl & GFR_FN_CTRL_ENABLE) error("FN_CTRL(%u) reads 0x%x, enabled, during its reset", func, ctrl);
    if (ctrl_idle_seen && (busy || ctrl_busy)) error("function %u reads reset busy again after reading idle", func);
    if (!ctrl_busy && busy) error("FN_CTRL(%u) bit 2 read 0 before FN_STATUS bit 1 read 1", func);
    ctrl_idle_seen = ctrl_idle_seen || !ctrl_busy;
    if (!busy) break;
    busy_seen = true;
    if (error_limit()) return false;
    if (cycle - start > limit) {
      error("function %u still in reset %llu cycles after the write", func, static_cast<unsigned long long>(cycle - start));
      return false;
    }
  }
  reset_done_cycle_[func] = cycle;
  note("function %u reset done seen %llu cycles after the write%s", func,
       static_cast<unsigned long long>(cycle - reset_write_cycle_[func]), busy_seen ? "" : " (never read busy)");

  // Registers of a finished reset
  const uint32_t irq_status = reg_read(GFR_FN_IRQ_STATUS(func));
  const uint32_t irq_enable = reg_read(GFR_FN_IRQ_ENABLE(func));
  if (!(irq_status & GFR_FIRQ_RESET_DONE)) error("FN_IRQ_STATUS(%u) 0x%x lacks RESET_DONE", func, irq_status);
  if (get_bit(top->irq_func, func) != ((irq_status & irq_enable) != 0)) {
    error("interrupt line of function %u is %u with status 0x%x and enable 0x%x", func,
          get_bit(top->irq_func, func) ? 1u : 0u, irq_status, irq_enable);
  }
  const uint32_t tags = reg_read(GFR_FN_TAGS_USED(func));
  const uint32_t blocks = reg_read(GFR_FN_BLKS_USED(func));
  if (tags != 0 || blocks != 0) error("function %u holds %u tags and %u blocks after its reset", func, tags, blocks);
  for (unsigned s = 0; s < CFG.streams; ++s) {
    if (ref.stream_func(s) != func) continue;
    const uint32_t st_ctrl = reg_read(GFR_ST_CTRL(s));
    const uint32_t st_status = reg_read(GFR_ST_STATUS(s));
    if (st_ctrl & GFR_ST_CTRL_ENABLE) error("ST_CTRL(%u) reads enabled after the reset of function %u", s, func);
    if (st_status & GFR_ST_STATUS_HALTED) error("stream %u still halted after the reset of function %u", s, func);
    if (GFR_ST_STATUS_BLKS_USED(st_status) != 0) {
      error("stream %u holds %u blocks after the reset of function %u", s, GFR_ST_STATUS_BLKS_USED(st_status), func);
    }
  }

  // Close the output prefixes, then every queued descriptor must have had its slot back
  run(RESET_GRACE);
  ref.reset_done(func);
  for (unsigned s = 0; s < CFG.streams; ++s) {
    if (ref.stream_func(s) != func || !producer.pending[s].empty()) continue;
    if (producer.slots(s) != static_cast<int>(CFG.desc_depth)) {
      error("stream %u has %d of %u descriptor slots back after the reset of function %u", s, producer.slots(s),
            CFG.desc_depth, func);
    }
  }
  return !error_limit();
}

bool Env::function_reset(unsigned func, uint64_t limit) {
  reset_write(func);
  return wait_reset_done(func, limit);
}

void Env::allow_abort(unsigned stream, bool on) {
  ref.set_abort_allowed(stream, on);
  if (on) completer.watch_stream(*this, stream);
  if (on) expect.abort_used = true;
}

bool Env::poll_reg(uint32_t addr, const std::function<bool(uint32_t)>& until, uint64_t limit, const char* what,
                   uint32_t* last) {
  const uint64_t start = cycle;
  while (true) {
    const uint32_t value = reg_read(addr);
    if (last != nullptr) *last = value;
    if (until(value)) return true;
    if (error_limit()) return false;
    if (cycle - start > limit) {
      error("%s not seen within %llu cycles (register 0x%04x reads 0x%08x)", what, static_cast<unsigned long long>(limit),
            addr, value);
      return false;
    }
  }
}

bool Env::check_pools_idle() {
  for (unsigned f = 0; f < CFG.funcs; ++f) {
    const uint32_t tags = reg_read(GFR_FN_TAGS_USED(f));
    const uint32_t blocks = reg_read(GFR_FN_BLKS_USED(f));
    if (tags != 0 || blocks != 0) error("idle function %u holds %u tags and %u blocks", f, tags, blocks);
  }
  for (unsigned s = 0; s < CFG.streams; ++s) {
    const uint32_t status = reg_read(GFR_ST_STATUS(s));
    if (GFR_ST_STATUS_BLKS_USED(status) != 0) {
      error("idle stream %u holds %u blocks", s, GFR_ST_STATUS_BLKS_USED(status));
    }
  }
  return ok();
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

bool Env::expect_counter_range(unsigned bank, unsigned event, uint64_t low, uint64_t high, const char* what) {
  if (low == high) return expect_counter(bank, event, low, what);
  const uint32_t value = counter(bank, event);
  if (value < static_cast<uint32_t>(low) || value > static_cast<uint32_t>(high)) {
    error("counter %s (bank %u) reads %u, expected %llu to %llu", what, bank, value, static_cast<unsigned long long>(low),
          static_cast<unsigned long long>(high));
    return false;
  }
  return true;
}

bool Env::check_counters(bool exact_reads) {
  const CompleterStats& st = completer.stats;
  const unsigned bank = GFR_CNT_GLOBAL_BANK;
  const uint64_t reads = st.requests - st.reissues;
  uint64_t copies_maybe = 0;
  for (unsigned kind = 0; kind < BOGUS_KINDS; ++kind) copies_maybe += st.bogus_maybe[kind];
  std::printf("[%s] checking counters: %llu descriptors, %llu reads, %llu reissues, %llu discarded copies that raced "
              "a reset or an abort\n",
              name.c_str(), static_cast<unsigned long long>(expect.desc_accepted), static_cast<unsigned long long>(reads),
              static_cast<unsigned long long>(st.reissues), static_cast<unsigned long long>(copies_maybe));

  // A descriptor in a reset write's window counts as accepted or malformed, never both
  const uint64_t unsure = expect.desc_unsure;
  expect_counter_range(bank, GFR_EVT_DESC_ACCEPTED, expect.desc_accepted, expect.desc_accepted + unsure,
                       "desc_accepted");
  expect_counter_range(bank, GFR_EVT_DESC_MALFORMED, expect.desc_malformed, expect.desc_malformed + unsure,
                       "desc_malformed");
  if (unsure > 0) {
    const uint32_t total = counter(bank, GFR_EVT_DESC_ACCEPTED) + counter(bank, GFR_EVT_DESC_MALFORMED);
    if (total != static_cast<uint32_t>(expect.desc_accepted + expect.desc_malformed + unsure)) {
      error("desc_accepted and desc_malformed add up to %u, expected %llu", total,
            static_cast<unsigned long long>(expect.desc_accepted + expect.desc_malformed + unsure));
    }
  }

  // Whether a descriptor closed by a null beat counts as done is left open
  expect_counter_range(bank, GFR_EVT_DESC_DONE, expect.desc_done, expect.desc_done + expect.null_beats, "desc_done");
  if (copies_maybe + st.maybe_free + st.orphans > 0) {
    note("%llu discarded copies may count as late, %llu completions behind them may count as unexpected, %llu "
         "dropped after their tag was given to a new read",
         static_cast<unsigned long long>(copies_maybe), static_cast<unsigned long long>(st.maybe_free),
         static_cast<unsigned long long>(st.orphans));
  }
  check_classes();
  if (exact_reads) {
    expect_counter(bank, GFR_EVT_READ_REISSUED, st.reissues, "read_reissued");
    if (expect.abort_used) {
      // A second expiry of a reissued read counts as a timeout too
      expect_counter_range(bank, GFR_EVT_READ_TIMEOUT, st.reissues, st.reissues + st.drops, "read_timeout");
    } else {
      expect_counter(bank, GFR_EVT_READ_TIMEOUT, st.reissues, "read_timeout");
    }
  }
  const uint32_t issued = counter(bank, GFR_EVT_READ_ISSUED);
  const bool issued_exact = issued == static_cast<uint32_t>(reads) || issued == static_cast<uint32_t>(st.requests);
  if (expect.abort_used ? issued < static_cast<uint32_t>(reads) : !issued_exact) {
    error("counter read_issued reads %u, expected %llu reads (%llu requests)", issued,
          static_cast<unsigned long long>(reads), static_cast<unsigned long long>(st.requests));
  }

  // Reads cut off by a reset may or may not have been released, and whether the flush
  // reads of a halted stream count is left open
  const uint64_t released_low = reads > expect.reads_unsure ? reads - expect.reads_unsure : 0;
  const uint64_t released_high = expect.abort_used ? 0xFFFFFFFFull : reads;
  expect_counter_range(bank, GFR_EVT_READ_RELEASED, released_low, released_high, "read_released");

  // Per-function banks add up to the totals
  const unsigned events[] = {GFR_EVT_DESC_ACCEPTED, GFR_EVT_READ_ISSUED, GFR_EVT_CPL_ACCEPTED, GFR_EVT_DESC_DONE,
                             GFR_EVT_CPL_WRONG_REQ, GFR_EVT_CPL_MISSIZED, GFR_EVT_CPL_LATE, GFR_EVT_CPL_UR,
                             GFR_EVT_CPL_CA,        GFR_EVT_CPL_POISONED};
  for (unsigned event : events) {
    uint32_t sum = 0;
    for (unsigned f = 0; f < CFG.funcs; ++f) sum += counter(f, event);
    const uint32_t total = counter(bank, event);
    if (sum != total) error("counter %u of the functions adds up to %u, total reads %u", event, sum, total);
  }
  check_guard_registers(*this);
  return ok();
}

// Completion counters of one bank by class. A UR or CA completion ends its read and delivers
// no data, so it counts in CPL_UR or CPL_CA alone, while a poisoned one is accepted and counts in
// CPL_ACCEPTED and CPL_POISONED both.
ClassCounts Env::class_counters(unsigned bank) {
  ClassCounts counts;
  const int64_t accepted = counter(bank, GFR_EVT_CPL_ACCEPTED);
  counts.count[CLASS_POISONED] = counter(bank, GFR_EVT_CPL_POISONED);
  counts.count[CLASS_GOOD] = accepted - counts.count[CLASS_POISONED];
  counts.count[CLASS_UR] = counter(bank, GFR_EVT_CPL_UR);
  counts.count[CLASS_CA] = counter(bank, GFR_EVT_CPL_CA);
  counts.count[CLASS_LATE] = counter(bank, GFR_EVT_CPL_LATE);
  counts.count[CLASS_WRONG_REQ] = counter(bank, GFR_EVT_CPL_WRONG_REQ);
  counts.count[CLASS_MISSIZED] = counter(bank, GFR_EVT_CPL_MISSIZED);
  if (bank == GFR_CNT_GLOBAL_BANK) counts.count[CLASS_UNEXPECTED] = counter(bank, GFR_EVT_CPL_UNEXPECTED);
  return counts;
}

// Compare every completion counter of the totals and of each function with the ledger
bool Env::check_classes() {
  note("checking completion classes: %llu completions sent, %llu of them sure of their class",
       static_cast<unsigned long long>(ledger.sent()),
       static_cast<unsigned long long>(ledger.sent() - ledger.unsure()));
  if (ledger.unsure() > 0) note("totals: %s", ledger.describe(CplLedger::NO_FUNC).c_str());
  bool good = true;
  std::string why = ledger.judge(CplLedger::NO_FUNC, class_counters(GFR_CNT_GLOBAL_BANK));
  if (!why.empty()) {
    error("completion counters of the totals do not match the completions sent: %s", why.c_str());
    good = false;
  }
  for (unsigned f = 0; f < CFG.funcs; ++f) {
    why = ledger.judge(f, class_counters(f));
    if (!why.empty()) {
      error("completion counters of function %u do not match its completions: %s", f, why.c_str());
      good = false;
    }
  }
  return good;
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
  if (guard_mix.share > 0.0 && uniform() < guard_mix.share) guard_shape(*this, desc, length);
  desc.addr = alloc_addr(length, offset);
  desc.length = length;
  desc.stream = stream;
  desc.func = ref.stream_func(stream);
  desc.irq_on_done = false;
  desc.user = static_cast<uint8_t>(range(0, 255));
  if (desc.guard) guard_write(*this, desc);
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

bool Env::error_limit() const { return errors_ >= MAX_ERRORS_SHOWN; }

// Print what the completer planted beside the counters that judge it
void Env::report_faults() {
  if (error_limit() || !init_seen || in_reset()) return;
  const CompleterStats& st = completer.stats;
  uint64_t copies[BOGUS_KINDS] = {};
  uint64_t racing = 0;
  for (unsigned kind = 0; kind < BOGUS_KINDS; ++kind) {
    copies[kind] = st.bogus[kind] + st.bogus_maybe[kind];
    racing += st.bogus_maybe[kind];
  }
  note("fault report: %llu reads dropped, %llu reissues requested, %llu completions sent late and %llu either way, "
       "discarded copies sent: %llu wrong requester, %llu byte count, %llu lower address, %llu length, %llu boundary, "
       "%llu out of order, %llu unexpected, %llu zero length (%llu of them raced a reset or an abort), %llu dropped "
       "as orphans",
       static_cast<unsigned long long>(st.drops), static_cast<unsigned long long>(st.reissues),
       static_cast<unsigned long long>(st.late), static_cast<unsigned long long>(st.maybe),
       static_cast<unsigned long long>(copies[BOGUS_WRONG_REQ]), static_cast<unsigned long long>(copies[BOGUS_BYTE_COUNT]),
       static_cast<unsigned long long>(copies[BOGUS_LOWER_ADDR]), static_cast<unsigned long long>(copies[BOGUS_LENGTH]),
       static_cast<unsigned long long>(copies[BOGUS_BOUNDARY]), static_cast<unsigned long long>(copies[BOGUS_OUT_OF_ORDER]),
       static_cast<unsigned long long>(copies[BOGUS_UNEXPECTED]), static_cast<unsigned long long>(copies[BOGUS_ZERO_LENGTH]),
       static_cast<unsigned long long>(racing), static_cast<unsigned long long>(st.orphans));

  const unsigned bank = GFR_CNT_GLOBAL_BANK;
  const uint32_t timeouts = counter(bank, GFR_EVT_READ_TIMEOUT);
  const uint32_t reissued = counter(bank, GFR_EVT_READ_REISSUED);
  const uint32_t aborts = counter(bank, GFR_EVT_STREAM_ABORT);
  const uint32_t late = counter(bank, GFR_EVT_CPL_LATE);
  const uint32_t unexpected = counter(bank, GFR_EVT_CPL_UNEXPECTED);
  const uint32_t wrong_req = counter(bank, GFR_EVT_CPL_WRONG_REQ);
  const uint32_t missized = counter(bank, GFR_EVT_CPL_MISSIZED);
  const uint32_t accepted = counter(bank, GFR_EVT_CPL_ACCEPTED);
  note("fault report: counters read_timeout %u, read_reissued %u, stream_abort %u, cpl_late %u, cpl_unexpected %u, "
       "cpl_wrong_req %u, cpl_missized %u, cpl_accepted %u; completer sent %llu good completions",
       timeouts, reissued, aborts, late, unexpected, wrong_req, missized, accepted,
       static_cast<unsigned long long>(st.good));
}

int Env::finish() {
  // The test's hooks may point into its own frame, which is gone
  on_tick = nullptr;
  on_observe = nullptr;
  completer.policy = nullptr;
  completer.defer = nullptr;
  expiry.finish(*this);
  report_faults();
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
