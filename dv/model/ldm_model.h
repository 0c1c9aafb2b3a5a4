#pragma once

#include <cstdint>
#include <map>
#include <set>
#include <string>
#include <unordered_set>
#include <vector>

#include "ldm_bursts.h"
#include "ldm_train.h"
#include "sparse_mem.h"

namespace ldm {

// OPCODES
constexpr uint32_t kOpGather = 1;
constexpr uint32_t kOpBackward = 2;
constexpr uint32_t kOpUpdate = 3;
constexpr uint32_t kOpSelectPack = 4;
constexpr uint32_t kOpFence = 5;
constexpr uint32_t kOpMerge = 6;

// POOLING MODES
constexpr uint32_t kPoolSum = 0;
constexpr uint32_t kPoolMean = 1;
constexpr uint32_t kPoolWeighted = 2;

// STATUS CODES
constexpr uint32_t kOk = 0x00;
constexpr uint32_t kBadOpcode = 0x01;
constexpr uint32_t kBadField = 0x02;
constexpr uint32_t kBadTable = 0x03;
constexpr uint32_t kIndexRange = 0x04;
constexpr uint32_t kBagTooLong = 0x05;
constexpr uint32_t kTableMismatch = 0x06;
constexpr uint32_t kReadError = 0x07;
constexpr uint32_t kWriteError = 0x08;
constexpr uint32_t kAborted = 0x09;
constexpr uint32_t kFenceTimeout = 0x0A;
constexpr uint32_t kStreamError = 0x0B;
constexpr uint32_t kUnsupported = 0x0C;
constexpr uint32_t kBadPacket = 0x0D;

// REGISTER OFFSETS
constexpr uint32_t kRegId = 0x000;
constexpr uint32_t kRegBuild = 0x004;
constexpr uint32_t kRegCtrl = 0x008;
constexpr uint32_t kRegStatus = 0x00C;
constexpr uint32_t kRegIrqStatus = 0x010;
constexpr uint32_t kRegIrqEnable = 0x014;
constexpr uint32_t kRegCmdBase = 0x020;
constexpr uint32_t kRegCmdSize = 0x024;
constexpr uint32_t kRegCmdProd = 0x028;
constexpr uint32_t kRegCmdCons = 0x02C;
constexpr uint32_t kRegTdescBase = 0x030;
constexpr uint32_t kRegUpqBase = 0x040;
constexpr uint32_t kRegUpqSlot = 0x044;
constexpr uint32_t kRegUpqCount = 0x048;
constexpr uint32_t kRegUpqProd = 0x04C;
constexpr uint32_t kRegUpqCons = 0x050;
constexpr uint32_t kRegUpqPaddr = 0x054;
constexpr uint32_t kRegErrCode = 0x060;
constexpr uint32_t kRegErrTag = 0x064;
constexpr uint32_t kRegErrAddr = 0x068;
constexpr uint32_t kRegErrCount = 0x06C;

constexpr uint32_t kIdValue = 0x4C444D31;
constexpr uint32_t kCtrlEnable = 1u << 0;
constexpr uint32_t kCtrlAbort = 1u << 1;
constexpr uint32_t kCtrlResume = 1u << 2;
constexpr uint32_t kCtrlFlushEnd = 1u << 3;
constexpr uint32_t kIrqDone = 1u << 0;
constexpr uint32_t kIrqError = 1u << 1;
constexpr uint32_t kStatusBusy = 1u << 0;
constexpr uint32_t kStatusHalted = 1u << 1;
constexpr uint32_t kStatusQstop = 1u << 2;
constexpr uint32_t kStatusFence = 1u << 3;
constexpr uint32_t kStatusSlots = 1u << 4;
constexpr uint32_t kStatusFlush = 1u << 5;

constexpr uint32_t kDescBytes = 64;
constexpr uint32_t kStatusOffset = 48;
constexpr uint32_t kMaxBag = 32;

// Reciprocal table of the mean, index n = 1 to 32.
extern const uint32_t kMeanReciprocal[33];

int32_t sat32(int64_t value);
int32_t mean_of(int32_t sum, uint32_t lookups);

// Control word of a job descriptor.
uint32_t control_word(uint32_t op, uint32_t table, bool irq, uint32_t pool = 0, bool fmt = false,
                      bool wait = false);

struct Registers {
  bool enable = false;
  bool halted = false;
  uint32_t irq_status = 0;
  uint32_t irq_enable = 0;
  uint32_t cmd_base = 0;
  uint32_t cmd_size = 0;
  uint32_t cmd_prod = 0;
  uint32_t cmd_cons = 0;
  uint32_t tdesc_base = 0;
  uint32_t upq_base = 0;
  uint32_t upq_slot = 0;
  uint32_t upq_count = 0;
  uint32_t upq_prod = 0;
  uint32_t upq_cons = 0;
  uint32_t upq_paddr = 0;
  uint32_t err_code = 0;
  uint32_t err_tag = 0;
  uint32_t err_addr = 0;
  uint32_t err_count = 0;
};

// A byte range whose bus transfers answer ERROR. A fault marked emit_only is
// armed by the testbench once a SELECT_PACK has started its emit pass, so it
// hits the residual corrections and not the delta pass writes. In a MERGE it
// is armed once the merge pass has started, so the check pass does not meet it.
struct BusFault {
  uint32_t addr;
  uint32_t bytes;
  bool write;
  bool emit_only = false;
};

// What the testbench saw of one job on the bus and at the registers. The model
// uses it only to choose among outcomes the specification leaves open (the bag
// at which an abort or a bus error took effect, the number of FENCE reads) and
// checks that the choice is one the specification allows.
struct JobObservation {
  uint32_t status_addr = 0;
  uint32_t status[4] = {0, 0, 0, 0};
  bool status_write_error = false;
  bool abort_requested = false;
  bool fence_word_changed = false;
  uint32_t fence_reads = 0;
  uint32_t fence_read_errors = 0;
  bool stream_owed = false;  // LB: the pooled-vector port owed part of a cut packet at the job's start
  // A byte of each failed write burst, in the order in which the error
  // responses reached the engine (ERR_ADDR of the burst in LB, the HADDR of
  // its failing transfer in LQ)
  std::vector<uint32_t> write_errors;
};

// One pooled-vector packet that an LB GATHER must send. A packet marked
// may_cut is the one packet that the job's failure may have cut: it need not
// appear, and when it does its last beat carries INVALID.
struct StreamPacket {
  size_t job = 0;  // position of the job in the model's history
  uint32_t bag = 0;
  uint32_t dim = 0;
  uint32_t pool = 0;
  bool may_cut = false;
  std::vector<uint32_t> data;               // binary32 elements
  std::vector<std::vector<uint16_t>> rows;  // bfloat16 rows in lookup order
  std::vector<int16_t> weights;             // weights of the lookups
};

// One write data phase seen on the bus, fed by a testbench that wants the
// model to account for optimizer write-backs that the specification leaves
// open after a failure.
struct WriteSeen {
  uint32_t addr = 0;
  uint32_t bytes = 4;
  bool error = false;
};

// One write burst (LB) or transfer (LQ) that the memory answered: the bytes it
// writes, from the first strobed byte to the end of the last, with the cycle
// of its address and of its response
struct WriteSpan {
  uint32_t first = 0;
  uint32_t end = 0;
  uint64_t issued = 0;
  uint64_t answered = 0;
};

// One row write-back as the model computed it, for the independent check of
// the LB training arithmetic.
struct TrainRecord {
  size_t job = 0;  // position of the job in the model's history
  train::Table table;
  train::WriteBack writeback;
};

// The expected end of one job.
struct JobResult {
  uint32_t ring_index = 0;
  uint32_t entry = 0;
  uint32_t op = 0;
  uint32_t code = kOk;
  uint32_t item = 0;
  uint32_t count = 0;
  uint32_t lookup = 0;
};

class Model {
 public:
  explicit Model(const SparseMem& initial) : mem(initial) {}

