#include <algorithm>
#include <cinttypes>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <fstream>
#include <map>
#include <memory>
#include <random>
#include <sstream>
#include <string>
#include <vector>

#include "Vtb_fp32.h"
#include "verilated.h"
#if VM_TRACE
#include "verilated_vcd_c.h"
#endif

namespace {

enum class Unit { kAdd, kMul, kRound };

struct Vector {
  Unit unit;
  bool subtract;
  uint32_t a;
  uint32_t b;
  uint32_t expected;
};

struct Pending {
  Vector vector;
  uint64_t issued;
};

struct Bag {
  int dim = 0;
  std::vector<uint16_t> weights;
  std::vector<std::vector<uint16_t>> elements;  // per lookup
  std::vector<uint32_t> expected;
};

struct Outcome {
  uint64_t checked = 0;
  uint64_t mismatches = 0;
  std::string first;
};

constexpr int kMaxReported = 8;
constexpr uint64_t kDrainCycles = 16;
constexpr int kPoolDepth = 32;

const char* UnitName(const Vector& vector) {
  switch (vector.unit) {
    case Unit::kAdd:
      return vector.subtract ? "sub" : "add";
    case Unit::kMul:
      return "mul";
    default:
      return "bf16";
  }
}

bool ParseVector(const std::string& line, Vector* vector) {
  std::istringstream fields(line);
  std::string op;
  std::string a;
  std::string b;
  std::string expected;
  if (!(fields >> op >> a >> b >> expected)) return false;
  if (op == "add" || op == "sub") {
    vector->unit = Unit::kAdd;
  } else if (op == "mul") {
    vector->unit = Unit::kMul;
  } else if (op == "bf16") {
    vector->unit = Unit::kRound;
  } else {
    return false;
  }
  vector->subtract = op == "sub";
  vector->a = static_cast<uint32_t>(std::stoul(a, nullptr, 16));
  vector->b = static_cast<uint32_t>(std::stoul(b, nullptr, 16));
  vector->expected = static_cast<uint32_t>(std::stoul(expected, nullptr, 16));
  return true;
}

class Bench {
 public:
  explicit Bench(uint32_t seed) : rng_(seed) {
    top_ = std::make_unique<Vtb_fp32>();
#if VM_TRACE
    if (const char* path = std::getenv("TB_VCD")) {
      Verilated::traceEverOn(true);
      trace_ = std::make_unique<VerilatedVcdC>();
      top_->trace(trace_.get(), 99);
      trace_->open(path);
    }
#endif
    Idle();
    top_->rst_n = 0;
    top_->clk = 0;
    top_->eval();
    for (int i = 0; i < 3; ++i) Tick();
    top_->rst_n = 1;
    Tick();
  }

  ~Bench() {
    top_->final();
#if VM_TRACE
    if (trace_) trace_->close();
#endif
  }

  uint32_t Latency(Unit unit) const {
    switch (unit) {
      case Unit::kAdd:
        return top_->add_latency;
      case Unit::kMul:
        return top_->mul_latency;
      default:
        return top_->round_latency;
    }
  }

  // Runs the vectors with random idle cycles and random operands on idle
  // inputs, and checks every result and its latency.
  Outcome Run(const std::vector<Vector>& vectors, double issue_rate) {
    Outcome outcome;
    std::deque<Pending> queues[3];
    std::bernoulli_distribution issue(issue_rate);
    size_t next = 0;
    uint64_t quiet = 0;
    while (next < vectors.size() || quiet < kDrainCycles) {
      Idle();
      bool busy = false;
      if (next < vectors.size() && issue(rng_)) {
        const Vector& vector = vectors[next++];
        Drive(vector);
        queues[static_cast<int>(vector.unit)].push_back({vector, cycle_});
        busy = true;
      }
      Tick();
      Collect(queues, &outcome);
      bool pending = !queues[0].empty() || !queues[1].empty() || !queues[2].empty();
      quiet = (busy || pending) ? 0 : quiet + 1;
    }
    return outcome;
  }

