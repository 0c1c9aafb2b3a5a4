#include <cstdio>
#include <deque>
#include <random>
#include <string>
#include <vector>

#include "Vtb_aes.h"
#include "ldm_aes.h"
#include "unit_bench.h"

namespace {

namespace aes = ldm::aes;

// The LB build of the bench defines TB_BLOCK_CYCLES as 1.
#ifndef TB_BLOCK_CYCLES
#define TB_BLOCK_CYCLES 2
#endif
constexpr uint32_t kBlockCycles = TB_BLOCK_CYCLES;
const std::string kSuffix = kBlockCycles == 1 ? "_lb" : "_lq";

constexpr uint32_t kTagMask = 0xFF;
constexpr uint64_t kKeyLimit = 2000;     // cycles allowed for a key expansion
constexpr uint64_t kDrainLimit = 20000;  // cycles without an output while blocks are in flight

std::string hex(const aes::Block& block) {
  std::string out;
  char pair[3];
  for (uint8_t byte : block) {
    std::snprintf(pair, sizeof pair, "%02x", byte);
    out += pair;
  }
  return out;
}

aes::Block block_of(const char* text) {
  aes::Block block{};
  for (uint32_t n = 0; n < 16; n++) block[n] = static_cast<uint8_t>(std::stoul(std::string(text + 2 * n, 2), nullptr, 16));
  return block;
}

// FIPS-197 byte 0 sits in bits 127 to 120 of a port.
void to_port(const aes::Block& block, VlWide<4>& port) {
  for (uint32_t w = 0; w < 4; w++) port[w] = 0;
  for (uint32_t b = 0; b < 16; b++) port[(15 - b) / 4] |= uint32_t(block[b]) << (8 * ((15 - b) % 4));
}

aes::Block from_port(const VlWide<4>& port) {
  aes::Block block;
  for (uint32_t b = 0; b < 16; b++) block[b] = static_cast<uint8_t>(port[(15 - b) / 4] >> (8 * ((15 - b) % 4)));
  return block;
}

struct Item {
  aes::Block input{};
  uint32_t tag = 0;
};

struct Flight {
  aes::Block input{};
  aes::Block expected{};
  uint32_t tag = 0;
  uint64_t accepted = 0;
};

class Bench : public tb::UnitBench<Vtb_aes> {
 public:
  Bench(const std::string& name, uint64_t seed)
      : tb::UnitBench<Vtb_aes>(name, seed), rng(seed), timing(seed ^ 0x5DEECE66Dull) {}

  // Stimulus and timing draw from their own streams, so a seed gives the same
  // blocks whatever the timing of the design.
  std::mt19937_64 rng;
  std::mt19937_64 timing;

  // TIMING SETTINGS
  uint32_t in_percent = 100;   // chance that a waiting block is offered
  uint32_t out_percent = 100;  // chance of out_ready

  // RECORDS
  std::deque<Item> source;
  std::deque<Flight> flight;
  std::vector<uint64_t> accept_cycles;
  std::vector<uint64_t> output_cycles;
  std::vector<uint64_t> latencies;
  uint64_t accepted = 0;
  uint64_t delivered = 0;
  uint64_t stall_cycles = 0;  // cycles with out_valid held by out_ready low

  uint32_t draw(uint32_t lo, uint32_t hi) { return std::uniform_int_distribution<uint32_t>(lo, hi)(rng); }

  aes::Block random_block() {
    aes::Block block;
    for (uint8_t& byte : block) byte = static_cast<uint8_t>(rng());
    return block;
  }

  uint32_t next_tag() { return tag_++ & kTagMask; }

