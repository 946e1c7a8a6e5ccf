// Transaction-level reference model

#ifndef GFR_REF_MODEL_H
#define GFR_REF_MODEL_H

#include <cstdint>
#include <deque>
#include <functional>
#include <limits>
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

// Malformed descriptor causes
enum DescCause : unsigned {
  DESC_OK = 0,
  DESC_LEN_ZERO = 1,
  DESC_LEN_LARGE = 2,
  DESC_ADDR_WRAP = 3,
  DESC_STREAM_RANGE = 4,
  DESC_FUNC_MISMATCH = 5,
  DESC_STREAM_DISABLED = 6,
  DESC_STREAM_RESET = 7,
  DESC_PI_LENGTH = 8
};

struct Descriptor {
  uint64_t addr = 0;
  uint32_t length = 0;
  unsigned stream = 0;
  unsigned func = 0;
  bool irq_on_done = false;
  uint8_t user = 0;

  // Protection-information check and its interval (4,096 data bytes, else 512)
  bool guard = false;
  bool guard_4k = false;
};

// What one issue of a read delivers, as injected by the completer
struct ReadOutcome {
  std::vector<std::pair<uint32_t, uint32_t>> poisoned;
  uint32_t err_off = 0;
  unsigned err = ERR_NONE;
};

constexpr uint32_t NO_MARK = std::numeric_limits<uint32_t>::max();

// A descriptor caught by a function reset: either its fate depends on when the write
// reached the engine, or it is certain to be discarded
enum Doom : unsigned { DOOM_NONE = 0, DOOM_UNSURE = 1, DOOM_SURE = 2 };

struct ReadEntry {
  uint64_t addr = 0;
  uint32_t length = 0;
  unsigned issues = 0;
  bool has_outcome = false;
  ReadOutcome outcome;

  // Bytes received in address order by the newest issue, and its planned outcome
  uint32_t delivered = 0;
  bool has_plan = false;
  ReadOutcome plan;

  // First byte seen abort-marked on the output
  uint32_t mark_from = NO_MARK;

  // Received offset from each cycle on, starting at zero with every issue
  std::vector<std::pair<uint64_t, uint32_t>> received_at;
};

struct DescEntry {
  uint64_t id = 0;
  Descriptor desc;
  uint32_t beats = 0;
  uint32_t next_beat = 0;
  uint64_t next_cut = 0;
  bool cut_done = false;
  bool flushed = false;
  bool aborted = false;
  unsigned doom = DOOM_NONE;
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

  // Error code of each valid byte, and the guard verdict
  std::vector<uint8_t> codes;
  bool guard = false;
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
  void set_func_enable(unsigned func, bool on);
  void set_stream_enable(unsigned stream, bool on);
  void set_stream_func(unsigned stream, unsigned func) { stream_func_[stream] = func; }
  void set_func_mrrs(unsigned func, unsigned bytes) { func_mrrs_[func] = bytes; }
  void set_mrrs_tolerant(bool on) { mrrs_tolerant_ = on; }
  unsigned func_mrrs(unsigned func) const { return func_mrrs_[func]; }
  unsigned stream_func(unsigned stream) const { return stream_func_[stream]; }
  bool stream_enabled(unsigned stream) const { return stream_enable_[stream]; }
  bool func_enabled(unsigned func) const { return func_enable_[func]; }

  unsigned validate(const Descriptor& desc) const;
  DescEntry& accept(const Descriptor& desc);

  // Function reset. reset_begin is called before the register write starts and
  // reset_written once it has been answered; reset_done after RESET_DONE has been seen
  // closes each stream's output prefix. Every queued descriptor of the function is doomed
  // and leaves only as a prefix of its beats, then one null beat if the prefix stopped
  // part way through a descriptor.
  size_t reset_begin(unsigned func);
  void reset_written(unsigned func);
  void reset_done(unsigned func);
  bool func_in_reset(unsigned func) const { return reset_phase_[func] != RESET_IDLE; }
  bool reset_window(unsigned func) const { return reset_phase_[func] == RESET_WRITING; }
  bool null_owed(unsigned stream) const { return null_owed_[stream]; }
  bool doomed_head(unsigned stream) const;
  bool take_null_beat(unsigned stream, std::string& why);