  // Feeds bags to the pooling lane with random gaps, alternating its two
  // buffers, and reads each finished bag out while the next one accumulates.
  // Two elements of one address are kept at least an add latency apart.
  Outcome RunPool(const std::vector<Bag>& bags, bool weighted) {
    Outcome outcome;
    const uint64_t spacing = top_->add_latency;
    const uint64_t write_latency = top_->pool_latency;
    std::bernoulli_distribution feed(0.8);
    std::bernoulli_distribution read(0.7);
    std::vector<uint64_t> last_issue(2 * kPoolDepth, 0);
    std::vector<bool> issued_once(2 * kPoolDepth, false);
    std::vector<uint64_t> bag_done(bags.size(), 0);
    struct Read {
      uint64_t cycle;
      size_t bag;
      int addr;
    };
    std::deque<Read> reads;
    size_t feed_bag = 0;
    size_t lookup = 0;
    int element = 0;
    size_t read_bag = 0;
    int read_addr = 0;
    uint64_t limit = cycle_ + 100000 + 64 * bags.size() * kPoolDepth * 32;
    top_->pool_cfg_weighted = weighted;
    while ((read_bag < bags.size() || !reads.empty()) && cycle_ < limit) {
      Idle();

      // FEEDER
      // Bag k shares its buffer with bag k - 2, which must be read out first.
      bool buffer_free = feed_bag < 2 || read_bag > feed_bag - 2;
      if (feed_bag < bags.size() && buffer_free && feed(rng_)) {
        const Bag& bag = bags[feed_bag];
        int buffer = static_cast<int>(feed_bag & 1);
        size_t slot = static_cast<size_t>(buffer * kPoolDepth + element);
        if (!issued_once[slot] || cycle_ - last_issue[slot] >= spacing) {
          top_->pool_in_en = 1;
          top_->pool_in_x = bag.elements[lookup][element];
          top_->pool_in_weight = bag.weights[lookup];
          top_->pool_in_addr = element;
          top_->pool_in_buf = buffer;
          top_->pool_in_first = lookup == 0;
          issued_once[slot] = true;
          last_issue[slot] = cycle_;
          if (++element == bag.dim) {
            element = 0;
            if (++lookup == bag.weights.size()) {
              lookup = 0;
              bag_done[feed_bag++] = cycle_;
            }
          }
        }
      }

      // READER
      if (read_bag < feed_bag && cycle_ > bag_done[read_bag] + write_latency && read(rng_)) {
        top_->pool_out_rd_en = 1;
        top_->pool_out_rd_buf = read_bag & 1;
        top_->pool_out_rd_addr = read_addr;
        reads.push_back({cycle_, read_bag, read_addr});
        if (++read_addr == bags[read_bag].dim) {
          read_addr = 0;
          ++read_bag;
        }
      }

      Tick();
      while (!reads.empty() && cycle_ >= reads.front().cycle + 2) {
        const Read& done = reads.front();
        uint32_t got = top_->pool_out_rd_data;
        uint32_t expected = bags[done.bag].expected[done.addr];
        ++outcome.checked;
        if (got != expected) {
          ++outcome.mismatches;
          char text[160];
          std::snprintf(text, sizeof(text), "bag %zu element %d got=%08x expected=%08x", done.bag, done.addr, got,
                        expected);
          if (outcome.first.empty()) outcome.first = text;
          if (outcome.mismatches <= kMaxReported) std::printf("  %s\n", text);
        }
        reads.pop_front();
      }
    }
    Expect(&outcome, read_bag == bags.size(), "the pooling lane run did not finish");
    top_->pool_cfg_weighted = 0;
    return outcome;
  }

