// Top-level tests

#include <algorithm>
#include <cstdio>
#include <cstring>
#include <map>
#include <set>

#include "gfr_regs.h"
#include "tb_bits.h"
#include "tb_env.h"

namespace tb {

// Tests kept in their own files
bool test_split_rate_func(Env& env);
bool test_split_rate_single(Env& env);
bool test_grant_rate_single(Env& env);
bool test_rptq_events(Env& env);
bool test_abort_policy(Env& env);
bool test_abort_second(Env& env);
bool test_halt_clear(Env& env);
bool test_abort_flush_slots(Env& env);
bool test_abort_late_reissue(Env& env);
bool test_abort_late_copy(Env& env);
bool test_sweep_latency(Env& env);
bool test_throughput_mrrs128(Env& env);

namespace {

using gfr_ref::Descriptor;

// Reset, initialize and enable every function and stream
bool start(Env& env) {
  if (!env.reset_and_init()) return false;
  return env.configure(true);
}

// Shorten the microsecond tick so timeouts fit in a test
void set_timing(Env& env, unsigned tick_cycles, unsigned timeout_us, unsigned quarantine_us) {
  env.reg_write(GFR_TICK_CYCLES, tick_cycles);
  env.reg_write(GFR_QUAR_TIME_US, quarantine_us);
  for (unsigned f = 0; f < CFG.funcs; ++f) {
    env.reg_write(GFR_FN_SH_TIMEOUT_US(f), timeout_us);
    env.commit_func(f);
    const uint32_t live = env.reg_read(GFR_FN_LIVE_TIMEOUT_US(f));
    if (live != timeout_us) env.error("FN_LIVE_TIMEOUT_US(%u) reads %u after committing %u", f, live, timeout_us);
  }
}

// Random length with a long tail
uint32_t random_length(Env& env, uint32_t big_max) {
  const double pick = env.uniform();
  if (pick < 0.6) return static_cast<uint32_t>(env.range(1, 600));
  if (pick < 0.92) return static_cast<uint32_t>(env.range(600, 8192));
  if (pick < 0.995) return static_cast<uint32_t>(env.range(8192, 65536));
  return static_cast<uint32_t>(env.range(65536, big_max));
}

// Random faults at low rates
FaultPlan random_plan(Env& env, const gfr_ref::RequestView& view, double rate) {
  FaultPlan plan;
  if (view.reissue) return plan;
  const double pick = env.uniform();
  const unsigned pieces = std::max<unsigned>(1, view.length / 64);
  const int piece = static_cast<int>(env.range(0, pieces - 1));
  if (pick < rate * 1) {
    plan.poison_piece = piece;
  } else if (pick < rate * 2 && !env.no_status_faults) {
    plan.err_piece = piece;
    plan.err_status = STATUS_UR;
  } else if (pick < rate * 3 && !env.no_status_faults) {
    plan.err_piece = piece;
    plan.err_status = env.uniform() < 0.5 ? STATUS_CA : STATUS_CRS;
  } else if (pick < rate * 4) {
    plan.drop = true;
  } else if (pick < rate * 5) {
    plan.bogus = static_cast<unsigned>(env.range(BOGUS_WRONG_REQ, BOGUS_UNEXPECTED));
    plan.bogus_piece = piece;
  }
  return plan;
}

// Random traffic on every stream with backpressure everywhere
struct TrafficShape {
  unsigned descs = 400;
  uint32_t big_max = 65536;
  double fault_rate = 0.01;
  bool unaligned = true;
  bool random_mrrs = true;
};

bool random_traffic(Env& env, const TrafficShape& shape) {
  env.consumer.ready_prob = 0.7;
  env.consumer.return_prob = 0.5;
  env.consumer.max_chunk = static_cast<unsigned>(env.range(1, 64));
  env.consumer.window.assign(TDEST_STREAMS, 0);
  for (unsigned s = 0; s < TDEST_STREAMS; ++s) env.consumer.window[s] = static_cast<unsigned>(env.range(1, 96));
  env.controller.ready_prob = 0.7;
  env.producer.valid_prob = 0.8;
  env.completer.cfg.rcb = env.uniform() < 0.5 ? 64 : 128;
  env.completer.cfg.max_payload = env.uniform() < 0.5 ? 0 : 256;
  env.completer.cfg.gap_prob = 0.05;
  if (!start(env)) return false;
  set_timing(env, 575, 10, 20);
  if (shape.random_mrrs) {
    for (unsigned f = 0; f < CFG.funcs; ++f) env.set_mrrs(f, static_cast<unsigned>(env.range(0, 5)));
  }
  const double rate = shape.fault_rate;
  env.completer.policy = [&env, rate](const Request&, const gfr_ref::RequestView& view) {
    return random_plan(env, view, rate);
  };
  env.note("rcb %u, payload %u, %u descriptors", env.completer.cfg.rcb, env.completer.cfg.max_payload, shape.descs);
  for (unsigned i = 0; i < shape.descs; ++i) {
    const unsigned stream = static_cast<unsigned>(env.range(0, CFG.streams - 1));
    const uint32_t length = random_length(env, shape.big_max);
    const unsigned offset = shape.unaligned ? static_cast<unsigned>(env.range(0, 4095)) : 0;
    env.queue_desc(env.make_desc(stream, length, offset));
  }
  env.watchdog = 40000;
  if (!env.drain(20000000)) return false;
  return env.check_counters(true);
}

//
// Tests
//

bool test_smoke(Env& env) {
  if (!start(env)) return false;
  env.queue_desc(env.make_desc(0, 4096, 0));
  if (!env.drain(50000)) return false;
  return env.check_counters(true);
}

bool test_random(Env& env) {
  TrafficShape shape;
  shape.descs = CFG.build == 0 ? 300 : 400;
  shape.big_max = CFG.build == 0 ? 65536 : DESC_LEN_MAX;
  return random_traffic(env, shape);
}

bool test_random_init(Env& env) {
  TrafficShape shape;
  shape.descs = 100;
  shape.big_max = 65536;
  return random_traffic(env, shape);
}

// One fault on the first read of one descriptor, then its registers
struct ErrorCase {
  const char* name;
  FaultPlan plan;
  bool global;
  uint32_t irq_bit;
  unsigned event;
  unsigned cause_low;
  unsigned cause_high;
  bool check_header;
};

bool check_error_case(Env& env, const ErrorCase& item, unsigned stream) {
  const unsigned func = env.ref.stream_func(stream);
  const unsigned bank = item.event == GFR_EVT_CPL_UNEXPECTED ? GFR_CNT_GLOBAL_BANK : func;
  const uint32_t before = env.counter(bank, item.event);
  bool armed = true;
  env.completer.policy = [&armed, &item](const Request&, const gfr_ref::RequestView& view) {
    FaultPlan plan;
    if (armed && !view.reissue) {
      plan = item.plan;
      armed = false;
    }
    return plan;
  };
  env.queue_desc(env.make_desc(stream, 1024, 0));
  if (!env.drain(200000)) return false;
  env.completer.policy = nullptr;
  const uint32_t after = env.counter(bank, item.event);
  if (after != before + 1) env.error("%s: counter %u went from %u to %u", item.name, item.event, before, after);

  // Interrupt status, line and capture
  if (item.global) {
    const uint32_t status = env.reg_read(GFR_GLB_IRQ_STATUS);
    if (!(status & item.irq_bit)) env.error("%s: GLB_IRQ_STATUS 0x%x lacks 0x%x", item.name, status, item.irq_bit);
    if (!env.top->irq_global) env.error("%s: global interrupt line low", item.name);
    const uint32_t info = env.reg_read(GFR_CPL_CAP_INFO);
    const unsigned cause = GFR_CAP_CAUSE(info);
    if (!(info & GFR_CAP_VALID) || cause < item.cause_low || cause > item.cause_high) {
      env.error("%s: CPL_CAP_INFO 0x%08x, expected valid with cause %u..%u", item.name, info, item.cause_low,
                item.cause_high);
    }
    if (item.check_header) {
      const uint64_t header = completion_header(env.completer.last_bogus);
      const uint32_t words[4] = {static_cast<uint32_t>(header), static_cast<uint32_t>(header >> 32), 0, 0};
      for (unsigned i = 0; i < 4; ++i) {
        const uint32_t value = env.reg_read(GFR_CPL_CAP_DATA(i));
        if (value != words[i]) {
          env.error("%s: CPL_CAP_DATA(%u) 0x%08x, expected 0x%08x", item.name, i, value, words[i]);
        }
      }
    }
    env.reg_write(GFR_CPL_CAP_INFO, GFR_CAP_VALID);
    if (env.reg_read(GFR_CPL_CAP_INFO) & GFR_CAP_VALID) env.error("%s: capture still valid after clear", item.name);
    env.reg_write(GFR_GLB_IRQ_STATUS, 0xFFFFFFFF);
    env.run(4);
    if (env.reg_read(GFR_GLB_IRQ_STATUS) != 0) env.error("%s: GLB_IRQ_STATUS not cleared", item.name);
    if (env.top->irq_global) env.error("%s: global interrupt line still high", item.name);
  } else {
    const uint32_t status = env.reg_read(GFR_FN_IRQ_STATUS(func));
    if (!(status & item.irq_bit)) env.error("%s: FN_IRQ_STATUS(%u) 0x%x lacks 0x%x", item.name, func, status, item.irq_bit);
    if (!get_bit(env.top->irq_func, func)) env.error("%s: interrupt line of function %u low", item.name, func);
    env.reg_write(GFR_FN_IRQ_STATUS(func), 0xFFFFFFFF);
    env.run(4);
    if (env.reg_read(GFR_FN_IRQ_STATUS(func)) != 0) env.error("%s: FN_IRQ_STATUS(%u) not cleared", item.name, func);
    if (get_bit(env.top->irq_func, func)) env.error("%s: interrupt line of function %u still high", item.name, func);
  }
  env.note("%s: %s", item.name, env.ok() ? "checked" : "failed");
  return env.ok();
}

bool test_errors_cpl(Env& env) {
  env.completer.cfg.rcb = 64;
  env.completer.cfg.delay_min = 50;
  env.completer.cfg.delay_max = 200;
  if (!start(env)) return false;
  env.reg_write(GFR_GLB_IRQ_ENABLE, 0xF);
  for (unsigned f = 0; f < CFG.funcs; ++f) env.reg_write(GFR_FN_IRQ_ENABLE(f), 0xFF);

  std::vector<ErrorCase> cases;
  auto add = [&cases](const char* name, FaultPlan plan, bool global, uint32_t bit, unsigned event, unsigned low,
                      unsigned high, bool check_header = false) {
    cases.push_back({name, plan, global, bit, event, low, high, check_header});
  };
  FaultPlan plan;
  plan.err_piece = 3;
  plan.err_status = STATUS_UR;
  add("ur", plan, false, GFR_FIRQ_UR, GFR_EVT_CPL_UR, 0, 0);
  plan.err_status = STATUS_CA;
  add("ca", plan, false, GFR_FIRQ_CA, GFR_EVT_CPL_CA, 0, 0);
  plan.err_status = STATUS_CRS;
  add("crs_as_ca", plan, false, GFR_FIRQ_CA, GFR_EVT_CPL_CA, 0, 0);
  plan.err_piece = 0;
  plan.err_status = STATUS_UR;
  add("ur_first", plan, false, GFR_FIRQ_UR, GFR_EVT_CPL_UR, 0, 0);
  plan = FaultPlan();
  plan.poison_piece = 4;
  add("poison", plan, false, GFR_FIRQ_POISON, GFR_EVT_CPL_POISONED, 0, 0);
  plan = FaultPlan();
  plan.bogus_piece = 2;
  plan.bogus = BOGUS_WRONG_REQ;
  add("wrong_requester", plan, true, GFR_GIRQ_WRONG_REQ, GFR_EVT_CPL_WRONG_REQ, GFR_CCAP_WRONG_REQ, GFR_CCAP_WRONG_REQ);
  plan.bogus = BOGUS_BYTE_COUNT;
  add("byte_count", plan, true, GFR_GIRQ_MISSIZED, GFR_EVT_CPL_MISSIZED, GFR_CCAP_BYTE_COUNT, GFR_CCAP_BOUNDARY);
  plan.bogus = BOGUS_LOWER_ADDR;
  add("lower_address", plan, true, GFR_GIRQ_MISSIZED, GFR_EVT_CPL_MISSIZED, GFR_CCAP_BYTE_COUNT, GFR_CCAP_BOUNDARY);
  plan.bogus = BOGUS_LENGTH;
  add("dw_length", plan, true, GFR_GIRQ_MISSIZED, GFR_EVT_CPL_MISSIZED, GFR_CCAP_BYTE_COUNT, GFR_CCAP_BOUNDARY);
  plan.bogus = BOGUS_BOUNDARY;
  add("boundary", plan, true, GFR_GIRQ_MISSIZED, GFR_EVT_CPL_MISSIZED, GFR_CCAP_BYTE_COUNT, GFR_CCAP_BOUNDARY);
  plan.bogus = BOGUS_OUT_OF_ORDER;
  add("out_of_order", plan, true, GFR_GIRQ_MISSIZED, GFR_EVT_CPL_MISSIZED, GFR_CCAP_BYTE_COUNT, GFR_CCAP_BOUNDARY);
  plan.bogus = BOGUS_UNEXPECTED;
  add("unexpected", plan, true, GFR_GIRQ_UNEXPECTED, GFR_EVT_CPL_UNEXPECTED, GFR_CCAP_UNEXPECTED, GFR_CCAP_UNEXPECTED);
  plan.bogus = BOGUS_ZERO_LENGTH;
  add("dw_length_zero", plan, true, GFR_GIRQ_MISSIZED, GFR_EVT_CPL_MISSIZED, GFR_CCAP_LENGTH, GFR_CCAP_LENGTH, true);

  unsigned stream = 0;
  for (const auto& item : cases) {
    if (!check_error_case(env, item, stream) && !env.idle()) return false;
    stream = (stream + 1) % CFG.streams;
  }

  // Unexpected tag of a free entry inside the issued range
  env.completer.inject_unexpected(env, TAG_BASE + CFG.tags - 1, env.cycle + 10);
  env.run(200);
  if (!(env.reg_read(GFR_GLB_IRQ_STATUS) & GFR_GIRQ_UNEXPECTED)) env.error("free tag: no unexpected interrupt");
  env.reg_write(GFR_CPL_CAP_INFO, GFR_CAP_VALID);
  env.reg_write(GFR_GLB_IRQ_STATUS, 0xFFFFFFFF);
  return env.check_counters(true);
}

bool test_errors_desc(Env& env) {
  if (!start(env)) return false;
  env.reg_write(GFR_GLB_IRQ_ENABLE, 0xF);
  const unsigned disabled_stream = CFG.streams - 1;
  env.enable_stream(disabled_stream, false);
  struct Case {
    const char* name;
    Descriptor desc;
    unsigned cause;
  };
  std::vector<Case> cases;
  Descriptor base = env.make_desc(1, 256, 0);
  Descriptor desc = base;
  desc.length = 0;
  cases.push_back({"length zero", desc, GFR_DCAP_LEN_ZERO});
  desc = base;
  desc.length = DESC_LEN_MAX + 1;
  cases.push_back({"length over 1 MiB", desc, GFR_DCAP_LEN_LARGE});
  desc = base;
  desc.addr = 0xFFFFFFFFFFFFF000ull;
  desc.length = 0x1001;
  cases.push_back({"end past 2^64", desc, GFR_DCAP_ADDR_WRAP});
  desc = base;
  desc.stream = CFG.streams;
  desc.func = CFG.streams % CFG.funcs;
  cases.push_back({"stream out of range", desc, GFR_DCAP_STREAM_RANGE});
  desc = base;
  desc.func = (base.func + 1) % CFG.funcs;
  cases.push_back({"function not the stream's", desc, GFR_DCAP_FUNC_MISMATCH});
  desc = base;
  desc.stream = disabled_stream;
  desc.func = env.ref.stream_func(disabled_stream);
  cases.push_back({"stream disabled", desc, GFR_DCAP_STREAM_DISABLED});
  desc = base;
  desc.length = 0;
  desc.stream = CFG.streams;
  cases.push_back({"first failing check wins", desc, GFR_DCAP_LEN_ZERO});

  for (const auto& item : cases) {
    const uint32_t before = env.counter(GFR_CNT_GLOBAL_BANK, GFR_EVT_DESC_MALFORMED);
    const uint64_t returned = env.producer.returned;
    env.queue_loose(item.desc);
    if (item.desc.stream < CFG.streams) {
      env.run_until([&env, returned] { return env.producer.returned > returned && env.producer.idle(); }, 2000,
                    "slot return of a malformed descriptor");
      env.run(20);
    } else {
      // A stream out of range holds no slot, so no slot return may follow
      env.run_until([&env] { return env.producer.idle(); }, 2000, "handshake of a malformed descriptor");
      env.run(200);
      if (env.producer.returned != returned) env.error("%s: slot return for a stream out of range", item.name);
    }
    const uint32_t after = env.counter(GFR_CNT_GLOBAL_BANK, GFR_EVT_DESC_MALFORMED);
    if (after != before + 1) env.error("%s: desc_malformed went from %u to %u", item.name, before, after);
    const uint32_t info = env.reg_read(GFR_DESC_CAP_INFO);
    if (!(info & GFR_CAP_VALID) || GFR_CAP_CAUSE(info) != item.cause) {
      env.error("%s: DESC_CAP_INFO 0x%08x, expected cause %u", item.name, info, item.cause);
    }
    const uint32_t words[4] = {static_cast<uint32_t>(item.desc.addr), static_cast<uint32_t>(item.desc.addr >> 32),
                               item.desc.length,
                               item.desc.stream | (item.desc.func << 8) | (item.desc.irq_on_done ? 1u << 16 : 0) |
                                   (static_cast<uint32_t>(item.desc.user) << 24)};
    for (unsigned i = 0; i < 4; ++i) {
      const uint32_t value = env.reg_read(GFR_DESC_CAP_DATA(i));
      if (value != words[i]) env.error("%s: DESC_CAP_DATA(%u) 0x%08x, expected 0x%08x", item.name, i, value, words[i]);
    }
    const uint32_t status = env.reg_read(GFR_GLB_IRQ_STATUS);
    if (!(status & GFR_GIRQ_MALFORMED) || !env.top->irq_global) env.error("%s: no malformed interrupt", item.name);
    env.reg_write(GFR_DESC_CAP_INFO, GFR_CAP_VALID);
    env.reg_write(GFR_GLB_IRQ_STATUS, 0xFFFFFFFF);
    env.note("%s: %s", item.name, env.ok() ? "checked" : "failed");
  }

  // A second error is not captured over the first
  env.queue_loose(cases[0].desc);
  env.queue_loose(cases[1].desc);
  env.run(300);
  const uint32_t info = env.reg_read(GFR_DESC_CAP_INFO);
  if (GFR_CAP_CAUSE(info) != GFR_DCAP_LEN_ZERO) env.error("capture overwritten by a later error (0x%08x)", info);
  env.reg_write(GFR_DESC_CAP_INFO, GFR_CAP_VALID);

  // Good traffic still flows
  for (unsigned s = 0; s + 1 < CFG.streams; ++s) env.queue_desc(env.make_desc(s, 300, s * 3));
  if (!env.drain(200000)) return false;
  return env.check_counters(true);
}

bool test_reset(Env& env) {
  env.check_init_ports = true;
  env.consumer.ready_prob = 0.8;
  env.completer.cfg.rcb = 64;
  for (unsigned round = 0; round < 2; ++round) {
    if (!start(env)) return false;
    env.completer.policy = nullptr;
    for (unsigned i = 0; i < 200; ++i) {
      const unsigned stream = static_cast<unsigned>(env.range(0, CFG.streams - 1));
      env.queue_desc(env.make_desc(stream, random_length(env, 16384), static_cast<unsigned>(env.range(0, 4095))));
    }
    env.run(4000 + round * 3000);
    env.note("hardware reset under traffic: %llu beats out, %zu descriptors in flight, %u requests at the controller",
             static_cast<unsigned long long>(env.beats_out), env.ref.outstanding(), env.controller.outstanding());
    if (env.ref.outstanding() == 0) env.error("reset came with no traffic in flight");

    // Reset, then a register access and a descriptor in the first cycle after it
    env.hold_reset(8);
    Descriptor desc = env.make_desc(0, 64, 0);
    env.queue_loose(desc);
    auto write = env.regs.start(true, GFR_TICK_CYCLES, 300);
    auto read = env.regs.start(false, GFR_ID, 0);
    env.release_reset();
    env.run_until([&] { return read->done && env.producer.idle(); }, 30000, "first accesses after reset");
    if (read->data != GFR_ID_VALUE) env.error("ID read in the first cycle after reset returned 0x%08x", read->data);
    if (write->resp != 0) env.error("write in the first cycle after reset answered %u", write->resp);
    if (env.reg_read(GFR_TICK_CYCLES) != 300) env.error("TICK_CYCLES write in the first cycle after reset was lost");
    env.run(50);
    if (env.expect.desc_malformed != 1) env.error("descriptor after reset not seen as malformed");
    const uint32_t info = env.reg_read(GFR_DESC_CAP_INFO);
    if (GFR_CAP_CAUSE(info) != GFR_DCAP_STREAM_DISABLED) {
      env.error("descriptor after reset captured 0x%08x, expected a disabled stream", info);
    }
    env.expect_counter(GFR_CNT_GLOBAL_BANK, GFR_EVT_DESC_MALFORMED, 1, "desc_malformed after reset");
    env.expect_counter(GFR_CNT_GLOBAL_BANK, GFR_EVT_READ_ISSUED, 0, "read_issued after reset");
    if (!env.ok()) return false;
  }

  // Traffic resumes cleanly
  if (!env.configure(true)) return false;
  for (unsigned i = 0; i < 150; ++i) {
    const unsigned stream = static_cast<unsigned>(env.range(0, CFG.streams - 1));
    env.queue_desc(env.make_desc(stream, random_length(env, 16384), static_cast<unsigned>(env.range(0, 4095))));
  }
  if (!env.drain(5000000)) return false;
  return env.check_counters(true);
}

bool test_final_first(Env& env) {
  env.completer.cfg.rcb = 64;
  env.completer.cfg.delay_min = 40;
  env.completer.cfg.delay_max = 80;
  if (!start(env)) return false;
  set_timing(env, 50, 10, 10);
  std::set<uint64_t> done;
  env.completer.policy = [&done](const Request& request, const gfr_ref::RequestView& view) {
    FaultPlan plan;
    if (!view.reissue && done.insert(request.addr).second) plan.final_first = true;
    return plan;
  };
  env.queue_desc(env.make_desc(0, 512, 0));
  env.queue_desc(env.make_desc(1, 300, 0x123));
  if (!env.drain(100000)) return false;
  if (env.completer.stats.reissues != done.size()) {
    env.error("expected %zu reissues, saw %llu", done.size(), static_cast<unsigned long long>(env.completer.stats.reissues));
  }
  return env.check_counters(true);
}

bool test_edge_4k(Env& env) {
  env.completer.cfg.rcb = 64;
  if (!start(env)) return false;
  Descriptor desc = env.make_desc(0, 1, 0xFFF);
  env.queue_desc(desc);
  env.queue_desc(env.make_desc(1, 2, 0xFFF));
  env.queue_desc(env.make_desc(2, 3, 0xFFD));
  env.queue_desc(env.make_desc(3 % CFG.streams, 129, 0xFBF));
  desc = env.make_desc(4, 1, 0);
  desc.addr = 0xFFFFFFFFFFFFFFFFull;
  env.queue_desc(desc);
  desc = env.make_desc(5, 4096, 0);
  desc.addr = 0xFFFFFFFFFFFFF000ull;
  env.queue_desc(desc);
  if (!env.drain(100000)) return false;
  return env.check_counters(true);
}

bool test_poison_mid(Env& env) {
  env.completer.cfg.rcb = 64;
  if (!start(env)) return false;
  env.set_mrrs(1 % CFG.funcs, GFR_MRRS_4096);
  env.completer.policy = [](const Request&, const gfr_ref::RequestView& view) {
    FaultPlan plan;
    if (view.reissue) return plan;
    if (view.desc->desc.length == 512) plan.poison_piece = 3;
    if (view.desc->desc.length == 4096) plan.poison_piece = 40;
    if (view.desc->desc.length == 1536 && view.read_index == 1) plan.poison_piece = 2;
    return plan;
  };
  env.queue_desc(env.make_desc(0, 512, 0));
  env.queue_desc(env.make_desc(1 % CFG.streams, 4096, 0));
  env.queue_desc(env.make_desc(2, 1536, 0x20));
  if (!env.drain(100000)) return false;
  if (env.completer.stats.poisoned != 3) env.error("expected 3 poisoned completions sent");
  return env.check_counters(true);
}

bool test_quota_shrink(Env& env) {
  env.consumer.window.assign(TDEST_STREAMS, 256);
  env.controller.initial_limit = CFG.build == 0 ? 64 : 16;
  env.controller.credit_at_forward = true;
  env.completer.cfg.rate = 0.85;
  if (!start(env)) return false;
  const unsigned func = 0;
  const unsigned tag_quota = 2;
  const unsigned blk_quota = 8;

  // Record the function's reads and output beats for the breakdown
  std::vector<uint64_t> issues;
  std::set<uint64_t> func_reads;
  std::vector<uint64_t> releases;
  std::vector<uint64_t> seen_beats(CFG.streams, 0);
  env.completer.policy = [&env, &issues, &func_reads, func](const Request& request, const gfr_ref::RequestView&) {
    if (request.func == func) {
      issues.push_back(env.cycle);
      func_reads.insert(request.addr);
    }
    return FaultPlan();
  };
  env.on_tick = [&env, &releases, &seen_beats, func] {
    for (unsigned s = func; s < CFG.streams; s += CFG.funcs) {
      if (env.consumer.received(s) == seen_beats[s]) continue;
      seen_beats[s] = env.consumer.received(s);
      releases.push_back(env.last_beat_cycle[s]);
    }
  };

  // Load function 0 on its own streams, and the others lightly
  for (unsigned i = 0; i < 160; ++i) {
    const unsigned stream = func + CFG.funcs * static_cast<unsigned>(env.range(0, CFG.streams / CFG.funcs - 1));
    env.queue_desc(env.make_desc(stream, static_cast<uint32_t>(env.range(2048, 8192)), 0));
  }
  for (unsigned i = 0; i < 40; ++i) {
    const unsigned stream = static_cast<unsigned>(env.range(0, CFG.streams - 1));
    env.queue_desc(env.make_desc(stream, static_cast<uint32_t>(env.range(512, 4096)), 0));
  }
  env.run(3000);
  const uint32_t tags_before = env.reg_read(GFR_FN_TAGS_USED(func));
  const uint32_t blks_before = env.reg_read(GFR_FN_BLKS_USED(func));
  env.note("function %u uses %u tags and %u blocks before the change", func, tags_before, blks_before);
  if (tags_before <= tag_quota || blks_before <= blk_quota) env.note("use was already under the new quota");
  env.reg_write(GFR_FN_SH_TAG_QUOTA(func), tag_quota);
  env.reg_write(GFR_FN_SH_BLK_QUOTA(func), blk_quota);

  // Write the commit and poll until it is no longer pending
  const uint64_t commit = env.cycle;
  env.reg_write(GFR_FN_CTRL(func), GFR_FN_CTRL_ENABLE | GFR_FN_CTRL_COMMIT);
  uint64_t committed_at = 0;
  uint64_t poll_worst = 0;
  const bool committed = env.run_until(
      [&] {
        const uint64_t asked = env.cycle;
        const uint32_t status = env.reg_read(GFR_FN_STATUS(func));
        poll_worst = std::max(poll_worst, env.cycle - asked);
        if (status & GFR_FN_STATUS_COMMIT_PENDING) return false;
        committed_at = env.cycle;
        return true;
      },
      20000, "commit of the shrunk quotas");
  if (!committed) return false;
  if (env.reg_read(GFR_FN_CTRL(func)) & GFR_FN_CTRL_COMMIT) env.error("FN_CTRL.COMMIT reads 1 with the commit done");
  if (env.reg_read(GFR_FN_LIVE_TAG_QUOTA(func)) != tag_quota || env.reg_read(GFR_FN_LIVE_BLK_QUOTA(func)) != blk_quota) {
    env.error("live quotas of function %u not updated", func);
  }

  // Poll the blocks alone until they fall under the quota
  uint64_t under_asked = 0;
  uint64_t under_at = 0;
  const bool under = env.run_until(
      [&] {
        const uint64_t asked = env.cycle;
        const uint32_t blks = env.reg_read(GFR_FN_BLKS_USED(func));
        poll_worst = std::max(poll_worst, env.cycle - asked);
        if (blks > blk_quota) return false;
        under_asked = asked;
        under_at = env.cycle;
        return true;
      },
      20000, "function's blocks under the shrunk quota");
  if (!under) return false;

  // Take the last event of each kind before the poll that saw the buffer back
  auto last_before = [](const std::vector<uint64_t>& events, uint64_t limit) {
    uint64_t last = 0;
    for (uint64_t when : events) {
      if (when < limit) last = std::max(last, when);
    }
    return last;
  };
  uint64_t last_completion = 0;
  uint64_t last_completed_issue = 0;
  for (uint64_t addr : func_reads) {
    auto found = env.completer.finished_at.find(addr);
    if (found != env.completer.finished_at.end() && found->second < under_asked && found->second > last_completion) {
      last_completion = found->second;
      last_completed_issue = env.completer.issued_at[addr];
    }
  }
  const uint64_t last_issue = last_before(issues, under_asked);
  const uint64_t last_release = last_before(releases, under_asked);
  unsigned issued_after = 0;
  for (uint64_t when : issues) issued_after += when >= commit && when < under_asked ? 1 : 0;
  auto offset = [commit](uint64_t when) { return static_cast<long long>(when) - static_cast<long long>(commit); };
  env.note("breakdown from the commit write, each point sampled within %llu cycles:",
           static_cast<unsigned long long>(poll_worst));
  env.note("  commit no longer pending        %+6lld", offset(committed_at));
  env.note("  last read of function %u issued  %+6lld (%u reads issued after the write)", func, offset(last_issue),
           issued_after);
  env.note("  last completion of it in        %+6lld (its read issued at %+lld)", offset(last_completion),
           offset(last_completed_issue));
  env.note("  last beat of it released        %+6lld", offset(last_release));
  env.note("  blocks under the quota          %+6lld (read answered at %+lld)", offset(under_asked), offset(under_at));
  const uint64_t figure = under_at - commit;
  std::printf("[%s] figure: buffer of function %u back under its quota %llu cycles after the commit (target 1000)\n",
              env.name.c_str(), func, static_cast<unsigned long long>(figure));
  if (figure > 1000) env.error("quota change took %llu cycles to return the buffer", static_cast<unsigned long long>(figure));
  env.on_tick = nullptr;
  env.completer.policy = nullptr;

  // Use must stay under the quota and the tags follow
  bool tags_under = false;
  for (unsigned i = 0; i < 300; ++i) {
    const uint32_t tags = env.reg_read(GFR_FN_TAGS_USED(func));
    const uint32_t blks = env.reg_read(GFR_FN_BLKS_USED(func));
    if (tags_under && tags > tag_quota) env.error("function %u took %u tags over its quota of %u", func, tags, tag_quota);
    if (blks > blk_quota) env.error("function %u took %u blocks over its quota of %u", func, blks, blk_quota);
    tags_under = tags_under || tags <= tag_quota;
    env.run(20);
  }
  if (!tags_under) env.error("function %u tag use never fell under its new quota", func);
  if (!env.drain(20000000)) return false;
  return env.check_counters(true);
}

bool test_late(Env& env) {
  env.completer.cfg.rcb = 64;
  env.completer.cfg.delay_min = 40;
  env.completer.cfg.delay_max = 80;
  if (!start(env)) return false;
  set_timing(env, 100, 10, 64000);

  // Hold the first issue back, then release it just after its reissue goes out
  env.completer.policy = [&env](const Request& request, const gfr_ref::RequestView& view) {
    FaultPlan plan;
    if (!view.reissue) {
      plan.late = true;
      plan.delay = 1000000;
    } else {
      if (!env.completer.retime(request.addr, view.read->issues - 1, env.cycle + 100)) {
        env.error("no held completions for read 0x%llx", static_cast<unsigned long long>(request.addr));
      }
      plan.delay = 400;
    }
    return plan;
  };
  env.queue_desc(env.make_desc(0, 512, 0));
  env.queue_desc(env.make_desc(1, 200, 0x30));
  env.watchdog = 10000;
  const bool drained = env.drain(30000);
  env.note("%llu late completions sent", static_cast<unsigned long long>(env.completer.stats.late));
  if (!drained) {
    env.check_counters(true);
    return false;
  }
  if (env.completer.stats.late == 0) env.error("no late completion was sent");
  env.expect_counter(0, GFR_EVT_CPL_LATE, 8, "cpl_late of function 0");
  return env.check_counters(true);
}

bool test_dr1_stall(Env& env) {
  env.completer.cfg.delay_min = 50;
  env.completer.cfg.delay_max = 150;
  env.consumer.window.assign(TDEST_STREAMS, 4);
  if (!start(env)) return false;
  set_timing(env, 200, 10, 20);
  env.allow_reissue = false;
  env.consumer.stall = true;
  for (unsigned s = 0; s < std::min(8u, CFG.streams); ++s) {
    for (unsigned i = 0; i < 3; ++i) env.queue_desc(env.make_desc(s, 2048, 0));
  }
  env.watchdog = 100000;
  env.run(3000);
  env.note("consumer stalled, %zu descriptors waiting", env.ref.outstanding());
  env.run(6000);
  env.consumer.stall = false;
  if (!env.drain(200000)) return false;
  return env.check_counters(true);
}

bool test_dr1_race(Env& env) {
  const unsigned tick = 50;
  const unsigned timeout = 10;
  env.completer.cfg.rcb = 64;
  env.completer.cfg.rate = 1.0;
  env.consumer.window.assign(TDEST_STREAMS, 64);
  if (!start(env)) return false;
  set_timing(env, tick, timeout, 20);
  const uint64_t earliest = static_cast<uint64_t>(timeout - 1) * tick;
  env.completer.policy = [&env, earliest](const Request& request, const gfr_ref::RequestView& view) {
    FaultPlan plan;
    plan.burst = true;
    if (view.reissue) {
      auto issued = env.completer.issued_at.find(request.addr);
      auto finished = env.completer.finished_at.find(request.addr);
      if (issued != env.completer.issued_at.end() && finished != env.completer.finished_at.end() &&
          finished->second < issued->second + earliest) {
        env.error("read 0x%llx reissued although its final completion came %llu cycles after issue",
                  static_cast<unsigned long long>(request.addr),
                  static_cast<unsigned long long>(finished->second - issued->second));
      }
      plan.delay = 100;
      return plan;
    }
    plan.delay = static_cast<int>(env.range(earliest - 100, earliest + 900));
    return plan;
  };
  for (unsigned i = 0; i < 120; ++i) {
    env.queue_desc(env.make_desc(static_cast<unsigned>(env.range(0, CFG.streams - 1)), 256, 0));
  }
  env.watchdog = 20000;
  if (!env.drain(2000000)) return false;
  env.note("%llu of 120 reads expired and were reissued", static_cast<unsigned long long>(env.completer.stats.reissues));
  const uint32_t timeouts = env.counter(GFR_CNT_GLOBAL_BANK, GFR_EVT_READ_TIMEOUT);
  if (timeouts != env.completer.stats.reissues) {
    env.error("read_timeout reads %u with %llu reissues", timeouts, static_cast<unsigned long long>(env.completer.stats.reissues));
  }
  return env.check_counters(false);
}

bool test_dr2(Env& env) {
  env.completer.cfg.delay_min = 20;
  env.completer.cfg.delay_max = 60;
  env.consumer.window.assign(TDEST_STREAMS, 1000);
  if (!start(env)) return false;
  const unsigned stream = 2;
  Descriptor desc = env.make_desc(stream, 1000, 0);
  desc.addr = 0x400011F0ull;
  env.queue_desc(desc);
  for (unsigned i = 0; i < 300; ++i) {
    env.queue_desc(env.make_desc(stream, static_cast<uint32_t>(env.range(1, 2500)), static_cast<unsigned>(env.range(0, 4095))));
  }
  if (!env.drain(2000000)) return false;
  return env.check_counters(true);
}

bool test_dr3(Env& env) {
  env.completer.cfg.rcb = 64;
  env.completer.cfg.delay_min = 100;
  env.completer.cfg.delay_max = 100;
  env.completer.cfg.in_order = true;
  env.consumer.window.assign(TDEST_STREAMS, 512);
  if (!start(env)) return false;
  env.completer.policy = [](const Request&, const gfr_ref::RequestView&) {
    FaultPlan plan;
    plan.burst = true;
    return plan;
  };
  for (unsigned i = 0; i < 200; ++i) {
    const unsigned offset = CFG.build == 0 ? 0 : (i % 2) * 32;
    env.queue_desc(env.make_desc(i % CFG.streams, 512 * static_cast<uint32_t>(env.range(1, 8)), offset));
  }
  if (!env.drain(2000000)) return false;
  return env.check_counters(true);
}

bool test_dr4(Env& env) {
  env.completer.cfg.rcb = 64;
  if (!start(env)) return false;
  env.queue_desc(env.make_desc(0, 1, 0xFFF));
  for (unsigned i = 0; i < 300; ++i) {
    unsigned offset = static_cast<unsigned>(env.range(0, 4095));
    if (offset % 4 == 0) offset++;
    env.queue_desc(env.make_desc(static_cast<unsigned>(env.range(0, CFG.streams - 1)),
                                 static_cast<uint32_t>(env.range(1, 1500)), offset));
  }
  if (!env.drain(2000000)) return false;
  return env.check_counters(true);
}

bool test_dr5(Env& env) {
  env.consumer.window.assign(TDEST_STREAMS, 1);
  env.consumer.max_chunk = 1;
  if (!start(env)) return false;
  for (unsigned f = 0; f < CFG.funcs; ++f) env.set_mrrs(f, GFR_MRRS_4096);
  for (unsigned s = 0; s < std::min(4u, CFG.streams); ++s) {
    env.queue_desc(env.make_desc(s, 16384, 0));
    env.queue_desc(env.make_desc(s, 9000, 0x7C));
  }
  if (!env.drain(4000000)) return false;
  return env.check_counters(true);
}

bool test_dr8(Env& env) {
  if (!start(env)) return false;
  const unsigned func = 1;
  env.reg_write(GFR_FN_IRQ_ENABLE(func), GFR_FIRQ_REQ_ID_REJECT);
  env.reg_write(GFR_FN_REQ_ID(func), 0x1234);
  if (env.reg_read(GFR_FN_REQ_ID(func)) != 0x101) env.error("requester ID of an enabled function changed");
  if (!(env.reg_read(GFR_FN_IRQ_STATUS(func)) & GFR_FIRQ_REQ_ID_REJECT)) env.error("refused requester ID write not reported");
  if (!get_bit(env.top->irq_func, func)) env.error("interrupt line of function %u low after a refused write", func);
  env.reg_write(GFR_FN_IRQ_STATUS(func), GFR_FIRQ_REQ_ID_REJECT);
  env.run(4);
  if (get_bit(env.top->irq_func, func)) env.error("interrupt line of function %u high after clearing", func);

  // Traffic still uses the old ID
  env.queue_desc(env.make_desc(func, 2048, 0));
  if (!env.drain(100000)) return false;

  // Disabled and idle, the write takes effect
  env.enable_func(func, false);
  env.reg_write(GFR_FN_REQ_ID(func), 0x1234);
  const uint32_t value = env.reg_read(GFR_FN_REQ_ID(func));
  if (value != 0x1234) env.error("requester ID write to a disabled idle function reads 0x%04x", value);
  if (env.reg_read(GFR_FN_IRQ_STATUS(func)) & GFR_FIRQ_REQ_ID_REJECT) env.error("accepted requester ID write reported as refused");
  env.req_id[func] = 0x1234;
  env.enable_func(func, true);
  env.queue_desc(env.make_desc(func, 2048, 0x11));
  if (!env.drain(100000)) return false;
  return env.check_counters(true);
}

}  // namespace

// Output rate under the throughput conditions, with one MRRS on every function. Reads in
// flight are counted from request to last output beat, so their mean shows whether tags run
// short.
bool measure_throughput(Env& env, unsigned mrrs_code) {
  env.controller.initial_limit = 128;
  env.controller.credit_at_forward = true;
  env.controller.ready_prob = 1.0;
  env.completer.cfg.rcb = 128;
  env.completer.cfg.rate = 0.85;
  env.consumer.window.assign(TDEST_STREAMS, 2048);
  env.consumer.ready_prob = 1.0;
  if (!start(env)) return false;
  const unsigned mrrs = 128u << mrrs_code;
  if (mrrs_code != GFR_MRRS_512) {
    env.note("MRRS %u on every function", mrrs);
    for (unsigned f = 0; f < CFG.funcs; ++f) {
      if (!env.set_mrrs(f, mrrs_code)) return false;
    }
  }
  const uint32_t length = 16384;
  const uint64_t beats_per_read = std::max<uint64_t>(1, mrrs / CFG.data_bytes);
  uint64_t in_flight_sum = 0;
  bool sampling = false;
  env.on_tick = [&env, &in_flight_sum, &sampling, length, beats_per_read] {
    for (unsigned s = 0; s < CFG.streams; ++s) {
      if (env.producer.pending[s].size() < 2) env.queue_desc(env.make_desc(s, length, 0));
    }
    if (sampling) in_flight_sum += env.completer.stats.requests - env.full_beats_out / beats_per_read;
  };
  const uint64_t warmup = 30000;
  const uint64_t window = 200000;
  env.run(warmup);
  const uint64_t full_before = env.full_beats_out;
  const uint64_t window_start = env.cycle;
  sampling = true;
  env.run(window);
  sampling = false;
  const double rate = static_cast<double>(env.full_beats_out - full_before) / window;
  env.on_tick = nullptr;
  const double in_flight = static_cast<double>(in_flight_sum) / window;
  const double read_rate = rate / beats_per_read;

  // Round trip seen at the completer, from request to the read's last completion
  uint64_t trip_sum = 0;
  uint64_t trips = 0;
  for (const auto& finished : env.completer.finished_at) {
    auto issued = env.completer.issued_at.find(finished.first);
    const bool inside = finished.second >= window_start && finished.second < window_start + window;
    if (!inside || issued == env.completer.issued_at.end()) continue;
    trip_sum += finished.second - issued->second;
    trips++;
  }
  std::printf("[%s] figure: reads in flight from request to last beat, mean %.1f of %u tags, held %.0f cycles each, "
              "%.0f of them to the last completion (reported, no target)\n",
              env.name.c_str(), in_flight, CFG.tags, read_rate > 0.0 ? in_flight / read_rate : 0.0,
              trips == 0 ? 0.0 : static_cast<double>(trip_sum) / trips);
  std::printf("[%s] figure: egress %.4f full beats a cycle over %llu cycles (target 0.84)\n", env.name.c_str(), rate,
              static_cast<unsigned long long>(window));
  if (rate < 0.84) env.error("throughput %.4f below the target of 0.84", rate);
  if (!env.drain(2000000)) return false;
  return env.check_counters(true);
}

namespace {

bool test_throughput(Env& env) {
  if (CFG.build != 0) {
    env.note("throughput target applies to the large build only");
    return true;
  }
  return measure_throughput(env, GFR_MRRS_512);
}

// First-beat latency from the completion that finishes a read at its stream's head
bool test_latency(Env& env) {
  env.completer.cfg.delay_min = 100;
  env.completer.cfg.delay_max = 100;
  env.completer.cfg.in_order = true;
  env.consumer.window.assign(TDEST_STREAMS, 256);
  env.controller.ready_prob = 1.0;
  if (!start(env)) return false;
  struct Shape {
    const char* name;
    uint32_t length;
    unsigned offset;
  };
  const Shape shapes[] = {{"aligned", 512, 0}, {"unaligned", 400, 0x13}, {"unaligned dw", 300, 0x44}};
  uint64_t worst = 0;
  for (const auto& shape : shapes) {
    uint64_t shape_worst = 0;
    for (unsigned i = 0; i < 8; ++i) {
      const unsigned stream = i % CFG.streams;
      env.queue_desc(env.make_desc(stream, shape.length, shape.offset));
      if (!env.drain(20000)) return false;
      const uint64_t latency = env.first_beat_cycle[stream] - env.completer.last_finish;
      shape_worst = std::max(shape_worst, latency);
    }
    std::printf("[%s] figure: idle latency %s %llu cycles (target 16)\n", env.name.c_str(), shape.name,
                static_cast<unsigned long long>(shape_worst));
    worst = std::max(worst, shape_worst);
  }
  if (worst > 16) env.error("first beat came %llu cycles after the finishing completion", static_cast<unsigned long long>(worst));

  // Same figure under load on the other streams
  env.completer.cfg.in_order = false;
  env.completer.cfg.delay_min = 300;
  env.completer.cfg.delay_max = 900;
  for (unsigned i = 0; i < 150; ++i) {
    env.queue_desc(env.make_desc(1 + static_cast<unsigned>(env.range(0, CFG.streams - 2)),
                                 static_cast<uint32_t>(env.range(512, 8192)), 0));
  }
  uint64_t total = 0;
  uint64_t loaded_worst = 0;
  const unsigned samples = 10;
  for (unsigned i = 0; i < samples; ++i) {
    const Descriptor desc = env.make_desc(0, 512, 0);
    env.queue_desc(desc);
    const uint64_t start_beats = env.first_beat_cycle[0];
    if (!env.run_until([&env, start_beats] { return env.first_beat_cycle[0] != start_beats; }, 100000,
                       "loaded latency sample")) {
      return false;
    }
    auto finished = env.completer.finished_at.find(desc.addr);
    if (finished == env.completer.finished_at.end()) {
      env.error("loaded latency sample left before its read finished");
      return false;
    }
    const uint64_t latency = env.first_beat_cycle[0] - finished->second;
    total += latency;
    loaded_worst = std::max(loaded_worst, latency);
  }
  std::printf("[%s] figure: latency under load mean %.1f, worst %llu cycles (reported, no target)\n", env.name.c_str(),
              static_cast<double>(total) / samples, static_cast<unsigned long long>(loaded_worst));
  if (!env.drain(2000000)) return false;
  return env.check_counters(true);
}

struct Entry {
  const char* name;
  TestFn fn;
};

}  // namespace

bool test_func_reset_egress(Env& env);
bool test_func_reset_stalled(Env& env);
bool test_func_reset_idle(Env& env);
bool test_reset_reissue(Env& env);
bool test_reset_null_beat(Env& env);
bool test_reset_null_twice(Env& env);
bool test_func_reset_64(Env& env);
bool test_func_reset_first_cycle(Env& env);
bool test_live_change_rate(Env& env);
bool test_random_live(Env& env);
bool test_drr_weights(Env& env);
bool test_poison_abort(Env& env);
bool test_func_reset_storm(Env& env);
bool test_abort_storm(Env& env);
bool test_reset_corners(Env& env);
bool test_reset_window(Env& env);
bool test_reserve_live(Env& env);
bool test_reserve_reissue(Env& env);
bool test_bank_bound(Env& env);
bool test_quota_below_read(Env& env);
bool test_flush_row(Env& env);
bool test_reset_holder(Env& env);
bool test_skid_ready_low(Env& env);
bool test_skid_reset(Env& env);
bool test_skid_reset_np(Env& env);
bool test_skid_quota_pair(Env& env);
bool test_skid_quota_lower(Env& env);
bool test_skid_abort(Env& env);
bool test_skid_np_full(Env& env);
bool test_guard_lanes(Env& env);
bool test_guard_intervals(Env& env);
bool test_guard_escape(Env& env);
bool test_guard_errors(Env& env);
bool test_guard_abort_reset(Env& env);
bool test_guard_streams(Env& env);
bool test_guard_malformed(Env& env);
bool test_latency_guard(Env& env);
bool test_throughput_guard(Env& env);
bool test_latency_shapes(Env& env);
bool test_sweep_cpl_latency(Env& env);
bool test_late_short_copy(Env& env);
bool test_latency_late_first(Env& env);
bool test_abort_reissue_wait(Env& env);
bool test_policy_clamp(Env& env);
bool test_reset_write_desc(Env& env);
bool test_reset_traffic_asserts(Env& env);
bool test_sweep_saturated(Env& env);
bool test_flood_reset_expiry(Env& env);
bool test_flood_short_reads(Env& env);
bool test_cpl_flood_orders(Env& env);
bool test_latency_orders(Env& env);
bool test_finish_trains(Env& env);
bool test_latency_neighbours(Env& env);
bool test_latency_no_credit(Env& env);

namespace {

const Entry TESTS[] = {
    {"smoke", test_smoke},
    {"random", test_random},
    {"random_init", test_random_init},
    {"errors_cpl", test_errors_cpl},
    {"errors_desc", test_errors_desc},
    {"reset", test_reset},
    {"final_first", test_final_first},
    {"edge_4k", test_edge_4k},
    {"poison_mid", test_poison_mid},
    {"quota_shrink", test_quota_shrink},
    {"late", test_late},
    {"dr1_stall", test_dr1_stall},
    {"dr1_race", test_dr1_race},
    {"dr2", test_dr2},
    {"dr3", test_dr3},
    {"dr4", test_dr4},
    {"dr5", test_dr5},
    {"dr8", test_dr8},
    {"throughput", test_throughput},
    {"latency", test_latency},
    {"sweep_latency", test_sweep_latency},
    {"throughput_mrrs128", test_throughput_mrrs128},
    {"split_rate_func", test_split_rate_func},
    {"split_rate_single", test_split_rate_single},
    {"grant_rate_single", test_grant_rate_single},
    {"rptq_events", test_rptq_events},
    {"abort_policy", test_abort_policy},
    {"abort_second", test_abort_second},
    {"halt_clear", test_halt_clear},
    {"abort_flush_slots", test_abort_flush_slots},
    {"abort_late_reissue", test_abort_late_reissue},
    {"abort_late_copy", test_abort_late_copy},
    {"live_change_rate", test_live_change_rate},
    {"random_live", test_random_live},
    {"func_reset_egress", test_func_reset_egress},
    {"func_reset_stalled", test_func_reset_stalled},
    {"func_reset_idle", test_func_reset_idle},
    {"reset_reissue", test_reset_reissue},
    {"reset_null_beat", test_reset_null_beat},
    {"reset_null_twice", test_reset_null_twice},
    {"func_reset_64", test_func_reset_64},
    {"func_reset_first_cycle", test_func_reset_first_cycle},
    {"drr_weights", test_drr_weights},
    {"poison_abort", test_poison_abort},
    {"func_reset_storm", test_func_reset_storm},
    {"abort_storm", test_abort_storm},
    {"reset_corners", test_reset_corners},
    {"reset_window", test_reset_window},
    {"reserve_live", test_reserve_live},
    {"reserve_reissue", test_reserve_reissue},
    {"bank_bound", test_bank_bound},
    {"quota_below_read", test_quota_below_read},
    {"flush_row", test_flush_row},
    {"reset_holder", test_reset_holder},
    {"skid_ready_low", test_skid_ready_low},
    {"skid_reset", test_skid_reset},
    {"skid_reset_np", test_skid_reset_np},
    {"skid_quota_pair", test_skid_quota_pair},
    {"skid_quota_lower", test_skid_quota_lower},
    {"skid_abort", test_skid_abort},
    {"skid_np_full", test_skid_np_full},
    {"guard_lanes", test_guard_lanes},
    {"guard_intervals", test_guard_intervals},
    {"guard_escape", test_guard_escape},
    {"guard_errors", test_guard_errors},
    {"guard_abort_reset", test_guard_abort_reset},
    {"guard_streams", test_guard_streams},
    {"guard_malformed", test_guard_malformed},
    {"latency_guard", test_latency_guard},
    {"throughput_guard", test_throughput_guard},
    {"latency_shapes", test_latency_shapes},
    {"sweep_cpl_latency", test_sweep_cpl_latency},
    {"late_short_copy", test_late_short_copy},
    {"latency_late_first", test_latency_late_first},
    {"abort_reissue_wait", test_abort_reissue_wait},
    {"policy_clamp", test_policy_clamp},
    {"reset_write_desc", test_reset_write_desc},
    {"reset_traffic_asserts", test_reset_traffic_asserts},
    {"sweep_saturated", test_sweep_saturated},
    {"flood_reset_expiry", test_flood_reset_expiry},
    {"flood_short_reads", test_flood_short_reads},
    {"cpl_flood_orders", test_cpl_flood_orders},
    {"latency_orders", test_latency_orders},
    {"finish_trains", test_finish_trains},
    {"latency_neighbours", test_latency_neighbours},
    {"latency_no_credit", test_latency_no_credit},
};

}  // namespace

TestFn find_test(const std::string& name) {
  for (const auto& entry : TESTS) {
    if (name == entry.name) return entry.fn;
  }
  return nullptr;
}

}  // namespace tb
