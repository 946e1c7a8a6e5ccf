// Transaction-level reference model

#include "gfr_ref_model.h"

#include <algorithm>
#include <cstdio>

#include "gfr_host_mem.h"

namespace gfr_ref {

namespace {

// Cycles from a completion's last beat on the port to the engine's received offset
constexpr uint64_t ABORT_LAG = 64;

std::string format(const char* fmt, unsigned long long a, unsigned long long b = 0,
                   unsigned long long c = 0) {
  char text[256];
  std::snprintf(text, sizeof text, fmt, a, b, c);
  return text;
}

}  // namespace

RefModel::RefModel(unsigned data_bytes, unsigned streams, unsigned funcs)
    : data_bytes_(data_bytes),
      streams_(streams),
      funcs_(funcs),
      func_enable_(funcs, false),
      stream_enable_(streams, false),
      stream_func_(streams, 0),
      func_mrrs_(funcs, 512),
      reset_phase_(funcs, RESET_IDLE),
      null_owed_(streams, false),
      abort_ok_(streams, false),
      halted_(streams, false),
      abort_from_(streams, NO_CYCLE),
      queues_(streams) {
  for (unsigned s = 0; s < streams; ++s) stream_func_[s] = s % funcs;
}

unsigned RefModel::validate(const Descriptor& desc) const {
  if (desc.length == 0) return DESC_LEN_ZERO;
  if (desc.length > (1u << 20)) return DESC_LEN_LARGE;
  if (static_cast<u128>(desc.addr) + desc.length > (static_cast<u128>(1) << 64)) return DESC_ADDR_WRAP;
  if (desc.guard && desc.length % ((desc.guard_4k ? 4096u : 512u) + 8u) != 0) return DESC_PI_LENGTH;
  if (desc.stream >= streams_) return DESC_STREAM_RANGE;
  if (desc.func != stream_func_[desc.stream]) return DESC_FUNC_MISMATCH;
  if (desc.func >= funcs_) return DESC_STREAM_DISABLED;

  // A reset in progress reports cause 7 although the enables already read zero
  if (reset_phase_[desc.func] != RESET_IDLE) return DESC_STREAM_RESET;
  if (!stream_enable_[desc.stream] || !func_enable_[desc.func] || null_owed_[desc.stream]) return DESC_STREAM_DISABLED;
  return DESC_OK;
}

void RefModel::set_func_enable(unsigned func, bool on) {
  if (reset_phase_[func] != RESET_IDLE) return;
  func_enable_[func] = on;
}

void RefModel::set_stream_enable(unsigned stream, bool on) {
  if (reset_phase_[stream_func_[stream]] != RESET_IDLE) return;
  stream_enable_[stream] = on;
}

DescEntry& RefModel::accept(const Descriptor& desc) {
  std::unique_ptr<DescEntry> entry(new DescEntry);
  entry->id = next_id_++;
  entry->desc = desc;
  entry->beats = (desc.length + data_bytes_ - 1) / data_bytes_;
  entry->next_cut = desc.addr;
  entry->flushed = halted_[desc.stream];
  DescEntry& ref = *entry;
  by_addr_[desc.addr] = entry.get();
  queues_[desc.stream].push_back(std::move(entry));
  return ref;
}

DescEntry* RefModel::find(uint64_t addr) {
  auto it = by_addr_.upper_bound(addr);
  if (it == by_addr_.begin()) return nullptr;
  --it;
  DescEntry* entry = it->second;
  if (static_cast<u128>(addr) >= entry->end()) return nullptr;
  return entry;
}

std::string RefModel::on_request(uint64_t addr, uint32_t length, unsigned func, RequestView& view) {
  view = RequestView();
  view.addr = addr;
  view.length = length;
  view.func = func;
  if (length == 0 || length > 4096) return format("read length %llu outside 1..4096", length);
  DescEntry* entry = find(addr);
  if (entry == nullptr) return format("read at 0x%llx matches no descriptor in flight", addr);
  view.desc = entry;
  const u128 end = static_cast<u128>(addr) + length;
  if (end > entry->end()) return format("read at 0x%llx of %llu bytes runs past its descriptor", addr, length);
  if ((addr >> 12) != ((addr + length - 1) >> 12)) return format("read at 0x%llx of %llu bytes crosses 4 KiB", addr, length);
  if (func != entry->desc.func) return format("read at 0x%llx carries function %llu", addr, func);

  // Reissue of an earlier read
  auto found = entry->reads.find(addr);
  if (found != entry->reads.end()) {
    if (found->second.length != length) {
      return format("reissue at 0x%llx changed length from %llu to %llu", addr, found->second.length, length);
    }
    found->second.issues++;
    found->second.has_outcome = false;
    found->second.has_plan = false;
    found->second.delivered = 0;
    found->second.received_at.push_back(std::make_pair(now, 0u));
    view.read = &found->second;
    view.reissue = true;
    view.read_index = static_cast<unsigned>(std::distance(entry->reads.begin(), found));
    return "";
  }

  // New read must continue the cut
  if (entry->cut_done || addr != entry->next_cut) {
    return format("read at 0x%llx out of order, next cut at 0x%llx", addr, entry->next_cut);
  }
  const unsigned mrrs = func_mrrs_[entry->desc.func];
  const u128 aligned_end = (static_cast<u128>(addr) / mrrs + 1) * mrrs;
  const u128 expected_end = std::min(aligned_end, entry->end());
  if (mrrs_tolerant_) {
    if (end != entry->end() && (end % 128) != 0) return format("read at 0x%llx ends off any MRRS boundary", addr);
  } else if (end != expected_end) {
    return format("read at 0x%llx of %llu bytes, expected %llu", addr, length,
                  static_cast<unsigned long long>(expected_end - addr));
  }
  ReadEntry read;
  read.addr = addr;
  read.length = length;
  read.issues = 1;
  read.received_at.push_back(std::make_pair(now, 0u));
  view.read_index = static_cast<unsigned>(entry->reads.size());
  auto inserted = entry->reads.emplace(addr, read);
  view.read = &inserted.first->second;
  entry->next_cut = addr + length;
  if (end == entry->end()) entry->cut_done = true;
  return "";
}

void RefModel::record(ReadEntry& read, const ReadOutcome& outcome) {
  read.outcome = outcome;
  read.has_outcome = true;
}

const ReadEntry* RefModel::read_at(const DescEntry& entry, uint64_t addr) const {
  auto it = entry.reads.upper_bound(addr);
  if (it == entry.reads.begin()) return nullptr;
  --it;
  if (addr - it->second.addr >= it->second.length) return nullptr;
  return &it->second;
}

ReadEntry* RefModel::read_at(DescEntry& entry, uint64_t addr) {
  return const_cast<ReadEntry*>(static_cast<const RefModel*>(this)->read_at(entry, addr));
}

//
// Function reset
//

size_t RefModel::reset_begin(unsigned func) {
  size_t reads = 0;
  reset_phase_[func] = RESET_WRITING;
  func_enable_[func] = false;
  for (unsigned s = 0; s < streams_; ++s) {
    if (stream_func_[s] != func) continue;
    stream_enable_[s] = false;
    for (auto& entry : queues_[s]) {
      if (entry->doom == DOOM_NONE) entry->doom = DOOM_UNSURE;
      reads += entry->reads.size();
    }
  }
  return reads;
}

void RefModel::reset_written(unsigned func) {
  reset_phase_[func] = RESET_RUNNING;
  for (unsigned s = 0; s < streams_; ++s) {
    if (stream_func_[s] != func) continue;
    for (auto& entry : queues_[s]) {
      if (entry->doom != DOOM_NONE) entry->doom = DOOM_SURE;
    }
  }
}

void RefModel::reset_done(unsigned func) {
  reset_phase_[func] = RESET_IDLE;
  for (unsigned s = 0; s < streams_; ++s) {
    if (stream_func_[s] != func || !doomed_head(s)) continue;
    if (queues_[s].front()->next_beat > 0) {
      null_owed_[s] = true;
    } else {
      drop_doomed(s);
    }
  }
}

bool RefModel::doomed_head(unsigned stream) const {
  return !queues_[stream].empty() && queues_[stream].front()->doom != DOOM_NONE;
}

void RefModel::remember_ended(const DescEntry& entry) {
  Ended ended;
  ended.addr = entry.desc.addr;
  ended.end = entry.end();
  ended.func = entry.desc.func;
  ended_.push_back(ended);
  if (ended_.size() > 1024) ended_.pop_front();
}

bool RefModel::skid_leftover(uint64_t addr, uint32_t length, unsigned func) const {
  for (const Ended& ended : ended_) {
    if (ended.func == func && addr >= ended.addr && static_cast<u128>(addr) + length <= ended.end) return true;
  }
  return false;
}

void RefModel::drop_doomed(unsigned stream) {
  while (doomed_head(stream)) {
    remember_ended(*queues_[stream].front());
    by_addr_.erase(queues_[stream].front()->desc.addr);
    queues_[stream].pop_front();
  }
}

bool RefModel::take_null_beat(unsigned stream, std::string& why) {
  if (!doomed_head(stream)) {
    why = format("null beat on stream %llu, which has no descriptor caught by a function reset", stream);
    return false;
  }
  const DescEntry& entry = *queues_[stream].front();
  if (entry.next_beat == 0) {
    why = format("null beat on stream %llu, whose output stopped on a descriptor boundary (descriptor 0x%llx)", stream,
                 entry.desc.addr);
    return false;
  }
  drop_doomed(stream);
  null_owed_[stream] = false;
  return true;
}

//
// Stream abort
//

void RefModel::deliver(ReadEntry& read, uint32_t offset, uint32_t bytes, bool ends_read, const ReadOutcome& plan) {
  read.plan = plan;
  read.has_plan = true;
  if (offset != read.delivered) return;
  read.delivered = ends_read ? read.length : std::min(read.length, offset + bytes);
  read.received_at.push_back(std::make_pair(now, read.delivered));
}

uint64_t RefModel::abort_from(unsigned stream) {
  if (abort_from_[stream] != NO_CYCLE || !expiry_from) return abort_from_[stream];
  uint64_t earliest = NO_CYCLE;
  for (const auto& entry : queues_[stream]) {
    for (const auto& item : entry->reads) earliest = std::min(earliest, expiry_from(item.second));
  }
  abort_from_[stream] = earliest;
  return earliest;
}

std::vector<std::pair<uint64_t, unsigned>> RefModel::stream_reads(unsigned stream) const {
  std::vector<std::pair<uint64_t, unsigned>> reads;
  for (const auto& entry : queues_[stream]) {
    for (const auto& item : entry->reads) reads.push_back(std::make_pair(item.second.addr, item.second.issues));
  }
  return reads;
}

bool RefModel::check_abort_offset(unsigned stream, const ReadEntry& read, uint32_t offset, std::string& why) {
  if (!expiry_from || read.received_at.empty()) return true;
  abort_checks_++;

  // An abort comes only from an expiry, so some read of the stream must have been able to expire
  const uint64_t earliest = abort_from(stream);
  if (earliest == NO_CYCLE) {
    why = format("read 0x%llx marked abort from offset %llu, although no read of stream %llu could expire", read.addr,
                 offset, stream);
    return false;
  }

  // Offsets received from the earliest abort on, with the completion pipeline's lag
  const uint64_t from = earliest > ABORT_LAG ? earliest - ABORT_LAG : 0;
  std::vector<uint32_t> allowed;
  uint32_t at_start = 0;
  for (const auto& step : read.received_at) {
    if (step.first <= from) {
      at_start = step.second;
    } else {
      allowed.push_back(step.second);
    }
  }
  allowed.push_back(at_start);
  if (at_start == read.length) {
    why = format("read 0x%llx had all its data before the earliest abort at cycle %llu, yet is marked from offset %llu",
                 read.addr, earliest, offset);
    return false;
  }

  // A marked zero byte that host memory also holds as zero looks unmarked
  for (uint32_t value : allowed) {
    if (value > offset) continue;
    bool zero = true;
    for (uint32_t k = value; k < offset && zero; ++k) {
      uint8_t byte = host_byte(read.addr + k);
      for (const auto& range : read.plan.poisoned) {
        if (k >= range.first && k < range.second) byte ^= POISON_XOR;
      }
      zero = byte == 0;
    }
    if (zero) return true;
  }
  std::string seen;
  for (uint32_t value : allowed) seen += (seen.empty() ? "" : ", ") + std::to_string(value);
  why = format("read 0x%llx marked abort from offset %llu, which it never had received from cycle %llu on", read.addr,
               offset, from) + " (received " + seen + ")";
  return false;
}

void RefModel::abort_stream(unsigned stream) {
  halted_[stream] = true;
  for (auto& entry : queues_[stream]) {
    entry->aborted = true;
    for (auto& item : entry->reads) {
      ReadEntry& read = item.second;
      if (read.has_outcome) continue;

      // Keep the poison of bytes received before the abort
      ReadOutcome outcome;
      const uint32_t received = read.has_plan ? read.delivered : 0;
      if (read.has_plan) {
        for (const auto& range : read.plan.poisoned) {
          if (range.first < received) outcome.poisoned.push_back(std::make_pair(range.first, std::min(range.second, received)));
        }
      }
      outcome.err = ERR_ABORT;
      outcome.err_off = received;
      record(read, outcome);
    }
  }
}

bool RefModel::match_abort(unsigned stream, const Beat& seen, std::string& why, std::vector<uint8_t>* codes) {
  if (queues_[stream].empty()) {
    why = "no descriptor expected on this stream";
    return false;
  }
  DescEntry& entry = *queues_[stream].front();
  const uint32_t first = entry.next_beat * data_bytes_;
  const uint32_t count = std::min<uint32_t>(data_bytes_, entry.desc.length - first);
  const bool last = entry.next_beat + 1 == entry.beats;
  if (seen.last != last) {
    why = format("TLAST %llu expected %llu", seen.last, last);
    return false;
  }
  if (seen.user != entry.desc.user) {
    why = format("user 0x%02llx expected 0x%02llx", seen.user, entry.desc.user);
    return false;
  }
  for (uint32_t i = 0; i < data_bytes_; ++i) {
    if ((seen.keep[i] != 0) != (i < count)) {
      why = format("TKEEP byte %llu is %llu", i, seen.keep[i]);
      return false;
    }
  }

  // Walk the bytes: correct data until the read's first marked byte, zero from there on
  if (codes != nullptr) codes->assign(data_bytes_, ERR_NONE);
  unsigned code = ERR_NONE;
  bool marked = false;
  bool either = false;

  // Last received zero byte that may instead be the first marked byte of its read, while the
  // read's later bytes in the beat are zero too
  ReadEntry* zero_read = nullptr;
  uint32_t zero_offset = 0;
  uint32_t zero_index = 0;
  for (uint32_t i = 0; i < count; ++i) {
    const uint64_t addr = entry.desc.addr + first + i;
    ReadEntry* read = read_at(entry, addr);
    bool zero_needed = read == nullptr;
    if (read != nullptr) {
      const uint32_t offset = static_cast<uint32_t>(addr - read->addr);
      if (offset < read->mark_from) {
        unsigned byte_code = ERR_NONE;
        uint8_t value = host_byte(addr);
        if (read->has_plan && read->plan.err != ERR_NONE && offset >= read->plan.err_off) {
          byte_code = read->plan.err;
          value = 0;
        } else if (read->has_plan) {
          for (const auto& range : read->plan.poisoned) {
            if (offset >= range.first && offset < range.second) {
              byte_code = ERR_POISON;
              value ^= POISON_XOR;
              break;
            }
          }
        }
        // Under an abort marker a received byte passes only with its data, and never as a
        // zero byte after a UR or CA, which is judged below
        const bool received = read->has_plan && offset < read->delivered;
        const bool unmarked = seen.err != ERR_ABORT || (seen.data[i] == value && byte_code != ERR_UR && byte_code != ERR_CA);
        if (received && unmarked) {
          if (seen.data[i] != value) {
            why = format("byte %llu is 0x%02llx expected 0x%02llx", i, seen.data[i], value);
            return false;
          }
          const bool zero = seen.err == ERR_ABORT && value == 0 && byte_code == ERR_NONE && read->mark_from == NO_MARK;
          if (zero) {
            zero_read = read;
            zero_offset = offset;
            zero_index = i;
          } else if (zero_read == read) {
            zero_read = nullptr;
          }
          code = std::max(code, byte_code);
          if (codes != nullptr) (*codes)[i] = static_cast<uint8_t>(byte_code);
          continue;
        }
        if (seen.err != ERR_ABORT) {
          why = format("byte %llu of read 0x%llx left unmarked before it was received", i, read->addr);
          return false;
        }

        // A zero byte after a UR or CA may carry either code, because the UR or CA and the
        // abort can meet in either order, so it neither marks the read nor decides the code
        const bool status_zero = byte_code == ERR_UR || byte_code == ERR_CA;
        if (status_zero && received) {
          if (seen.data[i] != 0) {
            why = format("byte %llu after a UR or CA is 0x%02llx, not zero", i, seen.data[i]);
            return false;
          }
          code = std::max(code, byte_code);
          either = true;
          if (codes != nullptr) (*codes)[i] = static_cast<uint8_t>(byte_code);
          continue;
        }
        if (read->mark_from == NO_MARK && !check_abort_offset(stream, *read, offset, why)) {
          read->mark_from = offset;
          return false;
        }
        read->mark_from = offset;
      }
      zero_needed = true;
    }
    if (zero_needed) {
      if (seen.data[i] != 0) {
        why = format("abort-marked byte %llu is 0x%02llx, not zero", i, seen.data[i]);
        return false;
      }
      marked = true;
      if (codes != nullptr) (*codes)[i] = ERR_ABORT;
    }
  }
  if (marked) code = ERR_ABORT;

  // Take an abort marker that no byte shows, because every marked byte is one that host memory
  // also holds as zero, as marking from the last zero byte of such a read
  std::string unused;
  if (seen.err == ERR_ABORT && code != ERR_ABORT && !either && zero_read != nullptr &&
      check_abort_offset(stream, *zero_read, zero_offset, unused)) {
    zero_read->mark_from = zero_offset;
    code = ERR_ABORT;
    if (codes != nullptr) (*codes)[zero_index] = ERR_ABORT;
  }
  if (seen.err != code && !(either && seen.err == ERR_ABORT)) {
    why = format("error %llu expected %llu", seen.err, code);
    return false;
  }
  return true;
}

bool RefModel::predict(unsigned stream, Beat& beat, std::string& why) const {
  if (queues_[stream].empty()) {
    why = "no descriptor expected on this stream";
    return false;
  }
  const DescEntry& entry = *queues_[stream].front();
  const uint32_t first = entry.next_beat * data_bytes_;
  const uint32_t count = std::min<uint32_t>(data_bytes_, entry.desc.length - first);
  beat.data.assign(data_bytes_, 0);
  beat.keep.assign(data_bytes_, 0);
  beat.last = entry.next_beat + 1 == entry.beats;
  beat.dest = stream;
  beat.user = entry.desc.user;
  beat.err = ERR_NONE;
  beat.codes.assign(data_bytes_, ERR_NONE);
  beat.guard = false;

  // Flushed descriptors leave as zeros marked abort
  if (entry.flushed) {
    for (uint32_t i = 0; i < count; ++i) {
      beat.keep[i] = 1;
      beat.codes[i] = ERR_ABORT;
    }
    beat.err = ERR_ABORT;
    return true;
  }

  const ReadEntry* read = nullptr;
  for (uint32_t i = 0; i < count; ++i) {
    const uint64_t addr = entry.desc.addr + first + i;
    if (read == nullptr || addr < read->addr || addr - read->addr >= read->length) {
      read = read_at(entry, addr);

      // Bytes of an aborted descriptor that were never requested leave as zero
      if (read == nullptr && entry.aborted) {
        beat.keep[i] = 1;
        beat.codes[i] = ERR_ABORT;
        beat.err = ERR_ABORT;
        continue;
      }
      if (read == nullptr) {
        why = format("beat %llu holds byte 0x%llx that was never requested", entry.next_beat, addr);
        return false;
      }
      if (!read->has_outcome) {
        why = format("beat %llu left before read 0x%llx (issue %llu) received its data", entry.next_beat,
                     read->addr, read->issues);
        return false;
      }
    }
    const uint32_t offset = static_cast<uint32_t>(addr - read->addr);
    unsigned code = ERR_NONE;
    uint8_t value = host_byte(addr);
    if (read->outcome.err != ERR_NONE && offset >= read->outcome.err_off) {
      code = read->outcome.err;
      value = 0;
    } else {
      // Poison marks whole 32-byte host lanes, the data only where the completion was poisoned
      for (const auto& range : read->outcome.poisoned) {
        const uint64_t lane_first = (read->addr + range.first) / POISON_LANE_BYTES;
        const uint64_t lane_last = (read->addr + range.second - 1) / POISON_LANE_BYTES;
        if (addr / POISON_LANE_BYTES >= lane_first && addr / POISON_LANE_BYTES <= lane_last) code = ERR_POISON;
        if (offset >= range.first && offset < range.second) value ^= POISON_XOR;
      }
    }
    beat.keep[i] = 1;
    beat.data[i] = value;
    beat.codes[i] = static_cast<uint8_t>(code);
    beat.err = std::max(beat.err, code);
  }
  return true;
}

void RefModel::advance(unsigned stream) {
  DescEntry& entry = *queues_[stream].front();
  entry.next_beat++;
  beats_done_++;
  if (entry.next_beat == entry.beats) {
    if (abort_ok_[stream] || entry.doom != DOOM_NONE) remember_ended(entry);
    by_addr_.erase(entry.desc.addr);
    queues_[stream].pop_front();
    descs_done_++;
  }
}

size_t RefModel::outstanding() const {
  size_t total = 0;
  for (const auto& queue : queues_) total += queue.size();
  return total;
}

void RefModel::clear() {
  for (auto& queue : queues_) queue.clear();
  by_addr_.clear();
  ended_.clear();
  for (unsigned s = 0; s < streams_; ++s) {
    stream_enable_[s] = false;
    stream_func_[s] = s % funcs_;
    null_owed_[s] = false;
    abort_ok_[s] = false;
    halted_[s] = false;
    abort_from_[s] = NO_CYCLE;
  }
  for (unsigned f = 0; f < funcs_; ++f) {
    func_enable_[f] = false;
    func_mrrs_[f] = 512;
    reset_phase_[f] = RESET_IDLE;
  }
}

}  // namespace gfr_ref
