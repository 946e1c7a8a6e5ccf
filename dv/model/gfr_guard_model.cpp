// Protection-information guard model

#include "gfr_guard_model.h"

#include <cstdio>
#include <cstring>

#include "gfr_host_mem.h"

namespace gfr_ref {

uint16_t guard_update(uint16_t crc, uint8_t byte) {
  crc = static_cast<uint16_t>(crc ^ (static_cast<uint16_t>(byte) << 8));
  for (int bit = 0; bit < 8; ++bit) {
    const bool top = (crc & 0x8000u) != 0;
    crc = static_cast<uint16_t>(crc << 1);
    if (top) crc = static_cast<uint16_t>(crc ^ GUARD_POLY);
  }
  return crc;
}

uint16_t guard_crc(const uint8_t* data, size_t length) {
  uint16_t crc = 0;
  for (size_t i = 0; i < length; ++i) crc = guard_update(crc, data[i]);
  return crc;
}

bool guard_self_check(std::string& why) {
  const char* text = "123456789";
  const uint16_t crc = guard_crc(reinterpret_cast<const uint8_t*>(text), std::strlen(text));
  const std::vector<uint8_t> ones(512, 0xFF);
  const uint16_t ones_crc = guard_crc(ones.data(), ones.size());
  if (crc == GUARD_CHECK_VALUE && ones_crc == GUARD_ONES_VALUE) return true;
  char line[160];
  std::snprintf(line, sizeof line, "guard CRC of \"123456789\" is 0x%04x and of 512 bytes of 0xFF 0x%04x, expected 0x%04x and 0x%04x",
                crc, ones_crc, GUARD_CHECK_VALUE, GUARD_ONES_VALUE);
  why = line;
  return false;
}

void write_extended_blocks(const Descriptor& desc, const std::map<uint32_t, BlockPlan>& plans) {
  const uint32_t interval = guard_interval(desc);
  const uint32_t extended = extended_bytes(desc);
  const uint32_t blocks = desc.length / extended;
  for (uint32_t block = 0; block < blocks; ++block) {
    const uint64_t base = desc.addr + static_cast<uint64_t>(block) * extended;

    // Guard over the block's data as memory holds it
    uint16_t crc = 0;
    for (uint32_t k = 0; k < interval; ++k) crc = guard_update(crc, host_byte(base + k));
    auto plan = plans.find(block);
    const bool escape = plan != plans.end() && plan->second.escape;
    const uint16_t app_tag = escape ? APP_TAG_ESCAPE : static_cast<uint16_t>(block);
    const uint32_t ref_tag = block;

    // Write the PI field big-endian
    const uint64_t pi = base + interval;
    host_write(pi + 0, static_cast<uint8_t>(crc >> 8));
    host_write(pi + 1, static_cast<uint8_t>(crc));
    host_write(pi + 2, static_cast<uint8_t>(app_tag >> 8));
    host_write(pi + 3, static_cast<uint8_t>(app_tag));
    for (unsigned i = 0; i < 4; ++i) host_write(pi + 4 + i, static_cast<uint8_t>(ref_tag >> (24 - 8 * i)));

    // Damage chosen bytes after the guard is fixed
    if (plan == plans.end()) continue;
    for (const auto& flip : plan->second.flips) {
      if (flip.first >= extended || flip.second == 0) continue;
      const uint64_t addr = base + flip.first;
      host_write(addr, static_cast<uint8_t>(host_byte(addr) ^ flip.second));
    }
  }
}

GuardModel::GuardModel(unsigned streams, unsigned funcs) : state_(streams), failures_(funcs, 0) {}

void GuardModel::clear() {
  for (auto& state : state_) state = State();
  for (auto& count : failures_) count = 0;
  log_.clear();
  checked_blocks = 0;
  escaped_blocks = 0;
  skipped_blocks = 0;
}

void GuardModel::on_null_beat(unsigned stream) { state_[stream] = State(); }

uint64_t GuardModel::total_failures() const {
  uint64_t total = 0;
  for (uint64_t count : failures_) total += count;
  return total;
}

bool GuardModel::on_beat(const DescEntry& entry, uint32_t beat_index, const std::vector<uint8_t>& data,
                         const std::vector<uint8_t>& codes, uint32_t count, unsigned beat_err, uint64_t cycle) {
  const Descriptor& desc = entry.desc;
  State& state = state_[desc.stream];

  // Restart at every descriptor
  if (beat_index == 0 || state.desc_id != entry.id) {
    state = State();
    state.desc_id = entry.id;
  }
  if (!desc.guard) return false;

  const uint32_t interval = guard_interval(desc);
  const uint32_t extended = extended_bytes(desc);
  bool marked = false;
  for (uint32_t i = 0; i < count; ++i) {
    if (codes[i] != ERR_NONE) state.other = true;
    if (state.offset < interval) {
      state.crc = guard_update(state.crc, data[i]);
    } else {
      state.pi[state.offset - interval] = data[i];
    }
    if (++state.offset < extended) continue;

    // Judge the block at the last byte of its PI field
    const uint16_t received = static_cast<uint16_t>((state.pi[0] << 8) | state.pi[1]);
    const uint16_t app_tag = static_cast<uint16_t>((state.pi[2] << 8) | state.pi[3]);
    if (state.other) {
      skipped_blocks++;
    } else if (app_tag == APP_TAG_ESCAPE) {
      escaped_blocks++;
    } else {
      checked_blocks++;
      if (state.crc != received) {
        GuardFailure failure;
        failure.desc_id = entry.id;
        failure.desc_addr = desc.addr;
        failure.beat_err = beat_err;
        failure.stream = desc.stream;
        failure.func = desc.func;
        failure.user = desc.user;
        failure.big = desc.guard_4k;
        failure.block = state.block;
        failure.expected = state.crc;
        failure.received = received;
        failure.cycle = cycle;
        log_.push_back(failure);
        failures_[desc.func]++;
        marked = true;
      }
    }
    state.offset = 0;
    state.crc = 0;
    state.other = false;
    state.block++;
  }
  return marked;
}

}  // namespace gfr_ref
