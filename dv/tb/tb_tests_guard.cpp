// Protection-information guard tests

#include <algorithm>
#include <cstdio>
#include <map>
#include <set>
#include <string>
#include <utility>
#include <vector>

#include "gfr_host_mem.h"
#include "gfr_regs.h"
#include "tb_bits.h"
#include "tb_env.h"
#include "tb_guard.h"

namespace tb {

namespace {

using gfr_ref::BlockPlan;
using gfr_ref::Descriptor;
typedef std::vector<std::pair<uint64_t, uint32_t>> Planted;

// Held completions wait until the test sends them
constexpr int HOLD_DELAY = 100000000;

bool start(Env& env) {
  if (!env.reset_and_init()) return false;
  if (!env.configure(true)) return false;
  return check_guard_crc(env);
}

// Random damage over a descriptor's blocks: each block fails with the given chance, by a flip
// of a data byte or of a guard byte
BlockPlans random_plans(Env& env, uint32_t blocks, bool big, double rate) {
  BlockPlans plans;
  const uint32_t interval = guard_offset(big);
  for (uint32_t block = 0; block < blocks; ++block) {
    if (env.uniform() >= rate) continue;
    const uint32_t offset = env.uniform() < 0.5 ? interval + static_cast<uint32_t>(env.range(0, 1))
                                                : static_cast<uint32_t>(env.range(0, interval - 1));
    plans[block] = flip_at(offset, static_cast<uint8_t>(env.range(1, 255)));
  }
  return plans;
}

// Blocks of a descriptor that must fail: damaged by a flip and not escaped
void add_planted(Planted& planted, const Descriptor& desc, const BlockPlans& plans) {
  for (const auto& item : plans) {
    if (!item.second.escape && !item.second.flips.empty()) planted.push_back(std::make_pair(desc.addr, item.first));
  }
}

// Queue a checked descriptor and remember the blocks it plants
Descriptor queue_checked(Env& env, Planted& planted, unsigned stream, uint32_t blocks, bool big, unsigned offset,
                         const BlockPlans& plans) {
  const Descriptor desc = make_checked(env, stream, blocks, big, offset, plans);
  add_planted(planted, desc, plans);
  env.queue_desc(desc);
  return desc;
}

// Piece of a read that holds a host address, for completions cut at the completer's boundary
int piece_at(const gfr_ref::RequestView& view, uint64_t addr, unsigned rcb) {
  if (addr < view.addr || addr - view.addr >= view.length) return -1;
  return static_cast<int>(addr / rcb - view.addr / rcb);
}

// Ten microsecond timeouts on a tick of one cycle per tag
void short_timeouts(Env& env) {
  env.reg_write(GFR_TICK_CYCLES, CFG.tags);
  env.reg_write(GFR_QUAR_TIME_US, 1000);
  for (unsigned f = 0; f < CFG.funcs; ++f) {
    env.reg_write(GFR_FN_SH_TIMEOUT_US(f), 10);
    env.commit_func(f);
  }
}

bool halted(Env& env, unsigned stream) { return (env.reg_read(GFR_ST_STATUS(stream)) & GFR_ST_STATUS_HALTED) != 0; }

bool wait_halt(Env& env, unsigned stream, bool want, uint64_t limit) {
  const uint64_t start_cycle = env.cycle;
  while (halted(env, stream) != want) {
    if (env.error_limit()) return false;
    if (env.cycle - start_cycle > limit) {
      env.error("stream %u %s within %llu cycles", stream, want ? "not halted" : "still halted",
                static_cast<unsigned long long>(limit));
      return false;
    }
  }
  return true;
}

bool wait_stream_empty(Env& env, unsigned stream, uint64_t limit, const char* what) {
  return env.run_until([&env, stream] { return env.ref.head(stream) == nullptr && env.producer.pending[stream].empty(); },
                       limit, what);
}

// Credit returns carry 1 to 255 beats each
void give_credits(Env& env, unsigned stream, unsigned count) {
  for (unsigned left = count; left > 0;) {
    const unsigned chunk = std::min(left, 255u);
    env.consumer.give(stream, chunk);
    left -= chunk;
  }
}

// Consumer and controller that never hold the output back
void open_output(Env& env) {
  env.consumer.window.assign(TDEST_STREAMS, 1024);
  env.consumer.ready_prob = 1.0;
  env.controller.ready_prob = 1.0;
}

}  // namespace

// A failure at every 8-byte lane of the output beat, for both intervals and several host
// offsets. The PI field of block j starts at descriptor offset j x 520 + 512, which is 8j modulo
// any bus width that divides 128, so 16 blocks reach every lane of either build.
bool test_guard_lanes(Env& env) {
  env.completer.cfg.rcb = 64;
  open_output(env);
  if (!start(env)) return false;
  Planted planted;
  const unsigned offsets[] = {0, 0x8, 0x13, 0x7F, 0x1F8};
  const uint32_t blocks = 16;

  // Fail every block of each descriptor, by a different byte in turn
  for (unsigned k = 0; k < sizeof offsets / sizeof offsets[0]; ++k) {
    for (bool big : {false, true}) {
      if (big && k > 1) continue;
      const uint32_t interval = guard_offset(big);
      BlockPlans plans;
      for (uint32_t j = 0; j < blocks; ++j) {
        const uint32_t choice = (j + k) % 5;
        const uint32_t offset = choice == 0   ? interval
                                : choice == 1 ? interval + 1
                                : choice == 2 ? 0
                                : choice == 3 ? interval - 1
                                              : (37 * j + 11) % interval;
        plans[j] = flip_at(offset, static_cast<uint8_t>(1u << (j % 8)));
      }
      queue_checked(env, planted, k % CFG.streams, blocks, big, offsets[k], plans);
    }
  }
  if (!env.drain(400000)) return false;

  // Every lane position seen, with the right number of failures
  for (bool big : {false, true}) {
    const uint32_t extended = guard_offset(big) + gfr_ref::PI_BYTES;
    std::set<uint32_t> lanes;
    for (const auto& failure : env.guard.log()) {
      if (failure.big == big) lanes.insert(((failure.block * extended + guard_offset(big)) % CFG.data_bytes) / 8);
    }
    env.note("%s interval: failures at %zu of %u PI lane positions", big ? "4,096-byte" : "512-byte", lanes.size(),
             CFG.data_bytes / 8);
    if (lanes.size() != CFG.data_bytes / 8) env.error("guard failures reached only %zu PI lane positions", lanes.size());
  }
  expect_guard_failures(env, planted, "every block failing");
  if (!env.check_counters(true)) return false;

  // Good blocks, damaged tags and failing blocks side by side, after the capture is armed again
  rearm_guard_capture(env);
  for (unsigned f = 0; f < CFG.funcs; ++f) clear_guard_status(env, f);
  for (unsigned k = 0; k < 3; ++k) {
    BlockPlans plans;
    for (uint32_t j = 0; j < blocks; ++j) {
      if (j % 2 == 1) {
        plans[j] = flip_at(guard_offset(false) + (j % 4 == 1 ? 0 : 1), 0x80);
      } else if (j % 4 == 0) {
        plans[j] = flip_at(guard_offset(false) + 2 + (j / 4) % 6, 0x5A);
      }
    }
    const Descriptor desc = make_checked(env, (k + 1) % CFG.streams, blocks, false, offsets[k + 1], plans);
    env.queue_desc(desc);
    for (uint32_t j = 1; j < blocks; j += 2) planted.push_back(std::make_pair(desc.addr, j));
  }
  if (!env.drain(400000)) return false;
  expect_guard_failures(env, planted, "odd blocks failing, tags damaged on even blocks");
  return env.check_counters(true);
}

// Both intervals, many block counts, random host offsets, MRRS and completion sizes
bool test_guard_intervals(Env& env) {
  env.completer.cfg.rcb = env.uniform() < 0.5 ? 64 : 128;
  env.completer.cfg.max_payload = 256;
  env.consumer.window.assign(TDEST_STREAMS, 0);
  for (unsigned s = 0; s < TDEST_STREAMS; ++s) env.consumer.window[s] = static_cast<unsigned>(env.range(4, 128));
  env.consumer.ready_prob = 0.8;
  env.controller.ready_prob = 0.8;
  if (!start(env)) return false;
  for (unsigned f = 0; f < CFG.funcs; ++f) env.set_mrrs(f, static_cast<unsigned>(env.range(0, 5)));
  Planted planted;
  const uint32_t small_counts[] = {1, 2, 3, 7, 16, 33, 64};
  const uint32_t big_counts[] = {1, 2, 3, 5, 9};
  for (unsigned round = 0; round < 3; ++round) {
    for (uint32_t count : small_counts) {
      const unsigned stream = static_cast<unsigned>(env.range(0, CFG.streams - 1));
      const BlockPlans plans = random_plans(env, count, false, 0.3);
      queue_checked(env, planted, stream, count, false, static_cast<unsigned>(env.range(0, 4095)), plans);
    }
    for (uint32_t count : big_counts) {
      const unsigned stream = static_cast<unsigned>(env.range(0, CFG.streams - 1));
      const BlockPlans plans = random_plans(env, count, true, 0.3);
      queue_checked(env, planted, stream, count, true, static_cast<unsigned>(env.range(0, 4095)), plans);
    }
  }

  // The longest checked descriptors of each interval
  const uint32_t most_small = DESC_LEN_MAX / 520;
  const uint32_t most_big = DESC_LEN_MAX / 4104;
  queue_checked(env, planted, 0, most_small, false, 0x44, random_plans(env, most_small, false, 0.02));
  queue_checked(env, planted, 1 % CFG.streams, most_big, true, 0x1, random_plans(env, most_big, true, 0.05));
  env.note("%zu blocks planted to fail", planted.size());
  env.watchdog = 40000;
  if (!env.drain(4000000)) return false;
  expect_guard_failures(env, planted, "random damage");
  return env.check_counters(true);
}

// The application tag 0xFFFF turns the check off for its block, and nothing else does
bool test_guard_escape(Env& env) {
  env.completer.cfg.rcb = 64;
  open_output(env);
  if (!start(env)) return false;
  Planted planted;
  uint64_t escapes = 0;
  for (bool big : {false, true}) {
    const uint32_t interval = guard_offset(big);
    BlockPlans plans;

    // Escaped: damaged guard, damaged data, intact
    plans[0] = flip_at(interval, 0xFF);
    plans[0].escape = true;
    plans[1] = flip_at(interval / 2, 0x10);
    plans[1].escape = true;
    plans[2].escape = true;

    // Not escaped: application tag 0xFFFE, reference tag all ones. Then a block escaped by
    // damage that turns its application tag into 0xFFFF, and a failing data byte
    plans[3] = flip_at(interval + 1, 0x01);
    plans[3].escape = true;
    plans[3].flips.push_back(std::make_pair(interval + 3, 0x01));
    plans[4] = flip_at(interval, 0x22);
    for (unsigned i = 0; i < 4; ++i) plans[4].flips.push_back(std::make_pair(interval + 4 + i, i == 3 ? 0xFB : 0xFF));
    plans[5] = flip_at(interval + 1, 0x40);
    plans[5].flips.push_back(std::make_pair(interval + 2, 0xFF));
    plans[5].flips.push_back(std::make_pair(interval + 3, 0xFF ^ 5));
    plans[6] = flip_at(0, 0x01);
    for (unsigned offset : {0u, 0x21u, 0x7F9u}) {
      const Descriptor desc = make_checked(env, offset % CFG.streams, 8, big, offset, plans);
      env.queue_desc(desc);
      planted.push_back(std::make_pair(desc.addr, 3));
      planted.push_back(std::make_pair(desc.addr, 4));
      planted.push_back(std::make_pair(desc.addr, 6));
      escapes += 4;
    }
  }
  if (!env.drain(400000)) return false;
  if (env.guard.escaped_blocks != escapes) {
    env.error("the model saw %llu escaped blocks, %llu were written", static_cast<unsigned long long>(env.guard.escaped_blocks),
              static_cast<unsigned long long>(escapes));
  }
  expect_guard_failures(env, planted, "escapes");
  return env.check_counters(true);
}

// Poison, UR and CA inside a checked block, in its PI field, and in the block after a failing
// one. The descriptors start 48 bytes into a 64-byte line, so block 2 (descriptor offset 1,040)
// starts on a completion and poison lane boundary and the beat holding block 1's PI field also
// holds the first bytes of block 2.
bool test_guard_errors(Env& env) {
  const unsigned rcb = 64;
  env.completer.cfg.rcb = rcb;
  open_output(env);
  if (!start(env)) return false;
  for (unsigned f = 0; f < CFG.funcs; ++f) env.reg_write(GFR_FN_IRQ_ENABLE(f), GFR_FIRQ_GUARD);

  struct Case {
    const char* name;
    bool big;
    uint32_t fault_offset;
    unsigned status;
    bool poison;
    std::vector<uint32_t> damaged;
    std::vector<uint32_t> failing;
    uint32_t beat_block;
    unsigned beat_err;
  };
  const uint32_t inside = 700;
  const uint32_t next_block = 1040;
  const uint32_t in_pi = 1032;
  const std::vector<Case> cases = {
      {"poison inside a damaged block", false, inside, STATUS_SC, true, {1, 3}, {3}, 0, 0},
      {"UR inside a damaged block", false, inside, STATUS_UR, false, {1, 3}, {3}, 0, 0},
      {"CA inside a damaged block", false, inside, STATUS_CA, false, {1, 3}, {3}, 0, 0},
      {"poison in a damaged block's PI field", false, in_pi, STATUS_SC, true, {1, 2}, {2}, 0, 0},
      {"poison after a failing block", false, next_block, STATUS_SC, true, {1, 2}, {1}, 1, gfr_ref::ERR_POISON},
      {"UR after a failing block", false, next_block, STATUS_UR, false, {1, 3}, {1, 3}, 1, gfr_ref::ERR_UR},
      {"CA after a failing block", false, next_block, STATUS_CA, false, {0, 1}, {0, 1}, 1, gfr_ref::ERR_CA},
      {"poison after a failing 4 KiB block", true, 4104, STATUS_SC, true, {0}, {0}, 0, gfr_ref::ERR_POISON},
      {"UR after a failing 4 KiB block", true, 4104, STATUS_UR, false, {0, 2}, {0, 2}, 0, gfr_ref::ERR_UR},
  };

  // Each case on its own stream, with its fault placed on the read that holds its offset
  std::map<uint64_t, std::pair<uint64_t, const Case*>> faults;
  std::vector<Descriptor> descs;
  Planted planted;
  for (size_t i = 0; i < cases.size(); ++i) {
    const Case& item = cases[i];
    const uint32_t interval = guard_offset(item.big);
    BlockPlans plans;
    for (uint32_t block : item.damaged) plans[block] = flip_at(block % 2 == 0 ? interval : interval / 3, 0x24);
    const unsigned offset = item.big ? 56 : 48;
    const Descriptor desc = make_checked(env, i % CFG.streams, item.big ? 3 : 4, item.big, offset, plans);
    descs.push_back(desc);
    faults[desc.addr] = std::make_pair(desc.addr + item.fault_offset, &item);
    for (uint32_t block : item.failing) planted.push_back(std::make_pair(desc.addr, block));
  }
  env.completer.policy = [&faults, rcb](const Request&, const gfr_ref::RequestView& view) {
    FaultPlan plan;
    if (view.reissue || view.desc == nullptr) return plan;
    auto found = faults.find(view.desc->desc.addr);
    if (found == faults.end()) return plan;
    const int piece = piece_at(view, found->second.first, rcb);
    if (piece < 0) return plan;
    if (found->second.second->poison) {
      plan.poison_piece = piece;
    } else {
      plan.err_piece = piece;
      plan.err_status = found->second.second->status;
    }
    return plan;
  };
  for (size_t i = 0; i < descs.size(); ++i) {
    env.queue_desc(descs[i]);
    if (i % CFG.streams == CFG.streams - 1) {
      if (!env.drain(200000)) return false;
    }
  }
  if (!env.drain(200000)) return false;

  // The failing block's beat carries the fault's code beside the guard bit
  for (size_t i = 0; i < cases.size(); ++i) {
    const Case& item = cases[i];
    if (item.beat_err == gfr_ref::ERR_NONE) continue;
    const gfr_ref::GuardFailure* failure = find_failure(env, descs[i].addr, item.beat_block);
    if (failure == nullptr) continue;
    if (failure->beat_err != item.beat_err) {
      env.error("%s: the beat with block %u's PI field was expected with code %u, the model gave %u", item.name,
                item.beat_block, item.beat_err, failure->beat_err);
    }
    env.note("%s: guard failure of block %u on a beat with code %u", item.name, item.beat_block, failure->beat_err);
  }
  expect_guard_failures(env, planted, "errors in checked blocks");
  return env.check_counters(true);
}

// A stream abort part way through a checked descriptor, then a function reset part way through
// another, each followed by a checked descriptor on the same stream
bool test_guard_abort_reset(Env& env) {
  const unsigned stream = 1;
  const unsigned reset_stream = 2;
  env.completer.cfg.rcb = 64;
  env.completer.cfg.delay_min = 40;
  env.completer.cfg.delay_max = 80;
  env.controller.initial_limit = 128;
  env.controller.credit_at_forward = true;
  env.consumer.window.assign(TDEST_STREAMS, 512);
  env.consumer.window[stream] = 0;
  const unsigned window = 1280 / CFG.data_bytes;
  env.consumer.window[reset_stream] = window;
  if (!start(env)) return false;
  short_timeouts(env);
  const unsigned func = env.ref.stream_func(stream);
  const unsigned reset_func = env.ref.stream_func(reset_stream);
  if (func == reset_func) {
    env.error("streams %u and %u share function %u", stream, reset_stream, func);
    return false;
  }

  // Ten blocks hold the reads up to the lost one, so the reads behind it are never issued
  env.reg_write(GFR_ST_SH_POLICY(stream), GFR_POLICY_ABORT);
  env.reg_write(GFR_ST_SH_LIMIT(stream), 10);
  if (!env.commit_func(func)) return false;
  env.allow_reissue = false;
  env.consumer.hold[stream] = true;
  env.allow_abort(stream);

  // The lost read starts at descriptor offset 1,560, the first byte of block 3
  Planted planted;
  BlockPlans plans;
  for (uint32_t block : {1u, 2u, 3u, 6u}) plans[block] = flip_at(512, 0x33);
  const Descriptor aborted = make_checked(env, stream, 8, false, 488, plans);
  const Descriptor flushed = make_checked(env, stream, 3, false, 0, plans);
  const uint64_t lost = aborted.addr + 1560;
  planted.push_back(std::make_pair(aborted.addr, 1));
  planted.push_back(std::make_pair(aborted.addr, 2));
  env.completer.policy = [lost](const Request& request, const gfr_ref::RequestView&) {
    FaultPlan plan;
    if (request.addr == lost) {
      plan.late = true;
      plan.delay = HOLD_DELAY;
    }
    return plan;
  };
  env.queue_desc(aborted);
  env.queue_desc(flushed);
  if (!wait_halt(env, stream, true, 13ull * CFG.tags + 2000)) return false;
  env.note("stream %u halted with a checked descriptor part way out", stream);

  // Let the old reads out, clear the halt and send the lost read's completions late
  env.consumer.hold[stream] = false;
  give_credits(env, stream, 512);
  if (!wait_stream_empty(env, stream, 100000, "output of the aborted stream")) return false;
  env.reg_write(GFR_ST_CTRL(stream), GFR_ST_CTRL_ENABLE | GFR_ST_CTRL_HALT_CLEAR);
  if (!wait_halt(env, stream, false, 2000)) return false;
  env.allow_abort(stream, false);
  if (!env.completer.retime(lost, 1, env.cycle + 10)) env.error("no held completions of read 0x%llx", static_cast<unsigned long long>(lost));
  if (!env.run_until([&env] { return env.completer.idle(); }, 20000, "late completions sent")) return false;
  BlockPlans after;
  after[0] = flip_at(3, 0x01);
  queue_checked(env, planted, stream, 2, false, 0x100, after);
  if (!wait_stream_empty(env, stream, 100000, "output after the halt clear")) return false;
  const gfr_ref::GuardFailure* edge = find_failure(env, aborted.addr, 2);
  if (edge != nullptr && edge->beat_err != gfr_ref::ERR_ABORT) {
    env.error("block 2's PI field shares its beat with aborted bytes, yet the model gave code %u", edge->beat_err);
  }

  // Stop the second stream part way through block 2 of a checked descriptor, then reset its function
  env.consumer.hold[reset_stream] = true;
  BlockPlans reset_plans;
  for (uint32_t block : {0u, 1u, 2u, 5u, 15u}) reset_plans[block] = flip_at(block == 2 ? 1100 - 1040 : 512 + 1, 0x81);
  const Descriptor cut = make_checked(env, reset_stream, 16, false, 0, reset_plans);
  planted.push_back(std::make_pair(cut.addr, 0));
  planted.push_back(std::make_pair(cut.addr, 1));
  env.queue_desc(cut);
  if (!env.run_until([&env, reset_stream, window] { return env.stream_beats[reset_stream] == window; }, 20000,
                     "the window of the stream to reset used up")) {
    return false;
  }
  env.run(300);
  env.reset_write(reset_func);
  if (!env.wait_reset_done(reset_func)) return false;
  env.consumer.give(reset_stream, 1);
  if (!env.run_until([&env] { return env.null_beats > 0; }, 4000, "null beat after one credit")) return false;
  env.run(50);
  env.enable_func(reset_func, true);
  for (unsigned s = 0; s < CFG.streams; ++s) {
    if (env.ref.stream_func(s) == reset_func) env.enable_stream(s, true);
  }
  env.consumer.hold[reset_stream] = false;
  give_credits(env, reset_stream, 256);
  BlockPlans fresh;
  fresh[0] = flip_at(513, 0x01);
  fresh[3] = flip_at(200, 0x08);
  queue_checked(env, planted, reset_stream, 4, false, 0, fresh);
  if (!env.drain(200000)) return false;
  expect_guard_failures(env, planted, "abort and function reset");
  env.expect_counter(GFR_CNT_GLOBAL_BANK, GFR_EVT_CPL_LATE, env.completer.stats.late, "cpl_late");
  return env.check_counters(false);
}

// Back-to-back checked descriptors on one stream, mixed with unchecked ones, then checked
// streams interleaved beat by beat
bool test_guard_streams(Env& env) {
  env.completer.cfg.rcb = 128;
  open_output(env);
  if (!start(env)) return false;
  Planted planted;

  // One stream, descriptors back to back
  for (unsigned i = 0; i < 16; ++i) {
    const bool big = i % 3 == 2;
    const uint32_t blocks = static_cast<uint32_t>(env.range(1, big ? 2 : 5));
    queue_checked(env, planted, 0, blocks, big, static_cast<unsigned>(env.range(0, 4095)), random_plans(env, blocks, big, 0.4));
    if (i % 4 == 3) env.queue_desc(env.make_desc(0, static_cast<uint32_t>(env.range(1, 3000)), static_cast<unsigned>(env.range(0, 4095))));
  }
  if (!env.drain(400000)) return false;
  env.note("back to back: %zu failures", env.guard.log().size());

  // Every stream at once, one beat at a time
  env.consumer.max_chunk = 1;
  env.consumer.return_prob = 0.5;
  env.consumer.ready_prob = 0.7;
  for (unsigned round = 0; round < 3; ++round) {
    for (unsigned s = 0; s < CFG.streams; ++s) {
      const bool big = (s + round) % 4 == 0;
      const uint32_t blocks = static_cast<uint32_t>(env.range(1, big ? 2 : 6));
      queue_checked(env, planted, s, blocks, big, static_cast<unsigned>(env.range(0, 4095)), random_plans(env, blocks, big, 0.3));
      if ((s + round) % 3 == 0) env.queue_desc(env.make_desc(s, static_cast<uint32_t>(env.range(100, 2000)), 0x3));
    }
  }
  env.watchdog = 40000;
  if (!env.drain(2000000)) return false;
  expect_guard_failures(env, planted, "back-to-back and interleaved streams");
  return env.check_counters(true);
}

// Checked lengths that are not whole blocks are dropped as malformed, in the specified order
bool test_guard_malformed(Env& env) {
  env.completer.cfg.rcb = 64;
  open_output(env);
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
  Descriptor base = env.make_desc(1, 520, 0);
  base.guard = true;
  auto with = [&base](uint32_t length, bool big) {
    Descriptor desc = base;
    desc.length = length;
    desc.guard_4k = big;
    return desc;
  };
  cases.push_back({"one byte short of a block", with(519, false), GFR_DCAP_PI_LENGTH});
  cases.push_back({"one byte over a block", with(521, false), GFR_DCAP_PI_LENGTH});
  cases.push_back({"interval without PI", with(512, false), GFR_DCAP_PI_LENGTH});
  cases.push_back({"one byte", with(1, false), GFR_DCAP_PI_LENGTH});
  cases.push_back({"two blocks and a PI field", with(1048, false), GFR_DCAP_PI_LENGTH});
  cases.push_back({"4 KiB block with the 512-byte interval", with(4104, false), GFR_DCAP_PI_LENGTH});
  cases.push_back({"512-byte block with the 4 KiB interval", with(520, true), GFR_DCAP_PI_LENGTH});
  cases.push_back({"4 KiB interval without PI", with(4096, true), GFR_DCAP_PI_LENGTH});
  cases.push_back({"1 MiB", with(DESC_LEN_MAX, false), GFR_DCAP_PI_LENGTH});
  cases.push_back({"1 MiB with the 4 KiB interval", with(DESC_LEN_MAX, true), GFR_DCAP_PI_LENGTH});
  cases.push_back({"zero length", with(0, false), GFR_DCAP_LEN_ZERO});
  cases.push_back({"whole blocks over 1 MiB", with(2017 * 520, false), GFR_DCAP_LEN_LARGE});
  Descriptor desc = with(1000, false);
  desc.addr = 0xFFFFFFFFFFFFFC00ull;
  desc.length = 0x401;
  cases.push_back({"end past 2^64 before the PI length", desc, GFR_DCAP_ADDR_WRAP});
  desc = with(1000, false);
  desc.stream = CFG.streams;
  desc.func = CFG.streams % CFG.funcs;
  cases.push_back({"PI length before the stream range", desc, GFR_DCAP_PI_LENGTH});
  desc = with(1000, false);
  desc.func = (base.func + 1) % CFG.funcs;
  cases.push_back({"PI length before the function check", desc, GFR_DCAP_PI_LENGTH});
  desc = with(520, false);
  desc.stream = disabled_stream;
  desc.func = env.ref.stream_func(disabled_stream);
  cases.push_back({"whole blocks on a disabled stream", desc, GFR_DCAP_STREAM_DISABLED});

  for (const auto& item : cases) {
    const uint32_t before = env.counter(GFR_CNT_GLOBAL_BANK, GFR_EVT_DESC_MALFORMED);
    const uint64_t returned = env.producer.returned;
    if (env.ref.validate(item.desc) != item.cause) {
      env.error("%s: the model gives cause %u, the case expects %u", item.name, env.ref.validate(item.desc), item.cause);
    }
    env.queue_loose(item.desc);
    if (item.desc.stream < CFG.streams) {
      env.run_until([&env, returned] { return env.producer.returned > returned && env.producer.idle(); }, 2000,
                    "slot return of a malformed descriptor");
      env.run(20);
    } else {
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
                               GFR_DESC_W3_STREAM(item.desc.stream) | GFR_DESC_W3_FUNC(item.desc.func) |
                                   GFR_DESC_W3_PI_CHECK | (item.desc.guard_4k ? GFR_DESC_W3_PI_4K : 0) |
                                   GFR_DESC_W3_USER(item.desc.user)};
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

  // Whole blocks of either interval pass, and pi_4k is ignored without pi_check
  Planted planted;
  BlockPlans plans;
  plans[0] = flip_at(1, 0x02);
  queue_checked(env, planted, 1, 1, false, 0, plans);
  queue_checked(env, planted, 2, 1, true, 0x10, plans);
  queue_checked(env, planted, 3 % CFG.streams, 2016, false, 0x200, BlockPlans());
  desc = env.make_desc(0, 519, 0);
  desc.guard_4k = true;
  env.queue_desc(desc);
  if (!env.drain(2000000)) return false;
  expect_guard_failures(env, planted, "well-formed checked lengths");
  return env.check_counters(true);
}

// First-beat latency of checked descriptors, each one read at MRRS 1,024
bool test_latency_guard(Env& env) {
  env.completer.cfg.delay_min = 100;
  env.completer.cfg.delay_max = 100;
  env.completer.cfg.in_order = true;
  env.consumer.window.assign(TDEST_STREAMS, 256);
  env.controller.ready_prob = 1.0;
  if (!start(env)) return false;
  for (unsigned f = 0; f < CFG.funcs; ++f) {
    if (!env.set_mrrs(f, GFR_MRRS_1024)) return false;
  }
  struct Shape {
    const char* name;
    unsigned offset;
  };
  const Shape shapes[] = {{"aligned", 0}, {"unaligned", 0x13}, {"unaligned dw", 0x44}, {"late in the line", 0x1F0}};
  Planted planted;
  uint64_t worst = 0;
  for (const auto& shape : shapes) {
    uint64_t shape_worst = 0;
    for (unsigned i = 0; i < 8; ++i) {
      const unsigned stream = i % CFG.streams;
      BlockPlans plans;
      if (i % 2 == 1) plans[0] = flip_at(512, 0x01);
      queue_checked(env, planted, stream, 1, false, shape.offset, plans);
      if (!env.drain(20000)) return false;
      const uint64_t latency = env.first_beat_cycle[stream] - env.completer.last_finish;
      shape_worst = std::max(shape_worst, latency);
    }
    std::printf("[%s] figure: idle latency of a checked descriptor, %s, %llu cycles (target 16)\n", env.name.c_str(),
                shape.name, static_cast<unsigned long long>(shape_worst));
    worst = std::max(worst, shape_worst);
  }
  if (worst > 16) {
    env.error("first beat of a checked descriptor came %llu cycles after the finishing completion",
              static_cast<unsigned long long>(worst));
  }

  // Same figure under checked load on the other streams
  env.completer.cfg.in_order = false;
  env.completer.cfg.delay_min = 300;
  env.completer.cfg.delay_max = 900;
  for (unsigned i = 0; i < 150; ++i) {
    const uint32_t blocks = static_cast<uint32_t>(env.range(1, 15));
    queue_checked(env, planted, 1 + static_cast<unsigned>(env.range(0, CFG.streams - 2)), blocks, false, 0,
                  random_plans(env, blocks, false, 0.1));
  }
  uint64_t total = 0;
  uint64_t loaded_worst = 0;
  const unsigned samples = 10;
  for (unsigned i = 0; i < samples; ++i) {
    const Descriptor desc = queue_checked(env, planted, 0, 1, false, 0, BlockPlans());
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
  std::printf("[%s] figure: checked latency under load mean %.1f, worst %llu cycles (reported, no target)\n",
              env.name.c_str(), static_cast<double>(total) / samples, static_cast<unsigned long long>(loaded_worst));
  if (!env.drain(2000000)) return false;
  expect_guard_failures(env, planted, "latency");
  return env.check_counters(true);
}

// Output rate under the throughput conditions with every descriptor checked, at 16 blocks of
// 520 bytes and at 4 blocks of 4,104 bytes, each in a run of its own
namespace {

double checked_rate(Env& env, uint32_t blocks, bool big) {
  env.hold_reset(20);
  env.release_reset();
  if (!env.wait_init() || !env.configure(true)) return 0.0;
  const uint64_t warmup = 30000;
  const uint64_t window = 200000;
  env.on_tick = [&env, blocks, big] {
    for (unsigned s = 0; s < CFG.streams; ++s) {
      if (env.producer.pending[s].size() < 2) {
        BlockPlans plans;
        if (env.uniform() < 0.05) plans[static_cast<uint32_t>(env.range(0, blocks - 1))] = flip_at(guard_offset(big), 0x01);
        env.queue_desc(make_checked(env, s, blocks, big, 0, plans));
      }
    }
  };
  env.run(warmup);
  const uint64_t full_before = env.full_beats_out;
  env.run(window);
  const double rate = static_cast<double>(env.full_beats_out - full_before) / window;
  env.on_tick = nullptr;
  std::printf("[%s] figure: egress with every descriptor checked, %u blocks of %u bytes, %.4f full beats a cycle over "
              "%llu cycles (target 0.84)\n",
              env.name.c_str(), blocks, guard_offset(big) + gfr_ref::PI_BYTES, rate,
              static_cast<unsigned long long>(window));
  std::fflush(stdout);
  if (rate < 0.84) env.error("throughput %.4f with %u checked blocks of %u bytes, below the target of 0.84", rate, blocks,
                             guard_offset(big) + gfr_ref::PI_BYTES);
  if (!env.drain(2000000)) return rate;
  env.check_counters(true);
  return rate;
}

}  // namespace

bool test_throughput_guard(Env& env) {
  if (CFG.build != 0) {
    env.note("throughput target applies to the large build only");
    return true;
  }
  env.controller.initial_limit = 128;
  env.controller.credit_at_forward = true;
  env.controller.ready_prob = 1.0;
  env.completer.cfg.rcb = 128;
  env.completer.cfg.rate = 0.85;
  env.consumer.window.assign(TDEST_STREAMS, 2048);
  env.consumer.ready_prob = 1.0;
  if (!check_guard_crc(env)) return false;

  // Bound for shorter lengths at host-aligned starts: full output beats over completion beats
  for (bool big : {false, true}) {
    const uint32_t extended = guard_offset(big) + gfr_ref::PI_BYTES;
    std::string line;
    for (uint32_t blocks = 1; blocks <= (big ? 4u : 16u); ++blocks) {
      const uint32_t length = blocks * extended;
      const uint32_t full = length / CFG.data_bytes;
      const uint32_t ingress = (length + CFG.data_bytes - 1) / CFG.data_bytes;
      char text[48];
      std::snprintf(text, sizeof text, "%s%u: %.3f", line.empty() ? "" : ", ", blocks, 0.85 * full / ingress);
      line += text;
    }
    env.note("bound 0.85 x F / B for %u-byte blocks at aligned starts, by block count: %s", extended, line.c_str());
  }
  checked_rate(env, 16, false);
  if (env.error_limit()) return false;
  checked_rate(env, 4, true);
  return env.ok();
}

}  // namespace tb
