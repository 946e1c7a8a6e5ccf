// Latency in every completion order

#include <algorithm>
#include <cstdio>
#include <map>
#include <string>
#include <vector>

#include "gfr_regs.h"
#include "tb_env.h"

namespace tb {

namespace {

using gfr_ref::Descriptor;

constexpr uint64_t LATENCY_TARGET = 16;

// Held completions wait until the test sends them
constexpr int HOLD_DELAY = 100000000;

constexpr uint64_t QUIET_CYCLES = 8;

// Cycles from the last beat of one completion to the first beat of the next
constexpr uint64_t GAP_MIN = 100;
constexpr uint64_t GAP_MAX = 150;

// One descriptor: its first and last reads' bytes, with full reads between them. Reads in
// split_mask are sent as two completions, cut at the lowest multiple of split bytes inside them.
struct OrderShape {
  unsigned mrrs = 0;
  unsigned reads = 0;
  uint32_t first_bytes = 0;
  uint32_t last_bytes = 0;
  unsigned split = 0;
  unsigned split_mask = 0;
};

// One completion of an order
struct Piece {
  unsigned read = 0;
  bool final = true;
};

// A beat that became sendable with the finish of a read
struct TimedBeat {
  unsigned beat = 0;
  unsigned first_read = 0;
  unsigned last_read = 0;
  unsigned timed_read = 0;
  uint64_t latency = 0;
};

struct OrderRun {
  size_t shape = 0;
  unsigned offset = 0;
  std::string order;
  std::vector<TimedBeat> timed;
};

uint32_t shape_length(const OrderShape& shape) {
  return shape.first_bytes + (shape.reads - 2) * shape.mrrs + shape.last_bytes;
}

// Reads of the descriptor, cut at every multiple of the MRRS
std::vector<uint64_t> read_starts(const Descriptor& desc, unsigned mrrs) {
  std::vector<uint64_t> starts;
  const uint64_t end = desc.addr + desc.length;
  for (uint64_t addr = desc.addr; addr < end; addr = (addr / mrrs + 1) * mrrs) starts.push_back(addr);
  return starts;
}

uint64_t read_end(const Descriptor& desc, const std::vector<uint64_t>& starts, unsigned read) {
  return read + 1 < starts.size() ? starts[read + 1] : desc.addr + desc.length;
}

// Cut address of a split read, or 0
uint64_t cut_of(const OrderShape& shape, const Descriptor& desc, const std::vector<uint64_t>& starts, unsigned read) {
  if (!(shape.split_mask >> read & 1)) return 0;
  const uint64_t cut = (starts[read] / shape.split + 1) * shape.split;
  return cut < read_end(desc, starts, read) ? cut : 0;
}

// Every order of the completions that keeps each read's two completions in address order
void interleave(std::vector<unsigned>& left, std::vector<Piece>& current, std::vector<std::vector<Piece>>& out) {
  bool any = false;
  for (unsigned read = 0; read < left.size(); ++read) {
    if (left[read] == 0) continue;
    any = true;
    current.push_back(Piece{read, left[read] == 1});
    left[read]--;
    interleave(left, current, out);
    left[read]++;
    current.pop_back();
  }
  if (!any) out.push_back(current);
}

std::string order_text(const std::vector<Piece>& order, unsigned split_mask) {
  std::string text;
  for (const Piece& piece : order) {
    if (!text.empty()) text += ",";
    text += std::to_string(piece.read);
    if (split_mask >> piece.read & 1) text += piece.final ? "b" : "a";
  }
  return text;
}

// Classes of a descriptor shape at the bus width
std::vector<std::string> shape_classes(const OrderShape& shape) {
  const unsigned db = CFG.data_bytes;
  std::vector<std::string> classes;
  if (shape.first_bytes == 1) classes.push_back("1-byte first read");
  if (shape.last_bytes == 1) classes.push_back("1-byte last read");
  if (shape.first_bytes < db) classes.push_back("first read inside a host beat");
  if (shape.last_bytes < db) classes.push_back("last read inside a host beat");
  if (shape.first_bytes == db || shape.last_bytes == db || (shape.reads > 2 && shape.mrrs == db)) {
    classes.push_back("read of one host beat");
  }
  const unsigned head = shape.first_bytes % db;
  if (head != 0 && shape.last_bytes <= db - head) classes.push_back("end in the last read's first beat");
  if (shape.split_mask != 0) classes.push_back(std::string("split at ") + std::to_string(shape.split));
  classes.push_back(std::to_string(shape.reads) + " reads");
  return classes;
}

// Send one descriptor with every read held, then its completions in the given order, each from
// 100 to 150 cycles after the one before. Each beat that becomes sendable only with the finish
// of a read is timed from the last beat of the completion that finishes the latest-finished read
// whose bytes it holds.
bool run_order(Env& env, const OrderShape& shape, const std::vector<Piece>& order, unsigned stream, OrderRun& run) {
  const unsigned db = CFG.data_bytes;
  const unsigned page_slots = 4096 / shape.mrrs;
  const unsigned offset = (static_cast<unsigned>(run.shape) % page_slots) * shape.mrrs +
                          (shape.mrrs - shape.first_bytes) % shape.mrrs;
  const Descriptor desc = env.make_desc(stream, shape_length(shape), offset);
  run.offset = offset;
  const std::vector<uint64_t> starts = read_starts(desc, shape.mrrs);
  if (starts.size() != shape.reads) {
    env.error("descriptor 0x%llx of %u bytes cuts into %zu reads, expected %u",
              static_cast<unsigned long long>(desc.addr), desc.length, starts.size(), shape.reads);
    return false;
  }
  std::map<uint64_t, unsigned> index_of;
  std::vector<uint64_t> cuts;
  for (unsigned read = 0; read < starts.size(); ++read) {
    index_of[starts[read]] = read;
    cuts.push_back(cut_of(shape, desc, starts, read));
    if ((shape.split_mask >> read & 1) && cuts.back() == 0) {
      env.error("read %u of descriptor 0x%llx has no %u-byte boundary inside it", read,
                static_cast<unsigned long long>(desc.addr), shape.split);
      return false;
    }
  }

  // Hold every read of the descriptor
  unsigned held = 0;
  env.completer.policy = [&](const Request& request, const gfr_ref::RequestView&) {
    FaultPlan plan;
    auto found = index_of.find(request.addr);
    if (found == index_of.end() || request.length != read_end(desc, starts, found->second) - request.addr) {
      env.error("read 0x%llx of %u bytes is not a read of descriptor 0x%llx at MRRS %u",
                static_cast<unsigned long long>(request.addr), request.length,
                static_cast<unsigned long long>(desc.addr), shape.mrrs);
      return plan;
    }
    plan.delay = HOLD_DELAY;
    plan.cut_at = cuts[found->second];
    held++;
    return plan;
  };
  const uint64_t base = env.stream_beats[stream];
  env.queue_desc(desc);
  if (!env.run_until([&] { return held == shape.reads; }, 20000, "issue of the held reads")) return false;
  env.run(QUIET_CYCLES);
  const gfr_ref::DescEntry* head = env.ref.head(stream);
  if (env.stream_beats[stream] != base || head == nullptr || head->desc.addr != desc.addr || head->next_beat != 0) {
    env.error("descriptor 0x%llx is not alone at the head of stream %u before its completions",
              static_cast<unsigned long long>(desc.addr), stream);
    return false;
  }
  const uint64_t beats = (desc.length + db - 1) / db;
  if (env.consumer.available(stream) < static_cast<int64_t>(beats)) {
    env.error("stream %u has %lld credits for %llu beats", stream,
              static_cast<long long>(env.consumer.available(stream)), static_cast<unsigned long long>(beats));
  }

  // Send the completions one at a time and note every beat of the stream
  size_t next = 0;
  bool on_port = false;
  uint64_t sent_before = 0;
  uint64_t send_at = env.cycle;
  std::vector<uint64_t> ended(order.size(), 0);
  std::vector<uint64_t> beat_cycles;
  bool other_beats = false;
  env.on_tick = [&] {
    if (next >= order.size() || on_port || env.cycle < send_at) return;
    const Piece& piece = order[next];
    const uint64_t addr = starts[piece.read];
    const bool found = piece.final ? env.completer.retime(addr, 1, env.cycle)
                                   : env.completer.send_held(addr, 1, 0, env.cycle);
    if (!found) env.error("no held completion %zu of read 0x%llx", next, static_cast<unsigned long long>(addr));
    sent_before = env.completer.stats.sent;
    on_port = true;
  };
  env.on_observe = [&] {
    if (on_port && env.completer.stats.sent > sent_before) {
      ended[next++] = env.cycle;
      on_port = false;
      send_at = env.cycle + env.range(GAP_MIN, GAP_MAX);
    }
    while (env.stream_beats[stream] - base > beat_cycles.size()) beat_cycles.push_back(env.cycle);
    if (env.top->m_axis_tvalid && env.top->m_axis_tready && env.top->m_axis_tdest != stream) other_beats = true;
  };
  const bool left = env.run_until(
      [&] { return next == order.size() && env.ref.head(stream) == nullptr && env.completer.idle(); }, 20000,
      "completions and beats of the descriptor");
  env.on_tick = nullptr;
  env.on_observe = nullptr;
  env.completer.policy = nullptr;
  if (!left) return false;
  if (other_beats) {
    env.error("a beat of another stream left while descriptor 0x%llx was timed",
              static_cast<unsigned long long>(desc.addr));
  }
  if (beat_cycles.size() != beats) {
    env.error("descriptor 0x%llx sent %zu beats, expected %llu", static_cast<unsigned long long>(desc.addr),
              beat_cycles.size(), static_cast<unsigned long long>(beats));
    return false;
  }

  // Finish of each read, which the completer saw as the last beat of its final completion
  std::vector<uint64_t> finish(starts.size(), 0);
  for (size_t i = 0; i < order.size(); ++i) {
    if (!order[i].final) continue;
    auto found = env.completer.finished_at.find(starts[order[i].read]);
    if (found == env.completer.finished_at.end() || found->second != ended[i]) {
      env.error("read %u of descriptor 0x%llx did not finish with its final completion",
                order[i].read, static_cast<unsigned long long>(desc.addr));
      return false;
    }
    finish[order[i].read] = ended[i];
  }

  // Time each beat that waited for a read
  for (unsigned beat = 0; beat < beats; ++beat) {
    const uint64_t low = desc.addr + static_cast<uint64_t>(beat) * db;
    const uint64_t high = std::min<uint64_t>(low + db, desc.addr + desc.length);
    TimedBeat timed;
    timed.beat = beat;
    timed.first_read = static_cast<unsigned>(starts.size());
    uint64_t ready = 0;
    for (unsigned read = 0; read < starts.size(); ++read) {
      if (starts[read] >= high || read_end(desc, starts, read) <= low) continue;
      timed.first_read = std::min(timed.first_read, read);
      timed.last_read = read;
      if (finish[read] > ready) {
        ready = finish[read];
        timed.timed_read = read;
      }
    }
    if (beat_cycles[beat] <= ready) {
      env.error("beat %u of descriptor 0x%llx left at cycle %llu, before read %u finished at %llu", beat,
                static_cast<unsigned long long>(desc.addr), static_cast<unsigned long long>(beat_cycles[beat]),
                timed.timed_read, static_cast<unsigned long long>(ready));
      continue;
    }
    if (beat > 0 && ready <= beat_cycles[beat - 1]) continue;
    timed.latency = beat_cycles[beat] - ready;
    run.timed.push_back(timed);
  }
  run.order = order_text(order, shape.split_mask);
  env.run(QUIET_CYCLES);
  return true;
}

// First and last read lengths across the host beat, and split shapes of two to four reads
std::vector<OrderShape> order_shapes() {
  const unsigned db = CFG.data_bytes;
  std::vector<OrderShape> shapes;
  auto add = [&](unsigned mrrs, unsigned reads, std::vector<uint32_t> firsts, std::vector<uint32_t> lasts) {
    for (auto* list : {&firsts, &lasts}) {
      auto outside = [mrrs](uint32_t bytes) { return bytes == 0 || bytes > mrrs; };
      list->erase(std::remove_if(list->begin(), list->end(), outside), list->end());
      std::sort(list->begin(), list->end());
      list->erase(std::unique(list->begin(), list->end()), list->end());
    }
    for (uint32_t first : firsts) {
      for (uint32_t last : lasts) shapes.push_back(OrderShape{mrrs, reads, first, last, 0, 0});
    }
  };
  for (unsigned mrrs : {128u, 256u, 512u}) {
    add(mrrs, 2, {1, 5, db / 2, db - 3, db, db + 5, mrrs - 1, mrrs}, {1, 3, db / 2, db - 1, db, db + 9, mrrs});
    add(mrrs, 3, {1, 5, db - 3, db, mrrs - 1}, {1, db / 2, db, mrrs});
    add(mrrs, 4, {1, db - 3, db}, {1, db - 1, mrrs});

    // Split reads, at 64 and 128 bytes where the MRRS leaves room
    const unsigned wide = mrrs == 128 ? 64 : 128;
    const unsigned narrow = mrrs == 256 ? 64 : wide;
    shapes.push_back(OrderShape{mrrs, 2, mrrs - 1, mrrs - 3, wide, 0x3});
    shapes.push_back(OrderShape{mrrs, 2, narrow + 5, narrow + 1, narrow, 0x3});
    shapes.push_back(OrderShape{mrrs, 3, mrrs - 1, wide + 1, wide, 0x5});
    shapes.push_back(OrderShape{mrrs, 3, db, mrrs, narrow, 0x2});
    if (mrrs == 256) shapes.push_back(OrderShape{mrrs, 4, mrrs - 1, 1, 64, 0x1});
  }
  return shapes;
}

struct ClassFigures {
  size_t beats = 0;
  size_t over = 0;
  uint64_t worst = 0;
  std::string where;
};

void add_figure(std::map<std::string, ClassFigures>& figures, const std::string& key, uint64_t latency,
                const std::string& where) {
  ClassFigures& entry = figures[key];
  entry.beats++;
  if (latency > LATENCY_TARGET) entry.over++;
  if (latency > entry.worst || entry.where.empty()) {
    entry.worst = latency;
    entry.where = where;
  }
}

void print_figures(Env& env, const std::map<std::string, ClassFigures>& figures) {
  for (const auto& entry : figures) {
    std::printf("[%s]   %-58s %5zu beats, worst %3llu, %4zu over (%s)\n", env.name.c_str(), entry.first.c_str(),
                entry.second.beats, static_cast<unsigned long long>(entry.second.worst), entry.second.over,
                entry.second.where.c_str());
  }
}

}  // namespace

// First-beat and next-beat latency of descriptors of two to four reads at MRRS 128, 256 and 512,
// each alone at its stream's head, in every order of its completions
bool test_latency_orders(Env& env) {
  env.completer.cfg.rcb = 4096;
  env.completer.cfg.in_order = true;
  env.completer.cfg.delay_min = 40;
  env.completer.cfg.delay_max = 40;
  env.controller.ready_prob = 1.0;
  env.consumer.window.assign(TDEST_STREAMS, 256);
  env.consumer.ready_prob = 1.0;
  if (!env.reset_and_init() || !env.configure(true)) return false;

  // One function for each MRRS
  const unsigned codes[] = {GFR_MRRS_128, GFR_MRRS_256, GFR_MRRS_512};
  std::map<unsigned, std::vector<unsigned>> streams;
  for (unsigned func = 0; func < 3; ++func) {
    if (!env.set_mrrs(func, codes[func])) return false;
    for (unsigned s = 0; s < CFG.streams; ++s) {
      if (env.ref.stream_func(s) == func) streams[128u << codes[func]].push_back(s);
    }
  }

  const std::vector<OrderShape> shapes = order_shapes();
  size_t total = 0;
  std::vector<std::vector<std::vector<Piece>>> orders(shapes.size());
  for (size_t i = 0; i < shapes.size(); ++i) {
    std::vector<unsigned> left;
    for (unsigned read = 0; read < shapes[i].reads; ++read) {
      left.push_back((shapes[i].split_mask >> read & 1) ? 2 : 1);
    }
    std::vector<Piece> current;
    interleave(left, current, orders[i]);
    total += orders[i].size();
  }
  env.note("timing %zu shapes in %zu completion orders", shapes.size(), total);
  std::printf("[%s] %4s %4s %5s %5s %5s %6s %-16s %-22s %s\n", env.name.c_str(), "id", "mrrs", "reads", "first",
              "last", "offset", "order", "first beat", "next beats");

  std::map<std::string, ClassFigures> by_beat;
  std::map<std::string, ClassFigures> by_shape;
  std::vector<std::string> over;
  unsigned turn = 0;
  for (size_t i = 0; i < shapes.size(); ++i) {
    const OrderShape& shape = shapes[i];
    const std::vector<std::string> classes = shape_classes(shape);
    for (const std::vector<Piece>& order : orders[i]) {
      const std::vector<unsigned>& pool = streams[shape.mrrs];
      OrderRun run;
      run.shape = i;
      if (!run_order(env, shape, order, pool[turn++ % pool.size()], run)) return false;

      // One line per order, its first beat and the beats that waited for a later read. A beat
      // that waited is the first beat of the read it waited for, which is then at its stream's
      // head, so the first-beat target is applied to it as well.
      const unsigned offset = run.offset;
      std::string first_text;
      std::string next_text;
      bool late = false;
      for (const TimedBeat& timed : run.timed) {
        char text[80];
        std::snprintf(text, sizeof text, "r%u-%u t%u %llu", timed.first_read, timed.last_read, timed.timed_read,
                      static_cast<unsigned long long>(timed.latency));
        const bool shared = timed.first_read != timed.last_read;
        const bool first = timed.beat == 0;
        char where[120];
        std::snprintf(where, sizeof where, "shape %zu order %s beat %u", i, run.order.c_str(), timed.beat);
        if (first) {
          first_text = text;
        } else {
          if (!next_text.empty()) next_text += ", ";
          next_text += "b" + std::to_string(timed.beat) + " " + text;
        }
        late = late || timed.latency > LATENCY_TARGET;
        const std::string kind = first ? "first beat" : "next beat";
        add_figure(by_beat, kind + (shared ? ", bytes of two reads or more" : ", bytes of one read") + ", MRRS " +
                                std::to_string(shape.mrrs),
                   timed.latency, where);
        add_figure(by_beat, kind + (timed.timed_read == timed.last_read ? ", timed from its last read"
                                                                         : ", timed from an earlier read"),
                   timed.latency, where);
        for (const std::string& name : classes) add_figure(by_shape, kind + ", " + name, timed.latency, where);
        if (timed.latency > LATENCY_TARGET) {
          char line[240];
          std::snprintf(line, sizeof line,
                        "MRRS %u, %u reads of %u..%u bytes at page offset %#x, order %s: %s beat %u (reads %u to %u) "
                        "left %llu cycles after read %u finished",
                        shape.mrrs, shape.reads, shape.first_bytes, shape.last_bytes, offset, run.order.c_str(),
                        first ? "first" : "next", timed.beat, timed.first_read, timed.last_read,
                        static_cast<unsigned long long>(timed.latency), timed.timed_read);
          over.push_back(line);
        }
      }
      std::printf("[%s] %4zu %4u %5u %5u %5u %#6x %-16s %-22s %s%s\n", env.name.c_str(), i, shape.mrrs, shape.reads,
                  shape.first_bytes, shape.last_bytes, offset, run.order.c_str(), first_text.c_str(),
                  next_text.empty() ? "-" : next_text.c_str(), late ? "  over" : "");
    }
  }

  // Summaries
  std::printf("[%s] worst latency by beat:\n", env.name.c_str());
  print_figures(env, by_beat);
  std::printf("[%s] worst latency by shape class:\n", env.name.c_str());
  print_figures(env, by_shape);
  uint64_t worst_first = 0;
  uint64_t worst_next = 0;
  size_t over_first = 0;
  size_t over_next = 0;
  size_t first_beats = 0;
  size_t next_beats = 0;
  for (const auto& entry : by_beat) {
    if (entry.first.find("timed from") == std::string::npos) continue;
    const bool first = entry.first.rfind("first", 0) == 0;
    (first ? worst_first : worst_next) = std::max(first ? worst_first : worst_next, entry.second.worst);
    (first ? over_first : over_next) += entry.second.over;
    (first ? first_beats : next_beats) += entry.second.beats;
  }
  std::printf("[%s] figure: first-beat latency over %zu orders, worst %llu cycles, %zu over the target (target 16)\n",
              env.name.c_str(), first_beats, static_cast<unsigned long long>(worst_first), over_first);
  std::printf("[%s] figure: next-beat latency over %zu beats that waited for a read, worst %llu cycles, %zu over the "
              "target (target 16)\n",
              env.name.c_str(), next_beats, static_cast<unsigned long long>(worst_next), over_next);
  if (first_beats != total) env.error("%zu first beats timed in %zu orders", first_beats, total);

  // Check the counters before the latency errors, which can pass the error limit
  const bool counted = env.drain(100000) && env.check_counters(true);
  for (const std::string& line : over) env.error("%s", line.c_str());
  return counted && over.empty();
}

}  // namespace tb
