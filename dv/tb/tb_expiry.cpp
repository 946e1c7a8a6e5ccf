// Read expiry check

#include "tb_expiry.h"

#include <algorithm>
#include <cstdio>

#include "gfr_regs.h"
#include "tb_env.h"

namespace tb {

namespace {

constexpr uint32_t TIMEOUT_RESET_US = 1000;
constexpr uint32_t TIMEOUT_MIN_US = 10;
constexpr uint32_t TIMEOUT_MAX_US = 64000;
constexpr unsigned TICK_RESET = 575;
constexpr uint32_t FN_BANK_BYTES = 0x80;

}  // namespace

ExpiryCheck::ExpiryCheck() { clear(0); }

void ExpiryCheck::clear(uint64_t cycle) {
  live_.assign(CFG.funcs, TIMEOUT_RESET_US);
  shadow_.assign(CFG.funcs, TIMEOUT_RESET_US);
  commit_pending_.assign(CFG.funcs, false);
  floor_.assign(CFG.funcs, TIMEOUT_RESET_US);
  history_.assign(CFG.funcs, std::vector<std::pair<uint64_t, uint32_t>>(1, std::make_pair(cycle, TIMEOUT_RESET_US)));
  ticks_.assign(1, std::make_pair(cycle, TICK_RESET));
  by_serial_.clear();
  by_read_.clear();
  issues_ = 0;
  safe_issues_ = 0;
}

//
// Settings seen on the register port
//

void ExpiryCheck::on_register(bool write, uint32_t addr, uint32_t data, uint64_t cycle) {
  if (write && addr == GFR_TICK_CYCLES) {
    ticks_.push_back(std::make_pair(cycle, static_cast<unsigned>(data & 0xFFFF)));
    return;
  }
  const uint32_t first = GFR_FN_BASE(0);
  if (addr < first || addr >= first + FN_BANK_BYTES * CFG.funcs) return;
  const unsigned func = (addr - first) / FN_BANK_BYTES;
  const uint32_t offset = (addr - first) % FN_BANK_BYTES;

  // Shadow timeout, clamped into its range
  if (write && offset == GFR_FN_SH_TIMEOUT_US(0) - first) {
    shadow_[func] = std::min(TIMEOUT_MAX_US, std::max(TIMEOUT_MIN_US, data));
    if (commit_pending_[func]) floor_[func] = std::min(floor_[func], shadow_[func]);
    note_timeout(func, cycle);
    return;
  }

  // A commit copies the shadow at some cycle until it reads done
  if (write && offset == GFR_FN_CTRL(0) - first && (data & GFR_FN_CTRL_COMMIT)) {
    commit_pending_[func] = true;
    floor_[func] = std::min(live_[func], shadow_[func]);
    note_timeout(func, cycle);
    return;
  }
  const bool status_read = !write && offset == GFR_FN_STATUS(0) - first && !(data & GFR_FN_STATUS_COMMIT_PENDING);
  const bool ctrl_read = !write && offset == GFR_FN_CTRL(0) - first && !(data & GFR_FN_CTRL_COMMIT);
  if (commit_pending_[func] && (status_read || ctrl_read)) {
    commit_pending_[func] = false;
    live_[func] = shadow_[func];
    floor_[func] = live_[func];
    note_timeout(func, cycle);
  }
}

void ExpiryCheck::note_timeout(unsigned func, uint64_t cycle) {
  const uint32_t value = smallest_timeout(func);
  if (history_[func].back().second != value) history_[func].push_back(std::make_pair(cycle, value));
}

uint32_t ExpiryCheck::smallest_timeout_since(unsigned func, uint64_t from) const {
  uint32_t smallest = history_[func].front().second;
  for (const auto& change : history_[func]) {
    if (change.first <= from) {
      smallest = change.second;
    } else {
      smallest = std::min(smallest, change.second);
    }
  }
  return smallest;
}

uint32_t ExpiryCheck::smallest_timeout(unsigned func) const {
  return commit_pending_[func] ? floor_[func] : live_[func];
}

unsigned ExpiryCheck::smallest_tick(uint64_t from, uint64_t to) const {
  unsigned smallest = ticks_.front().second;
  for (const auto& change : ticks_) {
    if (change.first <= from) {
      smallest = change.second;
    } else if (change.first <= to) {
      smallest = std::min(smallest, change.second);
    }
  }
  return smallest;
}

//
// Issues and their completions
//

uint64_t ExpiryCheck::expiry_low(const IssueRecord& record, uint64_t until) const {
  const uint64_t stamp = record.accepted;
  const unsigned tick = smallest_tick(stamp, until);
  const uint64_t ticks = record.timeout_us > 0 ? record.timeout_us - 1 : 0;
  return stamp + ticks * tick;
}

bool ExpiryCheck::safe(const IssueRecord& record) const {
  if (!record.complete) return false;
  const uint64_t done = record.done_cycle + EXPIRY_DONE_LAG;
  const uint64_t stamp = record.accepted;
  const unsigned tick = smallest_tick(stamp, done);
  return done + (EXPIRY_MARGIN_TICKS - 1) * static_cast<uint64_t>(tick) <= expiry_low(record, done);
}

const IssueRecord* ExpiryCheck::latest(uint64_t read_addr) const {
  auto it = by_read_.find(read_addr);
  return it == by_read_.end() ? nullptr : it->second.get();
}

void ExpiryCheck::on_issue(Env& env, const Request& request, const gfr_ref::RequestView& view,
                           const std::vector<uint64_t>& serials, unsigned pieces, bool ends_read) {
  // Judge the issue that expired
  auto before = by_read_.find(request.addr);
  if (view.reissue && before != by_read_.end() && before->second->issue + 1 == view.read->issues) {
    const IssueRecord& old = *before->second;
    const uint64_t earliest = expiry_low(old, env.cycle);
    judged_++;
    if (!old.complete) {
      judged_missing_++;
    } else if (old.done_cycle >= earliest) {
      judged_after_++;
    } else if (!safe(old)) {
      judged_margin_++;
    }
    if (safe(old)) {
      env.error("read 0x%llx (function %u, stream %u) expired and was reissued under tag %u although every completion of "
                "its tag %u was sent by cycle %llu, and it could expire no earlier than cycle %llu (taken at cycle %llu, "
                "port busy from %llu, timeout %u us)",
                static_cast<unsigned long long>(old.read_addr), old.func, old.stream, request.tag, old.tag,
                static_cast<unsigned long long>(old.done_cycle), static_cast<unsigned long long>(earliest),
                static_cast<unsigned long long>(old.accepted), static_cast<unsigned long long>(old.busy_from),
                old.timeout_us);
    } else if (env.cycle < earliest) {
      env.error("read 0x%llx (function %u, stream %u) reissued under tag %u at cycle %llu, before its tag %u could expire "
                "at cycle %llu (taken at cycle %llu, port busy from %llu, timeout %u us)",
                static_cast<unsigned long long>(old.read_addr), old.func, old.stream, request.tag,
                static_cast<unsigned long long>(env.cycle), old.tag, static_cast<unsigned long long>(earliest),
                static_cast<unsigned long long>(old.accepted), static_cast<unsigned long long>(old.busy_from),
                old.timeout_us);
    }
  }

  std::shared_ptr<IssueRecord> record(new IssueRecord);
  record->read_addr = request.addr;
  record->issue = view.read->issues;
  record->func = request.func;
  record->stream = view.desc->desc.stream;
  record->tag = request.tag;
  record->busy_from = request.busy_from;
  record->accepted = env.cycle;
  const uint64_t cut = request.busy_from > EXPIRY_ISSUE_LAG ? request.busy_from - EXPIRY_ISSUE_LAG : 0;
  record->timeout_us = smallest_timeout_since(request.func < CFG.funcs ? request.func : 0, cut);
  record->pieces_left = pieces;
  record->ends_read = ends_read;
  record->serials = serials;
  issues_++;
  by_read_[request.addr] = record;
  for (uint64_t serial : serials) by_serial_[serial] = record;
}

void ExpiryCheck::on_sent(Env& env, uint64_t serial, bool bogus) {
  auto it = by_serial_.find(serial);
  if (it == by_serial_.end() || bogus) return;
  std::shared_ptr<IssueRecord> record = it->second;
  if (record->pieces_left > 0) record->pieces_left--;
  if (record->pieces_left > 0) return;
  for (uint64_t other : record->serials) by_serial_.erase(other);
  if (!record->ends_read) return;
  record->complete = true;
  record->done_cycle = env.cycle;
  if (safe(*record)) safe_issues_++;
}

void ExpiryCheck::finish(Env& env) {
  if (env.error_limit() || !env.init_seen || env.in_reset()) return;
  const uint64_t may_expire = issues_ - safe_issues_;
  const uint32_t timeouts = env.counter(GFR_CNT_GLOBAL_BANK, GFR_EVT_READ_TIMEOUT);
  env.note("expiry check: %llu issues, %llu finished well before their deadline, %llu reissues judged, %u timeouts counted",
           static_cast<unsigned long long>(issues_), static_cast<unsigned long long>(safe_issues_),
           static_cast<unsigned long long>(judged_), timeouts);
  env.note("expiry check: of the reissues judged, %llu followed an issue with completions still unsent at the "
           "reissue, %llu one whose last completion was sent after it could expire, %llu one whose last completion was "
           "sent before that but inside the margin",
           static_cast<unsigned long long>(judged_missing_), static_cast<unsigned long long>(judged_after_),
           static_cast<unsigned long long>(judged_margin_));
  if (timeouts > may_expire) {
    env.error("counter read_timeout reads %u, but only %llu of %llu issues could expire; the others had every "
              "completion sent well before their deadline",
              timeouts, static_cast<unsigned long long>(may_expire), static_cast<unsigned long long>(issues_));
  }
}

}  // namespace tb
