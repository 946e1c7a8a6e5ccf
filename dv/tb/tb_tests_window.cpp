// Function reset drop window test

#include <algorithm>
#include <cstdio>
#include <string>
#include <vector>

#include "gfr_regs.h"
#include "tb_bits.h"
#include "tb_env.h"

namespace tb {

namespace {

// Request and completion header fields
constexpr int REQ_FUNC_LSB = 0;
constexpr int REQ_TAG_LSB = 97;
constexpr int HDR_TAG_LSB = 51;

// Cycles from a completion's header to its counter that every snapshot leaves clear
constexpr uint64_t COUNT_SETTLE = 100;

// Cycles after a snapshot starts before the next completion may come
constexpr uint64_t SNAPSHOT_CLEAR = 40;

constexpr uint64_t NONE = UINT64_MAX;

enum Base : unsigned { FROM_RESPONSE = 0, FROM_ACCEPT = 1 };

// One read of the function, whose held completions are sent at a chosen cycle
struct Shot {
  unsigned read = 0;
  Base base = FROM_RESPONSE;
  uint64_t offset = 0;
};

struct Issued {
  uint64_t addr = 0;
  unsigned tag = 0;
  uint32_t length = 0;
  uint64_t cycle = 0;
};

struct Header {
  uint64_t cycle = 0;
  unsigned tag = 0;
};

struct Snapshot {
  uint64_t start = 0;
  uint64_t end = 0;
  uint32_t accepted = 0;
  uint32_t late = 0;
};

class WindowTest {
 public:
  explicit WindowTest(Env& env) : env_(env), func_(1), tag_func_(1024, -1) {
    for (unsigned s = 0; s < CFG.streams; ++s) {
      if (env_.ref.stream_func(s) == func_) {
        own_.push_back(s);
      } else {
        others_.push_back(s);
      }
    }
  }

  bool run() {
    env_.completer.cfg.rcb = 64;
    env_.completer.cfg.delay_min = 200;
    env_.completer.cfg.delay_max = 600;
    env_.controller.initial_limit = 128;
    env_.controller.credit_at_forward = true;
    env_.controller.ready_prob = 1.0;
    env_.consumer.window.assign(TDEST_STREAMS, 128);
    if (!env_.reset_and_init() || !env_.configure(true)) return false;

    // Answer every register access at once, so the write's response comes with the first BVALID
    env_.regs.ready_prob = 1.0;
    if (!env_.set_mrrs(func_, GFR_MRRS_128)) return false;
    env_.reg_write(GFR_FN_SH_TAG_QUOTA(func_), TAG_QUOTA);
    if (!env_.commit_func(func_)) return false;
    if (env_.reg_read(GFR_FN_LIVE_TAG_QUOTA(func_)) != TAG_QUOTA) env_.error("tag quota of function %u not taken", func_);

    env_.completer.policy = [this](const Request& request, const gfr_ref::RequestView& view) {
      return plan(request, view);
    };
    env_.on_tick = [this] { tick(); };
    env_.on_observe = [this] { observe(); };
    env_.run(2000);

    if (!phase_write_window()) return false;
    if (!phase_after_window()) return false;
    if (!phase_presented()) return false;

    // Use the function normally again, then drain every stream
    holding_ = false;
    enable_own();
    for (unsigned s : own_) {
      for (unsigned i = 0; i < 2; ++i) {
        env_.queue_desc(env_.make_desc(s, static_cast<uint32_t>(env_.range(1, 6000)), static_cast<unsigned>(env_.range(0, 4095))));
      }
    }
    env_.run(3000);
    feeding_ = false;
    env_.note("%llu beats on the other functions' streams during the test",
              static_cast<unsigned long long>(other_beats()));
    if (!env_.drain(400000)) return false;
    if (!env_.check_counters(true)) return false;
    return env_.check_pools_idle();
  }

 private:
  static constexpr unsigned TAG_QUOTA = 7;

