// Guard check helpers

#include "tb_guard.h"

#include <algorithm>
#include <cstdio>
#include <set>
#include <string>

#include "gfr_regs.h"
#include "tb_bits.h"

namespace tb {

using gfr_ref::Descriptor;

// Largest number of blocks that fits the largest descriptor
static uint32_t max_blocks(const Descriptor& desc) { return DESC_LEN_MAX / gfr_ref::extended_bytes(desc); }

void guard_shape(Env& env, Descriptor& desc, uint32_t& length) {
  desc.guard = true;
  desc.guard_4k = env.uniform() < 0.3;
  const uint32_t extended = gfr_ref::extended_bytes(desc);
  const uint32_t blocks = std::min(std::max<uint32_t>(1, length / extended), max_blocks(desc));
  length = blocks * extended;
}

void guard_write(Env& env, const Descriptor& desc) {
  const uint32_t interval = gfr_ref::guard_interval(desc);
  const uint32_t blocks = desc.length / gfr_ref::extended_bytes(desc);
  BlockPlans plans;
  for (uint32_t block = 0; block < blocks; ++block) {
    gfr_ref::BlockPlan plan;
    if (env.guard_mix.damage > 0.0 && env.uniform() < env.guard_mix.damage) {
      const uint32_t offset = env.uniform() < 0.5 ? interval + static_cast<uint32_t>(env.range(0, 1))
                                                  : static_cast<uint32_t>(env.range(0, interval - 1));
      plan.flips.push_back(std::make_pair(offset, static_cast<uint8_t>(env.range(1, 255))));
    }
    if (env.guard_mix.escape > 0.0 && env.uniform() < env.guard_mix.escape) plan.escape = true;
    if (plan.escape || !plan.flips.empty()) plans[block] = plan;
  }
  gfr_ref::write_extended_blocks(desc, plans);
}

Descriptor make_checked(Env& env, unsigned stream, uint32_t blocks, bool big, unsigned offset, const BlockPlans& plans) {
  Descriptor desc;
  desc.guard = true;
  desc.guard_4k = big;
  desc.length = blocks * gfr_ref::extended_bytes(desc);
  desc.addr = env.alloc_addr(desc.length, offset);
  desc.stream = stream;
  desc.func = env.ref.stream_func(stream);
  desc.user = static_cast<uint8_t>(env.range(0, 255));
  gfr_ref::write_extended_blocks(desc, plans);
  return desc;
}

gfr_ref::BlockPlan flip_at(uint32_t offset, uint8_t mask) {
  gfr_ref::BlockPlan plan;
  plan.flips.push_back(std::make_pair(offset, mask));
  return plan;
}

void rearm_guard_capture(Env& env) {
  env.reg_write(GFR_GUARD_CAP_INFO, GFR_CAP_VALID);
  env.guard_marks.capture = env.guard.mark();
}

void clear_guard_status(Env& env, unsigned func) {
  env.reg_write(GFR_FN_IRQ_STATUS(func), GFR_FIRQ_GUARD);
  env.guard_marks.status[func] = env.guard.failures(func);
}

bool check_guard_crc(Env& env) {
  std::string why;
  if (gfr_ref::guard_self_check(why)) {
    env.note("guard CRC gives 0x%04x for \"123456789\"", gfr_ref::GUARD_CHECK_VALUE);
    return true;
  }
  env.error("%s", why.c_str());
  return false;
}

const gfr_ref::GuardFailure* find_failure(const Env& env, uint64_t desc_addr, uint32_t block) {
  for (const auto& failure : env.guard.log()) {
    if (failure.desc_addr == desc_addr && failure.block == block) return &failure;
  }
  return nullptr;
}

bool expect_guard_failures(Env& env, const std::vector<std::pair<uint64_t, uint32_t>>& planted, const char* what) {
  std::set<std::pair<uint64_t, uint32_t>> want(planted.begin(), planted.end());
  std::set<std::pair<uint64_t, uint32_t>> seen;
  for (const auto& failure : env.guard.log()) seen.insert(std::make_pair(failure.desc_addr, failure.block));
  bool same = true;
  for (const auto& item : want) {
    if (seen.count(item)) continue;
    env.error("%s: block %u of descriptor 0x%llx was planted to fail, but the model saw no failure", what, item.second,
              static_cast<unsigned long long>(item.first));
    same = false;
  }
  for (const auto& item : seen) {
    if (want.count(item)) continue;
    env.error("%s: the model saw block %u of descriptor 0x%llx fail, which was not planted", what, item.second,
              static_cast<unsigned long long>(item.first));
    same = false;
  }
  return same;
}

bool check_guard_registers(Env& env) {
  const gfr_ref::GuardModel& model = env.guard;
  env.note("checking guard registers: %llu blocks checked, %llu escaped, %llu skipped, %llu failures",
           static_cast<unsigned long long>(model.checked_blocks), static_cast<unsigned long long>(model.escaped_blocks),
           static_cast<unsigned long long>(model.skipped_blocks), static_cast<unsigned long long>(model.total_failures()));

  // Counters per function and in total
  for (unsigned f = 0; f < CFG.funcs; ++f) {
    const uint32_t value = env.reg_read(GFR_GUARD_FAIL_CNT(f));
    if (value != static_cast<uint32_t>(model.failures(f))) {
      env.error("GUARD_FAIL of function %u reads %u, expected %llu", f, value,
                static_cast<unsigned long long>(model.failures(f)));
    }
  }
  const uint32_t total = env.reg_read(GFR_GUARD_FAIL_CNT(GFR_CNT_GLOBAL_BANK));
  if (total != static_cast<uint32_t>(model.total_failures())) {
    env.error("GUARD_FAIL totals read %u, expected %llu", total, static_cast<unsigned long long>(model.total_failures()));
  }

  // Status bits and interrupt lines
  for (unsigned f = 0; f < CFG.funcs; ++f) {
    const uint32_t status = env.reg_read(GFR_FN_IRQ_STATUS(f));
    const uint32_t enable = env.reg_read(GFR_FN_IRQ_ENABLE(f));
    const bool want = model.failures(f) > env.guard_marks.status[f];
    if (((status & GFR_FIRQ_GUARD) != 0) != want) {
      env.error("FN_IRQ_STATUS(%u) reads 0x%x, GUARD expected %u after %llu failures (%llu before its last clear)", f,
                status, want, static_cast<unsigned long long>(model.failures(f)),
                static_cast<unsigned long long>(env.guard_marks.status[f]));
    }
    if (get_bit(env.top->irq_func, f) != ((status & enable) != 0)) {
      env.error("interrupt line of function %u is %u with status 0x%x and enable 0x%x", f,
                get_bit(env.top->irq_func, f) ? 1u : 0u, status, enable);
    }
  }

  // Capture of the first failure since it was armed
  const uint32_t info = env.reg_read(GFR_GUARD_CAP_INFO);
  const gfr_ref::GuardFailure* first = model.first_since(env.guard_marks.capture);
  if (first == nullptr) {
    if (info & GFR_CAP_VALID) env.error("GUARD_CAP_INFO reads 0x%08x, valid with no failure since it was armed", info);
    return env.ok();
  }
  const uint32_t block = env.reg_read(GFR_GUARD_CAP_BLOCK);
  const uint32_t guard = env.reg_read(GFR_GUARD_CAP_GUARD);
  const bool info_ok = (info & GFR_CAP_VALID) && GFR_GCAP_STREAM(info) == first->stream &&
                       GFR_GCAP_FUNC(info) == first->func && GFR_GCAP_USER(info) == first->user &&
                       ((info & GFR_GCAP_PI_4K) != 0) == first->big;
  if (!info_ok || GFR_GCAP_BLOCK(block) != first->block || GFR_GCAP_RECEIVED(guard) != first->received ||
      GFR_GCAP_EXPECTED(guard) != first->expected) {
    env.error("guard capture reads info 0x%08x, block 0x%08x, guard 0x%08x; expected stream %u, function %u, user 0x%02x, "
              "pi_4k %u, block %u, received 0x%04x, expected 0x%04x (descriptor 0x%llx)",
              info, block, guard, first->stream, first->func, first->user, first->big, first->block, first->received,
              first->expected, static_cast<unsigned long long>(first->desc_addr));
  }
  return env.ok();
}

}  // namespace tb
