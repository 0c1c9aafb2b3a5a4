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
  uint64_t refused_at_load = 0;   // blocks offered in a key_load cycle
  uint64_t refused_at_flush = 0;  // blocks offered in a flush cycle
  uint64_t flush_deliveries = 0;  // outputs taken in a flush cycle
  uint64_t key_load_cycle = 0;
  uint64_t key_ready_cycle = 0;

  // ONE-CYCLE OVERRIDES
  // Each holds for the next step only. offer_next offers the waiting block
  // even in a key_load or flush cycle, and take_next raises out_ready even in
  // a flush cycle.
  bool offer_next = false;
  bool take_next = false;

  // A random key on the port in every cycle but that of key_load
  bool scramble_key = false;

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
    if (offer_next) offer = !source.empty();
    dut_->in_valid = offer;
    if (offer) {
      to_port(source.front().input, dut_->in_block);
      dut_->in_tag = source.front().tag;
    } else {
      to_port(random_block(), dut_->in_block);
      dut_->in_tag = static_cast<uint8_t>(rng());
    }
    dut_->out_ready = !flush && percent(out_percent);
    if (take_next) dut_->out_ready = 1;
    offer_next = false;
    take_next = false;
    dut_->key_load = key_load;
    to_port(scramble_key && !key_load ? random_block() : key_, dut_->key);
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
  // With offer set, the waiting block is offered in the key_load cycle.
  void load_key(const aes::Key& key, uint32_t gap = 0, bool offer = false) {
    paused_ = keys_valid_;
    uint64_t start = cycle_;
    while (paused_ && (!flight.empty() || offering_)) {
      if (cycle_ - start > kDrainLimit) throw tb::Stop("blocks in flight did not leave before key_load");
      step();
    }
    for (uint32_t n = 0; n < gap; n++) step();
    start_key(key, offer);
    paused_ = false;
    wait_key();
  }

  // One key_load cycle, whatever the key state, with no block in flight
  void start_key(const aes::Key& key, bool offer = false) {
    key_ = key;
    keys_ = aes::expand(key);
    offer_next = offer;
    step(true);
  }

  void wait_key() {
    uint64_t start = cycle_;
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
  bool dut_out_valid() const { return dut_->out_valid; }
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
      key_ready_cycle = cycle_;
    }
    if (!expanding_ && keys_valid_ && !key_ready) fail("key_ready fell without key_load" + at());
    if (!keys_valid_ && !expanding_ && key_ready) fail("key_ready high with no key loaded" + at());
    if (!key_ready && in_ready) fail("in_ready high while key_ready is low" + at());
    if (key_load && !flight.empty()) fail("bench loaded a key with blocks in flight" + at());
    if (key_load && in_ready) fail("in_ready high in a key_load cycle" + at());
    if (flush && in_ready) fail("in_ready high in a flush cycle" + at());
    if (offer && !in_ready && key_load) refused_at_load++;
    if (offer && !in_ready && flush) refused_at_flush++;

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
      if (flush) flush_deliveries++;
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
      key_load_cycle = cycle_;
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

// EDGES OF THE CONTRACT
// The key expansion of a fresh key_load, from its cycle to the first cycle of
// key_ready, as a reference for the restarted and flushed ones.
uint64_t reference_expansion(Bench& bench) {
  bench.load_key(bench.random_block());
  return bench.key_ready_cycle - bench.key_load_cycle;
}

// Waiting blocks are offered in the key_load cycle, with round keys present
// after zero to three idle cycles and during an expansion. They must wait for
// the new round keys.
void test_key_load_refuses(Bench& bench) {
  bench.load_key(bench.random_block());
  auto nonce = random_nonce(bench);
  for (uint32_t n = 0; n < 24; n++) {
    random_timing(bench);
    bench.queue_counters(nonce, 5, 100 * n, bench.draw(1, 40));
    bench.drain();
    bench.in_percent = 100;
    bench.queue_counters(nonce, 5, 100 * n + 50, bench.draw(1, 4));
    bench.load_key(bench.random_block(), n % 4, true);
    bench.drain();
  }
  for (uint32_t n = 0; n < 8; n++) {
    bench.queue_counters(nonce, 6, 100 * n, bench.draw(1, 10));
    bench.start_key(bench.random_block(), true);
    bench.run(bench.draw(0, 6));
    bench.start_key(bench.random_block(), true);
    bench.wait_key();
    bench.drain();
  }
  if (bench.refused_at_load != 40)
    bench.fail(std::to_string(bench.refused_at_load) + " blocks refused in key_load cycles, expected 40");
}

// A waiting block is offered in the flush cycle at a random point of a
// stream, and stays offered after it. It is accepted after the flush and
// encrypted under the same round keys.
void test_flush_refuses(Bench& bench) {
  bench.load_key(bench.random_block());
  for (uint32_t n = 0; n < 40; n++) {
    random_timing(bench);
    if (n % 2) bench.in_percent = bench.out_percent = 100;
    bench.queue_counters(random_nonce(bench), 7, bench.draw(0, 1u << 20), bench.draw(2, 60));
    bench.run(bench.draw(0, 30));
    if (bench.source.empty()) bench.queue(bench.random_block());
    bench.offer_next = true;
    bench.step(false, true);
    bench.run(bench.draw(0, 3));
    random_timing(bench);
    bench.drain();
  }
  if (bench.refused_at_flush != 40)
    bench.fail(std::to_string(bench.refused_at_flush) + " blocks refused in flush cycles, expected 40");
}