  // RESET
  // The port checks of reset run in every held cycle. Returns with rst_n high
  // before the first cycle after reset. rst_n is raised for one evaluation
  // first, because a random initial state may start it low with no edge.
  void reset(uint32_t cycles = 5) {
    sim_.edge(false);
    dut_->rst_n = 1;
    dut_->eval();
    dut_->rst_n = 0;
    dut_->key_load = 0;
    dut_->flush = 0;
    dut_->in_valid = 1;
    dut_->out_ready = 1;
    dut_->eval();
    for (uint32_t n = 0; n < cycles; n++) {
      if (dut_->in_ready) fail("in_ready high in reset at cycle " + std::to_string(cycle_));
      if (dut_->out_valid) fail("out_valid high in reset at cycle " + std::to_string(cycle_));
      if (dut_->key_ready) fail("key_ready high in reset at cycle " + std::to_string(cycle_));
      if (dut_->busy) fail("busy high in reset at cycle " + std::to_string(cycle_));
      tick();
      sim_.edge(false);
    }
    dut_->in_valid = 0;
    dut_->rst_n = 1;
    dut_->eval();
    source.clear();
    flight.clear();
    offering_ = false;
    paused_ = false;
    keys_valid_ = false;
    expanding_ = false;
    previous_ = Seen();
  }

  // ONE CLOCK
  // Inputs are applied after the falling edge and the outputs read before the
  // rising edge, where the handshakes of the cycle take effect.
  void step(bool key_load = false, bool flush = false) {
    sim_.edge(false);

    bool offer = !flush && !source.empty() && (offering_ || (!paused_ && percent(in_percent)));
    dut_->in_valid = offer;
    if (offer) {
      to_port(source.front().input, dut_->in_block);
      dut_->in_tag = source.front().tag;
    } else {
      to_port(random_block(), dut_->in_block);
      dut_->in_tag = static_cast<uint8_t>(rng());
    }
    dut_->out_ready = !flush && percent(out_percent);
    dut_->key_load = key_load;
    to_port(key_, dut_->key);
    dut_->flush = flush;
    dut_->eval();

    observe(offer, key_load, flush);

    sim_.edge(true);
    cycle_++;
    if (sim_.context->gotError()) fail("assertion failed in the simulator");
  }

  // KEY
  // Offers no new block until every block in flight has left, loads the key
  // and waits for key_ready. The key is held on its port until the next load.
  // Without round keys a waiting block is offered beside key_load, since
  // in_ready must stay low.
  void load_key(const aes::Key& key, uint32_t gap = 0) {
    paused_ = keys_valid_;
    uint64_t start = cycle_;
    while (paused_ && (!flight.empty() || offering_)) {
      if (cycle_ - start > kDrainLimit) throw tb::Stop("blocks in flight did not leave before key_load");
      step();
    }
    for (uint32_t n = 0; n < gap; n++) step();
    key_ = key;
    keys_ = aes::expand(key);
    step(true);
    paused_ = false;
    start = cycle_;
    while (!keys_valid_) {
      if (cycle_ - start > kKeyLimit) throw tb::Stop("key_ready not high " + std::to_string(kKeyLimit) + " cycles after key_load");
      step();
    }
  }

  // STREAMS
  void queue(const aes::Block& input) { source.push_back({input, next_tag()}); }

  void queue_counters(const std::array<uint8_t, 8>& nonce, uint32_t table, uint32_t first, uint32_t count) {
    for (uint32_t j = first; j < first + count; j++) queue(aes::counter_block(nonce, table, j));
  }

  // Runs until every queued block has come out.
  void drain() {
    uint64_t last = cycle_;
    uint64_t seen = delivered + accepted;
    while (!source.empty() || !flight.empty()) {
      step();
      if (delivered + accepted != seen) {
        seen = delivered + accepted;
        last = cycle_;
      }
      if (cycle_ - last > kDrainLimit)
        throw tb::Stop(std::to_string(flight.size()) + " blocks in flight and " + std::to_string(source.size()) +
                       " waiting, no handshake for " + std::to_string(kDrainLimit) + " cycles");
    }
  }

  void run(uint32_t cycles) {
    for (uint32_t n = 0; n < cycles; n++) step();
  }

  // Drops the waiting blocks with the flush, as a producer that restarts.
  void flush() {
    step(false, true);
    source.clear();
  }

  void clear_records() {
    accept_cycles.clear();
    output_cycles.clear();
    latencies.clear();
  }

  bool keys_valid() const { return keys_valid_; }
  bool dut_busy() const { return dut_->busy; }
  const aes::RoundKeys& keys() const { return keys_; }
  aes::Block last_output() const { return last_output_; }

