#include <algorithm>
#include <cstdio>
#include <cstdlib>

#include "bench.h"
#include "scenario.h"

// STREAMS
// The engine may hold TREADY high only while the job that runs is a BACKWARD
// or while STATUS.FLUSH is set, and may take a beat only of the running job.
void Bench::update_source() {
  uint32_t head = head_job();
  bool running = rst_n_ && model.regs.enable && !halted_seen_ && head != model.regs.cmd_prod &&
                 (model.mem.read32(model.entry_address(head)) & 0xF) == ldm::kOpBackward;
  if (running || flush_seen_) ready_grace_ = std::max<uint64_t>(ready_grace_, cycle_ + 2);
  source.running_valid = running;
  source.running_job = head;
  source.flushing = flush_seen_ || (!running && cycle_ < ready_grace_);
  source.ready_allowed = running || flush_seen_ || cycle_ < ready_grace_;
}

void print_train_record(FILE* file, size_t job, const ldm::TrainRecord& record, bool known,
                        const std::vector<uint32_t>& row, uint32_t state) {
  const ldm::train::Table& table = record.table;
  const ldm::train::WriteBack& wb = record.writeback;
  if (wb.before.empty()) return;
  std::fprintf(file, "writeback %zu %u %d %d %u %u %08x %08x\n", job, wb.row, wb.flush ? 1 : 0, wb.ok ? 1 : 0,
               table.optimizer, table.dim, table.lr, table.eps);
  std::fprintf(file, "before");
  for (int16_t h : wb.before) std::fprintf(file, " %04x", static_cast<uint16_t>(h));
  std::fprintf(file, "\nstate %08x\n", wb.state_before);
  for (const ldm::train::Contribution& share : wb.contributions) {
    std::fprintf(file, "c %u %u %04x", share.pool, share.lookups, static_cast<uint16_t>(share.weight));
    for (uint32_t e = 0; e < table.dim; e++) std::fprintf(file, " %08x", share.gradient[e]);
    std::fprintf(file, "\n");
  }
  if (!known) {
    std::fprintf(file, "got -\n");
    return;
  }
  std::fprintf(file, "got");
  for (uint32_t value : row) std::fprintf(file, " %04x", value);
  std::fprintf(file, " %08x\n", state);
}

// One record per row write-back of an LB BACKWARD or UPDATE, with the
// contributions of its slot and what the design wrote for the row during the
// job, for the independent check of the arithmetic.
void Bench::dump_training(size_t job) {
  const char* dir = std::getenv("LDM_TRAIN_DIR");
  const std::vector<ldm::TrainRecord>& log = model.train_log;
  if (!dir || train_logged_ >= log.size()) {
    train_logged_ = log.size();
    return;
  }
  if (!train_dump_) {
    std::string path = std::string(dir) + "/" + name_ + ".txt";
    train_dump_ = std::fopen(path.c_str(), "w");
    if (!train_dump_) {
      fail("cannot write the training dump %s", path.c_str());
      train_logged_ = log.size();
      return;
    }
  }
  const std::map<uint32_t, uint8_t>& bytes = job_written_[synced_];
  auto design16 = [&](uint32_t addr, bool* known) -> uint32_t {
    auto low = bytes.find(addr);
    auto high = bytes.find(addr + 1);
    if (low == bytes.end() || high == bytes.end()) {
      *known = false;
      return 0;
    }
    return low->second | (high->second << 8);
  };
  for (; train_logged_ < log.size(); train_logged_++) {
    const ldm::TrainRecord& record = log[train_logged_];
    const ldm::train::Table& table = record.table;
    const ldm::train::WriteBack& wb = record.writeback;
    bool known = wb.ok;
    std::vector<uint32_t> row(table.dim);
    for (uint32_t e = 0; e < table.dim && known; e++) row[e] = design16(table.row_address(wb.row) + 2 * e, &known);
    uint32_t state = 0;
    if (known && table.adagrad()) {
      uint32_t high = design16(table.state_address(wb.row) + 2, &known);
      state = design16(table.state_address(wb.row), &known) | (high << 16);
    }
    print_train_record(train_dump_, job, record, known, row, state);
  }
  std::fflush(train_dump_);
}

// The failed GATHER whose cut packet the port may still owe when the given
// job starts: the last GATHER that ran, unless a later one ran after it.
// Other jobs, and GATHERs that failed their checks, send nothing and leave
// the packet owed. The bench cannot see when the port holds beats that the
// receiver has not taken, so the design's answer is taken here and checked
// against the stream once the packets have arrived (see check_owed).
bool Bench::owed_possible(size_t job, size_t* previous) const {
  for (size_t j = std::min(job, job_op_.size()); j-- > first_job_;) {
    if (job_op_[j] != ldm::kOpGather) continue;
    uint32_t code = job_code_[j];
    if (code == ldm::kStreamError || code == ldm::kBadOpcode || code == ldm::kBadField || code == ldm::kBadTable ||
        (code == ldm::kReadError && job_count_[j] == 0 && job_sent_[j] == 0))
      continue;
    *previous = j;
    for (const ldm::StreamPacket& packet : model.stream)
      if (packet.job == j && packet.may_cut) return true;
    return false;
  }
  return false;
}