  // Resets with operations in flight, checks that none of them comes out,
  // and issues one operation in the first cycle after the reset.
  Outcome ResetFlush(const std::vector<Vector>& vectors) {
    Outcome outcome;
    std::deque<Pending> queues[3];
    for (size_t index = 0; index < vectors.size(); ++index) {
      const Vector& vector = vectors[index];
      uint32_t in_flight = 1 + (index % Latency(vector.unit));
      Idle();
      Drive(vector);
      Tick();
      Idle();
      for (uint32_t i = 1; i < in_flight; ++i) Tick();
      top_->rst_n = 0;
      top_->eval();
      Expect(&outcome, !AnyValid(), "a result is valid during reset");
      Tick();
      Tick();
      Expect(&outcome, !AnyValid(), "a result is valid during reset");
      top_->rst_n = 1;
      Drive(vector);
      queues[static_cast<int>(vector.unit)].push_back({vector, cycle_});
      Tick();
      Idle();
      for (uint64_t i = 0; i < kDrainCycles; ++i) {
        Collect(queues, &outcome);
        Tick();
      }
      Expect(&outcome, queues[static_cast<int>(vector.unit)].empty(), "the operation after reset never came out");
      queues[static_cast<int>(vector.unit)].clear();
    }
    return outcome;
  }

 private:
  void Idle() {
    top_->add_in_valid = 0;
    top_->mul_in_valid = 0;
    top_->round_in_valid = 0;
    top_->add_in_a = rng_();
    top_->add_in_b = rng_();
    top_->add_in_sub = rng_() & 1;
    top_->mul_in_a = rng_();
    top_->mul_in_b = rng_();
    top_->round_in_value = rng_();
    top_->pool_in_en = 0;
    top_->pool_in_x = rng_();
    top_->pool_in_weight = rng_();
    top_->pool_in_addr = rng_() % kPoolDepth;
    top_->pool_in_buf = rng_() & 1;
    top_->pool_in_first = rng_() & 1;
    top_->pool_out_rd_en = 0;
    top_->pool_out_rd_buf = rng_() & 1;
    top_->pool_out_rd_addr = rng_() % kPoolDepth;
  }

  void Drive(const Vector& vector) {
    switch (vector.unit) {
      case Unit::kAdd:
        top_->add_in_valid = 1;
        top_->add_in_a = vector.a;
        top_->add_in_b = vector.b;
        top_->add_in_sub = vector.subtract;
        break;
      case Unit::kMul:
        top_->mul_in_valid = 1;
        top_->mul_in_a = vector.a;
        top_->mul_in_b = vector.b;
        break;
      default:
        top_->round_in_valid = 1;
        top_->round_in_value = vector.a;
        break;
    }
  }

  bool AnyValid() const { return top_->add_out_valid || top_->mul_out_valid || top_->round_out_valid; }

  void Tick() {
    top_->clk = 1;
    top_->eval();
#if VM_TRACE
    if (trace_) trace_->dump(2 * cycle_ + 1);
#endif
    top_->clk = 0;
    top_->eval();
#if VM_TRACE
    if (trace_) trace_->dump(2 * cycle_ + 2);
#endif
    ++cycle_;
  }

  void Expect(Outcome* outcome, bool ok, const char* what) {
    ++outcome->checked;
    if (ok) return;
    ++outcome->mismatches;
    if (outcome->first.empty()) outcome->first = what;
    if (outcome->mismatches <= kMaxReported) std::printf("  cycle %" PRIu64 ": %s\n", cycle_, what);
  }

