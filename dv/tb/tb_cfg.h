// Build sizes seen by the testbench

#ifndef TB_CFG_H
#define TB_CFG_H

#include <cstdint>

#ifndef TB_BUILD_SEL
#define TB_BUILD_SEL 0
#endif

namespace tb {

struct BuildCfg {
  unsigned build;
  const char* name;
  unsigned data_bytes;
  unsigned tags;
  unsigned buf_bytes;
  unsigned block_bytes;
  unsigned streams;
  unsigned funcs;
  unsigned desc_depth;
  unsigned max_mrrs;

  unsigned blocks() const { return buf_bytes / block_bytes; }
  unsigned log2_tags() const {
    unsigned bits = 0;
    while ((1u << bits) < tags) ++bits;
    return bits;
  }
};

#if TB_BUILD_SEL == 1
constexpr BuildCfg CFG = {1, "small", 32, 128, 32768, 256, 16, 4, 4, 4096};
#elif TB_BUILD_SEL == 2
constexpr BuildCfg CFG = {2, "formal", 32, 8, 2048, 256, 2, 2, 2, 512};
#else
constexpr BuildCfg CFG = {0, "large", 128, 512, 131072, 256, 64, 16, 4, 4096};
#endif

// Fixed by the top-level protocol
constexpr unsigned TAG_BASE = 256;
constexpr unsigned TDEST_STREAMS = 64;
constexpr unsigned DESC_LEN_MAX = 1u << 20;
constexpr unsigned NP_WINDOW = 128;
constexpr int TUSER_GUARD_BIT = 11;

}  // namespace tb

#endif