  // Completions at 0, 30 and 63 cycles from the write's response may be taken, those at 66, 100
  // and 200 must be late, and so must the last completion of a read whose first one was taken
  // before the write
  bool phase_write_window() {
    begin_phase("completions around the end of the write's window");
    special_ = true;
    env_.queue_desc(env_.make_desc(own_[0], 128, 0));
    if (!wait_reads(1)) return false;
    const Snapshot start = snapshot();
    for (unsigned i = 0; i < 10; ++i) queue_short(own_[(i + 1) % own_.size()]);
    if (!wait_reads(TAG_QUOTA)) return false;
    if (issued_[0].length != 128) env_.error("first read of function %u is %u bytes, expected 128", func_, issued_[0].length);

    // Take the first completion of the two-completion read before the write
    if (!env_.run_until([this] { return header_count(issued_[0].tag) >= 1; }, 5000, "first completion of the 128-byte read")) {
      return false;
    }
    env_.run(COUNT_SETTLE);
    const Snapshot before = snapshot();
    check_segment("before the write", start, before);

    shots_.clear();
    const uint64_t offsets[] = {0, 30, 63, 66, 100, 200};
    for (unsigned i = 0; i < 6; ++i) shots_.push_back(Shot{i + 1, FROM_RESPONSE, offsets[i]});
    shots_.push_back(Shot{0, FROM_RESPONSE, 400});
    if (!reset()) return false;
    const Snapshot first = snapshot_at(response_ + 320);
    check_segment("0 to 200 cycles after the response", before, first);
    const Snapshot second = snapshot_at(response_ + 550);
    check_segment("400 cycles after the response", first, second);
    return end_phase();
  }

  // Every completion comes after the window, from 66 cycles on, and must be late
  bool phase_after_window() {
    begin_phase("completions just after the write's window");
    for (unsigned i = 0; i < 5; ++i) queue_short(own_[i % own_.size()]);
    if (!wait_reads(5)) return false;
    env_.run(50);
    const Snapshot before = snapshot();
    shots_.clear();
    const uint64_t offsets[] = {66, 70, 100, 160, 400};
    for (unsigned i = 0; i < 5; ++i) shots_.push_back(Shot{i, FROM_RESPONSE, offsets[i]});
    if (!reset()) return false;
    const Snapshot first = snapshot_at(response_ + 280);
    check_segment("66 to 160 cycles after the response", before, first);
    const Snapshot second = snapshot_at(response_ + 550);
    check_segment("400 cycles after the response", first, second);
    return end_phase();
  }