// The key port carries a random value in every cycle but that of key_load,
// through each expansion and the streams under it.
void test_key_port_after_load(Bench& bench) {
  bench.scramble_key = true;
  expect_typed(bench, "000102030405060708090a0b0c0d0e0f", "00112233445566778899aabbccddeeff",
               "69c4e0d86a7b0430d8cdb78070b4c55a");
  for (uint32_t n = 0; n < 8; n++) {
    bench.load_key(bench.random_block(), bench.draw(0, 3));
    if (n >= 4) random_timing(bench);
    bench.queue_counters(random_nonce(bench), bench.draw(0, 7), bench.draw(0, 1u << 22), 300);
    bench.drain();
  }
  for (uint32_t n = 0; n < 4; n++) {
    bench.start_key(bench.random_block());
    bench.run(bench.draw(0, 8));
    bench.start_key(bench.random_block());
    bench.wait_key();
    bench.queue_counters(random_nonce(bench), 1, 0, 50);
    bench.drain();
  }
}

// A second key_load 1 to L cycles after the first, where L is the length of a
// fresh expansion, with waiting blocks offered in both key_load cycles and in
// between. key_ready rises L cycles after the second load, and the stream is
// that of the second key. Run twice, once with the key port scrambled.
void test_key_load_restart(Bench& bench) {
  uint64_t expansion = reference_expansion(bench);
  auto nonce = random_nonce(bench);
  for (int pass = 0; pass < 2; pass++) {
    bench.scramble_key = pass == 1;
    for (uint32_t d = 1; d <= expansion; d++) {
      random_timing(bench);
      bench.queue_counters(nonce, 4, 1000 * pass + 50 * d, bench.draw(1, 30));
      bench.start_key(bench.random_block(), true);
      bench.run(d - 1);
      bench.start_key(bench.random_block(), true);
      bench.wait_key();
      uint64_t length = bench.key_ready_cycle - bench.key_load_cycle;
      if (length != expansion)
        bench.fail("key_ready rose " + std::to_string(length) + " cycles after a key_load " + std::to_string(d) +
                   " cycles into an expansion, a fresh one takes " + std::to_string(expansion));
      bench.drain();
    }
  }
}

// A flush 1 to L - 1 cycles after key_load, with a waiting block offered in
// the flush cycle, and once two flushes in a row. key_ready still rises L
// cycles after the load, and the stream after it is right.
void test_flush_during_expansion(Bench& bench) {
  uint64_t expansion = reference_expansion(bench);
  auto nonce = random_nonce(bench);
  uint64_t flushes = 0;
  for (uint32_t d = 1; d < expansion; d++) {
    random_timing(bench);
    bench.queue_counters(nonce, 3, 50 * d, bench.draw(1, 30));
    bench.start_key(bench.random_block());
    bench.run(d - 1);
    uint32_t count = d == expansion / 2 && d + 1 < expansion ? 2 : 1;
    for (uint32_t n = 0; n < count; n++) {
      bench.offer_next = true;
      bench.step(false, true);
      flushes++;
    }
    bench.wait_key();
    uint64_t length = bench.key_ready_cycle - bench.key_load_cycle;
    if (length != expansion)
      bench.fail("key_ready rose " + std::to_string(length) + " cycles after key_load with a flush " +
                 std::to_string(d) + " cycles in, a fresh expansion takes " + std::to_string(expansion));
    bench.drain();
  }
  if (bench.refused_at_flush != flushes)
    bench.fail(std::to_string(bench.refused_at_flush) + " blocks refused in " + std::to_string(flushes) +
               " flush cycles");
}

// The output is taken in the flush cycle, behind a held output with the
// pipeline full or in a running stream. That block is delivered, nothing else
// accepted before the flush comes out, and the blocks still waiting follow
// under the same round keys.
void test_flush_takes_output(Bench& bench) {
  bench.load_key(bench.random_block());
  uint64_t deep = 0;
  for (uint32_t n = 0; n < 40; n++) {
    random_timing(bench);
    if (n % 3 == 0) bench.out_percent = 0;
    if (n % 3 == 1) bench.in_percent = bench.out_percent = 100;
    bench.queue_counters(random_nonce(bench), 2, bench.draw(0, 1u << 20), bench.draw(1, 60));
    bench.run(bench.draw(0, 30));
    if (bench.source.empty() && bench.flight.empty()) bench.queue_counters(random_nonce(bench), 2, 0, 4);
    uint64_t start = bench.cycle();
    while (!bench.dut_out_valid()) {
      if (bench.cycle() - start > kDrainLimit) throw tb::Stop("no output before the flush");
      bench.step();
    }
    if (bench.flight.size() > 1) deep++;
    uint64_t before = bench.flush_deliveries;
    bench.take_next = true;
    bench.offer_next = true;
    bench.step(false, true);
    if (bench.flush_deliveries != before + 1) bench.fail("output not taken in flush " + std::to_string(n));
    bench.run(bench.draw(0, 3));
    random_timing(bench);
    bench.drain();
  }
  if (deep < 20) bench.fail("only " + std::to_string(deep) + " of 40 flushes had more than one block in flight");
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
      {"key_load_refuses_block" + kSuffix, test_key_load_refuses},
      {"flush_refuses_block" + kSuffix, test_flush_refuses},
      {"key_port_after_load" + kSuffix, test_key_port_after_load},
      {"key_load_restart" + kSuffix, test_key_load_restart},
      {"flush_during_expansion" + kSuffix, test_flush_during_expansion},
      {"flush_takes_output" + kSuffix, test_flush_takes_output},
  };
  return list;
}

}  // namespace

int main(int argc, char** argv) { return tb::run_unit_test<Bench>(argc, argv, tests()); }