  SparseMem mem;
  Registers regs;
  std::vector<BusFault> faults;
  std::set<uint32_t> implemented_ops{kOpGather, kOpBackward, kOpUpdate, kOpSelectPack, kOpFence, kOpMerge};
  // SELECT_PACK accepts CLIP and NOISE. Until the engine has them they are
  // reserved bits of every job and fail with BAD_FIELD.
  bool select_options = false;
  train::Trainer trainer;  // tag store and slot buffer, carried from job to job

  // LB BUILD
  // The LB model sends pooled vectors to the stream list instead of memory
  // and takes BACKWARD gradients from the packets that the testbench sends.
  void set_lb();
  bool lb() const { return lb_; }
  std::vector<StreamPacket> stream;
  // Gradient packets of each LB BACKWARD, by ring index and then bag
  std::map<uint32_t, std::map<uint32_t, train::GradientPacket>> gradients;
  std::vector<TrainRecord> train_log;
  bool flush() const { return trainer.flush; }

  // REGISTERS
  // Returns the PSLVERR the write must see. engine_busy is STATUS.BUSY at the
  // time of the write, which decides whether configuration writes are refused.
  bool reg_write(uint32_t addr, uint32_t data, uint8_t strb, bool engine_busy);
  // Returns the PSLVERR the read must see and, for a register whose value does
  // not change while the engine is idle, its value.
  bool reg_read(uint32_t addr, uint32_t* value) const;
  uint32_t status_idle(bool qstop) const;

  // RING
  bool can_run() const;
  uint32_t entry_address(uint32_t index) const;
  // Runs the job at CMD_CONS against the observation and appends every
  // disagreement to errors.
  JobResult run_next(const JobObservation& seen, std::vector<std::string>& errors);
  // Engine reset: the job running at the reset is lost, and every byte it
  // could have written becomes undefined.
  void reset(bool job_running);

  // Backdoor write that keeps the model's image in step with the design's.
  void write32(uint32_t addr, uint32_t value) { mem.write32(addr, value); }

