// Testbench environment around gfr_top

#ifndef TB_ENV_H
#define TB_ENV_H

#include <cstdint>
#include <deque>
#include <functional>
#include <map>
#include <memory>
#include <random>
#include <string>
#include <utility>
#include <vector>

#include "Vgfr_top.h"
#include "gfr_guard_model.h"
#include "gfr_ref_model.h"
#include "tb_cfg.h"
#include "tb_expiry.h"
#include "tb_ledger.h"

class VerilatedContext;
class VerilatedVcdC;

namespace tb {

class Env;

// Completion status on the wire
constexpr unsigned STATUS_SC = 0;
constexpr unsigned STATUS_UR = 1;
constexpr unsigned STATUS_CRS = 2;
constexpr unsigned STATUS_CA = 4;

// Cycles after a function reset write is answered within which its completions may still be
// accepted
constexpr uint64_t RESET_DROP_CYCLES = 64;

// Entries of the read request skid, whose reads are issued before they reach the port
constexpr unsigned REQ_SKID_DEPTH = 2;

// Kinds of discarded completions the completer can add
enum BogusKind : unsigned {
  BOGUS_NONE = 0,
  BOGUS_WRONG_REQ,
  BOGUS_BYTE_COUNT,
  BOGUS_LOWER_ADDR,
  BOGUS_LENGTH,
  BOGUS_BOUNDARY,
  BOGUS_OUT_OF_ORDER,
  BOGUS_UNEXPECTED,
  BOGUS_ZERO_LENGTH,
  BOGUS_KINDS
};

struct Request {
  unsigned tag = 0;
  uint64_t addr = 0;
  uint32_t length = 0;
  unsigned req_id = 0;
  unsigned func = 0;
  uint64_t cycle = 0;

  // First cycle of the port's busy run that ended with this request
  uint64_t busy_from = 0;
};

// What the completer does with one request
struct FaultPlan {
  bool drop = false;
  int delay = -1;
  int poison_piece = -1;
  int err_piece = -1;
  unsigned err_status = STATUS_UR;
  bool final_first = false;
  bool late = false;
  bool burst = false;
  unsigned bogus = BOGUS_NONE;
  int bogus_piece = 0;

  // Pieces from this one on are held like late ones until the test retimes them
  int hold_from = -1;

  // Completion boundary and largest payload of this read, or the completer's own when zero
  unsigned rcb = 0;
  unsigned max_payload = 0;
  // Also cut the read's completions at this address (0 for none), a 64-byte boundary inside it
  uint64_t cut_at = 0;
};

struct CompleterCfg {
  unsigned rcb = 64;
  unsigned max_payload = 0;
  unsigned delay_min = 300;
  unsigned delay_max = 900;
  double rate = 1.0;
  double gap_prob = 0.0;
  bool in_order = false;

  // Order of the ready flows. With runs, the flow served last goes on while it has completions
  // ready. With rotation, the flows take turns in issue order, among the oldest ready ones only.
  bool runs = false;
  unsigned rotation = 0;

  // Longest wait from a request to the header of any of its completions, in cycles, or 0 for
  // none. A test that keeps it under the quarantine time meets the engine's rule on
  // GFR_QUAR_TIME_US, so a tag never leaves quarantine by its deadline with completions to come.
  uint64_t delay_limit = 0;
};

struct Packet {
  unsigned tag = 0;
  unsigned req_id = 0;
  unsigned status = STATUS_SC;
  bool poisoned = false;
  uint32_t byte_count = 0;
  uint64_t addr = 0;
  uint32_t bytes = 0;
  uint32_t length_dw = 0;
  unsigned lower_addr = 0;
  unsigned bogus = BOGUS_NONE;
  bool final_piece = false;
  bool late = false;
  uint64_t serial = 0;
};

// Completion header as driven on cpl_hdr
uint64_t completion_header(const Packet& packet);

struct Flow {
  uint64_t serial = 0;
  unsigned tag = 0;
  uint64_t ready = 0;
  bool burst = false;
  bool credit_returned = false;
  bool finished = false;
  bool records = false;
  uint64_t read_addr = 0;
  unsigned issue = 0;
  uint64_t issue_cycle = 0;

  // Bytes the request asked for, and those its completions have carried so far
  uint32_t length = 0;
  uint32_t sent_bytes = 0;
  gfr_ref::ReadOutcome outcome;
  std::deque<Packet> packets;

