// Function reset tests

#include <algorithm>
#include <cmath>
#include <cstdio>
#include <map>
#include <vector>

#include "gfr_regs.h"
#include "tb_bits.h"
#include "tb_env.h"

namespace tb {

namespace {

using gfr_ref::Descriptor;

// Completion header tag field
constexpr int HDR_TAG_LSB = 51;

bool bring_up(Env& env) {
  if (!env.reset_and_init()) return false;
  return env.configure(true);
}

std::vector<unsigned> streams_of(Env& env, unsigned func) {
  std::vector<unsigned> streams;
  for (unsigned s = 0; s < CFG.streams; ++s) {
    if (env.ref.stream_func(s) == func) streams.push_back(s);
  }
  return streams;
}

std::vector<unsigned> streams_not_of(Env& env, unsigned func) {
  std::vector<unsigned> streams;
  for (unsigned s = 0; s < CFG.streams; ++s) {
    if (env.ref.stream_func(s) != func) streams.push_back(s);
  }
  return streams;
}

bool commit_setting(Env& env, unsigned func, uint32_t shadow, uint32_t live, uint32_t value) {
  env.reg_write(shadow, value);
  if (!env.commit_func(func)) return false;
  const uint32_t seen = env.reg_read(live);
  if (seen != value) env.error("live setting 0x%04x of function %u reads %u after committing %u", live, func, seen, value);
  return env.ok();
}

// Keep a few descriptors waiting on every listed stream while feeding is on
struct Feeder {
  std::vector<unsigned> streams;
  uint32_t length_min = 512;
  uint32_t length_max = 8192;
  size_t depth = 2;
  bool on = true;

  void install(Env& env) {
    env.on_tick = [this, &env] {
      if (!on) return;
      for (unsigned s : streams) {
        if (env.producer.pending[s].size() < depth) {
          const uint32_t length = static_cast<uint32_t>(env.range(length_min, length_max));
          env.queue_desc(env.make_desc(s, length, static_cast<unsigned>(env.range(0, 3)) * 0x40));
        }
      }
    };
  }
};

// Other functions' FN_BLKS_USED must stay inside the pool and fall only as their own reads
// leave. A read frees its blocks as its last host beat is read, so a fall is bounded by two
// blocks for every beat its streams sent since the last sample, plus one 4 KiB read in the
// output pipeline. The counts are read one after another while blocks change hands, so
// their sum is not compared with the pool.
struct BlockWatch {
  unsigned func = 0;
  std::vector<uint32_t> last;
  std::vector<uint64_t> last_beats;
  std::vector<bool> seen;
  unsigned samples = 0;

  explicit BlockWatch(unsigned reset_func)
      : func(reset_func), last(CFG.funcs, 0), last_beats(CFG.funcs, 0), seen(CFG.funcs, false) {}

