#pragma once

#include <cstdint>
#include <functional>
#include <map>
#include <random>
#include <string>
#include <vector>

#include "bench.h"

// MEMORY MAP
constexpr uint32_t kRingBase = 0x00010000;
constexpr uint32_t kTdescBase = 0x00020000;
constexpr uint32_t kOffsetsBase = 0x00030000;
constexpr uint32_t kFenceWord = 0x00060000;
constexpr uint32_t kIndicesBase = 0x00100000;
constexpr uint32_t kWeightsBase = 0x00140000;
constexpr uint32_t kPooledBase = 0x00200000;  // LQ pooled vectors
constexpr uint32_t kTableBase = 0x01000000;
constexpr uint32_t kTableSpan = 0x00100000;
constexpr uint32_t kSnapshotBase = 0x01800000;  // LQ snapshots
constexpr uint32_t kStateBase = 0x03000000;
constexpr uint32_t kStateSpan = 0x00040000;

struct Table {
  uint32_t number = 0;
  uint32_t base = 0;
  uint32_t rows = 0;
  uint32_t dim = 0;
  uint32_t frac = 0;  // LQ fraction bits
  uint32_t stride = 0;
  uint32_t optimizer = 0;  // 0 SGD, 1 row-wise Adagrad
  uint32_t snap = 0;       // LQ snapshot rows
  uint32_t state = 0;
  uint32_t lr = 0;      // binary32 in LB
  uint32_t eps = 0;     // binary32 in LB
  uint32_t optcfg = 0;  // LQ shifts

  uint32_t row_address(uint32_t row) const { return base + row * stride; }
  uint32_t state_address(uint32_t row) const { return state + 4 * row; }
};

struct Gather {
  uint32_t table = 0;
  uint32_t pool = 0;
  uint32_t start = 0;
  bool irq = true;
  uint32_t offsets = kOffsetsBase;
  uint32_t indices = kIndicesBase;
  uint32_t weights = kWeightsBase;
  uint32_t pooled = 0;  // LQ pooled vectors
  std::vector<uint32_t> offs;  // B + 1 entries
  std::vector<uint32_t> idx;
  std::vector<int16_t> w;
  uint32_t bags() const { return offs.empty() ? 0 : static_cast<uint32_t>(offs.size() - 1); }
};

struct Fence {
  bool wait = true;
  bool irq = true;
  uint32_t addr = kFenceWord;
  uint32_t mask = 0xFFFFFFFF;
  uint32_t value = 0;
  uint32_t interval = 0;
  uint32_t limit = 0;
};

// Bag list and output areas of the job in the given slot (0 to 15).
Gather gather_slot(uint32_t slot);

// TABLES
Table make_table(uint32_t number, uint32_t dim, uint32_t rows, uint32_t base_offset = 0, uint32_t stride = 0);
void write_table(Bench& bench, const Table& table);
// bfloat16 values of ordinary magnitude, with signs and exponents spread so
// that sums round, cancel and carry
uint16_t random_bf16(Bench& bench);
// Also subnormals, signed zeros, infinities and NaNs
uint16_t special_bf16(Bench& bench);
void fill_rows(Bench& bench, const Table& table, const std::vector<uint32_t>& rows,
               const std::function<uint16_t(uint32_t row, uint32_t element)>& value);
void fill_random(Bench& bench, const Table& table);
// Rows that the given bag lists look up, each once
std::vector<uint32_t> used_rows(const Gather& gather, uint32_t rows);

// BAG LISTS
// Random bags of 0 to max_lookups lookups over the table's rows.
void random_bags(Bench& bench, Gather& gather, uint32_t bags, uint32_t min_lookups, uint32_t max_lookups,
                 uint32_t rows, int empty_percent = 10);
void bags_from_lengths(Bench& bench, Gather& gather, const std::vector<uint32_t>& lengths, uint32_t rows);
void write_lists(Bench& bench, const Gather& gather);

// DESCRIPTORS
void write_descriptor(Bench& bench, uint32_t ring_index, const uint32_t words[16]);
void write_gather(Bench& bench, uint32_t ring_index, const Gather& gather);
void write_fence(Bench& bench, uint32_t ring_index, const Fence& fence);
void write_raw(Bench& bench, uint32_t ring_index, uint32_t control, const std::vector<uint32_t>& words = {});
uint32_t pooled_bytes(const Gather& gather, uint32_t dim);

