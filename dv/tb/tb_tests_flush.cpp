// Function reset of a read collecting its blocks

#include <algorithm>
#include <cstdio>
#include <utility>
#include <vector>

#include "gfr_regs.h"
#include "tb_env.h"

namespace tb {

namespace {

// Function that holds the low blocks, and the function whose read is cut off
constexpr unsigned HOLDER = 0;
constexpr unsigned VICTIM = 1;

// Blocks left under the holder's quota. A 4 KiB read needs 16 or 17 blocks, and a 512-byte
// read at most 3, so the pool holds 6 to 8 free blocks once the holder is at its quota.
constexpr unsigned SPARE_BLOCKS = 6;
constexpr unsigned LARGE_READ_BLOCKS = 16;

// Completions of the holder are kept back this long, and retimed by the test
constexpr int HOLD_DELAY = 2000000;

// Cycles without a new request after which the holder counts as stopped at its quota
constexpr uint64_t QUIET_CYCLES = 600;

// Cycles the victim's read is watched while it collects, before the reset
constexpr uint64_t COLLECT_WATCH = 400;

constexpr uint64_t TRAFFIC_CYCLES = 8000;

std::vector<unsigned> streams_of(Env& env, unsigned func) {
  std::vector<unsigned> streams;
  for (unsigned s = 0; s < CFG.streams; ++s) {
    if (env.ref.stream_func(s) == func) streams.push_back(s);
  }
  return streams;
}

struct RequestLog {
  bool holding = true;
  std::vector<uint64_t> by_func;
  std::vector<std::pair<uint64_t, unsigned>> held;
  uint64_t last_holder_cycle = 0;
};

bool commit_quota(Env& env, unsigned func, uint32_t blocks) {
  env.reg_write(GFR_FN_SH_BLK_QUOTA(func), blocks);
  if (!env.commit_func(func)) return false;
  const uint32_t live = env.reg_read(GFR_FN_LIVE_BLK_QUOTA(func));
  if (live != blocks) env.error("FN_LIVE_BLK_QUOTA(%u) reads %u after committing %u", func, live, blocks);
  return env.ok();
}

struct ShortPool {
  uint32_t holder_blocks = 0;
  uint32_t holder_tags = 0;
  unsigned free_blocks = 0;
};

// Fill the buffer with the holder's reads, their completions held, then start the victim's
// 4 KiB read against the blocks left and check that it collects
bool reach_short_pool(Env& env, RequestLog& log, ShortPool& pool) {
  const unsigned blocks = CFG.blocks();
  const unsigned quota = blocks - SPARE_BLOCKS;
  env.watchdog = 200000;
  env.completer.cfg.rcb = 64;
  env.completer.cfg.delay_min = 200;
  env.completer.cfg.delay_max = 600;
  env.controller.initial_limit = 64;
  env.controller.credit_at_forward = true;
  if (!env.reset_and_init()) return false;
  if (!env.configure(true)) return false;
  env.regs.ready_prob = 1.0;

  // Count requests per function and hold the holder's completions
  log.by_func.assign(CFG.funcs, 0);
  env.completer.policy = [&env, &log](const Request& request, const gfr_ref::RequestView& view) {
    FaultPlan plan;
    if (request.func < CFG.funcs) log.by_func[request.func]++;
    if (request.func == HOLDER) log.last_holder_cycle = env.cycle;
    if (request.func == HOLDER && log.holding && view.read != nullptr) {
      plan.delay = HOLD_DELAY;
      log.held.push_back(std::make_pair(request.addr, view.read->issues));
    }
    return plan;
  };

  // Settings: 512-byte reads for the holder under a quota, 4 KiB reads for the victim
  if (!env.set_mrrs(HOLDER, GFR_MRRS_512)) return false;
  if (!env.set_mrrs(VICTIM, GFR_MRRS_4096)) return false;
  if (!commit_quota(env, HOLDER, quota)) return false;
  env.note("holder function %u at a block quota of %u of %u blocks, victim function %u at MRRS 4096", HOLDER, quota,
           blocks, VICTIM);

  // Fill the buffer with the holder's reads, which are the first after initialization
  for (unsigned s : streams_of(env, HOLDER)) env.queue_desc(env.make_desc(s, 65536, 0));
  log.last_holder_cycle = env.cycle;
  if (!env.run_until([&env, &log] { return log.by_func[HOLDER] > 0 && env.cycle - log.last_holder_cycle >= QUIET_CYCLES; },
                     60000, "the holder stopped at its block quota")) {
    return false;
  }
  pool.holder_blocks = env.reg_read(GFR_FN_BLKS_USED(HOLDER));
  pool.holder_tags = env.reg_read(GFR_FN_TAGS_USED(HOLDER));
  pool.free_blocks = blocks - std::min(pool.holder_blocks, blocks);
  env.note("holder holds %u tags and %u blocks after %llu reads, %u blocks free", pool.holder_tags, pool.holder_blocks,
           static_cast<unsigned long long>(log.by_func[HOLDER]), pool.free_blocks);
  if (pool.holder_blocks > quota) env.error("holder holds %u blocks above its quota of %u", pool.holder_blocks, quota);
  if (pool.holder_tags != log.by_func[HOLDER]) {
    env.error("holder holds %u tags with %llu reads outstanding", pool.holder_tags,
              static_cast<unsigned long long>(log.by_func[HOLDER]));
  }
  if (pool.free_blocks == 0 || pool.free_blocks >= LARGE_READ_BLOCKS) {
    env.error("%u blocks free, so a 4 KiB read cannot stop part way through its blocks", pool.free_blocks);
    return false;
  }

  // Start the victim's 4 KiB read against the short pool
  env.queue_desc(env.make_desc(streams_of(env, VICTIM).front(), 4096, 0));
  uint32_t victim_tags = 0;
  if (!env.poll_reg(GFR_FN_TAGS_USED(VICTIM), [](uint32_t v) { return v != 0; }, 4000, "the victim's read taking its tag",
                    &victim_tags)) {
    return false;
  }
  env.run(COLLECT_WATCH);

  // Confirm that the read is reserved and not sent, and that nothing else moved
  victim_tags = env.reg_read(GFR_FN_TAGS_USED(VICTIM));
  const uint32_t victim_blocks = env.reg_read(GFR_FN_BLKS_USED(VICTIM));
  const uint32_t holder_blocks_now = env.reg_read(GFR_FN_BLKS_USED(HOLDER));
  env.note("victim read collecting: %u tag, %u blocks charged, %u free before it, no request after %llu cycles",
           victim_tags, victim_blocks, pool.free_blocks, static_cast<unsigned long long>(COLLECT_WATCH));
  if (victim_tags != 1) env.error("victim holds %u tags while its one read collects", victim_tags);
  if (victim_blocks == 0 || victim_blocks > LARGE_READ_BLOCKS + 1) {
    env.error("victim holds %u blocks for one 4 KiB read", victim_blocks);
  }
  if (log.by_func[VICTIM] != 0) env.error("victim's read was sent with %u blocks free", pool.free_blocks);
  if (holder_blocks_now != pool.holder_blocks) {
    env.error("holder's blocks moved from %u to %u while its completions were held", pool.holder_blocks,
              holder_blocks_now);
  }
  return env.ok();
}

// Let every held completion of the holder in and wait until it has been sent. Late completions
// record no finish, so after a reset of the holder the wait is for the completer to empty.
bool release_holder(Env& env, RequestLog& log, bool late) {
  log.holding = false;
  unsigned retimed = 0;
  for (const auto& read : log.held) {
    if (env.completer.retime(read.first, read.second, env.cycle + 4)) retimed++;
  }
  env.note("%u of %zu held holder reads released", retimed, log.held.size());
  if (retimed != log.held.size()) env.error("%zu held reads of the holder not found", log.held.size() - retimed);
  auto all_done = [&env, &log, late] {
    if (late) return env.completer.idle();
    for (const auto& read : log.held) {
      auto found = env.completer.finished_at.find(read.first);
      if (found == env.completer.finished_at.end()) return false;
    }
    return true;
  };
  return env.run_until(all_done, 40000, "every held completion of the holder");
}

// Run random traffic on both functions at full quotas, then drain and check
bool finish_both(Env& env, RequestLog& log) {
  if (!commit_quota(env, HOLDER, CFG.blocks())) return false;
  std::vector<unsigned> busy_streams = streams_of(env, HOLDER);
  for (unsigned s : streams_of(env, VICTIM)) busy_streams.push_back(s);
  bool feeding = true;
  env.on_tick = [&env, &feeding, &busy_streams] {
    if (!feeding) return;
    for (unsigned s : busy_streams) {
      if (env.producer.pending[s].size() < 2) {
        const uint32_t length = static_cast<uint32_t>(env.range(1, 20000));
        env.queue_desc(env.make_desc(s, length, static_cast<unsigned>(env.range(0, 4095))));
      }
    }
  };
  const uint64_t start = env.cycle;
  while (env.cycle - start < TRAFFIC_CYCLES && env.ok()) {
    env.run(2000);
    env.note("traffic: %llu beats out, holder %llu and victim %llu reads", static_cast<unsigned long long>(env.beats_out),
             static_cast<unsigned long long>(log.by_func[HOLDER]), static_cast<unsigned long long>(log.by_func[VICTIM]));
  }
  feeding = false;
  env.on_tick = nullptr;

  if (!env.drain(2000000)) return false;
  if (!env.check_counters(true)) return false;
  return env.check_pools_idle();
}

}  // namespace

// A reset of the victim while its 4 KiB read collects blocks that the holder's reads leave
bool test_flush_row(Env& env) {
  const std::vector<unsigned> victim_streams = streams_of(env, VICTIM);

  // Keep the victim's streams without credit, so its later reads stay in the buffer
  for (unsigned s : victim_streams) env.consumer.window[s] = 0;
  RequestLog log;
  ShortPool pool;
  if (!reach_short_pool(env, log, pool)) return false;
  for (unsigned s : victim_streams) env.consumer.hold[s] = true;
  const uint32_t holder_blocks = pool.holder_blocks;
  const uint32_t holder_tags = pool.holder_tags;

  // Reset the victim while its read collects
  env.reset_write(VICTIM);
  if (!env.wait_reset_done(VICTIM)) return false;
  const uint32_t holder_blocks_after = env.reg_read(GFR_FN_BLKS_USED(HOLDER));
  const uint32_t holder_tags_after = env.reg_read(GFR_FN_TAGS_USED(HOLDER));
  env.note("victim reset done, holder holds %u tags and %u blocks", holder_tags_after, holder_blocks_after);
  if (holder_blocks_after != holder_blocks || holder_tags_after != holder_tags) {
    env.error("holder went from %u tags and %u blocks to %u and %u across the victim's reset", holder_tags, holder_blocks,
              holder_tags_after, holder_blocks_after);
  }
  if (log.by_func[VICTIM] != 0) env.error("victim's cut-off read was sent");

  // Give the victim more reads than the free blocks cover, so that any block the reset freed
  // by mistake is taken while the holder still owns it
  env.enable_func(VICTIM, true);
  for (unsigned s : victim_streams) env.enable_stream(s, true);
  for (unsigned s : victim_streams) env.queue_desc(env.make_desc(s, 512, 0));
  if (!env.run_until([&log] { return log.by_func[VICTIM] >= 2; }, 6000, "the victim's new reads")) return false;
  env.run(1500);
  env.note("victim sent %llu new reads and holds %u blocks, its streams without credit",
           static_cast<unsigned long long>(log.by_func[VICTIM]), env.reg_read(GFR_FN_BLKS_USED(VICTIM)));

  // Let the holder's completions in, then wait for every one of them
  if (!release_holder(env, log, false)) return false;

  // Read the victim's reads out, then run both functions at their full quotas
  for (unsigned s : victim_streams) {
    env.consumer.hold[s] = false;
    env.consumer.give(s, 64);
  }
  return finish_both(env, log);
}

// A reset of the holder while the victim's read waits for the blocks it holds, and more reads of
// the holder are cut behind that read
bool test_reset_holder(Env& env) {
  RequestLog log;
  ShortPool pool;
  if (!reach_short_pool(env, log, pool)) return false;

  // Raise the holder's quota, so that its next reads are cut and wait behind the victim's
  if (!commit_quota(env, HOLDER, CFG.blocks())) return false;
  env.run(COLLECT_WATCH);
  env.note("holder at its full quota holds %u tags and %u blocks, %llu reads sent", env.reg_read(GFR_FN_TAGS_USED(HOLDER)),
           env.reg_read(GFR_FN_BLKS_USED(HOLDER)), static_cast<unsigned long long>(log.by_func[HOLDER]));
  if (log.by_func[HOLDER] != pool.holder_tags || log.by_func[VICTIM] != 0) {
    env.error("%llu holder and %llu victim reads sent with no block free",
              static_cast<unsigned long long>(log.by_func[HOLDER] - pool.holder_tags),
              static_cast<unsigned long long>(log.by_func[VICTIM]));
  }

  // Reset the holder, which must end although the victim's read holds up the reads behind it
  env.reset_write(HOLDER);
  if (!env.wait_reset_done(HOLDER)) return false;
  std::printf("[%s] figure: holder reset done read %llu cycles after the write with %u reads outstanding\n",
              env.name.c_str(), static_cast<unsigned long long>(env.reset_done_cycle(HOLDER) - env.reset_write_cycle(HOLDER)),
              pool.holder_tags);

  // The victim's read takes the freed blocks and is sent
  if (!env.run_until([&log] { return log.by_func[VICTIM] != 0; }, 4000, "the victim's read after the holder's reset")) {
    return false;
  }
  env.note("victim's read sent at cycle %llu", static_cast<unsigned long long>(env.cycle));

  // The holder's held completions now come late, then both functions run again
  if (!release_holder(env, log, true)) return false;
  env.enable_func(HOLDER, true);
  for (unsigned s : streams_of(env, HOLDER)) env.enable_stream(s, true);
  return finish_both(env, log);
}

}  // namespace tb