  // A request of the function is held on the request port from before the write until 500
  // cycles after its response. Its acceptance opens no window, so every completion from 64
  // cycles after the response on must be late, its own included. The next read of the function
  // can wait in the skid behind it and follow it out, and its completions must be late too.
  bool phase_presented() {
    begin_phase("a request held on the port across the write");
    const unsigned before_held = 5;
    refuse_after_ = before_held;
    for (unsigned i = 0; i < 8; ++i) queue_short(own_[i % own_.size()]);
    if (!wait_reads(before_held)) return false;
    if (!env_.run_until([this] { return held_since_ != NONE; }, 5000, "a request of the function held on the port")) {
      return false;
    }
    env_.run(50);
    const Snapshot before = snapshot();
    shots_.clear();
    shots_.push_back(Shot{0, FROM_RESPONSE, 10});
    shots_.push_back(Shot{1, FROM_RESPONSE, 100});
    shots_.push_back(Shot{2, FROM_RESPONSE, 150});
    shots_.push_back(Shot{3, FROM_RESPONSE, 300});
    shots_.push_back(Shot{4, FROM_ACCEPT, 10});
    shots_.push_back(Shot{before_held, FROM_ACCEPT, 200});
    release_at_offset_ = HOLD_CYCLES;
    follower_base_ = FROM_ACCEPT;
    follower_offset_ = FOLLOWER_AFTER_ACCEPT;
    if (!reset()) return false;
    if (held_tag_ < 0) {
      env_.error("no request of function %u was presented at the write's response (cycle %llu)", func_,
                 static_cast<unsigned long long>(response_));
      return false;
    }
    const Snapshot first = snapshot_at(response_ + 260);
    check_segment("10 to 150 cycles after the response", before, first);
    const Snapshot second = snapshot_at(response_ + 410);
    check_segment("300 cycles after the response, with the request still held", first, second);
    if (!env_.run_until([this] { return accept_ != NONE; }, 2000, "acceptance of the held request")) return false;
    if (!follower_.empty()) {
      env_.note("%zu more read(s) of function %u left the skid after the held request", follower_.size(), func_);
    }
    if (accept_ - response_ < 300) {
      env_.error("held request accepted %llu cycles after the response, the test needs 300 or more",
                 static_cast<unsigned long long>(accept_ - response_));
    }
    env_.note("held request tag %d presented from cycle %llu, accepted at %llu, %llu cycles after the response", held_tag_,
              static_cast<unsigned long long>(held_since_), static_cast<unsigned long long>(accept_),
              static_cast<unsigned long long>(accept_ - response_));
    const Snapshot third = snapshot_at(accept_ + 130);
    check_segment("10 cycles after the held request's acceptance", second, third);
    const Snapshot fourth = snapshot_at(accept_ + 330);
    check_segment("200 cycles after the held request's acceptance", third, fourth);
    return end_phase();
  }

  void begin_phase(const char* what) {
    env_.note("phase: %s", what);
    issued_.clear();
    headers_.clear();
    shots_.clear();
    holding_ = true;
    special_ = false;
    write_start_ = NONE;
    response_ = NONE;
    accept_ = NONE;
    accept_aimed_ = false;
    armed_ = false;
    held_done_ = false;
    held_tag_ = -1;
    held_since_ = NONE;
    follower_.clear();
    followers_aimed_ = 0;
    follower_base_ = FROM_RESPONSE;
    follower_offset_ = FOLLOWER_AFTER_RESPONSE;
    skid_tags_.clear();
    refuse_after_ = 0;
    release_at_offset_ = NONE;
    own_beats_ = own_stream_beats();
    null_beats_ = env_.null_beats;
    others_at_start_ = other_beats();
  }

  // Write the reset, with the shots armed on the write's response
  bool reset() {
    armed_ = true;
    watching_ = true;
    write_start_ = env_.cycle;
    env_.reset_write(func_);
    armed_ = false;
    if (response_ == NONE) {
      env_.error("write response of the reset of function %u not seen on BVALID", func_);
      return false;
    }
    if (response_ != env_.reset_answer_cycle(func_)) {
      env_.error("write response seen at cycle %llu, the register driver took it at %llu",
                 static_cast<unsigned long long>(response_),
                 static_cast<unsigned long long>(env_.reset_answer_cycle(func_)));
    }
    env_.note("reset of function %u written at cycle %llu, answered at %llu, %zu reads outstanding", func_,
              static_cast<unsigned long long>(env_.reset_write_cycle(func_)), static_cast<unsigned long long>(response_),
              issued_.size());
    return !env_.error_limit();
  }

  bool end_phase() {
    if (!env_.run_until([this] { return all_shots_sent(); }, 5000, "every planned completion sent")) return false;
    if (!env_.wait_reset_done(func_)) return false;
    env_.run(200);
    watching_ = false;
    if (own_stream_beats() != own_beats_ || env_.null_beats != null_beats_) {
      env_.error("streams of function %u sent %llu beats and %llu null beats during the phase, expected none", func_,
                 static_cast<unsigned long long>(own_stream_beats() - own_beats_),
                 static_cast<unsigned long long>(env_.null_beats - null_beats_));
    }
    if (other_beats() == others_at_start_) env_.error("the other functions sent nothing during the phase");
    enable_own();
    return !env_.error_limit();
  }