  // Function the read was issued for
  unsigned func = 0;

  // A well-formed copy of this flow raced a reset or an abort and may have been counted late,
  // taking bytes off the tag's count, so the tag may be free before the flow's last completion
  bool may_free = false;

  // The quarantined tag's count has reached zero, so the engine may give the tag to a new read
  bool freed = false;

  // Retimed by the test to an exact cycle, so it goes ahead of every other flow, and judged
  // when it is sent rather than held as late
  bool prompt = false;

  // Reported for waiting past the completer's delay limit
  bool overdue = false;
};

struct CompleterStats {
  uint64_t requests = 0;
  uint64_t reissues = 0;
  uint64_t sent = 0;
  uint64_t good = 0;
  uint64_t poisoned = 0;
  uint64_t ur = 0;
  uint64_t ca = 0;
  uint64_t late = 0;
  uint64_t bogus[BOGUS_KINDS] = {};
  uint64_t drops = 0;

  // Completions that the engine may either take or discard as late, depending on when a
  // function reset or a stream abort reached it
  uint64_t maybe = 0;

  // Discarded copies that count as their kind or as late, depending on whether a function reset
  // or a stream abort had quarantined their tag
  uint64_t bogus_maybe[BOGUS_KINDS] = {};

  // Completions that may find their tag freed early by a late copy ahead of them, and count as
  // unexpected instead of late or taken
  uint64_t maybe_free = 0;

  // Completions not sent because the engine gave their tag to a new read first
  uint64_t orphans = 0;

  // Reads taken from the skid after an abort or a reset had ended their descriptor
  uint64_t leftovers = 0;
};

// PCIe controller: request port and non-posted credit limit
class Controller {
 public:
  unsigned initial_limit = 32;
  double ready_prob = 0.8;
  bool credit_at_forward = false;
  unsigned forward_delay = 40;

  // Keep the NP credit limit where it is; credits due meanwhile are given when released
  bool hold_limit = false;

  // Hold ready low while a request of this function is presented (-1 for none)
  int refuse_func = -1;

  void reset();
  void drive(Env& env);
  void observe(Env& env);
  void give_back(uint64_t when) { returns_.push_back(when); }

  // Advance the limit now by credits of the controller's own, even while it is held
  void give_now(unsigned credits) { limit_ = static_cast<uint8_t>(limit_ + credits); }
  unsigned limit() const { return limit_; }
  unsigned window() const { return static_cast<uint8_t>(limit_ - consumed_); }
  unsigned outstanding() const { return outstanding_; }

 private:
  uint8_t limit_ = 0;
  uint8_t consumed_ = 0;

  // Limit driven one and two cycles ago, and whether the port held a request in the last cycle
  uint8_t limit_last_ = 0;
  uint8_t limit_before_last_ = 0;
  bool presented_ = false;
  unsigned outstanding_ = 0;
  bool ready_ = false;
  bool busy_ = false;
  uint64_t busy_from_ = 0;
  std::deque<uint64_t> returns_;
};

// Completer and switch
class Completer {
 public:
  CompleterCfg cfg;
  CompleterStats stats;
  std::function<FaultPlan(const Request&, const gfr_ref::RequestView&)> policy;

  // Reads whose completions wait, while it returns true, even when they are ready
  std::function<bool(uint64_t read_addr)> defer;
  uint64_t last_finish = 0;
  uint64_t last_finish_serial = 0;
  std::map<uint64_t, uint64_t> issued_at;
  std::map<uint64_t, uint64_t> finished_at;

  // Last discarded completion the completer sent
  Packet last_bogus;

  void reset();
  void accept(Env& env, const Request& request);
  void inject_unexpected(Env& env, unsigned tag, uint64_t when);
  void watch_stream(Env& env, unsigned stream);
  bool retime(uint64_t read_addr, unsigned issue, uint64_t ready, bool prompt = false);

  // Send one held completion of a read in a flow of its own from cycle ready. With change, a
  // changed copy is sent and the held completion stays where it is.
  bool send_held(uint64_t read_addr, unsigned issue, size_t index, uint64_t ready,
                 const std::function<void(Packet&)>& change = nullptr);
  void drive(Env& env);
  void observe(Env& env);
  size_t pending() const;

