#pragma once

#include <cinttypes>
#include <cstdint>
#include <cstdio>
#include <deque>
#include <fstream>
#include <functional>
#include <map>
#include <random>
#include <sstream>
#include <string>
#include <utility>
#include <vector>

#include "unit_bench.h"

namespace tb {

constexpr int kMaxReported = 8;  // mismatches printed per group

// CHECK TALLY
// Every compared result or condition counts once. The first failures are
// printed with their cycle.
struct Outcome {
  uint64_t checked = 0;
  uint64_t mismatches = 0;
  std::string first;

  void expect(bool ok, const std::string& what, uint64_t cycle) {
    ++checked;
    if (!ok) mismatch(what, cycle);
  }

  // A failure of a check already counted
  void mismatch(const std::string& what, uint64_t cycle) {
    ++mismatches;
    if (first.empty()) first = what;
    if (mismatches <= kMaxReported) std::printf("  cycle %" PRIu64 ": %s\n", cycle, what.c_str());
  }
};

inline std::string hex(uint64_t value) {
  char text[24];
  std::snprintf(text, sizeof text, "%" PRIx64, value);
  return text;
}

// RESULTS DUE AT A FIXED LATENCY
// A pipelined unit returns its results in issue order, each exactly its
// latency after the operands. The queue holds what one unit owes.
class DueQueue {
 public:
  explicit DueQueue(std::string unit = "") : unit_(std::move(unit)) {}

  void push(uint64_t due, std::vector<uint64_t> want, std::string text) {
    queue_.push_back({due, std::move(want), std::move(text)});
  }

  // Compares this cycle's output of the unit with the oldest result owed,
  // then fails a result that is past its cycle.
  void collect(Outcome& outcome, uint64_t cycle, bool valid, const std::vector<uint64_t>& got) {
    if (valid) {
      if (queue_.empty()) {
        outcome.expect(false, "a result came out with nothing in flight", cycle);
        return;
      }
      const Pending& pending = queue_.front();
      ++outcome.checked;
      if (pending.due != cycle || got != pending.want) {
        std::string text = pending.text + " got";
        for (uint64_t value : got) text += " " + hex(value);
        text += " expected";
        for (uint64_t value : pending.want) text += " " + hex(value);
        if (pending.due != cycle) text += " off by " + std::to_string(static_cast<int64_t>(cycle - pending.due));
        outcome.mismatch(text, cycle);
      }
      queue_.pop_front();
    }
    if (!queue_.empty() && queue_.front().due < cycle) {
      outcome.expect(false, unit_ + " result missing at its latency: " + queue_.front().text, cycle);
      queue_.pop_front();
    }
  }

  bool empty() const { return queue_.empty(); }
  void clear() { queue_.clear(); }

 private:
  struct Pending {
    uint64_t due;
    std::vector<uint64_t> want;
    std::string text;
  };

  std::string unit_;
  std::deque<Pending> queue_;
};

// VECTOR BENCH BASE
// The unit top from a random initial state, a clock, the random stream that
// fills idle inputs and gaps, and one queue of owed results per unit.
template <typename Top>
class VectorBench {
 public:
  VectorBench(uint32_t seed, const std::vector<std::string>& units)
      : sim_(seed), top_(sim_.dut.get()), rng_(seed), queues_(units.begin(), units.end()) {}

 protected:
  // Reset for three cycles, with the inputs the caller has set held idle
  void start() {
    top_->rst_n = 0;
    sim_.edge(false);
    for (int i = 0; i < 3; ++i) tick();
    top_->rst_n = 1;
    tick();
  }

  void tick() {
    sim_.edge(true);
    sim_.edge(false);
    ++cycle_;
  }

  bool drained() const {
    for (const DueQueue& queue : queues_)
      if (!queue.empty()) return false;
    return true;
  }

  // A two-cycle reset in mid-run. No result may be valid during it, and the
  // results owed from before it are dropped.
  template <typename AnyValid>
  void reset_in_flight(AnyValid any_valid) {
    top_->rst_n = 0;
    top_->eval();
    outcome_.expect(!any_valid(), "a result is valid during reset", cycle_);
    tick();
    tick();
    outcome_.expect(!any_valid(), "a result is valid during reset", cycle_);
    for (DueQueue& queue : queues_) queue.clear();
    top_->rst_n = 1;
  }

