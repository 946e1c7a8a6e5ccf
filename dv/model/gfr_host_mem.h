// Host memory contents

#ifndef GFR_HOST_MEM_H
#define GFR_HOST_MEM_H

#include <cstdint>
#include <unordered_map>

namespace gfr_ref {

// Every byte of host memory is a hash of its address, so no storage is needed.
inline uint64_t mix64(uint64_t value) {
  value += 0x9E3779B97F4A7C15ull;
  value = (value ^ (value >> 30)) * 0xBF58476D1CE4E5B9ull;
  value = (value ^ (value >> 27)) * 0x94D049BB133111EBull;
  return value ^ (value >> 31);
}

// Bytes written over the hashed contents, such as the PI fields of extended blocks
inline std::unordered_map<uint64_t, uint8_t>& host_overlay() {
  static std::unordered_map<uint64_t, uint8_t> bytes;
  return bytes;
}

inline void host_write(uint64_t addr, uint8_t value) { host_overlay()[addr] = value; }

inline uint8_t host_byte(uint64_t addr) {
  const auto& overlay = host_overlay();
  if (!overlay.empty()) {
    auto found = overlay.find(addr);
    if (found != overlay.end()) return found->second;
  }
  return static_cast<uint8_t>(mix64(addr >> 3) >> ((addr & 7) * 8));
}

// Poisoned completions carry corrupted data
constexpr uint8_t POISON_XOR = 0x5A;

// The buffer keeps one poison bit per 32 bytes of host address
constexpr uint64_t POISON_LANE_BYTES = 32;

}  // namespace gfr_ref

#endif
