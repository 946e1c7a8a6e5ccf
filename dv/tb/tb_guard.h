// Guard check helpers for tests

#ifndef TB_GUARD_H
#define TB_GUARD_H

#include <cstdint>
#include <map>
#include <utility>
#include <vector>

#include "gfr_guard_model.h"
#include "tb_env.h"

namespace tb {

typedef std::map<uint32_t, gfr_ref::BlockPlan> BlockPlans;

// Checked descriptor of whole extended blocks at a host offset, with its PI written to memory
gfr_ref::Descriptor make_checked(Env& env, unsigned stream, uint32_t blocks, bool big, unsigned offset,
                                 const BlockPlans& plans = BlockPlans());

// Block plan that flips one byte at an offset in the extended block
gfr_ref::BlockPlan flip_at(uint32_t offset, uint8_t mask = 0x01);

// Offsets of the guard bytes in an extended block
inline uint32_t guard_offset(bool big) { return big ? 4096u : 512u; }

// Arm the capture again, or clear a function's GUARD status bit, and move the model's marks
void rearm_guard_capture(Env& env);
void clear_guard_status(Env& env, unsigned func);

// Fail the run unless the model's CRC gives the published check values
bool check_guard_crc(Env& env);

// Compare the failures that the model saw with those a test planted, as (descriptor address,
// block) pairs
bool expect_guard_failures(Env& env, const std::vector<std::pair<uint64_t, uint32_t>>& planted, const char* what);

// The model's failure of one block, if it saw one
const gfr_ref::GuardFailure* find_failure(const Env& env, uint64_t desc_addr, uint32_t block);

}  // namespace tb

#endif