  void Check(Outcome* outcome, std::deque<Pending>* queue, bool valid, uint32_t got, Unit unit) {
    if (!valid) return;
    if (queue->empty()) {
      Expect(outcome, false, "a result came out with nothing in flight");
      return;
    }
    Pending pending = queue->front();
    queue->pop_front();
    uint64_t latency = cycle_ - pending.issued;
    bool ok = got == pending.vector.expected && latency == Latency(unit);
    ++outcome->checked;
    if (ok) return;
    ++outcome->mismatches;
    char text[160];
    std::snprintf(text, sizeof(text), "%s a=%08x b=%08x got=%08x expected=%08x latency=%" PRIu64,
                  UnitName(pending.vector), pending.vector.a, pending.vector.b, got, pending.vector.expected,
                  latency);
    if (outcome->first.empty()) outcome->first = text;
    if (outcome->mismatches <= kMaxReported) std::printf("  %s\n", text);
  }

  void Collect(std::deque<Pending>* queues, Outcome* outcome) {
    Check(outcome, &queues[0], top_->add_out_valid, top_->add_out_result, Unit::kAdd);
    Check(outcome, &queues[1], top_->mul_out_valid, top_->mul_out_result, Unit::kMul);
    Check(outcome, &queues[2], top_->round_out_valid, top_->round_out_value, Unit::kRound);
    // Anything older than its latency is lost
    for (int unit = 0; unit < 3; ++unit) {
      std::deque<Pending>& queue = queues[unit];
      if (!queue.empty() && cycle_ - queue.front().issued > Latency(queue.front().vector.unit)) {
        Expect(outcome, false, "a result did not come out at its latency");
        queue.pop_front();
      }
    }
  }

  std::unique_ptr<Vtb_fp32> top_;
#if VM_TRACE
  std::unique_ptr<VerilatedVcdC> trace_;
#endif
  std::mt19937 rng_;
  uint64_t cycle_ = 0;
};

std::map<std::string, std::string> LoadKnown(const std::string& path) {
  std::map<std::string, std::string> known;
  std::ifstream file(path);
  std::string line;
  while (std::getline(file, line)) {
    if (line.empty() || line[0] == '#') continue;
    size_t space = line.find(' ');
    known[line.substr(0, space)] = space == std::string::npos ? "" : line.substr(space + 1);
  }
  return known;
}

std::vector<uint32_t> HexFields(std::istringstream* fields) {
  std::vector<uint32_t> values;
  std::string word;
  while (*fields >> word) values.push_back(static_cast<uint32_t>(std::stoul(word, nullptr, 16)));
  return values;
}

bool LoadBags(const std::string& path, std::vector<Bag>* bags, bool* weighted) {
  std::ifstream file(path);
  if (!file) return false;
  std::string line;
  while (std::getline(file, line)) {
    std::istringstream fields(line);
    std::string kind;
    fields >> kind;
    if (kind == "bag") {
      std::string mode;
      Bag bag;
      size_t count = 0;
      fields >> mode >> bag.dim >> count;
      if (bag.dim < 1 || bag.dim > kPoolDepth || count < 1) return false;
      *weighted = mode == "weighted";
      bags->push_back(bag);
    } else if (kind == "lookup" && !bags->empty()) {
      std::vector<uint32_t> values = HexFields(&fields);
      Bag& bag = bags->back();
      if (static_cast<int>(values.size()) != bag.dim + 1) return false;
      bag.weights.push_back(static_cast<uint16_t>(values[0]));
      bag.elements.emplace_back(values.begin() + 1, values.end());
    } else if (kind == "expect" && !bags->empty()) {
      Bag& bag = bags->back();
      bag.expected = HexFields(&fields);
      if (static_cast<int>(bag.expected.size()) != bag.dim || bag.weights.empty()) return false;
    } else if (!kind.empty()) {
      std::printf("  unparsed line in %s: %s\n", path.c_str(), line.c_str());
      return false;
    }
  }
  for (const Bag& bag : *bags) {
    if (bag.expected.empty()) return false;
  }
  return !bags->empty();
}

bool LoadGroup(const std::string& path, std::vector<Vector>* vectors) {
  std::ifstream file(path);
  if (!file) return false;
  std::string line;
  while (std::getline(file, line)) {
    if (line.empty()) continue;
    Vector vector;
    if (!ParseVector(line, &vector)) {
      std::printf("  unparsed line in %s: %s\n", path.c_str(), line.c_str());
      return false;
    }
    vectors->push_back(vector);
  }
  return !vectors->empty();
}

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  // The simulator's match returns a buffer that the next call reuses, so
  // each value is copied before the next lookup.
  auto plus_arg = [](const char* name) {
    std::string match = Verilated::commandArgsPlusMatch(name);
    std::string prefix = std::string("+") + name;
    return match.rfind(prefix, 0) == 0 ? match.substr(prefix.size()) : std::string();
  };
  std::string dir = plus_arg("vectors=");
  std::string known_path = plus_arg("known=");
  std::string seed_text = plus_arg("seed=");
  uint32_t seed = seed_text.empty() ? 1 : static_cast<uint32_t>(std::stoul(seed_text));
  if (dir.empty()) {
    std::printf("FAIL setup: no +vectors=DIR\n0 passed, 1 failed\n");
    return 1;
  }