// STREAM
void Bench::dump_packet(const ldm::StreamPacket& expected, const axis::Packet& seen) {
  if (!dump_) return;
  std::fprintf(dump_, "packet %u %u %zu\n", expected.pool, expected.dim, expected.rows.size());
  std::fprintf(dump_, "w");
  for (int16_t w : expected.weights) std::fprintf(dump_, " %04x", static_cast<uint16_t>(w));
  std::fprintf(dump_, "\n");
  for (const std::vector<uint16_t>& row : expected.rows) {
    std::fprintf(dump_, "r");
    for (uint16_t h : row) std::fprintf(dump_, " %04x", h);
    std::fprintf(dump_, "\n");
  }
  std::fprintf(dump_, "got");
  for (uint32_t e = 0; e < expected.dim; e++) {
    size_t beat = e / 4;
    uint32_t value = beat < seen.beats.size() ? seen.beats[beat].data[e % 4] : 0;
    std::fprintf(dump_, " %08x", value);
  }
  std::fprintf(dump_, "\n");
}

void Bench::check_stream(bool final) {
  const std::vector<axis::Packet>& got = sink.packets();
  while (stream_matched_ < model.stream.size()) {
    const ldm::StreamPacket& want = model.stream[stream_matched_];
    if (sink_matched_ >= got.size() || !got[sink_matched_].complete) {
      if (!final) break;
      if (!want.may_cut)
        fail("pooled vector of bag %u of job %zu never arrived", want.bag, want.job);
      stream_matched_++;
      continue;
    }
    const axis::Packet& packet = got[sink_matched_];
    size_t beats = (want.dim + 3) / 4;
    if (want.may_cut) {
      stream_matched_++;
      if (packet.bag != want.bag || !packet.invalid) continue;
      sink_matched_++;
      cut_cycle_[want.job] = packet.last_cycle;
      check(packet.beats.size() == beats, "cut packet of bag %u: %zu beats, expected %zu", want.bag,
            packet.beats.size(), beats);
      continue;
    }
    stream_matched_++;
    sink_matched_++;
    if (packet.bag != want.bag || packet.invalid) {
      fail("packet of bag %u%s received where job %zu owes bag %u", packet.bag, packet.invalid ? " (INVALID)" : "",
           want.job, want.bag);
      continue;
    }
    if (packet.beats.size() != beats) {
      fail("packet of bag %u: %zu beats, expected %zu", want.bag, packet.beats.size(), beats);
      continue;
    }
    uint16_t last_keep = static_cast<uint16_t>((want.dim % 4 == 0) ? 0xFFFF : (1u << (4 * (want.dim % 4))) - 1);
    check(packet.beats.back().keep == last_keep, "packet of bag %u: last TKEEP 0x%04x, expected 0x%04x", want.bag,
          packet.beats.back().keep, last_keep);
    int reported = 0;
    for (uint32_t e = 0; e < want.dim; e++) {
      uint32_t value = packet.beats[e / 4].data[e % 4];
      if (value != want.data[e] && reported++ < 4)
        fail("job %zu bag %u element %u: 0x%08x, expected 0x%08x", want.job, want.bag, e, value, want.data[e]);
    }
    if (want.job < job_code_.size() && job_code_[want.job] == ldm::kOk && packet.last_cycle > job_cycle_[want.job])
      fail("job %zu completed at cycle %llu before the receiver took bag %u (cycle %llu)", want.job,
           static_cast<unsigned long long>(job_cycle_[want.job]), want.bag,
           static_cast<unsigned long long>(packet.last_cycle));
    dump_packet(want, packet);
  }
  if (!final) return;
  check_owed();
  for (size_t i = sink_matched_; i < got.size(); i++)
    fail("unexpected %s packet of bag %u%s", got[i].complete ? "complete" : "incomplete", got[i].bag,
         got[i].invalid ? " with INVALID" : "");
  sink_matched_ = got.size();
}

// A GATHER refused with STREAM_ERROR needs a cut packet of the job before it
// that the receiver completed only after the refusal began. A GATHER that ran
// needs any such packet completed before it read its bag list.
void Bench::check_owed() {
  for (const OwedCheck& owed : owed_checks_) {
    auto cut = cut_cycle_.find(owed.previous);
    if (owed.refused && cut == cut_cycle_.end())
      fail("job %zu ended with STREAM_ERROR, but job %zu left no cut packet", owed.job, owed.previous);
    if (!owed.refused && cut != cut_cycle_.end() && cut->second >= owed.list_read)
      fail("job %zu read its bag list at cycle %llu while the cut packet of job %zu was owed until cycle %llu",
           owed.job, static_cast<unsigned long long>(owed.list_read), owed.previous,
           static_cast<unsigned long long>(cut->second));
  }
  owed_checks_.clear();
}

void Bench::drain_stream(int cycles) {
  int stall = sink.stall_percent;
  sink.resume();
  sink.stall_percent = 0;
  tick(cycles);
  sink.stall_percent = stall;
}

void Bench::flush_end() {
  sync_model();
  reg_write(ldm::kRegCtrl, (model.regs.enable ? ldm::kCtrlEnable : 0) | ldm::kCtrlFlushEnd);
}

uint32_t Bench::head_job() const {
  return static_cast<uint32_t>(model.regs.cmd_cons + (status_writes_.size() - synced_)) & 0xFFFF;
}

// SCENARIO
void end_flush(Bench& bench) {
  bench.source.resume();
  bench.wait_until([&] { return bench.source.idle(); }, 20000, "the engine to drop the rest of the gradient stream");
  bench.tick(4);
  bench.flush_end();
}