 private:
  struct Seen {
    bool out_valid = false;
    bool out_ready = false;
    bool flush = false;
    aes::Block out_block{};
    uint32_t out_tag = 0;
  };

  bool percent(uint32_t chance) { return std::uniform_int_distribution<uint32_t>(0, 99)(timing) < chance; }

  std::string at() const { return " at cycle " + std::to_string(cycle_); }

  void observe(bool offer, bool key_load, bool flush) {
    bool in_ready = dut_->in_ready;
    bool out_valid = dut_->out_valid;
    bool out_ready = dut_->out_ready;
    bool key_ready = dut_->key_ready;
    aes::Block out_block = from_port(dut_->out_block);
    uint32_t out_tag = dut_->out_tag;

    // Key state
    if (expanding_ && key_ready) {
      expanding_ = false;
      keys_valid_ = true;
    }
    if (!expanding_ && keys_valid_ && !key_ready) fail("key_ready fell without key_load" + at());
    if (!keys_valid_ && !expanding_ && key_ready) fail("key_ready high with no key loaded" + at());
    if (!key_ready && in_ready) fail("in_ready high while key_ready is low" + at());
    if (key_load && !flight.empty()) fail("bench loaded a key with blocks in flight" + at());

    // Held output
    if (previous_.out_valid && !previous_.out_ready && !previous_.flush) {
      if (!out_valid)
        fail("out_valid dropped without out_ready" + at());
      else if (out_block != previous_.out_block || out_tag != previous_.out_tag)
        fail("held output changed" + at());
    }
    if (previous_.flush && out_valid) fail("out_valid in the cycle after flush" + at());

    // Busy is a key expansion or a block in flight or held
    bool expect_busy = expanding_ || !flight.empty();
    if (bool(dut_->busy) != expect_busy)
      fail(std::string("busy ") + (dut_->busy ? "high" : "low") + " with " + std::to_string(flight.size()) +
           " blocks in flight" + (expanding_ ? " during key expansion" : "") + at());

    // Output
    if (out_valid && flight.empty()) fail("out_valid with no block in flight, block " + hex(out_block) + at());
    if (out_valid && out_ready && !flight.empty()) {
      const Flight& head = flight.front();
      if (out_block != head.expected || out_tag != head.tag) {
        fail("block " + std::to_string(delivered) + " input " + hex(head.input) + " tag " + std::to_string(head.tag) +
             ": expected " + hex(head.expected) + ", seen " + hex(out_block) + " tag " + std::to_string(out_tag) +
             at());
      }
      latencies.push_back(cycle_ - head.accepted);
      output_cycles.push_back(cycle_);
      last_output_ = out_block;
      flight.pop_front();
      delivered++;
    }
    if (out_valid && !out_ready) stall_cycles++;

    // Input
    offering_ = offer && !in_ready;
    if (offer && in_ready) {
      if (!keys_valid_) fail("block accepted with no key" + at());
      const Item& item = source.front();
      flight.push_back({item.input, aes::encrypt(keys_, item.input), item.tag, cycle_});
      accept_cycles.push_back(cycle_);
      source.pop_front();
      accepted++;
    }

    // The flush drops everything in flight at this edge.
    if (flush) {
      flight.clear();
      offering_ = false;
    }
    if (key_load) {
      expanding_ = true;
      keys_valid_ = false;
    }

    previous_.out_valid = out_valid;
    previous_.out_ready = out_ready;
    previous_.flush = flush;
    previous_.out_block = out_block;
    previous_.out_tag = out_tag;
  }