  // Stream abort. While a stream may abort, each read leaves as a prefix of correct bytes
  // (no longer than what it has received) followed by zero bytes marked abort, and bytes
  // never requested leave as zero bytes marked abort.
  void set_abort_allowed(unsigned stream, bool on) {
    abort_ok_[stream] = on;
    abort_from_[stream] = NO_CYCLE;
  }
  bool abort_allowed(unsigned stream) const { return abort_ok_[stream]; }
  bool abort_mode(unsigned stream) const { return abort_ok_[stream] && !null_owed_[stream]; }
  bool match_abort(unsigned stream, const Beat& seen, std::string& why, std::vector<uint8_t>* codes = nullptr);
  void deliver(ReadEntry& read, uint32_t offset, uint32_t bytes, bool ends_read, const ReadOutcome& plan);

  // Exact abort. Call it once the stream's reads can receive nothing more before the abort:
  // each read still expecting bytes ends with the abort code from its received offset, bytes
  // never requested leave as zero marked abort, and descriptors accepted from now on are
  // flushed until halt_cleared().
  void abort_stream(unsigned stream);
  void halt_cleared(unsigned stream) {
    halted_[stream] = false;
    abort_from_[stream] = NO_CYCLE;
  }

  // Earliest cycle at which the current issue of a read can expire, or NO_CYCLE when it
  // finished too early to expire. With it the first abort-marked byte of each read must
  // lie at an offset that the read had received at some cycle from the earliest abort of
  // its stream to the beat, a read that had all its data before then leaves unmarked, and
  // no read is marked on a stream none of whose reads could expire.
  static constexpr uint64_t NO_CYCLE = std::numeric_limits<uint64_t>::max();
  std::function<uint64_t(const ReadEntry&)> expiry_from;
  uint64_t now = 0;
  uint64_t abort_checks() const { return abort_checks_; }

  // Address and issue count of every read of the stream's descriptors in flight
  std::vector<std::pair<uint64_t, unsigned>> stream_reads(unsigned stream) const;

  // Mark a stream halted, or not, without ending its reads: descriptors accepted while it is
  // marked must leave flushed
  void set_halted(unsigned stream, bool on) { halted_[stream] = on; }
  bool halted(unsigned stream) const { return halted_[stream]; }

  // Match a request to its descriptor and check the cut; returns an empty string when legal
  std::string on_request(uint64_t addr, uint32_t length, unsigned func, RequestView& view);

  // A read already in the request skid is presented even after a stream abort or a function
  // reset has ended its descriptor, so a request inside such a descriptor is legal. Its
  // completions can only be late.
  bool skid_leftover(uint64_t addr, uint32_t length, unsigned func) const;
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
  enum ResetPhase : unsigned { RESET_IDLE = 0, RESET_WRITING = 1, RESET_RUNNING = 2 };

  const ReadEntry* read_at(const DescEntry& entry, uint64_t addr) const;
  ReadEntry* read_at(DescEntry& entry, uint64_t addr);
  void drop_doomed(unsigned stream);
  void remember_ended(const DescEntry& entry);
  uint64_t abort_from(unsigned stream);
  bool check_abort_offset(unsigned stream, const ReadEntry& read, uint32_t offset, std::string& why);

  unsigned data_bytes_;
  unsigned streams_;
  unsigned funcs_;
  bool mrrs_tolerant_ = false;
  std::vector<bool> func_enable_;
  std::vector<bool> stream_enable_;
  std::vector<unsigned> stream_func_;
  std::vector<unsigned> func_mrrs_;
  std::vector<unsigned> reset_phase_;
  std::vector<bool> null_owed_;
  std::vector<bool> abort_ok_;
  std::vector<bool> halted_;
  std::vector<uint64_t> abort_from_;
  uint64_t abort_checks_ = 0;
  std::vector<std::deque<std::unique_ptr<DescEntry>>> queues_;
  std::map<uint64_t, DescEntry*> by_addr_;

  // Descriptors that left under an abort or a reset, newest last
  struct Ended {
    uint64_t addr = 0;
    u128 end = 0;
    unsigned func = 0;
  };
  std::deque<Ended> ended_;
  uint64_t next_id_ = 0;
  uint64_t descs_done_ = 0;
  uint64_t beats_done_ = 0;
};

}  // namespace gfr_ref

#endif