  // WRITE OBSERVATION
  // Write beats in bus order. Each job takes the beats that precede its own
  // status block and leaves the rest for the next one.
  void observe_write(uint32_t addr, uint32_t bytes, bool error) { write_log_.push_back({addr, bytes, error}); }
  // Answered write bursts in response order, cut between jobs in the same
  // way. They bound the rows that BACKWARD and UPDATE write at once.
  void observe_write_span(const WriteSpan& span) { span_log_.push_back(span); }
  bool slots_held() const { return !trainer.slots.empty(); }

  // MEMORY
  void set_undefined(uint32_t addr, uint32_t bytes);
  // Marks bytes as known again, after the testbench has rewritten them in both images.
  void define(uint32_t addr, uint32_t bytes);
  bool undefined(uint32_t addr) const { return undefined_.count(addr) != 0; }
  // Compares every defined byte of the two images.
  size_t compare(const SparseMem& design, std::vector<std::string>& errors, size_t max_reports) const;

  // Compares ERR_CODE, ERR_TAG, ERR_ADDR and ERR_COUNT with the last failure,
  // allowing the freedom the specification gives for that failure.
  void check_error_registers(uint32_t code, uint32_t tag, uint32_t addr, uint32_t count,
                             std::vector<std::string>& errors) const;

  const std::vector<JobResult>& history() const { return history_; }

 private:
  struct Expect;

  bool read_fault(uint32_t addr, uint32_t bytes, uint32_t* first = nullptr) const;
  bool write_fault(uint32_t addr, uint32_t bytes, uint32_t* first = nullptr) const;
  // The first burst that an injected error of the given kind fails, taking
  // the requests in order and the bursts of each from its own first word
  enum class FaultKind { kAll, kDelta, kEmit };
  bool write_burst_fault(const std::vector<WriteRequest>& requests, FaultKind kind, WriteBurst* hit) const;
  void store32(uint32_t addr, uint32_t value);

  void run_gather(const uint32_t* desc, const JobObservation& seen, Expect& expect);
  uint32_t list_fault_bag(const uint32_t* desc, uint32_t start, uint32_t bag, uint32_t fault_at, uint32_t seen_item,
                          uint32_t fallback) const;
  void run_fence(const uint32_t* desc, const JobObservation& seen, Expect& expect);
  void run_select(const uint32_t* desc, const JobObservation& seen, Expect& expect,
                  std::vector<std::string>& errors);
  void run_merge(const uint32_t* desc, const JobObservation& seen, Expect& expect);
  void undefine_merge_region(const uint32_t* desc);
  void run_backward(const uint32_t* desc, const JobObservation& seen, Expect& expect,
                    std::vector<std::string>& errors);
  void run_update(const uint32_t* desc, const JobObservation& seen, Expect& expect,
                  std::vector<std::string>& errors);
  bool train_tdesc(const uint32_t* desc, Expect& expect, uint32_t* tdesc);
  void train_faults();
  void train_outcome(const train::Table& table, const train::Outcome& out, Expect& expect);
  // The write requests of a row write-back that an injected error fails,
  // each by its first failing burst, with the row request ahead of the state word
  struct RowWriteFailure {
    uint32_t row = 0;
    uint32_t tag = 0;
    WriteBurst burst;
  };
  std::vector<RowWriteFailure> row_write_failures(const train::Table& table, uint32_t row) const;
  bool response_in(const WriteBurst& burst, uint32_t addr) const;
  uint32_t failed_requests(const train::Table& table, uint32_t row) const;
  uint32_t held_tag(const train::Table& table, uint32_t row) const;
  void report_row_write(const RowWriteFailure& failure, Expect& expect) const;
  uint32_t order_row_write_report(const train::Table& table, const std::vector<uint32_t>& rows,
                                  const JobObservation& seen, Expect& expect);
  bool row_on_bus(const train::Table& table, uint32_t row, const JobObservation& seen) const;
  std::map<uint32_t, bool> rows_written(const train::Table& table) const;
  void check_rows_at_once(const train::Table& table, uint32_t limit, const char* job,
                          std::vector<std::string>& errors) const;
  uint32_t finish_writebacks(const train::Table& table, const uint32_t* desc, const train::Outcome& out,
                             const std::vector<uint32_t>& candidates, bool flush, std::vector<uint32_t>* failed,
                             std::vector<std::string>& errors);

  // Freedom left in the ERR registers by the last failure
  uint32_t err_addr_low_ = 0;
  uint32_t err_addr_high_ = 0;
  uint32_t err_count_high_ = 0;
  bool err_item_open_ = false;
  bool err_op_open_ = false;
  bool lb_ = false;

  std::vector<WriteSeen> write_log_;
  std::vector<WriteSeen> job_writes_;
  std::vector<WriteSpan> span_log_;
  std::vector<WriteSpan> job_spans_;
  std::unordered_set<uint32_t> undefined_;
  std::vector<JobResult> history_;
};

}  // namespace ldm
