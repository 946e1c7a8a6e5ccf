// Completion class ledger

#ifndef TB_LEDGER_H
#define TB_LEDGER_H

#include <cstdint>
#include <map>
#include <string>
#include <vector>

namespace tb {

// Where the engine can put one completion. An accepted completion is counted by
// CPL_ACCEPTED, and a poisoned, UR or CA one also by its own counter.
enum CplClass : unsigned {
  CLASS_GOOD = 0,
  CLASS_POISONED,
  CLASS_UR,
  CLASS_CA,
  CLASS_LATE,
  CLASS_UNEXPECTED,
  CLASS_WRONG_REQ,
  CLASS_MISSIZED,
  CLASS_COUNT
};

typedef unsigned ClassSet;

constexpr ClassSet class_bit(unsigned cls) { return 1u << cls; }

const char* class_name(unsigned cls);
std::string class_set_name(ClassSet set);

// Completion counters of one bank, by class
struct ClassCounts {
  int64_t count[CLASS_COUNT] = {};
};

// Every completion sent, with the classes the specification allows for it and the function of
// its tag. A completion with one allowed class is sure. The others are kept by their set, and
// the counters must be reachable by giving each of them one class of its set.
class CplLedger {
 public:
  static constexpr unsigned NO_FUNC = ~0u;

  void clear();
  void add(unsigned func, ClassSet set);

  uint64_t sent() const { return sent_; }
  uint64_t sure(unsigned cls) const;
  uint64_t unsure() const;

  // Compare one bank's counters with the completions charged to it: func is a function, or
  // NO_FUNC for the totals. Returns an empty string when they match.
  std::string judge(unsigned func, const ClassCounts& counters) const;

  // Sure counts and sets of one bank, for reports
  std::string describe(unsigned func) const;

 private:
  struct Bank {
    uint64_t sure[CLASS_COUNT] = {};
    std::map<ClassSet, uint64_t> either;
  };

  Bank& bank(unsigned func);
  const Bank* find(unsigned func) const;

  Bank total_;
  std::map<unsigned, Bank> funcs_;
  uint64_t sent_ = 0;
};

}  // namespace tb

#endif