  void enable_own() {
    env_.enable_func(func_, true);
    for (unsigned s : own_) env_.enable_stream(s, true);
  }

  void queue_short(unsigned stream) { env_.queue_desc(env_.make_desc(stream, 64, 0x40)); }

  bool wait_reads(size_t count) {
    return env_.run_until([this, count] { return issued_.size() >= count; }, 20000, "reads of the function issued");
  }

  // Hold every completion of the function until a shot sends it. The first read of the first
  // phase sends its first completion at once.
  FaultPlan plan(const Request& request, const gfr_ref::RequestView&) {
    tag_func_[request.tag & 0x3FF] = static_cast<int>(request.func);
    FaultPlan result;
    if (request.func != func_ || !holding_) return result;
    const bool held = held_tag_ >= 0 && request.tag == static_cast<unsigned>(held_tag_);
    if (held) accept_ = env_.cycle;
    if (!held && response_ != NONE && env_.cycle > response_) follower_.push_back(static_cast<unsigned>(issued_.size()));
    Issued read;
    read.addr = request.addr;
    read.tag = request.tag;
    read.length = request.length;
    read.cycle = env_.cycle;
    issued_.push_back(read);
    if (special_ && issued_.size() == 1) {
      result.hold_from = 1;
      result.delay = 300;
    } else {
      result.hold_from = 0;
    }
    if (refuse_after_ > 0 && issued_.size() == refuse_after_) env_.controller.refuse_func = static_cast<int>(func_);
    return result;
  }

  void tick() {
    if (feeding_) {
      for (unsigned s : others_) {
        if (env_.producer.pending[s].size() < 2) {
          env_.queue_desc(env_.make_desc(s, static_cast<uint32_t>(env_.range(256, 4096)), static_cast<unsigned>(env_.range(0, 3)) * 0x40));
        }
      }
    }

    // The register driver takes BVALID at once, so the response is in this cycle
    if (armed_ && response_ == NONE && env_.top->s_axil_bvalid) {
      response_ = env_.cycle;
      for (const Shot& shot : shots_) {
        if (shot.base == FROM_RESPONSE) aim(shot, response_ + shot.offset);
      }
    }

    // Let the held request go
    if (release_at_offset_ != NONE && response_ != NONE && env_.cycle == response_ + release_at_offset_) {
      env_.controller.refuse_func = -1;
      release_at_offset_ = NONE;
    }
  }

  void aim(const Shot& shot, uint64_t when) {
    if (shot.read >= issued_.size()) {
      env_.error("shot at read %u of function %u, which has %zu reads", shot.read, func_, issued_.size());
      return;
    }
    if (!env_.completer.retime(issued_[shot.read].addr, 1, when, true)) {
      env_.error("completions of read 0x%llx not held", static_cast<unsigned long long>(issued_[shot.read].addr));
    }
  }

