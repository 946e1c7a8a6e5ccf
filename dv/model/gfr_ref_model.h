// Transaction-level reference model

#ifndef GFR_REF_MODEL_H
#define GFR_REF_MODEL_H

#include <cstdint>
#include <deque>
#include <map>
#include <memory>
#include <string>
#include <utility>
#include <vector>

namespace gfr_ref {

typedef unsigned __int128 u128;

// TUSER error codes, larger wins
enum ErrCode : unsigned {
  ERR_NONE = 0,
  ERR_POISON = 1,
  ERR_UR = 2,
  ERR_CA = 3,
  ERR_ABORT = 4,
  ERR_RESET = 5
};

// Malformed descriptor causes, in checking order
enum DescCause : unsigned {
  DESC_OK = 0,
  DESC_LEN_ZERO = 1,
  DESC_LEN_LARGE = 2,
  DESC_ADDR_WRAP = 3,
  DESC_STREAM_RANGE = 4,
  DESC_FUNC_MISMATCH = 5,
  DESC_STREAM_DISABLED = 6,
  DESC_STREAM_RESET = 7
};

struct Descriptor {
  uint64_t addr = 0;
  uint32_t length = 0;
  unsigned stream = 0;
  unsigned func = 0;
  bool irq_on_done = false;
  uint8_t user = 0;
};

// What one issue of a read delivers, as injected by the completer
struct ReadOutcome {
  std::vector<std::pair<uint32_t, uint32_t>> poisoned;
  uint32_t err_off = 0;
  unsigned err = ERR_NONE;
};

struct ReadEntry {
  uint64_t addr = 0;
  uint32_t length = 0;
  unsigned issues = 0;
  bool has_outcome = false;
  ReadOutcome outcome;
};

struct DescEntry {
  uint64_t id = 0;
  Descriptor desc;
  uint32_t beats = 0;
  uint32_t next_beat = 0;
  uint64_t next_cut = 0;
  bool cut_done = false;
  bool flushed = false;
  std::map<uint64_t, ReadEntry> reads;

  u128 end() const { return static_cast<u128>(desc.addr) + desc.length; }
};

struct Beat {
  std::vector<uint8_t> data;
  std::vector<uint8_t> keep;
  bool last = false;
  unsigned dest = 0;
  unsigned err = ERR_NONE;
  unsigned user = 0;
};

// Request as seen on the read request port
struct RequestView {
  uint64_t addr = 0;
  uint32_t length = 0;
  unsigned func = 0;
  DescEntry* desc = nullptr;
  ReadEntry* read = nullptr;
  bool reissue = false;
  unsigned read_index = 0;
};

class RefModel {
 public:
  RefModel(unsigned data_bytes, unsigned streams, unsigned funcs);

  // Settings that decide validation and cutting
  void set_func_enable(unsigned func, bool on) { func_enable_[func] = on; }
  void set_stream_enable(unsigned stream, bool on) { stream_enable_[stream] = on; }
  void set_stream_func(unsigned stream, unsigned func) { stream_func_[stream] = func; }
  void set_stream_in_reset(unsigned stream, bool on) { stream_reset_[stream] = on; }
  void set_func_mrrs(unsigned func, unsigned bytes) { func_mrrs_[func] = bytes; }
  void set_mrrs_tolerant(bool on) { mrrs_tolerant_ = on; }
  unsigned func_mrrs(unsigned func) const { return func_mrrs_[func]; }
  unsigned stream_func(unsigned stream) const { return stream_func_[stream]; }
  bool stream_enabled(unsigned stream) const { return stream_enable_[stream]; }
  bool func_enabled(unsigned func) const { return func_enable_[func]; }

  unsigned validate(const Descriptor& desc) const;
  DescEntry& accept(const Descriptor& desc);

  // Match a request to its descriptor and check the cut; returns an empty string when legal
  std::string on_request(uint64_t addr, uint32_t length, unsigned func, RequestView& view);
  void record(ReadEntry& read, const ReadOutcome& outcome);

  // Output prediction, per stream in descriptor order
  bool stream_pending(unsigned stream) const { return !queues_[stream].empty(); }
  DescEntry* head(unsigned stream) {
    return queues_[stream].empty() ? nullptr : queues_[stream].front().get();
  }
  bool predict(unsigned stream, Beat& beat, std::string& why) const;
  void advance(unsigned stream);
  size_t outstanding() const;
  uint64_t descs_done() const { return descs_done_; }
  uint64_t beats_done() const { return beats_done_; }

  // Read covering a host address, if any live descriptor holds it
  DescEntry* find(uint64_t addr);

  // Hardware reset drops every descriptor in flight
  void clear();

 private:
  unsigned data_bytes_;
  unsigned streams_;
  unsigned funcs_;
  bool mrrs_tolerant_ = false;
  std::vector<bool> func_enable_;
  std::vector<bool> stream_enable_;
  std::vector<bool> stream_reset_;
  std::vector<unsigned> stream_func_;
  std::vector<unsigned> func_mrrs_;
  std::vector<std::deque<std::unique_ptr<DescEntry>>> queues_;
  std::map<uint64_t, DescEntry*> by_addr_;
  uint64_t next_id_ = 0;
  uint64_t descs_done_ = 0;
  uint64_t beats_done_ = 0;
};

}  // namespace gfr_ref

#endif
