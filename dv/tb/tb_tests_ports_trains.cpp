// Reads that finish back to back

#include <algorithm>
#include <cstdio>
#include <map>
#include <set>
#include <string>
#include <utility>
#include <vector>

#include "tb_env.h"

namespace tb {

namespace {

using gfr_ref::Descriptor;

// The rule checked comes from the interface specification, Normal operation (Latency): a read at
// its stream's head, with credit available and no other grant at the output, sends its first beat
// within 16 cycles of the last beat of the completion that finishes it, also with an accepted
// completion beat in every cycle. The specification gives no bound while beats of other reads
// hold the output, so a read fails only when no beat of another read left between its finish and
// its first beat.
//
// The stricter figures treat the output as a single server that may be busy. The first beat of
// read R is due by max(c + 16, p + 1), where c is the cycle of the last beat of R's finishing
// completion and p the cycle of the output beat before R's first beat, whatever its stream. Beside
// that delay, every output cycle without a beat from c + 16 on, while R is at its stream's head and
// has not sent its first beat, counts as an idle cycle with R overdue. A read is at its head once
// the last beat of its stream's read before it has left. Both are printed.
//
// Idle cycles fail the run in a clear round, whose last completion beat was accepted at least
// CLEAR_LEAD cycles before its first output beat. The buffer performs a write 5 cycles after its
// completion beat at the earliest and the egress reads a bank 4 cycles before its beat leaves, so
// in a clear round no bank read meets a write and the bank policy, which lets a read hold a write
// and a full write queue hold a read, adds no delay. In other rounds the idle cycles fail the run
// only with +trains_strict. Short rounds are added to every pattern so that clear rounds occur.
constexpr uint64_t LATENCY_TARGET = 16;
constexpr uint64_t CLEAR_LEAD = 10;
constexpr unsigned SHORT_ROUNDS_PER_PATTERN = 4;
constexpr unsigned SHORT_STREAMS = 4;

// Held completions wait until the test sends them
constexpr int HOLD_DELAY = 100000000;

constexpr uint64_t QUIET_CYCLES = 8;
constexpr unsigned DEFAULT_MRRS = 512;
constexpr uint64_t ROUND_LIMIT = 20000;

// Completion boundary that leaves a read in one completion, and the boundary of split reads
constexpr unsigned WHOLE_READ = 4096;
constexpr unsigned SPLIT_RCB = 64;

constexpr unsigned ROUNDS_PER_PATTERN = 8;

enum class Pattern : unsigned { ALIGNED, UNALIGNED, SAME_STREAM, PAIRS_GROUPED, PAIRS_INTERLEAVED, MIXED, COUNT };
enum class Order : unsigned { ISSUE, REVERSED, RANDOM, STREAM_UP, STREAM_DOWN, COUNT };

const char* pattern_name(Pattern pattern) {
  switch (pattern) {
    case Pattern::ALIGNED:
      return "aligned";
    case Pattern::UNALIGNED:
      return "unaligned";
    case Pattern::SAME_STREAM:
      return "same-stream";
    case Pattern::PAIRS_GROUPED:
      return "pairs";
    case Pattern::PAIRS_INTERLEAVED:
      return "pairs-interleaved";
    case Pattern::MIXED:
      return "mixed";
    default:
      return "?";
  }
}

const char* order_name(Order order) {
  switch (order) {
    case Order::ISSUE:
      return "issue";
    case Order::REVERSED:
      return "reversed";
    case Order::RANDOM:
      return "random";
    case Order::STREAM_UP:
      return "stream-up";
    case Order::STREAM_DOWN:
      return "stream-down";
    default:
      return "?";
  }
}

struct Shape {
  unsigned offset = 0;
  uint32_t length = 0;
  unsigned rcb = WHOLE_READ;
};

struct Piece {
  uint64_t start = 0;
  uint64_t end = 0;
  unsigned beats = 0;
};

struct TrainRead {
  Descriptor desc;
  Shape shape;
  std::vector<Piece> pieces;
  unsigned beats = 0;
  unsigned slot = 0;
  unsigned first_beat_index = 0;
  size_t issue_rank = 0;
  bool issued = false;
  uint64_t finish = 0;
  uint64_t first_beat = 0;
  uint64_t prev_beat = 0;
  uint64_t bound = 0;
  uint64_t delay = 0;
  uint64_t idle = 0;
  bool alone = false;
  bool clear = false;
};

// One completion of the train
struct TrainPiece {
  size_t read = 0;
  size_t piece = 0;
  uint64_t ready = 0;
};

// Ports seen by the test in every cycle
struct PortLog {
  std::vector<uint64_t> cpl_beats;
  std::vector<uint64_t> cpl_ends;
  std::vector<std::pair<uint64_t, unsigned>> out_beats;
  uint64_t sent_seen = 0;
  uint64_t last_out = 0;
};

struct Figures {
  unsigned rounds = 0;
  size_t reads = 0;
  size_t alone = 0;
  uint64_t worst_alone = 0;
  size_t loose_over = 0;
  uint64_t worst_latency = 0;
  size_t late = 0;
  uint64_t worst_delay = 0;
  size_t overdue = 0;
  uint64_t worst_idle = 0;
  uint64_t idle_cycles = 0;
  unsigned clear_rounds = 0;
  size_t clear = 0;
  size_t clear_overdue = 0;
  std::string worst_where;
};

struct ShapeLists {
  std::vector<Shape> aligned;
  std::vector<Shape> unaligned;
  std::vector<Shape> pairs;
  std::vector<Shape> two_beats;
};

unsigned beats_of(uint64_t bytes) { return static_cast<unsigned>((bytes + CFG.data_bytes - 1) / CFG.data_bytes); }

// Completions of a read as the completer cuts them, with their bus beats
std::vector<Piece> cut_read(uint64_t addr, uint32_t length, unsigned rcb) {
  std::vector<Piece> pieces;
  const uint64_t end = addr + length;
  for (uint64_t start = addr; start < end;) {
    const uint64_t piece_end = std::min<uint64_t>((start / rcb + 1) * rcb, end);
    const uint64_t payload = ((piece_end + 3) / 4 - start / 4) * 4;
    pieces.push_back(Piece{start, piece_end, std::max(1u, beats_of(payload))});
    start = piece_end;
  }
  return pieces;
}

// Shapes of the latency tests that fit the patterns, all inside one MRRS-aligned read
ShapeLists make_shapes() {
  const unsigned db = CFG.data_bytes;
  const std::vector<uint32_t> lengths = {1, 2, 3, 4, 5, 7, 8, 16, 31, 32, 33, 63, 64, 65, db - 1, db};
  const std::vector<unsigned> offsets = {0, 1, 2, 3, 4, 8, 0x13, db / 2 + 1, db - 4, db - 1, db, db + 1, 64, 0x44};
  ShapeLists lists;
  std::set<std::pair<unsigned, uint32_t>> seen;
  for (unsigned offset : offsets) {
    for (uint32_t length : lengths) {
      if (length > db || offset + length > DEFAULT_MRRS || !seen.insert(std::make_pair(offset, length)).second) continue;
      const std::vector<Piece> pieces = cut_read(offset, length, WHOLE_READ);
      if (pieces.size() != 1 || pieces[0].beats != 1) continue;
      (offset % db == 0 ? lists.aligned : lists.unaligned).push_back(Shape{offset, length, WHOLE_READ});
    }
  }

  // One output beat in two one-beat completions
  const std::vector<uint32_t> split_lengths = {2, 5, 8, 16, 17, 31, 32, 33, 48, 63, 64, 65, 100, db - 1, db};
  const std::vector<unsigned> split_offsets = {0, 1, 8, 0x13, 32, 33, 48, 56, 60, 63, db / 2 + 1, db - 1, 64, 0x44};
  seen.clear();
  for (unsigned offset : split_offsets) {
    for (uint32_t length : split_lengths) {
      if (length > db || offset + length > DEFAULT_MRRS || !seen.insert(std::make_pair(offset, length)).second) continue;
      const std::vector<Piece> pieces = cut_read(offset, length, SPLIT_RCB);
      if (pieces.size() != 2 || pieces[0].beats != 1 || pieces[1].beats != 1) continue;
      lists.pairs.push_back(Shape{offset, length, SPLIT_RCB});
    }
  }

  // Two output beats, their completion boundary drawn per read
  std::vector<uint32_t> long_lengths = {db + 1, db + 5, 2 * db - 3, 2 * db};
  if (db >= 128) long_lengths.push_back(200);
  seen.clear();
  for (unsigned offset : {0u, 1u, 0x13u, db / 2 + 1, db - 1, 64u}) {
    for (uint32_t length : long_lengths) {
      if (offset + length > DEFAULT_MRRS || beats_of(length) != 2 || !seen.insert(std::make_pair(offset, length)).second) {
        continue;
      }
      lists.two_beats.push_back(Shape{offset, length, WHOLE_READ});
    }
  }
  return lists;
}

Shape draw(Env& env, const std::vector<Shape>& shapes) { return shapes[env.range(0, shapes.size() - 1)]; }

// Shapes of one stream's reads in a round
std::vector<Shape> stream_shapes(Env& env, const ShapeLists& lists, Pattern pattern, bool second) {
  std::vector<Shape> shapes;
  switch (pattern) {
    case Pattern::ALIGNED:
      shapes.push_back(draw(env, lists.aligned));
      break;
    case Pattern::UNALIGNED:
      shapes.push_back(draw(env, lists.unaligned));
      break;
    case Pattern::SAME_STREAM:
      for (unsigned i = 0; i < (second ? 2u : 1u); ++i) {
        shapes.push_back(draw(env, env.uniform() < 0.5 ? lists.aligned : lists.unaligned));
      }
      break;
    case Pattern::PAIRS_GROUPED:
    case Pattern::PAIRS_INTERLEAVED:
      shapes.push_back(draw(env, lists.pairs));
      break;
    case Pattern::MIXED: {
      const unsigned reads = second ? static_cast<unsigned>(env.range(2, 3)) : 1u;
      for (unsigned i = 0; i < reads; ++i) {
        const unsigned kind = static_cast<unsigned>(env.range(0, 3));
        if (kind == 0) {
          shapes.push_back(draw(env, env.uniform() < 0.5 ? lists.aligned : lists.unaligned));
        } else if (kind == 1) {
          shapes.push_back(draw(env, lists.pairs));
        } else {
          Shape shape = draw(env, lists.two_beats);
          const unsigned boundaries[] = {WHOLE_READ, 128, SPLIT_RCB};
          shape.rcb = boundaries[env.range(0, 2)];
          shapes.push_back(shape);
        }
      }
      break;
    }
    default:
      break;
  }
  return shapes;
}

std::string shape_text(const TrainRead& read) {
  char text[64];
  std::snprintf(text, sizeof text, "%#x/%u%s", read.shape.offset, read.shape.length,
                read.pieces.size() > 1 ? (" x" + std::to_string(read.pieces.size())).c_str() : "");
  return text;
}

// One round: queue the reads, hold their completions until all are requested, then send every
// completion back to back in the pattern's order and time each read's first beat
bool run_round(Env& env, const ShapeLists& lists, Pattern pattern, Order order, unsigned streams_used,
               unsigned round, PortLog& log, Figures& figures, std::vector<std::string>& over,
               std::vector<std::string>& overdue_lines, std::vector<std::string>& clear_lines) {
  const unsigned db = CFG.data_bytes;

  // Pick the streams and their reads
  std::vector<unsigned> all(CFG.streams);
  for (unsigned s = 0; s < CFG.streams; ++s) all[s] = s;
  std::shuffle(all.begin(), all.end(), env.rng);
  std::vector<unsigned> streams(all.begin(), all.begin() + streams_used);
  std::set<unsigned> doubled;
  if (pattern == Pattern::SAME_STREAM || pattern == Pattern::MIXED) {
    const unsigned count = pattern == Pattern::SAME_STREAM ? static_cast<unsigned>(env.range(1, std::min(3u, streams_used)))
                                                           : static_cast<unsigned>(env.range(1, streams_used / 3 + 1));
    for (unsigned i = 0; i < count; ++i) doubled.insert(streams[i]);
  }
  std::shuffle(streams.begin(), streams.end(), env.rng);
  std::vector<TrainRead> reads;
  std::map<unsigned, std::vector<size_t>> of_stream;
  std::map<uint64_t, size_t> by_addr;
  for (unsigned stream : streams) {
    unsigned first_beat_index = 0;
    const std::vector<Shape> shapes = stream_shapes(env, lists, pattern, doubled.count(stream) != 0);
    for (size_t i = 0; i < shapes.size(); ++i) {
      TrainRead read;
      read.shape = shapes[i];
      const unsigned offset = shapes[i].offset + DEFAULT_MRRS * static_cast<unsigned>(env.range(0, 4096 / DEFAULT_MRRS - 1));
      read.desc = env.make_desc(stream, shapes[i].length, offset);
      read.pieces = cut_read(read.desc.addr, read.desc.length, read.shape.rcb);
      read.beats = beats_of(read.desc.length);
      read.slot = static_cast<unsigned>(i);
      read.first_beat_index = first_beat_index;
      first_beat_index += read.beats;
      by_addr[read.desc.addr] = reads.size();
      of_stream[stream].push_back(reads.size());
      reads.push_back(read);
    }
  }

  // Hold every read of the round until all of them are requested
  size_t requested = 0;
  env.completer.policy = [&](const Request& request, const gfr_ref::RequestView&) {
    FaultPlan plan;
    auto found = by_addr.find(request.addr);
    if (found == by_addr.end() || reads[found->second].desc.length != request.length || reads[found->second].issued) {
      env.error("read 0x%llx of %u bytes is not a single-read descriptor of the round",
                static_cast<unsigned long long>(request.addr), request.length);
      return plan;
    }
    TrainRead& read = reads[found->second];
    read.issued = true;
    read.issue_rank = requested++;
    plan.delay = HOLD_DELAY;
    plan.rcb = read.shape.rcb;
    return plan;
  };
  std::vector<uint64_t> base(CFG.streams);
  for (unsigned s = 0; s < CFG.streams; ++s) base[s] = env.stream_beats[s];
  for (const TrainRead& read : reads) env.queue_desc(read.desc);
  const bool all_requested = env.run_until([&] { return requested == reads.size(); }, ROUND_LIMIT, "requests of the round");
  env.completer.policy = nullptr;
  if (!all_requested) return false;
  env.run(QUIET_CYCLES);
  for (unsigned s = 0; s < CFG.streams; ++s) {
    if (env.stream_beats[s] != base[s]) {
      env.error("stream %u sent a beat before any completion of the round", s);
      return false;
    }
  }
  for (const auto& entry : of_stream) {
    unsigned beats = 0;
    for (size_t index : entry.second) beats += reads[index].beats;
    if (env.consumer.available(entry.first) < static_cast<int64_t>(beats)) {
      env.error("stream %u has %lld credits for %u beats", entry.first,
                static_cast<long long>(env.consumer.available(entry.first)), beats);
    }
  }

  // Order the streams, each stream's reads staying together in descriptor order
  std::vector<unsigned> stream_order;
  for (const auto& entry : of_stream) stream_order.push_back(entry.first);
  auto rank = [&](unsigned stream) { return reads[of_stream[stream].front()].issue_rank; };
  switch (order) {
    case Order::ISSUE:
      std::sort(stream_order.begin(), stream_order.end(), [&](unsigned a, unsigned b) { return rank(a) < rank(b); });
      break;
    case Order::REVERSED:
      std::sort(stream_order.begin(), stream_order.end(), [&](unsigned a, unsigned b) { return rank(a) > rank(b); });
      break;
    case Order::RANDOM:
      std::shuffle(stream_order.begin(), stream_order.end(), env.rng);
      break;
    case Order::STREAM_UP:
      break;
    case Order::STREAM_DOWN:
      std::reverse(stream_order.begin(), stream_order.end());
      break;
    default:
      break;
  }
  std::vector<size_t> read_order;
  for (unsigned stream : stream_order) {
    for (size_t index : of_stream[stream]) read_order.push_back(index);
  }

  // Lay out the completions back to back
  std::vector<TrainPiece> train;
  if (pattern == Pattern::PAIRS_INTERLEAVED) {
    for (size_t index : read_order) train.push_back(TrainPiece{index, 0, 0});
    for (size_t index : read_order) train.push_back(TrainPiece{index, 1, 0});
  } else {
    for (size_t index : read_order) {
      for (size_t piece = 0; piece < reads[index].pieces.size(); ++piece) train.push_back(TrainPiece{index, piece, 0});
    }
  }
  const uint64_t start = env.cycle + 2;
  uint64_t at = start;
  for (TrainPiece& piece : train) {
    piece.ready = at;
    at += reads[piece.read].pieces[piece.piece].beats;
  }
  const uint64_t train_beats = at - start;

  // Split off the non-final completions first, so the held flow keeps only the final one
  for (const TrainPiece& piece : train) {
    const TrainRead& read = reads[piece.read];
    if (piece.piece + 1 == read.pieces.size()) continue;
    if (!env.completer.send_held(read.desc.addr, 1, 0, piece.ready)) {
      env.error("no held completion %zu of read 0x%llx", piece.piece, static_cast<unsigned long long>(read.desc.addr));
      return false;
    }
  }
  for (const TrainPiece& piece : train) {
    const TrainRead& read = reads[piece.read];
    if (piece.piece + 1 != read.pieces.size()) continue;
    if (!env.completer.retime(read.desc.addr, 1, piece.ready)) {
      env.error("no held final completion of read 0x%llx", static_cast<unsigned long long>(read.desc.addr));
      return false;
    }
  }

  // Send the train and wait for every beat of the round
  if (!log.out_beats.empty()) log.last_out = log.out_beats.back().first;
  log.cpl_beats.clear();
  log.cpl_ends.clear();
  log.out_beats.clear();
  log.sent_seen = env.completer.stats.sent;
  const bool left = env.run_until(
      [&] {
        if (!env.completer.idle()) return false;
        for (unsigned stream : stream_order) {
          if (env.ref.head(stream) != nullptr) return false;
        }
        return true;
      },
      ROUND_LIMIT, "completions and beats of the round");
  if (!left) return false;
  env.run(QUIET_CYCLES);

  // Check that the train went out as laid out, one completion beat in every cycle
  bool laid_out = log.cpl_beats.size() == train_beats && log.cpl_ends.size() == train.size();
  for (size_t i = 0; laid_out && i < train.size(); ++i) {
    const uint64_t end = train[i].ready + reads[train[i].read].pieces[train[i].piece].beats - 1;
    laid_out = log.cpl_ends[i] == end;
  }
  if (laid_out) laid_out = log.cpl_beats.front() == start && log.cpl_beats.back() == start + train_beats - 1;
  if (!laid_out) {
    env.error("round %u: the completion train did not go out back to back from cycle %llu (%zu beats and %zu "
              "completions seen, %llu and %zu laid out)",
              round, static_cast<unsigned long long>(start), log.cpl_beats.size(), log.cpl_ends.size(),
              static_cast<unsigned long long>(train_beats), train.size());
    return false;
  }
  for (size_t i = 0; i < train.size(); ++i) {
    TrainRead& read = reads[train[i].read];
    if (train[i].piece + 1 != read.pieces.size()) continue;
    auto found = env.completer.finished_at.find(read.desc.addr);
    if (found == env.completer.finished_at.end() || found->second != log.cpl_ends[i]) {
      env.error("read 0x%llx did not finish with its final completion at cycle %llu",
                static_cast<unsigned long long>(read.desc.addr), static_cast<unsigned long long>(log.cpl_ends[i]));
      return false;
    }
    read.finish = found->second;
  }

  // Find each read's first beat and the output beat before it
  std::map<unsigned, std::vector<uint64_t>> beats_on;
  for (const auto& beat : log.out_beats) {
    if (!of_stream.count(beat.second)) {
      env.error("beat on stream %u, which has no read in the round", beat.second);
      return false;
    }
    beats_on[beat.second].push_back(beat.first);
  }
  for (const auto& entry : of_stream) {
    const TrainRead& last = reads[entry.second.back()];
    if (beats_on[entry.first].size() != last.first_beat_index + last.beats) {
      env.error("stream %u sent %zu beats in the round, expected %u", entry.first, beats_on[entry.first].size(),
                last.first_beat_index + last.beats);
      return false;
    }
  }
  std::set<uint64_t> busy;
  for (const auto& beat : log.out_beats) busy.insert(beat.first);
  std::set<uint64_t> idle;
  const bool clear_round = log.cpl_beats.back() + CLEAR_LEAD <= log.out_beats.front().first;
  if (clear_round) figures.clear_rounds++;
  for (TrainRead& read : reads) {
    read.clear = clear_round;
    read.first_beat = beats_on[read.desc.stream][read.first_beat_index];
    if (read.first_beat <= read.finish) {
      env.error("first beat of read 0x%llx left at cycle %llu, before its finish at %llu",
                static_cast<unsigned long long>(read.desc.addr), static_cast<unsigned long long>(read.first_beat),
                static_cast<unsigned long long>(read.finish));
      return false;
    }
    read.prev_beat = log.last_out;
    read.alone = true;
    for (const auto& beat : log.out_beats) {
      if (beat.first < read.first_beat) read.prev_beat = std::max(read.prev_beat, beat.first);
      if (beat.first > read.finish && beat.first < read.first_beat) read.alone = false;
    }
    read.bound = std::max(read.finish + LATENCY_TARGET, read.prev_beat + 1);
    read.delay = read.first_beat > read.bound ? read.first_beat - read.bound : 0;

    // Count idle output cycles from the due cycle on while the read is at its head
    uint64_t head_from = 0;
    if (read.slot > 0) head_from = beats_on[read.desc.stream][read.first_beat_index - 1] + 1;
    for (uint64_t cycle = std::max(read.finish + LATENCY_TARGET, head_from); cycle < read.first_beat; ++cycle) {
      if (busy.count(cycle)) continue;
      read.idle++;
      idle.insert(cycle);
    }
  }

  // Print the reads in output order
  std::vector<size_t> out_order(reads.size());
  for (size_t i = 0; i < reads.size(); ++i) out_order[i] = i;
  std::sort(out_order.begin(), out_order.end(),
            [&](size_t a, size_t b) { return reads[a].first_beat < reads[b].first_beat; });
  std::printf("[%s] round %u, %s, %s order: %u streams, %zu reads, %llu completion beats from cycle %llu\n",
              env.name.c_str(), round, pattern_name(pattern), order_name(order), streams_used, reads.size(),
              static_cast<unsigned long long>(train_beats), static_cast<unsigned long long>(start));
  std::printf("[%s]   %-7s %-14s %5s %9s %9s %7s %9s %9s %5s %5s\n", env.name.c_str(), "read", "shape", "beats",
              "finish", "first", "latency", "previous", "bound", "late", "idle");
  uint64_t worst_latency = 0;
  uint64_t worst_delay = 0;
  uint64_t worst_idle = 0;
  size_t late = 0;
  size_t overdue = 0;
  for (size_t index : out_order) {
    const TrainRead& read = reads[index];
    const uint64_t latency = read.first_beat - read.finish;
    const bool loose_over = read.alone && latency > LATENCY_TARGET;
    char name[24];
    std::snprintf(name, sizeof name, "s%u.%u", read.desc.stream, read.slot);
    std::printf("[%s]   %-7s %-14s %5u %9llu %9llu %7llu %9llu %9llu %5llu %5llu%s%s%s\n", env.name.c_str(), name,
                shape_text(read).c_str(), read.beats, static_cast<unsigned long long>(read.finish),
                static_cast<unsigned long long>(read.first_beat), static_cast<unsigned long long>(latency),
                static_cast<unsigned long long>(read.prev_beat), static_cast<unsigned long long>(read.bound),
                static_cast<unsigned long long>(read.delay), static_cast<unsigned long long>(read.idle),
                read.alone ? "  alone" : "", loose_over ? "  over" : "", read.clear ? "  clear" : "");
    if (read.idle > worst_idle || figures.worst_where.empty()) {
      char where[120];
      std::snprintf(where, sizeof where, "round %u read %s, first beat at cycle %llu", round, name,
                    static_cast<unsigned long long>(read.first_beat));
      figures.worst_where = where;
    }
    worst_latency = std::max(worst_latency, latency);
    worst_delay = std::max(worst_delay, read.delay);
    worst_idle = std::max(worst_idle, read.idle);
    if (read.delay > 0) late++;
    if (read.idle > 0) overdue++;
    figures.reads++;
    if (read.alone) {
      figures.alone++;
      figures.worst_alone = std::max(figures.worst_alone, latency);
    }
    if (loose_over) {
      figures.loose_over++;
      char line[240];
      std::snprintf(line, sizeof line,
                    "round %u (%s, %s order): read %s of %s at 0x%llx finished at cycle %llu and sent its first beat "
                    "%llu cycles later with the output otherwise idle",
                    round, pattern_name(pattern), order_name(order), name, shape_text(read).c_str(),
                    static_cast<unsigned long long>(read.desc.addr), static_cast<unsigned long long>(read.finish),
                    static_cast<unsigned long long>(latency));
      over.push_back(line);
    }
    if (read.idle > 0) {
      char line[240];
      std::snprintf(line, sizeof line,
                    "round %u (%s, %s order): read %s of %s at 0x%llx finished at cycle %llu, first beat at %llu, "
                    "waited through %llu idle output cycles at its head from cycle %llu on",
                    round, pattern_name(pattern), order_name(order), name, shape_text(read).c_str(),
                    static_cast<unsigned long long>(read.desc.addr), static_cast<unsigned long long>(read.finish),
                    static_cast<unsigned long long>(read.first_beat), static_cast<unsigned long long>(read.idle),
                    static_cast<unsigned long long>(read.finish + LATENCY_TARGET));
      overdue_lines.push_back(line);
      if (read.clear) clear_lines.push_back(line);
    }
    if (read.clear) {
      figures.clear++;
      if (read.idle > 0) figures.clear_overdue++;
    }
  }
  std::printf("[%s] round %u: worst latency %llu, %zu of %zu reads past the single-server bound (worst by %llu), %zu "
              "waited through idle output cycles (worst %llu), %zu idle output cycles with a read overdue\n",
              env.name.c_str(), round, static_cast<unsigned long long>(worst_latency), late, reads.size(),
              static_cast<unsigned long long>(worst_delay), overdue, static_cast<unsigned long long>(worst_idle),
              idle.size());
  std::fflush(stdout);
  figures.rounds++;
  figures.worst_latency = std::max(figures.worst_latency, worst_latency);
  figures.worst_delay = std::max(figures.worst_delay, worst_delay);
  figures.late += late;
  figures.overdue += overdue;
  figures.worst_idle = std::max(figures.worst_idle, worst_idle);
  figures.idle_cycles += idle.size();
  return true;
}

void print_figures(Env& env, const char* what, const Figures& figures) {
  std::printf("[%s]   %-18s %3u rounds %5zu reads, worst latency %3llu; %4zu alone, worst %3llu, %3zu over 16; %4zu "
              "late, worst by %3llu; %4zu overdue, worst %3llu, %5llu idle cycles (%s)\n",
              env.name.c_str(), what, figures.rounds, figures.reads, static_cast<unsigned long long>(figures.worst_latency),
              figures.alone, static_cast<unsigned long long>(figures.worst_alone), figures.loose_over, figures.late,
              static_cast<unsigned long long>(figures.worst_delay), figures.overdue,
              static_cast<unsigned long long>(figures.worst_idle), static_cast<unsigned long long>(figures.idle_cycles),
              figures.worst_where.c_str());
}

}  // namespace

// Trains of reads on 2 to every stream whose finishing completions arrive in consecutive cycles,
// one completion beat a cycle: one-beat reads aligned and unaligned, two reads of one stream, reads
// in two completions grouped and interleaved, and reads of one and two output beats mixed
bool test_finish_trains(Env& env) {
  env.controller.initial_limit = NP_WINDOW;
  env.controller.credit_at_forward = true;
  env.controller.forward_delay = 8;
  env.controller.ready_prob = 1.0;
  env.completer.cfg.rate = 1.0;
  env.completer.cfg.gap_prob = 0.0;
  env.completer.cfg.in_order = true;
  env.completer.cfg.rcb = SPLIT_RCB;
  env.completer.cfg.delay_min = 40;
  env.completer.cfg.delay_max = 40;
  env.consumer.window.assign(TDEST_STREAMS, 256);
  env.consumer.ready_prob = 1.0;
  env.consumer.return_prob = 1.0;
  if (!env.reset_and_init() || !env.configure(true)) return false;
  for (unsigned f = 0; f < CFG.funcs; ++f) {
    if (env.ref.func_mrrs(f) != DEFAULT_MRRS) env.error("function %u starts at MRRS %u", f, env.ref.func_mrrs(f));
  }
  const ShapeLists lists = make_shapes();
  env.note("shapes: %zu aligned and %zu unaligned one-beat reads, %zu in two completions, %zu of two output beats",
           lists.aligned.size(), lists.unaligned.size(), lists.pairs.size(), lists.two_beats.size());
  if (lists.aligned.empty() || lists.unaligned.empty() || lists.pairs.empty() || lists.two_beats.empty()) {
    env.error("a shape list of the build is empty");
    return false;
  }

  // Log the ports for the whole test
  PortLog log;
  env.on_observe = [&env, &log] {
    if (env.top->cpl_valid && env.top->cpl_ready) log.cpl_beats.push_back(env.cycle);
    if (env.completer.stats.sent != log.sent_seen) {
      log.sent_seen = env.completer.stats.sent;
      log.cpl_ends.push_back(env.cycle);
    }
    if (env.top->m_axis_tvalid && env.top->m_axis_tready) {
      log.out_beats.push_back(std::make_pair(env.cycle, static_cast<unsigned>(env.top->m_axis_tdest)));
    }
  };

  std::vector<Figures> by_pattern(static_cast<unsigned>(Pattern::COUNT));
  Figures total;
  std::vector<std::string> over;
  std::vector<std::string> overdue_lines;
  std::vector<std::string> clear_lines;
  const bool strict = std::string(env.top->contextp()->commandArgsPlusMatch("trains_strict")).size() > 0;
  if (strict) env.note("idle output cycles with any read overdue fail the run");
  unsigned round = 0;
  bool ran = true;
  for (unsigned p = 0; ran && p < static_cast<unsigned>(Pattern::COUNT); ++p) {
    for (unsigned repeat = 0; ran && repeat < ROUNDS_PER_PATTERN + SHORT_ROUNDS_PER_PATTERN; ++repeat) {
      const Pattern pattern = static_cast<Pattern>(p);
      const Order order = static_cast<Order>((p + repeat) % static_cast<unsigned>(Order::COUNT));
      const unsigned streams_used = repeat == 0                    ? 2u
                                    : repeat == 1                  ? CFG.streams
                                    : repeat >= ROUNDS_PER_PATTERN ? static_cast<unsigned>(env.range(2, SHORT_STREAMS))
                                                                   : static_cast<unsigned>(env.range(2, CFG.streams));
      Figures figures;
      ran = run_round(env, lists, pattern, order, streams_used, round++, log, figures, over, overdue_lines,
                      clear_lines);
      Figures& sum = by_pattern[p];
      for (Figures* target : {&sum, &total}) {
        target->rounds += figures.rounds;
        target->reads += figures.reads;
        target->alone += figures.alone;
        target->worst_alone = std::max(target->worst_alone, figures.worst_alone);
        target->loose_over += figures.loose_over;
        target->worst_latency = std::max(target->worst_latency, figures.worst_latency);
        target->late += figures.late;
        target->overdue += figures.overdue;
        if (figures.worst_idle > target->worst_idle || target->worst_where.empty()) {
          target->worst_where = figures.worst_where;
        }
        target->worst_idle = std::max(target->worst_idle, figures.worst_idle);
        target->worst_delay = std::max(target->worst_delay, figures.worst_delay);
        target->idle_cycles += figures.idle_cycles;
        target->clear_rounds += figures.clear_rounds;
        target->clear += figures.clear;
        target->clear_overdue += figures.clear_overdue;
      }
    }
  }
  env.on_observe = nullptr;
  if (!ran) return false;

  // Summaries
  std::printf("[%s] by pattern:\n", env.name.c_str());
  for (unsigned p = 0; p < static_cast<unsigned>(Pattern::COUNT); ++p) {
    print_figures(env, pattern_name(static_cast<Pattern>(p)), by_pattern[p]);
  }
  print_figures(env, "all", total);
  std::printf("[%s] figure: first-beat latency of reads finishing back to back with the output otherwise idle, worst "
              "%llu cycles over %zu reads, %zu over the target (target 16)\n",
              env.name.c_str(), static_cast<unsigned long long>(total.worst_alone), total.alone, total.loose_over);
  std::printf("[%s] figure: reads past max(finish + 16, previous output beat + 1), %zu of %zu, worst by %llu cycles "
              "(reported, no target)\n",
              env.name.c_str(), total.late, total.reads, static_cast<unsigned long long>(total.worst_delay));
  std::printf("[%s] figure: idle output cycles with a read at its head more than 16 cycles after its finish, %llu in "
              "all, %zu of %zu reads waited through one, worst %llu for one read (reported, no target)\n",
              env.name.c_str(), static_cast<unsigned long long>(total.idle_cycles), total.overdue, total.reads,
              static_cast<unsigned long long>(total.worst_idle));
  std::printf("[%s] figure: reads of clear rounds (last completion beat %llu or more cycles before the first output "
              "beat) that waited through idle output cycles, %zu of %zu in %u of %u rounds (target 0)\n",
              env.name.c_str(), static_cast<unsigned long long>(CLEAR_LEAD), total.clear_overdue, total.clear,
              total.clear_rounds, total.rounds);
  if (total.alone < total.rounds) env.error("only %zu reads timed with the output otherwise idle", total.alone);
  for (unsigned p = 0; p < static_cast<unsigned>(Pattern::COUNT); ++p) {
    if (by_pattern[p].clear_rounds == 0) env.error("no clear round in pattern %s", pattern_name(static_cast<Pattern>(p)));
  }

  // Check the counters before the latency errors, which can pass the error limit
  const bool counted = env.drain(100000) && env.check_counters(true);
  for (const std::string& line : over) env.error("%s", line.c_str());
  const std::vector<std::string>& failing = strict ? overdue_lines : clear_lines;
  for (const std::string& line : failing) env.error("%s", line.c_str());
  return counted && over.empty() && failing.empty() && env.ok();
}

}  // namespace tb