  std::map<std::string, std::string> known = LoadKnown(known_path);
  std::vector<std::string> names;
  {
    std::ifstream list(dir + "/groups.txt");
    std::string line;
    while (std::getline(list, line)) {
      std::istringstream fields(line);
      std::string name;
      if (fields >> name) names.push_back(name);
    }
  }
  if (names.empty()) {
    std::printf("FAIL setup: no groups in %s/groups.txt\n0 passed, 1 failed\n", dir.c_str());
    return 1;
  }

  int passed = 0;
  int failed = 0;
  int unexpected = 0;
  auto record = [&](const std::string& name, const Outcome& outcome, bool loaded) {
    bool ok = loaded && outcome.checked > 0 && outcome.mismatches == 0;
    if (ok) {
      ++passed;
      std::printf("PASS %s: %" PRIu64 " checks\n", name.c_str(), outcome.checked);
      return;
    }
    ++failed;
    std::string detail = loaded ? std::to_string(outcome.mismatches) + " of " + std::to_string(outcome.checked) +
                                      " checks failed, first: " + outcome.first
                                : "cannot read its vectors";
    auto entry = known.find(name);
    if (entry != known.end()) {
      std::printf("FAIL %s: %s [known issue: %s]\n", name.c_str(), detail.c_str(), entry->second.c_str());
    } else {
      std::printf("FAIL %s: %s\n", name.c_str(), detail.c_str());
      ++unexpected;
    }
  };

  std::vector<Vector> directed;
  for (const std::string& name : names) {
    if (name.rfind("pool_", 0) == 0) {
      std::vector<Bag> bags;
      bool weighted = false;
      bool loaded = LoadBags(dir + "/" + name + ".vec", &bags, &weighted);
      Outcome outcome;
      if (loaded) {
        Bench bench(seed);
        outcome = bench.RunPool(bags, weighted);
      }
      record(name, outcome, loaded);
      std::fflush(stdout);
      continue;
    }
    std::vector<Vector> vectors;
    bool loaded = LoadGroup(dir + "/" + name + ".vec", &vectors);
    Outcome outcome;
    if (loaded) {
      // Back-to-back issue for directed groups, gaps for random ones
      bool random_group = name.find("random") != std::string::npos || name.find("mixed") != std::string::npos;
      Bench bench(seed);
      outcome = bench.Run(vectors, random_group ? 0.7 : 1.0);
      if (name.find("directed") != std::string::npos) {
        directed.insert(directed.end(), vectors.begin(), vectors.begin() + std::min<size_t>(vectors.size(), 40));
      }
    }
    record(name, outcome, loaded);
    std::fflush(stdout);
  }

  {
    Bench bench(seed);
    Outcome outcome = bench.ResetFlush(directed);
    record("reset_flush", outcome, !directed.empty());
  }

  std::printf("%d passed, %d failed\n", passed, failed);
  return unexpected ? 1 : 0;
}