  void sample(Env& env) {
    for (unsigned f = 0; f < CFG.funcs; ++f) {
      if (f == func) continue;
      uint64_t beats = 0;
      for (unsigned s : streams_of(env, f)) beats += env.stream_beats[s];
      const uint32_t value = env.reg_read(GFR_FN_BLKS_USED(f));
      if (value > CFG.blocks()) env.error("FN_BLKS_USED(%u) reads %u, more blocks than the buffer has", f, value);
      if (seen[f] && value < last[f]) {
        const uint64_t allowed = 16 + 2 * (beats - last_beats[f]);
        if (last[f] - value > allowed) {
          env.error("FN_BLKS_USED(%u) fell from %u to %u while its streams sent %llu beats", f, last[f], value,
                    static_cast<unsigned long long>(beats - last_beats[f]));
        }
      }
      last[f] = value;
      last_beats[f] = beats;
      seen[f] = true;
    }
    samples++;
  }
};

uint64_t beats_on(const Env& env, const std::vector<unsigned>& streams) {
  uint64_t total = 0;
  for (unsigned s : streams) total += env.stream_beats[s];
  return total;
}

bool finish_traffic(Env& env, bool exact_reads) {
  // Report a null beat still owed on a stream with credit rather than wait for the watchdog
  if (!env.run_until([&env] {
        for (unsigned s = 0; s < CFG.streams; ++s) {
          if (env.ref.null_owed(s) && env.consumer.available(s) > 0) return false;
        }
        return true;
      }, 3000, "null beats owed on streams with credit")) {
    for (unsigned s = 0; s < CFG.streams; ++s) {
      if (env.ref.null_owed(s)) env.error("stream %u still owes its null beat with %lld credits", s, static_cast<long long>(env.consumer.available(s)));
    }
    return false;
  }
  if (!env.drain(4000000)) return false;
  if (!env.check_counters(exact_reads)) return false;
  return env.check_pools_idle();
}

}  // namespace

// A reset while the egress sends a long read of the function and its completions arrive
bool test_func_reset_egress(Env& env) {
  env.completer.cfg.rcb = 64;
  env.completer.cfg.delay_min = 200;
  env.completer.cfg.delay_max = 600;
  env.consumer.window.assign(TDEST_STREAMS, 512);
  env.controller.initial_limit = 96;
  if (!bring_up(env)) return false;
  env.regs.ready_prob = 1.0;
  const unsigned func = 1;
  const std::vector<unsigned> own = streams_of(env, func);
  const std::vector<unsigned> others = streams_not_of(env, func);
  if (!env.set_mrrs(func, GFR_MRRS_4096)) return false;

  // Map tags to functions to spot completions of the function on the port
  std::map<unsigned, unsigned> tag_func;
  env.completer.policy = [&tag_func](const Request& request, const gfr_ref::RequestView&) {
    tag_func[request.tag] = request.func;
    return FaultPlan();
  };

  // Long descriptors on the function's streams, steady traffic elsewhere
  for (unsigned s : own) {
    for (unsigned i = 0; i < 3; ++i) env.queue_desc(env.make_desc(s, 65536, 0));
  }
  Feeder feeder;
  feeder.streams = others;
  feeder.install(env);
  BlockWatch watch(func);
  env.run(3000);
  watch.sample(env);

  // Wait for a beat in the middle of one of its 4 KiB reads while its completions arrive
  auto in_read = [&env, &own, &tag_func, func] {
    if (!env.top->m_axis_tvalid || !env.top->m_axis_tready) return false;
    const unsigned stream = env.top->m_axis_tdest;
    if (std::find(own.begin(), own.end(), stream) == own.end()) return false;
    gfr_ref::DescEntry* head = env.ref.head(stream);
    if (head == nullptr) return false;
    const uint32_t offset = (head->next_beat * CFG.data_bytes) % 4096;
    if (offset < 4 * CFG.data_bytes || offset > 4096 - 12 * CFG.data_bytes) return false;
    if (!env.top->cpl_valid) return false;
    auto it = tag_func.find(static_cast<unsigned>(get_bits(env.top->cpl_hdr, HDR_TAG_LSB, 10)));
    return it != tag_func.end() && it->second == func;
  };
  if (!env.run_until(in_read, 30000, "a long read on the output with completions arriving")) {
    return false;
  }
  env.note("egress part way through a read of function %u, completions of it arriving", func);
  const uint64_t own_beats = beats_on(env, own);

  env.reset_write(func);
  for (unsigned i = 0; i < 4; ++i) watch.sample(env);
  if (!env.wait_reset_done(func)) return false;
  env.note("function %u sent %llu beats after the reset write, %llu null beats", func,
           static_cast<unsigned long long>(beats_on(env, own) - own_beats),
           static_cast<unsigned long long>(env.null_beats));

  // Other functions keep running while their block counts are watched
  for (unsigned i = 0; i < 20; ++i) {
    watch.sample(env);
    env.run(100);
  }

  // Bring the function back and send through it again
  env.enable_func(func, true);
  for (unsigned s : own) env.enable_stream(s, true);
  for (unsigned s : own) {
    for (unsigned i = 0; i < 2; ++i) env.queue_desc(env.make_desc(s, static_cast<uint32_t>(env.range(1, 20000)), 0x11));
  }
  for (unsigned i = 0; i < 10; ++i) {
    watch.sample(env);
    env.run(200);
  }
  feeder.on = false;
  env.note("%u block samples of the other functions", watch.samples);
  return finish_traffic(env, true);
}

// A reset while the buffer is full, the issue of every function waits for blocks and reads of
// the function wait in the splitter behind other functions' 4 KiB reads. The function's consumer
// returns no credit, so none of its reads leaves before the reset.
bool test_func_reset_stalled(Env& env) {
  const unsigned func = 1;
  const uint64_t quiet_cycles = 200;
  env.completer.cfg.rcb = 64;
  env.completer.cfg.delay_min = 40;
  env.completer.cfg.delay_max = 80;
  env.controller.initial_limit = 96;
  for (unsigned s = 0; s < CFG.streams; ++s) {
    if (s % CFG.funcs != func) continue;
    env.consumer.window[s] = 0;
    env.consumer.hold[s] = true;
  }
  if (!bring_up(env)) return false;
  const std::vector<unsigned> own = streams_of(env, func);
  const std::vector<unsigned> others = streams_not_of(env, func);
  for (unsigned s : own) {
    if (env.consumer.window[s] != 0) env.error("stream %u of function %u has a consumer window", s, func);
  }
  for (unsigned f = 0; f < CFG.funcs; ++f) {
    if (f != func && !env.set_mrrs(f, GFR_MRRS_4096)) return false;
  }

  // Queue 512-byte reads of the function and 4 KiB reads elsewhere
  for (unsigned s : own) {
    for (unsigned i = 0; i < CFG.desc_depth; ++i) env.queue_desc(env.make_desc(s, 65536, 0));
  }
  Feeder feeder;
  feeder.streams = others;
  feeder.length_min = 4096;
  feeder.length_max = 16384;
  feeder.install(env);

  // Wait until no read has been requested for a while
  uint64_t requests = env.completer.stats.requests;
  uint64_t last_request = env.cycle;
  auto stalled = [&env, &requests, &last_request, quiet_cycles] {
    if (env.completer.stats.requests != requests) {
      requests = env.completer.stats.requests;
      last_request = env.cycle;
    }
    return env.cycle - last_request >= quiet_cycles;
  };
  if (!env.run_until(stalled, 20000, "the issue waiting for blocks")) return false;
  env.note("issue waiting since cycle %llu, function %u holds %u of %u blocks",
           static_cast<unsigned long long>(last_request), func, env.reg_read(GFR_FN_BLKS_USED(func)), CFG.blocks());

  // Reset the function, which must not wait for the other functions' reads
  const uint64_t others_before = beats_on(env, others);
  env.reset_write(func);
  if (!env.wait_reset_done(func, 3000)) return false;
  const uint64_t took = env.cycle - env.reset_write_cycle(func);
  if (took > 1000) env.error("reset of function %u done %llu cycles after the write, more than 1,000", func, static_cast<unsigned long long>(took));
  env.run(2000);
  if (beats_on(env, others) == others_before) env.error("the other functions sent nothing after the reset");

  // Bring the function back with its consumer and send through it again
  for (unsigned s : own) {
    env.consumer.hold[s] = false;
    env.consumer.give(s, 64);
  }
  env.enable_func(func, true);
  for (unsigned s : own) env.enable_stream(s, true);
  for (unsigned s : own) env.queue_desc(env.make_desc(s, static_cast<uint32_t>(env.range(1, 20000)), 0x20));
  env.run(2000);
  feeder.on = false;
  return finish_traffic(env, true);
}

// A reset of an idle stream holding queued descriptors and banked consumer credits
bool test_func_reset_idle(Env& env) {
  const unsigned func = 1;
  const unsigned stream = func;
  const unsigned banked = 200;
  env.completer.cfg.rcb = 64;
  env.consumer.window[stream] = banked;
  if (!bring_up(env)) return false;
  if (!commit_setting(env, func, GFR_FN_SH_TAG_QUOTA(func), GFR_FN_LIVE_TAG_QUOTA(func), 1)) return false;
  env.reg_write(GFR_FN_IRQ_ENABLE(func), GFR_FIRQ_RESET_DONE);

  // Hold the first read, so the quota of one tag keeps the descriptors behind it queued.
  // One more than the queue depth is sent, because a descriptor may leave the queue for
  // the splitter before its last read is cut.
  uint64_t held_addr = 0;
  env.completer.policy = [&held_addr, stream](const Request& request, const gfr_ref::RequestView& view) {
    FaultPlan plan;
    if (view.desc->desc.stream == stream && held_addr == 0) {
      held_addr = request.addr;
      plan.delay = 1000000;
    }
    return plan;
  };
  env.queue_desc(env.make_desc(stream, 512, 0));
  for (unsigned i = 0; i <= CFG.desc_depth; ++i) env.queue_desc(env.make_desc(stream, 2048, 0x40 * i));
  Feeder feeder;
  feeder.streams = streams_not_of(env, func);
  feeder.depth = 1;
  feeder.install(env);
  if (!env.run_until([&env, stream] { return env.producer.pending[stream].size() <= 1 && env.producer.slots(stream) == 0; },
                     20000, "descriptors queued on the stream")) {
    return false;
  }
  env.run(500);
  if (env.producer.slots(stream) != 0) {
    env.error("stream %u has %d free slots, expected its queue full", stream, env.producer.slots(stream));
  }
  env.note("%zu descriptors of stream %u still with the producer", env.producer.pending[stream].size(), stream);
  if (env.stream_beats[stream] != 0) env.error("stream %u sent beats before its read was answered", stream);
  const uint32_t credits_before = env.reg_read(GFR_ST_CREDITS(stream));
  if (credits_before != env.consumer.available(stream)) {
    env.error("ST_CREDITS(%u) reads %u, the consumer returned %lld", stream, credits_before,
              static_cast<long long>(env.consumer.available(stream)));
  }
  env.note("stream %u idle with %u descriptors queued and %u credits banked", stream, CFG.desc_depth, credits_before);

  // Reset, then let the held read's completions come back late
  const uint32_t late_before = env.counter(func, GFR_EVT_CPL_LATE);
  if (!env.function_reset(func)) return false;
  env.note("stream %u has %d of %u slots back after the reset", stream, env.producer.slots(stream), CFG.desc_depth);
  if (!get_bit(env.top->irq_func, func)) env.error("interrupt line of function %u low with RESET_DONE enabled", func);
  if (!env.completer.retime(held_addr, 1, env.cycle + 50)) env.error("held read 0x%llx not found", static_cast<unsigned long long>(held_addr));
  env.run(600);
  const uint32_t late = env.counter(func, GFR_EVT_CPL_LATE) - late_before;
  if (late != 512 / 64) env.error("cpl_late of function %u rose by %u for a 512-byte read cut at 64 bytes", func, late);
  const uint32_t capture = env.reg_read(GFR_CPL_CAP_INFO);
  if (capture & GFR_CAP_VALID) env.error("a late completion after the reset was captured (0x%08x)", capture);
  const uint32_t global = env.reg_read(GFR_GLB_IRQ_STATUS);
  if (global != 0) env.error("GLB_IRQ_STATUS reads 0x%x after late completions", global);
  const uint32_t status = env.reg_read(GFR_FN_IRQ_STATUS(func));
  if (status != GFR_FIRQ_RESET_DONE) env.error("FN_IRQ_STATUS(%u) reads 0x%x, expected RESET_DONE alone", func, status);
  const uint32_t credits_after = env.reg_read(GFR_ST_CREDITS(stream));
  if (credits_after != credits_before) env.error("ST_CREDITS(%u) went from %u to %u across the reset", stream, credits_before, credits_after);

  // Clear the interrupt, restore the quota and use the stream again
  env.reg_write(GFR_FN_IRQ_STATUS(func), GFR_FIRQ_RESET_DONE);
  env.run(4);
  if (get_bit(env.top->irq_func, func)) env.error("interrupt line of function %u high after clearing RESET_DONE", func);
  if (!commit_setting(env, func, GFR_FN_SH_TAG_QUOTA(func), GFR_FN_LIVE_TAG_QUOTA(func), CFG.tags)) return false;
  env.enable_func(func, true);
  for (unsigned s : streams_of(env, func)) env.enable_stream(s, true);
  for (unsigned s : streams_of(env, func)) {
    for (unsigned i = 0; i < 6; ++i) {
      env.queue_desc(env.make_desc(s, static_cast<uint32_t>(env.range(1, 6000)), static_cast<unsigned>(env.range(0, 4095))));
    }
  }
  feeder.on = false;
  if (!finish_traffic(env, true)) return false;
  if (env.stream_beats[stream] == 0) env.error("stream %u sent nothing after the reset", stream);
  return env.ok();
}

// A reset while a reissue of the function waits for NP credit
bool test_reset_reissue(Env& env) {
  const unsigned func = 3 % CFG.funcs;
  const unsigned stream = func;
  env.completer.cfg.rcb = 64;
  env.completer.cfg.delay_min = 300;
  env.completer.cfg.delay_max = 900;
  if (!bring_up(env)) return false;

  // A short timeout for this function only, with the tick no shorter than the tag count
  env.reg_write(GFR_TICK_CYCLES, CFG.tags);
  if (!commit_setting(env, func, GFR_FN_SH_TIMEOUT_US(func), GFR_FN_LIVE_TIMEOUT_US(func), 10)) return false;
  const uint64_t timeout_cycles = 12ull * CFG.tags;

  uint64_t dropped_addr = 0;
  env.completer.policy = [&dropped_addr, func](const Request& request, const gfr_ref::RequestView& view) {
    FaultPlan plan;
    if (request.func == func && !view.reissue && dropped_addr == 0) {
      dropped_addr = request.addr;
      plan.drop = true;
    }
    return plan;
  };
  Feeder feeder;
  feeder.streams = streams_not_of(env, func);
  feeder.install(env);
  env.run(2000);
  env.queue_desc(env.make_desc(stream, 512, 0));
  if (!env.run_until([&dropped_addr] { return dropped_addr != 0; }, 20000, "the read that will expire")) return false;

  // Freeze the credit limit, let the engine use what it has, then let the read expire
  env.controller.hold_limit = true;
  env.allow_reissue = false;
  const uint32_t timeouts_before = env.counter(func, GFR_EVT_READ_TIMEOUT);
  if (!env.poll_reg(GFR_CNT(func, GFR_EVT_READ_TIMEOUT), [timeouts_before](uint32_t v) { return v > timeouts_before; },
                    4 * timeout_cycles, "expiry of the dropped read")) {
    return false;
  }
  env.run(500);
  env.note("read 0x%llx expired with NP credit held, reissue waiting", static_cast<unsigned long long>(dropped_addr));
  if (env.top->rd_req_valid) env.error("a read request is offered with no NP credit");

  // Reset, then give the credit back; the reissue must never appear
  env.reset_write(func);
  env.controller.hold_limit = false;
  if (!env.wait_reset_done(func)) return false;
  env.run(3000);
  const uint32_t timeouts = env.counter(func, GFR_EVT_READ_TIMEOUT) - timeouts_before;
  if (timeouts != 1) env.error("read_timeout of function %u rose by %u, expected 1", func, timeouts);
  const uint32_t reissued = env.counter(func, GFR_EVT_READ_REISSUED);
  env.note("read_reissued of function %u reads %u for the cancelled reissue", func, reissued);
  if (reissued > 1) env.error("read_reissued of function %u reads %u", func, reissued);

  // Other functions' traffic goes on over the slots and tags the function held
  for (unsigned i = 0; i < 20; ++i) env.run(200);
  env.enable_func(func, true);
  for (unsigned s : streams_of(env, func)) env.enable_stream(s, true);
  env.queue_desc(env.make_desc(stream, 3000, 0x21));
  feeder.on = false;
  return finish_traffic(env, false);
}

// A reset with the stream's consumer window used up part way through a descriptor
bool test_reset_null_beat(Env& env) {
  const unsigned func = 2 % CFG.funcs;
  const unsigned stream = func;
  const unsigned window = 6;
  env.completer.cfg.rcb = 128;
  env.controller.initial_limit = 128;
  env.controller.credit_at_forward = true;
  env.consumer.window[stream] = window;
  if (!bring_up(env)) return false;
  env.consumer.hold[stream] = true;
  env.reg_write(GFR_DESC_CAP_INFO, GFR_CAP_VALID);
  env.reg_write(GFR_GLB_IRQ_STATUS, 0xFFFFFFFF);

  const std::vector<unsigned> others = streams_not_of(env, func);
  Feeder feeder;
  feeder.streams = others;
  feeder.length_min = 256;
  feeder.length_max = 2048;
  feeder.install(env);
  env.queue_desc(env.make_desc(stream, 20 * CFG.data_bytes, 0));
  if (!env.run_until([&env, stream, window] { return env.stream_beats[stream] == window; }, 20000,
                     "the stream's window used up")) {
    return false;
  }
  env.run(300);
  if (env.stream_beats[stream] != window) env.error("stream %u sent %llu beats on %u credits", stream, static_cast<unsigned long long>(env.stream_beats[stream]), window);
  if (env.reg_read(GFR_ST_CREDITS(stream)) != 0) env.error("ST_CREDITS(%u) not zero with the window used up", stream);

  // Reset; the null beat has no credit, and every other stream goes on
  std::vector<uint64_t> at_write = env.stream_beats;
  env.reset_write(func);
  if (!env.wait_reset_done(func)) return false;
  env.run(3000);
  if (env.null_beats != 0) env.error("null beat sent with no credit");
  if (!env.ref.null_owed(stream)) env.error("stream %u owes no null beat after stopping part way through", stream);
  for (unsigned s : others) {
    if (env.stream_beats[s] == at_write[s]) env.error("stream %u sent nothing while stream %u waited for credit", s, stream);
  }

  // Enabling the stream does not let descriptors in before the null beat has left
  env.enable_func(func, true);
  env.enable_stream(stream, true);
  const uint64_t returned = env.producer.returned;
  env.queue_desc(env.make_desc(stream, 256, 0));
  env.run_until([&env, returned] { return env.producer.returned > returned && env.producer.pending[stream].empty(); }, 2000,
                "slot return of a descriptor sent before the null beat");
  env.run(50);
  const uint32_t info = env.reg_read(GFR_DESC_CAP_INFO);
  if (!(info & GFR_CAP_VALID) || GFR_CAP_CAUSE(info) != GFR_DCAP_STREAM_DISABLED) {
    env.error("descriptor sent before the null beat captured 0x%08x, expected cause %u", info, GFR_DCAP_STREAM_DISABLED);
  }
  env.reg_write(GFR_DESC_CAP_INFO, GFR_CAP_VALID);

  // One credit lets the null beat out, and it uses that credit
  env.consumer.give(stream, 1);
  if (!env.run_until([&env] { return env.null_beats > 0; }, 2000, "null beat after one credit")) return false;
  env.run(50);
  const uint32_t credits = env.reg_read(GFR_ST_CREDITS(stream));
  if (credits != 0 || env.consumer.available(stream) != 0) {
    env.error("ST_CREDITS(%u) reads %u after the null beat, the consumer sees %lld", stream, credits,
              static_cast<long long>(env.consumer.available(stream)));
  }
  env.note("null beat on stream %u at cycle %llu", stream, static_cast<unsigned long long>(env.last_beat_cycle[stream]));

  // The stream works again once enabled after the beat
  env.enable_stream(stream, true);
  for (unsigned s : streams_of(env, func)) env.enable_stream(s, true);
  env.consumer.hold[stream] = false;
  env.consumer.give(stream, 64);
  for (unsigned i = 0; i < 3; ++i) env.queue_desc(env.make_desc(stream, static_cast<uint32_t>(env.range(100, 5000)), 0x30));
  feeder.on = false;
  return finish_traffic(env, true);
}

// A second reset of the function while the null beat of the first still waits for credit. The
// stream alone carries traffic, so it stays the sequencer's last turn and its owed null beat is
// what the idle grant port names. The second reset must neither drop nor repeat that beat.
bool test_reset_null_twice(Env& env) {
  const unsigned func = 2 % CFG.funcs;
  const unsigned stream = func;
  const unsigned window = 6;
  env.completer.cfg.rcb = 128;
  env.controller.initial_limit = 128;
  env.controller.credit_at_forward = true;
  env.consumer.window[stream] = window;
  if (!bring_up(env)) return false;
  env.consumer.hold[stream] = true;

  // Stop the stream part way through a descriptor on its window
  env.queue_desc(env.make_desc(stream, 20 * CFG.data_bytes, 0));
  if (!env.run_until([&env, stream, window] { return env.stream_beats[stream] == window; }, 20000,
                     "the stream's window used up")) {
    return false;
  }
  env.run(300);

  // Reset twice, the second after the first is done and its null beat is still owed
  env.reset_write(func);
  if (!env.wait_reset_done(func)) return false;
  env.run(300);
  if (env.null_beats != 0) env.error("null beat sent with no credit");
  if (!env.ref.null_owed(stream)) env.error("stream %u owes no null beat after the first reset", stream);
  env.note("second reset of function %u with the null beat of stream %u owed", func, stream);
  env.reset_write(func);
  if (!env.wait_reset_done(func)) return false;
  env.run(300);
  if (env.null_beats != 0) env.error("null beat sent with no credit after the second reset");

  // One credit lets exactly one null beat out
  env.consumer.give(stream, 1);
  if (!env.run_until([&env] { return env.null_beats > 0; }, 2000, "null beat after one credit")) return false;
  env.consumer.give(stream, 4);
  env.run(300);
  if (env.null_beats != 1) env.error("%llu null beats after two resets, expected one", static_cast<unsigned long long>(env.null_beats));

  // The stream works again once enabled after the beat
  env.enable_func(func, true);
  for (unsigned s : streams_of(env, func)) env.enable_stream(s, true);
  env.consumer.hold[stream] = false;
  env.consumer.give(stream, 64);
  for (unsigned i = 0; i < 3; ++i) env.queue_desc(env.make_desc(stream, static_cast<uint32_t>(env.range(100, 5000)), 0x30));
  return finish_traffic(env, true);
}

// Buffer return time and other streams' rates with 64 reads of the function outstanding
bool test_func_reset_64(Env& env) {
  const unsigned func = 1;
  const uint64_t least_window = 16000;
  env.controller.initial_limit = 128;
  env.controller.credit_at_forward = true;
  env.controller.ready_prob = 1.0;
  env.completer.cfg.rcb = 128;
  env.completer.cfg.delay_min = 300;
  env.completer.cfg.delay_max = 600;
  const std::vector<unsigned> own = streams_of(env, func);
  const std::vector<unsigned> others = streams_not_of(env, func);
  env.consumer.window.assign(TDEST_STREAMS, 256);
  for (unsigned s : others) env.consumer.window[s] = 4;
  if (!bring_up(env)) return false;
  env.regs.ready_prob = 1.0;

  // 128-byte reads of the function held long, quota of 64 tags; the others paced by credit
  if (!env.set_mrrs(func, GFR_MRRS_128)) return false;
  if (!commit_setting(env, func, GFR_FN_SH_TAG_QUOTA(func), GFR_FN_LIVE_TAG_QUOTA(func), 64)) return false;
  const unsigned limit = CFG.build == 0 ? 6 : 4;
  for (unsigned f = 0; f < CFG.funcs; ++f) {
    if (f == func) continue;
    for (unsigned s : streams_of(env, f)) env.reg_write(GFR_ST_SH_LIMIT(s), limit);
    if (!env.commit_func(f)) return false;
  }
  env.completer.policy = [&env, func](const Request& request, const gfr_ref::RequestView&) {
    FaultPlan plan;
    if (request.func == func) plan.delay = static_cast<int>(env.range(2000, 3000));
    return plan;
  };
  for (unsigned s : others) env.consumer.hold[s] = true;
  for (unsigned s : own) {
    for (unsigned i = 0; i < 3; ++i) env.queue_desc(env.make_desc(s, 65536, 0));
  }

  // Feed every other stream and pace its credits, one credit every third cycle in turn, so
  // each stream's rate is set by its credits and not by the order of completions
  std::vector<std::vector<uint64_t>> history;
  bool feeding = true;
  size_t turn = 0;
  env.on_tick = [&] {
    if (!feeding) return;
    for (unsigned s : others) {
      if (env.producer.pending[s].size() < 2) env.queue_desc(env.make_desc(s, static_cast<uint32_t>(env.range(1024, 4096)), 0));
    }
    if (env.cycle % 3 == 0) {
      env.consumer.give(others[turn], 1);
      turn = (turn + 1) % others.size();
    }
    history.push_back(env.stream_beats);
  };

  // Wait for 64 reads outstanding and a steady state
  env.run(6000);
  uint32_t tags = 0;
  if (!env.poll_reg(GFR_FN_TAGS_USED(func), [](uint32_t v) { return v >= 64; }, 40000, "64 reads of the function outstanding", &tags)) {
    return false;
  }
  env.run(static_cast<unsigned>(least_window));

  // Start the reset in a cycle with 64 reads outstanding, since reads finish and are replaced
  // under the quota and the count can sit just below 64 at the end of the window
  if (!env.poll_reg(GFR_FN_TAGS_USED(func), [](uint32_t v) { return v >= 64; }, 4000, "64 reads of the function outstanding at the reset", &tags)) {
    return false;
  }
  const uint32_t blocks = env.reg_read(GFR_FN_BLKS_USED(func));
  env.note("function %u holds %u tags and %u blocks before the reset", func, tags, blocks);
  if (tags < 64) env.error("function %u holds only %u tags at the reset", func, tags);

  // Reset and poll the block count until it reads zero
  const size_t write_index = history.size();
  env.reset_write(func);
  const uint64_t written = env.reset_write_cycle(func);
  if (!env.poll_reg(GFR_FN_BLKS_USED(func), [](uint32_t v) { return v == 0; }, 20000, "FN_BLKS_USED zero after the reset")) return false;
  const uint64_t freed = env.cycle - written;
  if (!env.wait_reset_done(func)) return false;
  const uint64_t window = std::max<uint64_t>(freed, least_window);
  env.run_until([&] { return history.size() >= write_index + window; }, window + 10, "end of the rate window");

  // Compare each other stream's beats after the write with the same span before it. The
  // span is at least 16,000 cycles, because over the reset alone each stream sends only a
  // few beats and the comparison would measure nothing but their spacing.
  auto rates = [&](uint64_t span, double* worst, unsigned* worst_stream, double* total_change) {
    span = std::min<uint64_t>(span, write_index);
    uint64_t before_total = 0;
    uint64_t after_total = 0;
    *worst = 0.0;
    *worst_stream = 0;
    for (unsigned s : others) {
      const uint64_t before = history[write_index][s] - history[write_index - span][s];
      const uint64_t after = history[write_index + span - 1][s] - history[write_index - 1][s];
      before_total += before;
      after_total += after;
      const double change = before == 0 ? 1.0 : std::fabs(static_cast<double>(after) - before) / before;
      if (change > *worst) {
        *worst = change;
        *worst_stream = s;
      }
    }
    *total_change = before_total == 0 ? 1.0 : std::fabs(static_cast<double>(after_total) - before_total) / before_total;
  };
  double worst = 0.0;
  double total = 0.0;
  unsigned worst_stream = 0;
  rates(freed, &worst, &worst_stream, &total);
  std::printf("[%s] figure: FN_BLKS_USED of function %u read 0 %llu cycles after the reset write (target 1000)\n",
              env.name.c_str(), func, static_cast<unsigned long long>(freed));
  std::printf("[%s] figure: other streams over those %llu cycles: all together %.1f %% from before, worst stream %u %.1f %% (reported)\n",
              env.name.c_str(), static_cast<unsigned long long>(freed), 100.0 * total, worst_stream, 100.0 * worst);
  if (freed > 1000) env.error("buffer of function %u returned %llu cycles after the write", func, static_cast<unsigned long long>(freed));
  rates(window, &worst, &worst_stream, &total);
  std::printf("[%s] figure: other streams over %llu cycles: all together %.1f %% from before, worst stream %u %.1f %% (target 5 %%)\n",
              env.name.c_str(), static_cast<unsigned long long>(window), 100.0 * total, worst_stream, 100.0 * worst);
  if (total > 0.05) env.error("other streams together changed rate by %.1f %% across the reset", 100.0 * total);
  if (worst > 0.05) env.error("stream %u changed rate by %.1f %% across the reset", worst_stream, 100.0 * worst);

  feeding = false;
  for (unsigned s : others) {
    env.consumer.hold[s] = false;
    env.consumer.give(s, 64);
  }
  return finish_traffic(env, true);
}

// A register write and a descriptor in the first cycle after a reset ends
bool test_func_reset_first_cycle(Env& env) {
  const unsigned func = 2 % CFG.funcs;
  const std::vector<unsigned> own = streams_of(env, func);
  const unsigned stream = own.front();
  env.completer.cfg.rcb = 64;
  if (!bring_up(env)) return false;
  env.reg_write(GFR_FN_IRQ_ENABLE(func), GFR_FIRQ_RESET_DONE);
  env.reg_write(GFR_DESC_CAP_INFO, GFR_CAP_VALID);
  env.reg_write(GFR_GLB_IRQ_STATUS, 0xFFFFFFFF);
  for (unsigned s : own) {
    for (unsigned i = 0; i < 3; ++i) env.queue_desc(env.make_desc(s, 4096, 0x10 * i));
  }
  env.run(800);
  if (!env.run_until([&env] { return env.producer.idle(); }, 20000, "descriptors handed over")) return false;

  // Reset, then watch the interrupt line for the end of it
  env.reset_write(func);
  if (!env.run_until([&env, func] { return get_bit(env.top->irq_func, func); }, 20000, "RESET_DONE interrupt")) return false;
  const uint64_t done = env.cycle;
  auto enable = env.regs.start(true, GFR_FN_CTRL(func), GFR_FN_CTRL_ENABLE);
  Descriptor desc = env.make_desc(stream, 256, 0);
  env.queue_loose(desc);
  const uint64_t returned = env.producer.returned;
  env.run_until([&] { return enable->done && env.producer.idle() && env.producer.returned > returned; }, 2000,
                "first accesses after the reset");
  env.note("reset done at cycle %llu, write answered at %llu", static_cast<unsigned long long>(done),
           static_cast<unsigned long long>(env.cycle));
  if (enable->resp != 0) env.error("FN_CTRL write in the first cycle after the reset answered %u", enable->resp);

  // The write took effect and the descriptor met a disabled stream
  const uint32_t ctrl = env.reg_read(GFR_FN_CTRL(func));
  const uint32_t status = env.reg_read(GFR_FN_STATUS(func));
  if ((ctrl & (GFR_FN_CTRL_ENABLE | GFR_FN_CTRL_RESET)) != GFR_FN_CTRL_ENABLE || (status & GFR_FN_STATUS_RESET_BUSY)) {
    env.error("after the first-cycle write FN_CTRL(%u) reads 0x%x and FN_STATUS 0x%x", func, ctrl, status);
  }
  const uint32_t info = env.reg_read(GFR_DESC_CAP_INFO);
  if (!(info & GFR_CAP_VALID) || GFR_CAP_CAUSE(info) != GFR_DCAP_STREAM_DISABLED) {
    env.error("descriptor in the first cycle after the reset captured 0x%08x, expected cause %u", info, GFR_DCAP_STREAM_DISABLED);
  }
  const uint32_t tags = env.reg_read(GFR_FN_TAGS_USED(func));
  const uint32_t blocks = env.reg_read(GFR_FN_BLKS_USED(func));
  if (tags != 0 || blocks != 0) env.error("function %u holds %u tags and %u blocks after its reset", func, tags, blocks);

  // Close the model's view of the reset, then use the function again
  env.run(16);
  env.ref.reset_done(func);
  env.enable_func(func, true);
  for (unsigned s : own) env.enable_stream(s, true);
  for (unsigned s : own) env.queue_desc(env.make_desc(s, static_cast<uint32_t>(env.range(1, 9000)), 0x5));
  return finish_traffic(env, true);
}

}  // namespace tb