  // Completion beats of the flows that are ready to send
  size_t ready_beats(uint64_t now) const;
  bool idle() const { return pending() == 0 && !active_; }
  std::string describe() const;

 private:
  void finish_flow(Env& env, Flow& flow);
  void start_packet(Env& env);
  unsigned drop_orphans(Env& env, unsigned tag);
  void count_copy(Env& env, uint32_t credit);
  uint32_t late_credit(const Env& env, const Packet& packet, const Flow& flow) const;
  bool take_quarantined(uint32_t credit);
  bool quarantined_flow(Env& env, const Flow& flow) const;
  bool may_be_ended(Env& env, const gfr_ref::DescEntry& desc) const;
  uint64_t issue_expiry(Env& env, uint64_t read_addr, unsigned issue) const;
  bool may_have_expired(Env& env, const Flow& flow) const;
  void classify(Env& env, bool freed, bool quarantined, bool maybe);
  int64_t expected_bytes(const Flow& flow) const;

  std::vector<std::unique_ptr<Flow>> flows_;
  std::vector<unsigned> tag_pending_;

  // Issues of each stream since it may abort
  std::vector<std::vector<std::pair<uint64_t, unsigned>>> issued_on_;

  // Bytes a quarantined tag still expects, or -1 before its first late completion
  std::vector<int64_t> quar_left_;
  uint64_t next_serial_ = 1;
  double tokens_ = 0.0;
  bool active_ = false;
  Packet packet_;
  unsigned beat_ = 0;
  unsigned beats_ = 0;
  uint64_t start_cycle_ = 0;
  bool valid_ = false;
  Flow* active_flow_ = nullptr;
  uint64_t last_serial_ = 0;
};

// Credit consumer on the output stream
class Consumer {
 public:
  std::vector<unsigned> window;
  double ready_prob = 1.0;
  double return_prob = 1.0;
  unsigned max_chunk = 255;
  bool stall = false;

  // Streams whose credits are held back; give() still returns credits on them
  std::vector<bool> hold;

  // Called in every cycle in reset or before initialization has ended; a return it makes is
  // driven on the port and counted only if cpl_ready is already high in that cycle
  std::function<bool(unsigned& stream, unsigned& count)> early;

  void reset();
  void give(unsigned stream, unsigned count) { gifts_.push_back(std::make_pair(stream, count)); }
  void drive(Env& env);
  void on_beat(Env& env, unsigned stream);
  int64_t available(unsigned stream) const { return granted_[stream] - received_[stream]; }
  uint64_t received(unsigned stream) const { return received_[stream]; }

 private:
  std::vector<int64_t> granted_;
  std::vector<int64_t> received_;
  std::vector<uint64_t> owed_;
  std::deque<std::pair<unsigned, unsigned>> gifts_;
  unsigned next_ = 0;
  bool ready_ = true;
};

// Descriptor producer counting queue slots per stream
class Producer {
 public:
  double valid_prob = 1.0;
  std::vector<std::deque<gfr_ref::Descriptor>> pending;
  std::deque<gfr_ref::Descriptor> loose;

  void reset();
  void drive(Env& env);
  void observe(Env& env);
  bool idle() const;
  size_t queued() const;
  unsigned slots(unsigned stream) const { return slots_[stream]; }
  bool holding(unsigned stream) const { return holding_ && current_.stream == stream; }
  uint64_t accepted = 0;
  uint64_t returned = 0;

 private:
  std::vector<int> slots_;
  bool holding_ = false;
  bool holding_loose_ = false;
  gfr_ref::Descriptor current_;
  unsigned next_ = 0;
  std::map<unsigned, unsigned> loose_returns_;
};

// AXI4-Lite master
class RegDriver {
 public:
  struct Op {
    bool write = false;
    uint32_t addr = 0;
    uint32_t data = 0;
    unsigned resp = 0;
    bool done = false;
    bool addr_done = false;
    bool data_done = false;
    uint64_t accept_cycle = 0;
    uint64_t done_cycle = 0;
  };
  double ready_prob = 0.7;

  void reset();
  std::shared_ptr<Op> start(bool write, uint32_t addr, uint32_t data);
  void drive(Env& env);
  void observe(Env& env);
  bool idle() const { return ops_.empty(); }

