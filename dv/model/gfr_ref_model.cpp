// Transaction-level reference model

#include "gfr_ref_model.h"

#include <algorithm>
#include <cstdio>

#include "gfr_host_mem.h"

namespace gfr_ref {

namespace {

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
      stream_reset_(streams, false),
      stream_func_(streams, 0),
      func_mrrs_(funcs, 512),
      queues_(streams) {
  for (unsigned s = 0; s < streams; ++s) stream_func_[s] = s % funcs;
}

unsigned RefModel::validate(const Descriptor& desc) const {
  if (desc.length == 0) return DESC_LEN_ZERO;
  if (desc.length > (1u << 20)) return DESC_LEN_LARGE;
  if (static_cast<u128>(desc.addr) + desc.length > (static_cast<u128>(1) << 64)) return DESC_ADDR_WRAP;
  if (desc.stream >= streams_) return DESC_STREAM_RANGE;
  if (desc.func != stream_func_[desc.stream]) return DESC_FUNC_MISMATCH;
  if (!stream_enable_[desc.stream] || desc.func >= funcs_ || !func_enable_[desc.func]) return DESC_STREAM_DISABLED;
  if (stream_reset_[desc.stream]) return DESC_STREAM_RESET;
  return DESC_OK;
}

DescEntry& RefModel::accept(const Descriptor& desc) {
  std::unique_ptr<DescEntry> entry(new DescEntry);
  entry->id = next_id_++;
  entry->desc = desc;
  entry->beats = (desc.length + data_bytes_ - 1) / data_bytes_;
  entry->next_cut = desc.addr;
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

  // Flushed descriptors leave as zeros marked abort
  if (entry.flushed) {
    for (uint32_t i = 0; i < count; ++i) beat.keep[i] = 1;
    beat.err = ERR_ABORT;
    return true;
  }

  const ReadEntry* read = nullptr;
  for (uint32_t i = 0; i < count; ++i) {
    const uint64_t addr = entry.desc.addr + first + i;
    if (read == nullptr || addr < read->addr || addr - read->addr >= read->length) {
      auto it = entry.reads.upper_bound(addr);
      if (it == entry.reads.begin()) {
        why = format("beat %llu holds byte 0x%llx that was never requested", entry.next_beat, addr);
        return false;
      }
      --it;
      read = &it->second;
      if (addr - read->addr >= read->length) {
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
      for (const auto& range : read->outcome.poisoned) {
        if (offset >= range.first && offset < range.second) {
          code = ERR_POISON;
          value ^= POISON_XOR;
          break;
        }
      }
    }
    beat.keep[i] = 1;
    beat.data[i] = value;
    beat.err = std::max(beat.err, code);
  }
  return true;
}

void RefModel::advance(unsigned stream) {
  DescEntry& entry = *queues_[stream].front();
  entry.next_beat++;
  beats_done_++;
  if (entry.next_beat == entry.beats) {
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
  for (unsigned s = 0; s < streams_; ++s) {
    stream_enable_[s] = false;
    stream_reset_[s] = false;
    stream_func_[s] = s % funcs_;
  }
  for (unsigned f = 0; f < funcs_; ++f) {
    func_enable_[f] = false;
    func_mrrs_[f] = 512;
  }
}

}  // namespace gfr_ref