  aes::Key key_{};
  aes::RoundKeys keys_{};
  bool keys_valid_ = false;
  bool expanding_ = false;
  bool offering_ = false;
  bool paused_ = false;
  uint32_t tag_ = 0;
  aes::Block last_output_{};
  Seen previous_;
};

using Test = tb::Test<Bench>;

std::array<uint8_t, 8> random_nonce(Bench& bench) {
  std::array<uint8_t, 8> nonce;
  for (uint8_t& byte : nonce) byte = static_cast<uint8_t>(bench.rng());
  return nonce;
}

void random_timing(Bench& bench) {
  bench.in_percent = bench.draw(20, 100);
  bench.out_percent = bench.draw(10, 100);
}

// Expected blocks typed in from the documents, besides the model's own.
void expect_typed(Bench& bench, const char* key, const char* input, const char* output) {
  bench.load_key(block_of(key));
  bench.queue(block_of(input));
  bench.drain();
  if (bench.last_output() != block_of(output))
    bench.fail(std::string("key ") + key + " input " + input + ": expected " + output + ", seen " +
               hex(bench.last_output()));
}

// KNOWN ANSWERS
// FIPS-197, Advanced Encryption Standard, Appendix B and Appendix C.1
void test_fips197(Bench& bench) {
  expect_typed(bench, "2b7e151628aed2a6abf7158809cf4f3c", "3243f6a8885a308d313198a2e0370734",
               "3925841d02dc09fbdc118597196a0b32");
  expect_typed(bench, "000102030405060708090a0b0c0d0e0f", "00112233445566778899aabbccddeeff",
               "69c4e0d86a7b0430d8cdb78070b4c55a");
  expect_typed(bench, "2b7e151628aed2a6abf7158809cf4f3c", "3243f6a8885a308d313198a2e0370734",
               "3925841d02dc09fbdc118597196a0b32");
}

// NIST SP 800-38A, Recommendation for Block Cipher Modes of Operation,
// Appendix F.5.1: the four CTR-AES128 output blocks, back to back.
void test_sp800_38a(Bench& bench) {
  const char* counters[4] = {"f0f1f2f3f4f5f6f7f8f9fafbfcfdfeff", "f0f1f2f3f4f5f6f7f8f9fafbfcfdff00",
                             "f0f1f2f3f4f5f6f7f8f9fafbfcfdff01", "f0f1f2f3f4f5f6f7f8f9fafbfcfdff02"};
  const char* outputs[4] = {"ec8cdf7398607cb0f2d21675ea9ea1e4", "362b7c3c6773516318a077d7fc5073ae",
                            "6a2cc3787889374fbeb4c81b17ba6c44", "e89c399ff0f198c6d40a31db156cabfe"};
  bench.load_key(block_of("2b7e151628aed2a6abf7158809cf4f3c"));
  for (int round = 0; round < 2; round++) {
    for (const char* counter : counters) bench.queue(block_of(counter));
    std::vector<aes::Block> seen;
    uint64_t first = bench.delivered;
    while (!bench.source.empty() || !bench.flight.empty()) {
      uint64_t before = bench.delivered;
      bench.step();
      if (bench.delivered != before) seen.push_back(bench.last_output());
      if (bench.cycle() > 100000) throw tb::Stop("F.5.1 blocks did not come out");
    }
    for (size_t n = 0; n < 4; n++)
      if (n >= seen.size() || seen[n] != block_of(outputs[n]))
        bench.fail("F.5.1 output block " + std::to_string(n + 1) + " of round " + std::to_string(round) +
                   ": expected " + outputs[n] + ", seen " + (n < seen.size() ? hex(seen[n]) : "nothing"));
    if (bench.delivered - first != 4) bench.fail("F.5.1 gave " + std::to_string(bench.delivered - first) + " blocks");
    random_timing(bench);
  }
}

// RANDOM KEYS
// Counter blocks of random nonces, tables and pair indices under eight keys,
// the first half at full rate and the rest with random timing. The last key
// takes j up to 2^32 - 2.
void test_random_keys(Bench& bench) {
  for (int n = 0; n < 8; n++) {
    bench.load_key(bench.random_block(), bench.draw(0, 3));
    if (n >= 4) random_timing(bench);
    uint32_t first = n == 7 ? 0xFFFFFFFFu - 1000 : bench.draw(0, 1u << 22);
    bench.queue_counters(random_nonce(bench), bench.draw(0, 7), first, 1000);
    bench.drain();
  }
  if (bench.delivered != 8000) bench.fail("delivered " + std::to_string(bench.delivered) + " of 8000 blocks");
}

// FULL RATE
// With in_valid and out_ready always high, a block is accepted every
// BLOCK_CYCLES cycles and leaves at the same rate, each after the same latency.
void test_full_rate(Bench& bench) {
  bench.load_key(bench.random_block());
  const uint32_t blocks = 2000;
  bench.queue_counters(random_nonce(bench), 1, 0, blocks);
  bench.clear_records();
  bench.drain();

  const auto& accepts = bench.accept_cycles;
  const auto& outputs = bench.output_cycles;
  if (accepts.size() != blocks || outputs.size() != blocks) {
    bench.fail("counted " + std::to_string(accepts.size()) + " accepts and " + std::to_string(outputs.size()) +
               " outputs of " + std::to_string(blocks));
    return;
  }
  uint64_t span = accepts.back() - accepts.front();
  if (span != uint64_t(blocks - 1) * kBlockCycles)
    bench.fail(std::to_string(blocks) + " blocks accepted over " + std::to_string(span + 1) + " cycles, expected " +
               std::to_string((blocks - 1) * kBlockCycles + 1));
  for (size_t n = 1; n < blocks; n++) {
    if (accepts[n] - accepts[n - 1] != kBlockCycles) {
      bench.fail("accept " + std::to_string(n) + " came " + std::to_string(accepts[n] - accepts[n - 1]) +
                 " cycles after the one before");
      break;
    }
    if (outputs[n] - outputs[n - 1] != kBlockCycles) {
      bench.fail("output " + std::to_string(n) + " came " + std::to_string(outputs[n] - outputs[n - 1]) +
                 " cycles after the one before");
      break;
    }
  }
  for (uint64_t latency : bench.latencies)
    if (latency != bench.latencies.front()) {
      bench.fail("latency " + std::to_string(latency) + " after " + std::to_string(bench.latencies.front()));
      break;
    }
  if (bench.stall_cycles) bench.fail(std::to_string(bench.stall_cycles) + " held output cycles with out_ready high");
  std::printf("full rate: %u blocks in %llu cycles, latency %llu cycles\n", blocks,
              static_cast<unsigned long long>(span + 1), static_cast<unsigned long long>(bench.latencies.front()));
}

// BACKPRESSURE
// Random out_ready and in_valid gaps at several mixes, and long stretches of
// out_ready low that fill the pipeline behind a held output.
void test_backpressure(Bench& bench) {
  bench.load_key(bench.random_block());
  auto nonce = random_nonce(bench);
  uint32_t pair = 0;
  const uint32_t mixes[][2] = {{100, 50}, {50, 100}, {90, 10}, {30, 30}, {100, 95}, {60, 80}};
  for (const auto& mix : mixes) {
    bench.in_percent = mix[0];
    bench.out_percent = mix[1];
    bench.queue_counters(nonce, 2, pair, 600);
    pair += 600;
    bench.drain();
  }
  for (int n = 0; n < 10; n++) {
    bench.in_percent = 100;
    bench.out_percent = 0;
    bench.queue_counters(nonce, 2, pair, 64);
    pair += 64;
    bench.run(bench.draw(5, 80));
    bench.out_percent = bench.draw(1, 100);
    bench.drain();
  }
  if (!bench.stall_cycles) bench.fail("no output was ever held");
}

// KEY CHANGE
// Streams under a new key after the last block of the old one, from the first
// cycle allowed, with the same key loaded twice once.
void test_key_change(Bench& bench) {
  aes::Key key = bench.random_block();
  for (int n = 0; n < 12; n++) {
    if (n != 5) key = bench.random_block();
    bench.load_key(key, n % 3 == 0 ? 0 : bench.draw(1, 20));
    random_timing(bench);
    if (n % 2) bench.in_percent = bench.out_percent = 100;
    bench.queue_counters(random_nonce(bench), bench.draw(0, 7), bench.draw(0, 1000), bench.draw(1, 200));
    bench.drain();
  }
}

// FLUSH
// A flush at a random point of a stream, with a held output or while the
// stream still runs. Nothing accepted before it comes out, and the next
// stream, under the same round keys, is right.
void test_flush(Bench& bench) {
  bench.load_key(bench.random_block());
  for (int n = 0; n < 40; n++) {
    random_timing(bench);
    if (n % 4 == 0) bench.out_percent = 0;
    bench.queue_counters(random_nonce(bench), bench.draw(0, 7), bench.draw(0, 1u << 20), bench.draw(1, 100));
    bench.run(bench.draw(0, 40));
    bench.flush();
    if (n % 5 == 1) bench.flush();
    bench.run(bench.draw(0, 3));
    random_timing(bench);
    bench.queue_counters(random_nonce(bench), bench.draw(0, 7), bench.draw(0, 1u << 20), bench.draw(1, 50));
    bench.drain();
  }
  // A flush with nothing in flight
  bench.flush();
  bench.queue(bench.random_block());
  bench.drain();
}

// RESET
// A reset in mid-stream, then key_load and a block offered in the first cycle
// after reset, and a stream under the new key.
void test_reset(Bench& bench) {
  for (int n = 0; n < 12; n++) {
    bench.load_key(bench.random_block());
    random_timing(bench);
    bench.queue_counters(random_nonce(bench), 3, bench.draw(0, 5000), bench.draw(10, 100));
    bench.run(bench.draw(1, 60));
    bench.reset(bench.draw(1, 5));

    bench.queue(bench.random_block());
    bench.in_percent = 100;
    aes::Key key = bench.random_block();
    bench.load_key(key);
    bench.drain();
    random_timing(bench);
    bench.queue_counters(random_nonce(bench), 3, 0, bench.draw(10, 100));
    bench.drain();
  }
}

// The first cycle after reset brings key_load and a block together, and the
// block waits for the round keys.
void test_first_cycle(Bench& bench) {
  bench.queue(block_of("00112233445566778899aabbccddeeff"));
  bench.load_key(block_of("000102030405060708090a0b0c0d0e0f"));
  bench.drain();
  if (bench.last_output() != block_of("69c4e0d86a7b0430d8cdb78070b4c55a"))
    bench.fail("C.1 block after reset gave " + hex(bench.last_output()));
}

// TAGS
// Every bench check follows the tags. Here they count through all 256 values
// twice under random timing with a flush between.
void test_tags(Bench& bench) {
  bench.load_key(bench.random_block());
  random_timing(bench);
  for (int n = 0; n < 512; n++) bench.queue(bench.random_block());
  bench.drain();
  bench.queue_counters(random_nonce(bench), 0, 0, 30);
  bench.run(10);
  bench.flush();
  random_timing(bench);
  for (int n = 0; n < 300; n++) bench.queue(bench.random_block());
  bench.drain();
}

// BUSY
// busy is checked every cycle. Here one block is held at the output for a
// long time, then single blocks and short bursts end with busy falling.
void test_busy(Bench& bench) {
  bench.load_key(bench.random_block());
  bench.out_percent = 0;
  bench.queue(bench.random_block());
  bench.run(200);
  if (!bench.dut_busy()) bench.fail("busy low with a held output");
  bench.out_percent = 100;
  bench.drain();
  bench.run(3);
  for (int n = 0; n < 20; n++) {
    random_timing(bench);
    for (uint32_t b = bench.draw(1, 6); b; b--) bench.queue(bench.random_block());
    bench.drain();
    bench.run(bench.draw(0, 4));
  }
}

const std::vector<Test>& tests() {
  static const std::vector<Test> list = {
      {"fips197_kat" + kSuffix, test_fips197},
      {"sp800_38a_ctr" + kSuffix, test_sp800_38a},
      {"random_keys" + kSuffix, test_random_keys},
      {"full_rate" + kSuffix, test_full_rate},
      {"backpressure" + kSuffix, test_backpressure},
      {"key_change" + kSuffix, test_key_change},
      {"flush_mid_stream" + kSuffix, test_flush},
      {"reset_mid_stream" + kSuffix, test_reset},
      {"first_cycle_after_reset" + kSuffix, test_first_cycle},
      {"tags_in_order" + kSuffix, test_tags},
      {"busy_after_last" + kSuffix, test_busy},
  };
  return list;
}

}  // namespace

int main(int argc, char** argv) { return tb::run_unit_test<Bench>(argc, argv, tests()); }