  void observe() {
    Vgfr_top& top = *env_.top;

    // Completion headers of the function
    if (top.cpl_valid && top.cpl_ready) {
      if (!in_packet_) {
        const unsigned tag = static_cast<unsigned>(get_bits(top.cpl_hdr, HDR_TAG_LSB, 10));
        if (tag_func_[tag] == static_cast<int>(func_)) headers_.push_back(Header{env_.cycle, tag});
      }
      in_packet_ = !top.cpl_last;
    }

    // Aim the shots that count from the held request's acceptance, now that its read is known
    if (accept_ != NONE && !accept_aimed_) {
      accept_aimed_ = true;
      for (const Shot& shot : shots_) {
        if (shot.base == FROM_ACCEPT) aim(shot, accept_ + shot.offset);
      }
    }

    // Send the completions of a read that left the skid after the response, clear of the snapshots
    while (followers_aimed_ < follower_.size()) {
      const uint64_t base = follower_base_ == FROM_ACCEPT ? accept_ : response_;
      if (base == NONE) break;
      const Shot shot{follower_[followers_aimed_++], follower_base_, follower_offset_};
      shots_.push_back(shot);
      aim(shot, std::max(base + shot.offset, env_.cycle + 1));
    }

    // Requests of the function on the port
    if (!top.rd_req_valid || get_bits(top.rd_req, REQ_FUNC_LSB, 4) != func_) return;
    const unsigned tag = static_cast<unsigned>(get_bits(top.rd_req, REQ_TAG_LSB, 10));
    if (!top.rd_req_ready && held_since_ == NONE && env_.controller.refuse_func >= 0) held_since_ = env_.cycle;
    if (!watching_ || response_ == NONE || env_.cycle < response_) return;
    if (env_.cycle == response_) {
      held_tag_ = static_cast<int>(tag);
    } else if (held_tag_ >= 0 && tag == static_cast<unsigned>(held_tag_)) {
      if (held_done_) {
        env_.error("request tag %u of function %u presented again %llu cycles after the reset write's response", tag,
                   func_, static_cast<unsigned long long>(env_.cycle - response_));
      }
    } else {
      // Allow the reads that waited in the skid behind the one on the port
      if (std::find(skid_tags_.begin(), skid_tags_.end(), tag) == skid_tags_.end()) skid_tags_.push_back(tag);
      if (skid_tags_.size() + (held_tag_ >= 0 ? 1 : 0) > REQ_SKID_DEPTH) {
        env_.error("request tag %u of function %u presented %llu cycles after the reset write's response, beyond the "
                   "%u reads the skid can hold", tag, func_, static_cast<unsigned long long>(env_.cycle - response_),
                   REQ_SKID_DEPTH);
      }
    }
    if (held_tag_ >= 0 && tag == static_cast<unsigned>(held_tag_) && top.rd_req_ready) held_done_ = true;
  }

  Snapshot snapshot() {
    Snapshot snap;
    snap.start = env_.cycle;
    snap.accepted = env_.counter(func_, GFR_EVT_CPL_ACCEPTED);
    snap.late = env_.counter(func_, GFR_EVT_CPL_LATE);
    snap.end = env_.cycle;
    return snap;
  }

  Snapshot snapshot_at(uint64_t when) {
    if (env_.cycle < when) env_.run(when - env_.cycle);
    return snapshot();
  }

  // What the specification allows for a completion whose header came in a given cycle
  enum Verdict : unsigned { TAKEN = 0, EITHER = 1, LATE = 2 };

  Verdict verdict(uint64_t cycle) const {
    if (write_start_ == NONE || cycle < write_start_) return TAKEN;
    if (response_ == NONE || cycle <= response_ + RESET_DROP_CYCLES) return EITHER;
    return LATE;
  }

  std::string describe(uint64_t cycle) const {
    char text[80];
    if (response_ == NONE || cycle < response_) {
      std::snprintf(text, sizeof text, "before the response");
    } else if (accept_ != NONE && cycle >= accept_) {
      std::snprintf(text, sizeof text, "response +%llu, acceptance +%llu", static_cast<unsigned long long>(cycle - response_),
                    static_cast<unsigned long long>(cycle - accept_));
    } else {
      std::snprintf(text, sizeof text, "response +%llu", static_cast<unsigned long long>(cycle - response_));
    }
    return text;
  }