 private:
  std::deque<std::shared_ptr<Op>> ops_;
  bool bready_ = false;
  bool rready_ = false;
};

// Expected statistics, counted by the testbench
struct Expect {
  uint64_t desc_accepted = 0;
  uint64_t desc_malformed = 0;
  uint64_t desc_done = 0;

  // Outcomes that depend on the cycle in which a reset or an abort took effect
  uint64_t desc_unsure = 0;
  uint64_t reads_unsure = 0;
  uint64_t null_beats = 0;
  uint64_t resets = 0;
  bool abort_used = false;
};

// Checked descriptors mixed into make_desc, and the guard registers at the end of a test
struct GuardMix {
  double share = 0.0;
  double damage = 0.0;
  double escape = 0.0;
};

// Model failures at the last capture arm, and per function at the last clear of its GUARD bit
struct GuardMarks {
  size_t capture = 0;
  std::vector<uint64_t> status;
};

void guard_shape(Env& env, gfr_ref::Descriptor& desc, uint32_t& length);
void guard_write(Env& env, const gfr_ref::Descriptor& desc);
bool check_guard_registers(Env& env);

class Env {
 public:
  Env(int argc, char** argv, const std::string& name);
  ~Env();

  // Clocking
  void tick();
  void run(uint64_t cycles);
  bool run_until(const std::function<bool()>& done, uint64_t limit, const char* what);
  void hold_reset(unsigned cycles);
  void release_reset() { rst_n_ = true; }
  bool reset_and_init(unsigned cycles = 20);
  bool wait_init();

  // Registers
  uint32_t reg_read(uint32_t addr, unsigned* resp = nullptr);
  void reg_write(uint32_t addr, uint32_t data, unsigned* resp = nullptr);

  // Write with byte strobes other than all four
  void reg_write_strobe(uint32_t addr, uint32_t data, unsigned strobe, unsigned* resp = nullptr);
  bool configure(bool enable_all = true);
  void enable_stream(unsigned stream, bool on);
  void enable_func(unsigned func, bool on);
  bool commit_func(unsigned func);
  bool set_mrrs(unsigned func, unsigned code);
  uint32_t counter(unsigned bank, unsigned event) ;

  // Traffic
  uint64_t alloc_addr(uint32_t length, unsigned offset);
  void queue_desc(const gfr_ref::Descriptor& desc) { producer.pending[desc.stream].push_back(desc); }
  void queue_loose(const gfr_ref::Descriptor& desc) { producer.loose.push_back(desc); }
  gfr_ref::Descriptor make_desc(unsigned stream, uint32_t length, unsigned offset);
  bool drain(uint64_t limit);
  bool idle() const;

  // Checks
  void error(const char* fmt, ...) __attribute__((format(printf, 2, 3)));
  void note(const char* fmt, ...) __attribute__((format(printf, 2, 3)));
  bool ok() const { return errors_ == 0; }
  bool error_limit() const;
  unsigned errors() const { return errors_; }
  bool check_counters(bool exact_reads = true);
  bool expect_counter(unsigned bank, unsigned event, uint64_t expected, const char* what);
  bool expect_counter_range(unsigned bank, unsigned event, uint64_t low, uint64_t high, const char* what);
  ClassCounts class_counters(unsigned bank);
  bool check_classes();
  bool check_pools_idle();
  int finish();

  // Function reset. function_reset() is reset_write() followed by wait_reset_done(). The
  // write dooms every queued descriptor of the function's streams, and from its answer on a
  // read request of the function is an error unless it is one of the first REQ_SKID_DEPTH
  // requests taken from then on, which may have waited in the skid. The wait polls
  // FN_STATUS until the reset is no longer busy, checks the registers that a finished
  // reset must show, then closes each stream's output: a stream stopped part way through a
  // descriptor owes one null beat, and every other beat of its old descriptors is an error.
  // The function and its streams stay disabled until the test enables them. The wait
  // returns false only if the reset never ended or the run has stopped on errors.
  // The reset write can carry other FN_CTRL bits in extra.
  bool function_reset(unsigned func, uint64_t limit = 20000);
  void reset_write(unsigned func, uint32_t extra = 0);
  bool wait_reset_done(unsigned func, uint64_t limit = 20000);
  uint64_t reset_write_cycle(unsigned func) const { return reset_write_cycle_[func]; }
  uint64_t reset_done_cycle(unsigned func) const { return reset_done_cycle_[func]; }
  uint64_t reset_answer_cycle(unsigned func) const { return reset_answer_cycle_[func]; }

