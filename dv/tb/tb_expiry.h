// Read expiry check

#ifndef TB_EXPIRY_H
#define TB_EXPIRY_H

#include <cstdint>
#include <map>
#include <memory>
#include <utility>
#include <vector>

namespace gfr_ref {
struct RequestView;
}

namespace tb {

class Env;
struct Request;

// Allowances of the expiry check. A deadline is stamped when the controller takes the request,
// with the function's timeout as it was when the read was cut. The cut can lie before the request
// reaches the port by the port's busy run (requests presented or NP credit closed) plus
// ISSUE_LAG cycles, so the smallest timeout over that span is used. The deadline is kept in
// ticks, so one tick goes to the prescaler's phase at the stamp and one more is kept spare.
// DONE_LAG covers the completion pipeline, the same 64 cycles the function reset rule gives a
// completion on its way in.
constexpr uint64_t EXPIRY_ISSUE_LAG = 64;
constexpr uint64_t EXPIRY_DONE_LAG = 64;
constexpr unsigned EXPIRY_MARGIN_TICKS = 2;

// One issue of a read, as the completer serves it
struct IssueRecord {
  uint64_t read_addr = 0;
  unsigned issue = 0;
  unsigned func = 0;
  unsigned stream = 0;
  unsigned tag = 0;
  uint64_t busy_from = 0;
  uint64_t accepted = 0;
  uint32_t timeout_us = 0;

  // Completions still to send, and whether they end the read
  unsigned pieces_left = 0;
  bool ends_read = false;
  bool complete = false;
  uint64_t done_cycle = 0;

  // Completer flows that carry its completions
  std::vector<uint64_t> serials;
};

class ExpiryCheck {
 public:
  ExpiryCheck();

  // Hardware reset: settings return to their reset values and every read is abandoned
  void clear(uint64_t cycle);

  // Register accesses as the driver saw them answered
  void on_register(bool write, uint32_t addr, uint32_t data, uint64_t cycle);

  // A request taken at the port. Reissues are judged against the issue before them.
  void on_issue(Env& env, const Request& request, const gfr_ref::RequestView& view,
                const std::vector<uint64_t>& serials, unsigned pieces, bool ends_read);

  // A completion of an issue left the completer
  void on_sent(Env& env, uint64_t serial, bool bogus);

  // Earliest cycle at which this issue may expire, with the tick as small as it has been
  // until the given cycle, and whether it finished so well before that cycle that it must
  // never expire
  uint64_t expiry_low(const IssueRecord& record, uint64_t until) const;
  bool safe(const IssueRecord& record) const;

  // Latest issue of a read, if any
  const IssueRecord* latest(uint64_t read_addr) const;

  // Compare the timeout counter with the issues that could expire
  void finish(Env& env);

  uint64_t issues() const { return issues_; }
  uint64_t safe_issues() const { return safe_issues_; }
  uint64_t reissues_judged() const { return judged_; }

 private:
  uint32_t smallest_timeout(unsigned func) const;
  uint32_t smallest_timeout_since(unsigned func, uint64_t from) const;
  void note_timeout(unsigned func, uint64_t cycle);
  unsigned smallest_tick(uint64_t from, uint64_t to) const;
  void settle(IssueRecord& record, uint64_t cycle);

  std::vector<uint32_t> live_;
  std::vector<uint32_t> shadow_;
  std::vector<bool> commit_pending_;
  std::vector<uint32_t> floor_;

  // Smallest timeout of each function from each cycle on
  std::vector<std::vector<std::pair<uint64_t, uint32_t>>> history_;
  std::vector<std::pair<uint64_t, unsigned>> ticks_;
  std::map<uint64_t, std::shared_ptr<IssueRecord>> by_serial_;
  std::map<uint64_t, std::shared_ptr<IssueRecord>> by_read_;
  uint64_t issues_ = 0;
  uint64_t safe_issues_ = 0;
  uint64_t judged_ = 0;

  // Judged reissues by how the issue before them ended: completions still unsent at the reissue,
  // the last one sent after the issue could expire, or sent before that but inside the margin
  uint64_t judged_missing_ = 0;
  uint64_t judged_after_ = 0;
  uint64_t judged_margin_ = 0;
};

}  // namespace tb

#endif