// Standard set-up: ring of 2^size entries at kRingBase, table descriptors at kTdescBase.
void standard_setup(Bench& bench, uint32_t size = 4);
// Wait states on the AHB (LQ), or the busy system below (LB)
void busy_memory(Bench& bench, int latency = 12);
// Wait states in percent of the cycles and up to max_waits long on the AHB
// (LQ), or gaps of that share on every AXI4 channel with read jitter up to
// max_waits and reordered, interleaved read data (LB)
void memory_waits(Bench& bench, int percent, int max_waits);
// Busy memory and receiver: reordered and interleaved read data, gaps on
// every channel and a receiver that stalls
void busy_system(Bench& bench, int latency = 12);
// Runs the given jobs already written at the producer index and waits for them.
void run_jobs(Bench& bench, uint32_t count);

// GATHER JOBS
// A GATHER in the given slot of random bags of 1 to max_lookups lookups
Gather small_gather(Bench& bench, uint32_t slot, uint32_t table, uint32_t rows, uint32_t bags, uint32_t max_lookups);
// Five tables of several dims and alignments, one GATHER of each with the
// given pooling. every_length gives bags of every length from 0 to 32, and
// special adds extreme weights and, in LB, special bfloat16 rows.
void gather_modes(Bench& bench, uint32_t pool, bool every_length, bool special);

// FAILED JOBS
// A small GATHER in slot 15 that must run correctly after every failure
Gather good_job(Bench& bench);
// The state left by a failed job: halted ring, error interrupt, ERR
// registers, and no job started while halted.
void expect_halt(Bench& bench, size_t total);
// Clears the fault and the interrupt, resumes and waits for the next job.
void resume_and_run(Bench& bench, size_t total);
// Runs a failing job followed by the good job. With check_no_reads, the
// failing job may read no bag list, row or pooled vector.
void fail_then_recover(Bench& bench, const std::function<void(uint32_t)>& write_bad, bool check_no_reads = false);
// Writes the GATHER base at the ring index with the given edit of its words
std::function<void(uint32_t)> gather_with(Bench& bench, const Gather& base, std::function<void(uint32_t*)> edit);

// Q-CHANNEL
// Lowers QREQn and waits for the answer
qch::Controller::Answer ask_quiesce(Bench& bench);
void release_quiesce(Bench& bench);
void expect_deny(Bench& bench, const char* when);
void expect_accept(Bench& bench, const char* when);
// A doorbell that the bench starts itself, with the model told of the write
void start_doorbell(Bench& bench, uint32_t jobs);
// After an accept: no job starts and nothing moves on the bus.
void hold_stopped(Bench& bench, size_t statuses, const char* what);
// The domain is reset with memory kept while the request is accepted. The
// accept stopped the engine, so the model loses no job with the reset.
// Software then points CMD_BASE at the first entry not consumed, copies the
// pending entries behind it in order and rings the doorbell for them.
void power_cycle(Bench& bench, uint32_t irq_enable);
// Bag lists of 16 to 32 lookups of 64-element rows, to keep a job running
Gather long_gather(Bench& bench, uint32_t slot, uint32_t bags);

// TRAINING JOBS
constexpr uint32_t kAllBags = 0xFFFFFFFF;

// A table with a learning rate, epsilon and state array of ordinary size.
// In LQ the learning rate and shifts move a row by up to about a thousand
// units for gradients of about 2^20, so updates neither vanish nor saturate.
Table train_table(std::mt19937& rng, uint32_t number, uint32_t dim, uint32_t rows, uint32_t optimizer,
                  uint32_t base_offset = 0, uint32_t stride = 0);
Table train_table(Bench& bench, uint32_t number, uint32_t dim, uint32_t rows, uint32_t optimizer,
                  uint32_t base_offset = 0, uint32_t stride = 0);