  // Cycle in which the latest reset write of the function was taken, or 0 while it waits
  uint64_t reset_taken_cycle(unsigned func) const {
    return reset_op_[func] ? reset_op_[func]->accept_cycle : 0;
  }

  // Stream abort. From allow_abort() on, the stream's output is checked by the prefix rule
  // of the reference model and completions of its reads may be counted late. Call it with
  // false only once the halt has been cleared and the old descriptors have left.
  void allow_abort(unsigned stream, bool on = true);

  // Poll a register until a condition holds; returns false (with an error) at the limit
  bool poll_reg(uint32_t addr, const std::function<bool(uint32_t)>& until, uint64_t limit, const char* what,
                uint32_t* last = nullptr);

  // Hooks for the models
  void progress() { last_progress_ = cycle; }
  void on_request(const Request& request);
  void on_descriptor(const gfr_ref::Descriptor& desc);

  Vgfr_top* top = nullptr;
  std::string name;
  uint64_t cycle = 0;
  uint64_t seed = 1;
  std::mt19937_64 rng;
  uint64_t watchdog = 20000;
  bool in_reset() const { return !rst_n_; }
  bool init_seen = false;

  // Cycle in which cpl_ready was first seen high after the last reset
  uint64_t init_cycle = 0;

  gfr_ref::RefModel ref;
  gfr_ref::GuardModel guard;
  GuardMix guard_mix;
  GuardMarks guard_marks;
  Controller controller;
  Completer completer;
  Consumer consumer;
  Producer producer;
  RegDriver regs;
  Expect expect;
  ExpiryCheck expiry;
  CplLedger ledger;

  std::vector<unsigned> req_id;
  uint64_t beats_out = 0;
  uint64_t full_beats_out = 0;
  std::vector<uint64_t> first_beat_cycle;
  std::vector<uint64_t> last_beat_cycle;
  uint64_t null_beats = 0;
  std::vector<uint64_t> stream_beats;
  bool allow_reissue = true;
  bool check_init_ports = false;
  bool no_status_faults = false;
  std::function<void()> on_tick;

  // Called in every cycle out of reset once the models have seen the ports
  std::function<void()> on_observe;

  double uniform() { return std::uniform_real_distribution<double>(0.0, 1.0)(rng); }
  uint64_t range(uint64_t low, uint64_t high) {
    return std::uniform_int_distribution<uint64_t>(low, high)(rng);
  }

 private:
  void observe_output();
  void report_faults();
  void check_quiet_in_reset();
  void dump_state();

  std::unique_ptr<VerilatedContext> context_;
  VerilatedVcdC* trace_ = nullptr;
  FILE* port_log_ = nullptr;
  bool rst_n_ = false;
  unsigned errors_ = 0;
  uint64_t last_progress_ = 0;
  uint64_t next_addr_ = 0;
  bool cpl_ready_seen_ = false;
  bool early_ready_reported_ = false;
  uint64_t reset_release_ = 0;
  unsigned reset_cycles_ = 0;
  bool out_hold_ = false;
  unsigned write_strobe_ = 0xF;
  std::vector<uint32_t> out_hold_data_;
  bool req_hold_ = false;
  uint64_t req_hold_addr_ = 0;
  unsigned req_hold_tag_ = 0;
  uint64_t report_every_ = 100000;
  uint64_t next_report_ = 100000;

  // Read request fence of a function in reset
  enum Fence : unsigned { FENCE_OPEN = 0, FENCE_WINDOW = 1, FENCE_CLOSED = 2 };
  std::vector<unsigned> fence_;
  // Requests taken from the port up to the reset write's answer
  std::vector<uint64_t> fence_base_;
  std::vector<uint64_t> reset_write_cycle_;
  std::vector<uint64_t> reset_done_cycle_;
  std::vector<uint64_t> reset_answer_cycle_;
  std::vector<std::shared_ptr<RegDriver::Op>> reset_op_;
  // Last cycle in which a completion of a function in reset may still be accepted
  std::vector<uint64_t> reset_grace_end_;

  friend class Controller;
  friend class Completer;
  friend class Consumer;
  friend class Producer;
  friend class RegDriver;
};

// Test entry points
typedef bool (*TestFn)(Env& env);
TestFn find_test(const std::string& name);

}  // namespace tb

#endif