  Sim<Top> sim_;
  Top* top_;
  std::mt19937 rng_;
  uint64_t cycle_ = 0;
  Outcome outcome_;
  std::vector<DueQueue> queues_;
};

// VECTOR FILES
inline std::vector<uint32_t> hex_fields(std::istringstream& fields) {
  std::vector<uint32_t> values;
  std::string word;
  while (fields >> word) values.push_back(static_cast<uint32_t>(std::stoul(word, nullptr, 16)));
  return values;
}

// Hands every line that is not empty to `parse` with its first word. A line
// that `parse` refuses is printed and ends the read.
inline bool read_vectors(const std::string& path,
                         const std::function<bool(const std::string& kind, std::istringstream& fields)>& parse) {
  std::ifstream file(path);
  if (!file) return false;
  std::string line;
  while (std::getline(file, line)) {
    std::istringstream fields(line);
    std::string kind;
    if (!(fields >> kind)) continue;
    bool ok = false;
    try {
      ok = parse(kind, fields);
    } catch (const std::exception&) {
      ok = false;
    }
    if (!ok) {
      std::printf("  unparsed line in %s: %s\n", path.c_str(), line.c_str());
      return false;
    }
  }
  return true;
}

// GROUP RUNNER
// Takes +vectors=DIR, +known=FILE and +seed=N, runs the groups that
// DIR/groups.txt names, and prints a PASS or FAIL line for each and a count.
// A group that cannot be read, or checks nothing, fails. A failure listed in
// the known issues is marked and does not fail the run.
class GroupRunner {
 public:
  GroupRunner(int argc, char** argv) {
    std::string known_path;
    for (int i = 1; i < argc; ++i) {
      std::string arg = argv[i];
      if (arg.rfind("+vectors=", 0) == 0) dir_ = arg.substr(9);
      if (arg.rfind("+known=", 0) == 0) known_path = arg.substr(7);
      if (arg.rfind("+seed=", 0) == 0) seed_ = static_cast<uint32_t>(std::stoul(arg.substr(6)));
    }
    load_known(known_path);
    std::ifstream list(dir_ + "/groups.txt");
    std::string line;
    while (std::getline(list, line)) {
      std::istringstream fields(line);
      std::string name;
      if (fields >> name) groups_.push_back(name);
    }
  }

  // Prints the setup failure, if any
  bool ready() const {
    if (dir_.empty()) {
      std::printf("FAIL setup: no +vectors=DIR\n0 passed, 1 failed\n");
      return false;
    }
    if (groups_.empty()) {
      std::printf("FAIL setup: no groups in %s/groups.txt\n0 passed, 1 failed\n", dir_.c_str());
      return false;
    }
    return true;
  }

  const std::vector<std::string>& groups() const { return groups_; }
  std::string path(const std::string& group) const { return dir_ + "/" + group + ".vec"; }
  uint32_t seed() const { return seed_; }

  void record(const std::string& name, const Outcome& outcome, bool loaded) {
    bool ok = loaded && outcome.checked > 0 && outcome.mismatches == 0;
    if (ok) {
      ++passed_;
      std::printf("PASS %s: %" PRIu64 " checks\n", name.c_str(), outcome.checked);
      std::fflush(stdout);
      return;
    }
    ++failed_;
    std::string detail = loaded ? std::to_string(outcome.mismatches) + " of " + std::to_string(outcome.checked) +
                                      " checks failed, first: " + outcome.first
                                : "cannot read its vectors";
    auto entry = known_.find(name);
    if (entry != known_.end()) {
      std::printf("FAIL %s: %s [known issue: %s]\n", name.c_str(), detail.c_str(), entry->second.c_str());
    } else {
      std::printf("FAIL %s: %s\n", name.c_str(), detail.c_str());
      ++unexpected_;
    }
    std::fflush(stdout);
  }

  int finish() const {
    std::printf("%d passed, %d failed\n", passed_, failed_);
    return unexpected_ ? 1 : 0;
  }

 private:
  void load_known(const std::string& path) {
    std::ifstream file(path);
    std::string line;
    while (std::getline(file, line)) {
      if (line.empty() || line[0] == '#') continue;
      size_t space = line.find(' ');
      known_[line.substr(0, space)] = space == std::string::npos ? "" : line.substr(space + 1);
    }
  }

  std::string dir_;
  uint32_t seed_ = 1;
  std::vector<std::string> groups_;
  std::map<std::string, std::string> known_;
  int passed_ = 0;
  int failed_ = 0;
  int unexpected_ = 0;
};

}  // namespace tb
