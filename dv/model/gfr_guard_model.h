// Protection-information guard model

#ifndef GFR_GUARD_MODEL_H
#define GFR_GUARD_MODEL_H

#include <cstddef>
#include <cstdint>
#include <map>
#include <string>
#include <utility>
#include <vector>

#include "gfr_ref_model.h"

namespace gfr_ref {

constexpr uint16_t GUARD_POLY = 0x8BB7;
constexpr uint32_t PI_BYTES = 8;
constexpr uint16_t APP_TAG_ESCAPE = 0xFFFF;
constexpr uint16_t GUARD_CHECK_VALUE = 0xD0DB;
constexpr uint16_t GUARD_ONES_VALUE = 0xE6A1;

// CRC-16 of T10 PI, one byte at a time from its definition
uint16_t guard_update(uint16_t crc, uint8_t byte);
uint16_t guard_crc(const uint8_t* data, size_t length);

// Compare the CRC of "123456789", and of 512 bytes of 0xFF, with their published values
bool guard_self_check(std::string& why);

// Data bytes of one extended block (512 or 4,096) and the block with its PI field
inline uint32_t guard_interval(const Descriptor& desc) { return desc.guard_4k ? 4096u : 512u; }
inline uint32_t extended_bytes(const Descriptor& desc) { return guard_interval(desc) + PI_BYTES; }

// What the memory model writes into one extended block besides correct PI. Each flip XORs one
// byte at an offset in the extended block after the guard has been computed, so an offset below
// the interval damages data and one of the interval to the interval + 1 damages the guard.
struct BlockPlan {
  bool escape = false;
  std::vector<std::pair<uint32_t, uint8_t>> flips;
};

// Write PI into every extended block of a checked descriptor: the guard over the block's data,
// an application tag that is the block index (0xFFFF where escaped) and a reference tag that is
// the block index too
void write_extended_blocks(const Descriptor& desc, const std::map<uint32_t, BlockPlan>& plans);

// A guard failure as the engine must report it
struct GuardFailure {
  uint64_t desc_id = 0;
  uint64_t desc_addr = 0;
  unsigned stream = 0;
  unsigned func = 0;
  uint8_t user = 0;
  bool big = false;
  uint32_t block = 0;
  uint16_t expected = 0;
  uint16_t received = 0;
  uint64_t cycle = 0;

  // Error code of the beat that carries the failing block's PI field
  unsigned beat_err = ERR_NONE;
};

// Guard verdict per output beat. Fed with every data beat of every stream as the reference model
// expects it (bytes, a code per byte and the beat's code), it returns whether the beat must carry
// the guard bit.
class GuardModel {
 public:
  GuardModel(unsigned streams, unsigned funcs);

  bool on_beat(const DescEntry& entry, uint32_t beat_index, const std::vector<uint8_t>& data,
               const std::vector<uint8_t>& codes, uint32_t count, unsigned beat_err, uint64_t cycle);
  void on_null_beat(unsigned stream);
  void clear();

  uint64_t failures(unsigned func) const { return failures_[func]; }
  uint64_t total_failures() const;
  const std::vector<GuardFailure>& log() const { return log_; }

  // Failures since the capture of the stream's function was last armed, first one first
  const GuardFailure* first_since(size_t mark) const { return mark < log_.size() ? &log_[mark] : nullptr; }
  size_t mark() const { return log_.size(); }

  uint64_t checked_blocks = 0;
  uint64_t escaped_blocks = 0;
  uint64_t skipped_blocks = 0;

 private:
  struct State {
    uint64_t desc_id = ~0ull;
    uint32_t offset = 0;
    uint32_t block = 0;
    uint16_t crc = 0;
    bool other = false;
    uint8_t pi[PI_BYTES] = {};
  };

  std::vector<State> state_;
  std::vector<uint64_t> failures_;
  std::vector<GuardFailure> log_;
};

}  // namespace gfr_ref

#endif