  // Compare the counter steps between two snapshots with the completions in between
  void check_segment(const char* what, const Snapshot& from, const Snapshot& to) {
    unsigned count[3] = {};
    std::string list;
    for (const Header& header : headers_) {
      if (header.cycle + COUNT_SETTLE > to.start && header.cycle <= to.end + SNAPSHOT_CLEAR) {
        env_.error("%s: completion tag %u at cycle %llu too close to the counter snapshot at cycle %llu", what, header.tag,
                   static_cast<unsigned long long>(header.cycle), static_cast<unsigned long long>(to.start));
      }
      if (header.cycle <= from.end || header.cycle > to.start) continue;
      const Verdict v = verdict(header.cycle);
      count[v]++;
      static const char* const names[] = {"taken", "either", "late"};
      char item[120];
      std::snprintf(item, sizeof item, "%stag %u at %s (%s)", list.empty() ? "" : ", ", header.tag,
                    describe(header.cycle).c_str(), names[v]);
      list += item;
    }
    const unsigned total = count[TAKEN] + count[EITHER] + count[LATE];
    const uint32_t accepted = to.accepted - from.accepted;
    const uint32_t late = to.late - from.late;
    env_.note("%s: %u completions [%s], CPL_ACCEPTED +%u, CPL_LATE +%u", what, total, list.c_str(), accepted, late);
    if (total == 0) env_.error("%s: no completion of function %u came", what, func_);
    if (accepted < count[TAKEN] || accepted > count[TAKEN] + count[EITHER] || late < count[LATE] ||
        late > count[LATE] + count[EITHER] || accepted + late != total) {
      env_.error("%s: function %u counts %u accepted and %u late, expected %u to %u accepted and %u to %u late, %u in all",
                 what, func_, accepted, late, count[TAKEN], count[TAKEN] + count[EITHER], count[LATE],
                 count[LATE] + count[EITHER], total);
    }
  }

  size_t header_count(unsigned tag) const {
    size_t count = 0;
    for (const Header& header : headers_) count += header.tag == tag ? 1 : 0;
    return count;
  }

  bool all_shots_sent() const {
    for (const Shot& shot : shots_) {
      if (shot.read >= issued_.size()) return false;
      const Issued& read = issued_[shot.read];
      const size_t expected = (read.length + 63) / 64;
      if (header_count(read.tag) < expected) return false;
    }
    return true;
  }

  uint64_t own_stream_beats() const {
    uint64_t total = 0;
    for (unsigned s : own_) total += env_.stream_beats[s];
    return total;
  }

  uint64_t other_beats() const {
    uint64_t total = 0;
    for (unsigned s : others_) total += env_.stream_beats[s];
    return total;
  }

  // Cycles after the response at which the held request is let go
  static constexpr uint64_t HOLD_CYCLES = 500;

  // Where a read that left the skid after the response sends its completions: between the
  // snapshots 320 (or 280) and 550 cycles after the response, or between those 130 and 330 cycles
  // after the held request's acceptance
  static constexpr uint64_t FOLLOWER_AFTER_RESPONSE = 420;
  static constexpr uint64_t FOLLOWER_AFTER_ACCEPT = 210;

  Env& env_;
  unsigned func_;
  std::vector<unsigned> own_;
  std::vector<unsigned> others_;
  std::vector<int> tag_func_;
  std::vector<Issued> issued_;
  std::vector<Header> headers_;
  std::vector<Shot> shots_;
  bool feeding_ = true;
  bool holding_ = true;
  bool special_ = false;
  bool armed_ = false;
  bool watching_ = false;
  bool in_packet_ = false;
  bool held_done_ = false;
  int held_tag_ = -1;
  uint64_t held_since_ = NONE;
  std::vector<unsigned> follower_;
  size_t followers_aimed_ = 0;
  Base follower_base_ = FROM_RESPONSE;
  uint64_t follower_offset_ = FOLLOWER_AFTER_RESPONSE;
  std::vector<unsigned> skid_tags_;
  uint64_t write_start_ = NONE;
  uint64_t response_ = NONE;
  uint64_t accept_ = NONE;
  bool accept_aimed_ = false;
  uint64_t release_at_offset_ = NONE;
  size_t refuse_after_ = 0;
  uint64_t own_beats_ = 0;
  uint64_t null_beats_ = 0;
  uint64_t others_at_start_ = 0;
};

}  // namespace

bool test_reset_window(Env& env) {
  WindowTest test(env);
  return test.run();
}

}  // namespace tb
