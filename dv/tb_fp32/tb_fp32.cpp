#include <algorithm>
#include <cstdio>
#include <deque>
#include <random>
#include <sstream>
#include <string>
#include <vector>

#include "Vtb_fp32.h"
#include "vector_bench.h"

namespace {

enum class Unit { kAdd, kMul, kRound };

struct Vector {
  Unit unit;
  bool subtract;
  uint32_t a;
  uint32_t b;
  uint32_t expected;
};

struct Bag {
  int dim = 0;
  std::vector<uint16_t> weights;
  std::vector<std::vector<uint16_t>> elements;  // per lookup
  std::vector<uint32_t> expected;
};

constexpr int kPoolDepth = 32;
constexpr uint64_t kDrainCycles = 16;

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

class Bench : public tb::VectorBench<Vtb_fp32> {
 public:
  explicit Bench(uint32_t seed) : tb::VectorBench<Vtb_fp32>(seed, {"add", "mul", "bf16"}) {
    Idle();
    start();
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
  tb::Outcome Run(const std::vector<Vector>& vectors, double issue_rate) {
    std::bernoulli_distribution issue(issue_rate);
    size_t next = 0;
    uint64_t quiet = 0;
    while (next < vectors.size() || quiet < kDrainCycles) {
      Idle();
      bool busy = false;
      if (next < vectors.size() && issue(rng_)) {
        Drive(vectors[next++]);
        busy = true;
      }
      tick();
      Collect();
      quiet = (busy || !drained()) ? 0 : quiet + 1;
    }
    return outcome_;
  }

  // Feeds bags to the pooling lane with random gaps, alternating its two
  // buffers, and reads each finished bag out while the next one accumulates.
  // Two elements of one address are kept at least an add latency apart.
  tb::Outcome RunPool(const std::vector<Bag>& bags, bool weighted) {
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

      tick();
      while (!reads.empty() && cycle_ >= reads.front().cycle + 2) {
        const Read& done = reads.front();
        uint32_t got = top_->pool_out_rd_data;
        uint32_t expected = bags[done.bag].expected[done.addr];
        char text[160];
        std::snprintf(text, sizeof(text), "bag %zu element %d got=%08x expected=%08x", done.bag, done.addr, got,
                      expected);
        outcome_.expect(got == expected, text, cycle_);
        reads.pop_front();
      }
    }
    outcome_.expect(read_bag == bags.size(), "the pooling lane run did not finish", cycle_);
    top_->pool_cfg_weighted = 0;
    return outcome_;
  }

  // Resets with operations in flight, checks that none of them comes out,
  // and issues one operation in the first cycle after the reset.
  tb::Outcome ResetFlush(const std::vector<Vector>& vectors) {
    for (size_t index = 0; index < vectors.size(); ++index) {
      const Vector& vector = vectors[index];
      uint32_t in_flight = 1 + (index % Latency(vector.unit));
      Idle();
      Drive(vector);
      tick();
      Idle();
      for (uint32_t i = 1; i < in_flight; ++i) tick();
      reset_in_flight([this] { return AnyValid(); });
      Drive(vector);
      tick();
      Idle();
      tb::DueQueue& queue = queues_[static_cast<int>(vector.unit)];
      for (uint64_t i = 0; i < kDrainCycles; ++i) {
        Collect();
        tick();
      }
      outcome_.expect(queue.empty(), "the operation after reset never came out", cycle_);
      queue.clear();
    }
    return outcome_;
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

  // Drives the operands and queues the result due at the unit's latency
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
    char text[80];
    std::snprintf(text, sizeof(text), "%s a=%08x b=%08x", UnitName(vector), vector.a, vector.b);
    queues_[static_cast<int>(vector.unit)].push(cycle_ + Latency(vector.unit), {vector.expected}, text);
  }

  bool AnyValid() const { return top_->add_out_valid || top_->mul_out_valid || top_->round_out_valid; }

  void Collect() {
    queues_[0].collect(outcome_, cycle_, top_->add_out_valid, {top_->add_out_result});
    queues_[1].collect(outcome_, cycle_, top_->mul_out_valid, {top_->mul_out_result});
    queues_[2].collect(outcome_, cycle_, top_->round_out_valid, {top_->round_out_value});
  }
};

// VECTOR FILES
bool LoadBags(const std::string& path, std::vector<Bag>* bags, bool* weighted) {
  bool read = tb::read_vectors(path, [&](const std::string& kind, std::istringstream& fields) {
    if (kind == "bag") {
      std::string mode;
      Bag bag;
      size_t count = 0;
      fields >> mode >> bag.dim >> count;
      if (bag.dim < 1 || bag.dim > kPoolDepth || count < 1) return false;
      *weighted = mode == "weighted";
      bags->push_back(bag);
      return true;
    }
    if (bags->empty()) return false;
    Bag& bag = bags->back();
    std::vector<uint32_t> values = tb::hex_fields(fields);
    if (kind == "lookup") {
      if (static_cast<int>(values.size()) != bag.dim + 1) return false;
      bag.weights.push_back(static_cast<uint16_t>(values[0]));
      bag.elements.emplace_back(values.begin() + 1, values.end());
      return true;
    }
    if (kind == "expect") {
      bag.expected = values;
      return static_cast<int>(bag.expected.size()) == bag.dim && !bag.weights.empty();
    }
    return false;
  });
  if (!read) return false;
  for (const Bag& bag : *bags) {
    if (bag.expected.empty()) return false;
  }
  return !bags->empty();
}

bool LoadGroup(const std::string& path, std::vector<Vector>* vectors) {
  bool read = tb::read_vectors(path, [&](const std::string& op, std::istringstream& fields) {
    Vector vector;
    if (op == "add" || op == "sub") {
      vector.unit = Unit::kAdd;
    } else if (op == "mul") {
      vector.unit = Unit::kMul;
    } else if (op == "bf16") {
      vector.unit = Unit::kRound;
    } else {
      return false;
    }
    std::vector<uint32_t> values = tb::hex_fields(fields);
    if (values.size() != 3) return false;
    vector.subtract = op == "sub";
    vector.a = values[0];
    vector.b = values[1];
    vector.expected = values[2];
    vectors->push_back(vector);
    return true;
  });
  return read && !vectors->empty();
}

}  // namespace

int main(int argc, char** argv) {
  tb::GroupRunner runner(argc, argv);
  if (!runner.ready()) return 1;

  std::vector<Vector> directed;
  for (const std::string& name : runner.groups()) {
    tb::Outcome outcome;
    if (name.rfind("pool_", 0) == 0) {
      std::vector<Bag> bags;
      bool weighted = false;
      bool loaded = LoadBags(runner.path(name), &bags, &weighted);
      if (loaded) outcome = Bench(runner.seed()).RunPool(bags, weighted);
      runner.record(name, outcome, loaded);
      continue;
    }
    std::vector<Vector> vectors;
    bool loaded = LoadGroup(runner.path(name), &vectors);
    if (loaded) {
      // Back-to-back issue for directed groups, gaps for random ones
      bool random_group = name.find("random") != std::string::npos || name.find("mixed") != std::string::npos;
      outcome = Bench(runner.seed()).Run(vectors, random_group ? 0.7 : 1.0);
      if (name.find("directed") != std::string::npos)
        directed.insert(directed.end(), vectors.begin(), vectors.begin() + std::min<size_t>(vectors.size(), 40));
    }
    runner.record(name, outcome, loaded);
  }

  tb::Outcome outcome;
  if (!directed.empty()) outcome = Bench(runner.seed()).ResetFlush(directed);
  runner.record("reset_flush", outcome, !directed.empty());
  return runner.finish();
}
