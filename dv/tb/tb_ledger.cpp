// Completion class ledger

#include "tb_ledger.h"

#include <algorithm>
#include <cstdio>
#include <deque>
#include <limits>

namespace tb {

namespace {

const char* const CLASS_NAMES[CLASS_COUNT] = {"good",       "poisoned",      "ur",          "ca",
                                              "late",       "unexpected",    "wrong_req",   "missized"};

// Largest flow through a small graph given as a capacity matrix
int64_t max_flow(std::vector<std::vector<int64_t>> capacity, size_t source, size_t sink) {
  const size_t nodes = capacity.size();
  int64_t total = 0;
  while (true) {
    std::vector<int> parent(nodes, -1);
    parent[source] = static_cast<int>(source);
    std::deque<size_t> queue(1, source);
    while (!queue.empty() && parent[sink] < 0) {
      const size_t node = queue.front();
      queue.pop_front();
      for (size_t next = 0; next < nodes; ++next) {
        if (parent[next] >= 0 || capacity[node][next] <= 0) continue;
        parent[next] = static_cast<int>(node);
        queue.push_back(next);
      }
    }
    if (parent[sink] < 0) return total;

    // Push the path's bottleneck
    int64_t push = std::numeric_limits<int64_t>::max();
    for (size_t node = sink; node != source; node = static_cast<size_t>(parent[node])) {
      push = std::min(push, capacity[static_cast<size_t>(parent[node])][node]);
    }
    for (size_t node = sink; node != source; node = static_cast<size_t>(parent[node])) {
      capacity[static_cast<size_t>(parent[node])][node] -= push;
      capacity[node][static_cast<size_t>(parent[node])] += push;
    }
    total += push;
  }
}

}  // namespace

const char* class_name(unsigned cls) { return cls < CLASS_COUNT ? CLASS_NAMES[cls] : "?"; }

std::string class_set_name(ClassSet set) {
  std::string text;
  for (unsigned cls = 0; cls < CLASS_COUNT; ++cls) {
    if (!(set & class_bit(cls))) continue;
    text += text.empty() ? "" : " or ";
    text += CLASS_NAMES[cls];
  }
  return text.empty() ? "none" : text;
}

void CplLedger::clear() {
  total_ = Bank();
  funcs_.clear();
  sent_ = 0;
}

CplLedger::Bank& CplLedger::bank(unsigned func) { return funcs_[func]; }

const CplLedger::Bank* CplLedger::find(unsigned func) const {
  if (func == NO_FUNC) return &total_;
  auto it = funcs_.find(func);
  return it == funcs_.end() ? nullptr : &it->second;
}

void CplLedger::add(unsigned func, ClassSet set) {
  sent_++;
  const bool sure = set != 0 && (set & (set - 1)) == 0;
  unsigned cls = 0;
  while (sure && !(set & class_bit(cls))) cls++;

  // Record the completion in the totals and in its function's bank
  Bank* banks[2] = {&total_, func == NO_FUNC ? nullptr : &bank(func)};
  for (Bank* target : banks) {
    if (target == nullptr) continue;
    if (sure) {
      target->sure[cls]++;
    } else {
      target->either[set]++;
    }
  }
}

uint64_t CplLedger::sure(unsigned cls) const { return total_.sure[cls]; }

uint64_t CplLedger::unsure() const {
  uint64_t total = 0;
  for (const auto& item : total_.either) total += item.second;
  return total;
}

std::string CplLedger::describe(unsigned func) const {
  const Bank* target = find(func);
  if (target == nullptr) return "no completions";
  std::string text = "sure";
  char part[96];
  for (unsigned cls = 0; cls < CLASS_COUNT; ++cls) {
    if (func != NO_FUNC && cls == CLASS_UNEXPECTED) continue;
    std::snprintf(part, sizeof part, " %s %llu", CLASS_NAMES[cls], static_cast<unsigned long long>(target->sure[cls]));
    text += part;
  }
  for (const auto& item : target->either) {
    std::snprintf(part, sizeof part, "; %llu either ", static_cast<unsigned long long>(item.second));
    text += part + class_set_name(item.first);
  }
  return text;
}

std::string CplLedger::judge(unsigned func, const ClassCounts& counters) const {
  static const Bank empty;
  const Bank* found = find(func);
  const Bank& target = found == nullptr ? empty : *found;
  const bool totals = func == NO_FUNC;

  // What each class still needs from the unsure completions
  int64_t demand[CLASS_COUNT] = {};
  int64_t unsure = 0;
  for (const auto& item : target.either) unsure += static_cast<int64_t>(item.second);
  int64_t named = 0;
  bool short_class = false;
  for (unsigned cls = 0; cls < CLASS_COUNT; ++cls) {
    if (!totals && cls == CLASS_UNEXPECTED) continue;
    demand[cls] = counters.count[cls] - static_cast<int64_t>(target.sure[cls]);
    short_class = short_class || demand[cls] < 0;
    named += demand[cls];
  }

  // A function bank has no unexpected counter, so that class takes what is left
  if (!totals) demand[CLASS_UNEXPECTED] = unsure - named;
  const bool sum_ok = totals ? named == unsure : named <= unsure;

  // Hand the unsure completions to classes of their sets: source, one node a set, one a class, sink
  bool fits = !short_class && sum_ok;
  if (fits && unsure > 0) {
    const size_t sets = target.either.size();
    const size_t source = 0;
    const size_t sink = 1 + sets + CLASS_COUNT;
    std::vector<std::vector<int64_t>> capacity(sink + 1, std::vector<int64_t>(sink + 1, 0));
    size_t index = 1;
    for (const auto& item : target.either) {
      capacity[source][index] = static_cast<int64_t>(item.second);
      for (unsigned cls = 0; cls < CLASS_COUNT; ++cls) {
        if (item.first & class_bit(cls)) capacity[index][1 + sets + cls] = static_cast<int64_t>(item.second);
      }
      index++;
    }
    for (unsigned cls = 0; cls < CLASS_COUNT; ++cls) capacity[1 + sets + cls][sink] = demand[cls];
    fits = max_flow(capacity, source, sink) == unsure;
  }
  if (fits) return "";

  std::string text = "counters";
  char part[96];
  for (unsigned cls = 0; cls < CLASS_COUNT; ++cls) {
    if (!totals && cls == CLASS_UNEXPECTED) continue;
    std::snprintf(part, sizeof part, " %s %lld", CLASS_NAMES[cls], static_cast<long long>(counters.count[cls]));
    text += part;
  }
  return text + ", expected " + describe(func);
}

}  // namespace tb