// Binary32 gradients of ordinary magnitude, and with specials mixed in
uint32_t random_f32(Bench& bench);
// bfloat16 row elements small enough that an update shows in most of them
uint16_t small_bf16(Bench& bench);
uint32_t special_f32(Bench& bench);
// Rewrites one row, its LQ snapshot and its state word in both images and
// marks them known again, as software does after a failed write-back.
void restore_row(Bench& bench, const Table& table, uint32_t row);
void fill_train_rows(Bench& bench, const Table& table);
void fill_train(Bench& bench, const Table& table);
// Restores every row whose row or state word the model holds undefined
void restore_undefined(Bench& bench, const Table& table);
void write_backward(Bench& bench, uint32_t ring_index, const Gather& lists, uint32_t seed = 0);
void write_update(Bench& bench, uint32_t ring_index, uint32_t table, uint32_t seed = 0, bool irq = true);
// Bag lists from explicit rows, with random weights
void bags_of_rows(Bench& bench, Gather& lists, const std::vector<std::vector<uint32_t>>& bags);
// Rows of the table that fall into the given set of the slot buffer
std::vector<uint32_t> rows_in_set(const Table& table, uint32_t set, uint32_t count);

// BACKWARD and UPDATE of every pooling mode on tables of five dims, each with
// the optimizers given in turn. LB tables also start at odd halfwords and
// have strides that are no multiple of the bus width.
void train_modes(Bench& bench, const std::vector<uint32_t>& optimizers);
// Bags of the given number of lookups drawn at random from the given rows
std::vector<std::vector<uint32_t>> bags_from_rows(Bench& bench, const std::vector<uint32_t>& rows, uint32_t bags,
                                                  uint32_t lookups);
// Pulses the reset in mid-job and checks STATUS after it. Software then
// restores the table's rows, sets the ring up again and writes fresh bag
// lists in the given slot, which it returns.
Gather restart_after_reset(Bench& bench, const Table& table, uint32_t slot);

// Resets the design with bursts, victims and (LB) gradient beats in flight
// of a BACKWARD of bag lists in the given slot, then runs BACKWARD and UPDATE
// of fresh lists in the next slot. LB queues that BACKWARD's packets before
// its doorbell, and they must wait for it.
void reset_mid_backward(Bench& bench, const Table& table, uint32_t slot);

// LQ gradient source: pooled gradients of every bag in memory, mostly within
// 2^20 and now and then near the int32 limits so that slot sums saturate.
void write_gradients(Bench& bench, const Gather& lists, uint32_t dim, uint32_t magnitude = 1u << 20);

// LB gradient source
struct GradientPlan {
  int special_percent = 0;
  uint32_t malformed_bag = kAllBags;  // this bag's packet is malformed
  bool last_missing = false;          // its TLAST is missing, else early
  uint32_t silent_bag = kAllBags;     // the accelerator stops inside this bag's packet
  uint32_t silent_beats = 0;          // beats of that packet that it sends
  // Gradients by bag, reused when a bag is sent again for a continued job
  std::map<uint32_t, std::vector<uint32_t>>* values = nullptr;
};

// Bag lists in the given slot for a table and pooling mode
Gather lists_in(uint32_t slot, const Table& table, uint32_t pool);
// Runs BACKWARD over the lists with gradients from the build's own source
// (LQ: pooled gradients in memory, LB: packets of the plan on the gradient
// stream), then UPDATE, and compares both images.
void backward_update(Bench& bench, const Table& table, Gather& lists, const char* what,
                     const GradientPlan& plan = GradientPlan());
// One row 32 times in a bag, the set filled so that it is evicted, the row
// 32 times again and the window swept, in at most max_bags bags
std::vector<std::vector<uint32_t>> repeat_evict_bags(Bench& bench, const Table& table, uint32_t max_bags);

// Queues one gradient packet per bag from START to B - 1 for the BACKWARD at
// the ring index, in the source and in the model. Returns the beats that the
// source will send before it falls silent (all of them without a silent bag).
uint64_t send_gradients(Bench& bench, uint32_t ring_index, const Gather& lists, uint32_t dim,
                        const GradientPlan& plan = GradientPlan());
// Feeds every write beat to the model, which needs them to account for
// write-backs that complete after a failure.
void observe_writes(Bench& bench);
void compare_images(Bench& bench, const char* when);
uint32_t last_code(Bench& bench);
uint32_t last_word(Bench& bench, int word);
// Drops the injected errors, clears the error interrupt and leaves the halt.
void clear_and_resume(Bench& bench);
// The state left by a failed job: its code, HALTED, irq_error and the ERR registers.
void expect_failure(Bench& bench, uint32_t code, const char* what);
// Lets the engine drop what the source still sends, then ends the flush.
void end_flush(Bench& bench);

// STREAM FLUSH (LB)
// Reads STATUS and checks FLUSH against the expectation.
void expect_flush(Bench& bench, bool set, const char* what);
// Drops the rest of a failed job's gradient stream, checking that the port
// takes beats while STATUS.FLUSH is set, and ends the flush.
void flush_failed(Bench& bench, const char* what);
// Every lookup of the lists reached its row exactly once over the records
// written back since the given position of the model's log.
void expect_once(Bench& bench, const Gather& lists, size_t from, const char* what);

// BUS ERRORS IN TRAINING
// Ring, write observation and busy memory for the cases below
void train_error_setup(Bench& bench);
// A write error in mid-row during UPDATE (LB: SLVERR and DECERR in turn),
// then UPDATE again. Returns the SGD table.
Table train_row_write_error(Bench& bench);
// An Adagrad state word write error in UPDATE (LB: then read errors on a row
// and a state word), each followed by UPDATE again. Returns the Adagrad table.
Table train_state_errors(Bench& bench);
// A write error on an eviction in mid-BACKWARD, then the job continued from
// the reported bag and lookup, and UPDATE
void train_eviction_error(Bench& bench);

// BUS OBSERVATION
// Cycle of the first read request (AHB address phase or AXI4 AR handshake)
// into [low, high) after the given cycle, or zero
uint64_t first_read_request(const Bench& bench, uint32_t low, uint64_t high, uint64_t since);
// Cycle of the last read beat into [low, high) between the given cycles, or zero
uint64_t last_read_beat(const Bench& bench, uint32_t low, uint64_t high, uint64_t since, uint64_t until);
// Cycle of the first failed read beat that overlaps [low, high) after the
// given cycle, or zero
uint64_t first_read_error(const Bench& bench, uint32_t low, uint64_t high, uint64_t since);

// REGISTRY
using TestFunction = std::function<void(Bench&)>;
struct TestInfo {
  TestFunction function;
  uint32_t seed;
};
std::map<std::string, TestInfo>& test_registry();

struct TestRegistrar {
  TestRegistrar(const char* name, uint32_t seed, TestFunction function) {
    test_registry()[name] = TestInfo{function, seed};
  }
  // A test of both builds, each with its own seed
  TestRegistrar(const char* name, uint32_t lq_seed, uint32_t lb_seed, TestFunction function) {
    test_registry()[name] = TestInfo{function, Bench::lb() ? lb_seed : lq_seed};
  }
  // A test of both builds under a name and seed for each. A null name leaves
  // that build out.
  TestRegistrar(const char* lq_name, const char* lb_name, uint32_t lq_seed, uint32_t lb_seed, TestFunction function) {
    const char* name = Bench::lb() ? lb_name : lq_name;
    if (name) test_registry()[name] = TestInfo{function, Bench::lb() ? lb_seed : lq_seed};
  }
};

// A test of the files that the build compiles
#define LDM_TEST(name, seed)                                      \
  static void test_##name(Bench& bench);                          \
  static TestRegistrar registrar_##name(#name, seed, test_##name); \
  static void test_##name(Bench& bench)

// A test of both builds with a seed for each, so that each build keeps the
// stimulus of the test it replaces
#define LDM_TEST_BOTH(name, lq_seed, lb_seed)                                \
  static void test_##name(Bench& bench);                                     \
  static TestRegistrar registrar_##name(#name, lq_seed, lb_seed, test_##name); \
  static void test_##name(Bench& bench)

// A test of both builds that keeps the name of each build's own test, for
// names that other flows run
#define LDM_TEST_NAMED(lq_name, lb_name, lq_seed, lb_seed)                                     \
  static void test_##lq_name(Bench& bench);                                                    \
  static TestRegistrar registrar_##lq_name(#lq_name, #lb_name, lq_seed, lb_seed, test_##lq_name); \
  static void test_##lq_name(Bench& bench)

// A test of the LB build alone in a file of both builds
#define LDM_TEST_LB(name, seed)                                                \
  static void test_##name(Bench& bench);                                       \
  static TestRegistrar registrar_##name(nullptr, #name, 0, seed, test_##name); \
  static void test_##name(Bench& bench)
