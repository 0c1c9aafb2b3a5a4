#include "select_runs.h"

#include <cinttypes>
#include <cstring>

// TABLE, REGION AND DESCRIPTOR
SelectTable select_table(uint32_t number, uint32_t dim, uint32_t rows, uint32_t stride) {
  SelectTable table;
  table.number = number;
  table.dim = dim;
  table.rows = rows;
  table.stride = stride ? stride : 2 * dim;
  return table;
}

void write_select_table(Bench& bench, const SelectTable& table) {
  uint32_t at = kTdescBase + table.number * ldm::kDescBytes;
  for (uint32_t i = 0; i < 16; i++) bench.poke32(at + 4 * i, 0);
  bench.poke32(at + 0, table.base);
  bench.poke32(at + 4, table.rows);
  bench.poke32(at + 8, table.dim | (table.frac << 8));
  bench.poke32(at + 12, table.stride);
  bench.poke32(at + 16, table.snap);
}

void descriptor_words(const SelectJob& job, uint32_t words[16]) {
  for (int i = 0; i < 16; i++) words[i] = 0;
  words[0] = ldm::control_word(ldm::kOpSelectPack, job.table, job.irq, 0, job.raw);
  words[2] = job.first;
  words[3] = job.count;
  words[4] = job.k;
  words[5] = job.res_in;
  words[6] = job.res_out;
  words[7] = job.round;
  words[8] = job.payload;
}

void write_select(Bench& bench, uint32_t index, const SelectJob& job) {
  uint32_t words[16];
  descriptor_words(job, words);
  write_descriptor(bench, index, words);
}

uint32_t current_address(const SelectTable& table, const SelectJob& job, uint32_t i) {
  uint32_t flat = job.first + i;
  return table.base + (flat / table.dim) * table.stride + 2 * (flat % table.dim);
}

uint32_t snapshot_address(const SelectTable& table, const SelectJob& job, uint32_t i) {
  uint32_t flat = job.first + i;
  return table.snap + (flat / table.dim) * table.stride + 2 * (flat % table.dim);
}

uint32_t float_bits(float value) {
  uint32_t bits;
  std::memcpy(&bits, &value, sizeof bits);
  return bits;
}

float bits_float(uint32_t bits) {
  float value;
  std::memcpy(&value, &bits, sizeof value);
  return value;
}

// UPLOAD RING
void configure_upload(Bench& bench, const UploadRing& ring) {
  bench.reg_write(ldm::kRegUpqBase, ring.base);
  bench.reg_write(ldm::kRegUpqSlot, ring.slot);
  bench.reg_write(ldm::kRegUpqCount, ring.count_log2);
  bench.reg_write(ldm::kRegUpqPaddr, ring.paddr);
}

void select_setup(Bench& bench, const UploadRing& ring) {
  bench.poke32(ring.paddr, kProdSentinel);
  configure_upload(bench, ring);
  standard_setup(bench, 4);
}

uint32_t slot_of(const UploadRing& ring, uint32_t number) {
  return ring.base + (number & ((1u << ring.count_log2) - 1)) * ring.slot;
}

void Consumer::drain(Bench& bench, uint32_t prod) {
  while (cons != (prod & 0xFFFF)) {
    Consumed item;
    item.number = cons;
    uint32_t at = slot_of(ring, cons);
    item.bytes.resize(ring.slot);
    for (uint32_t n = 0; n < ring.slot; n++) item.bytes[n] = bench.memory.read8(at + n);
    item.packet = ldm::unpack(item.bytes.data(), item.bytes.size());
    if (item.packet.ok) item.bytes.resize(item.packet.total_bytes);
    log.push_back(item);
    cons = (cons + 1) & 0xFFFF;
    bench.reg_write(ldm::kRegUpqCons, cons);
  }
}

void expect_failed(Bench& bench, const Run& run, uint32_t code, uint32_t tag_high) {
  bench.check(run.code() == code, "status 0x%08x, expected code 0x%02x", run.status[3], code);
  bench.tick(4);
  uint32_t status = bench.reg_read(ldm::kRegStatus);
  bench.check((status & ldm::kStatusHalted) != 0, "STATUS 0x%08x: HALTED not set after a failed job", status);
  bench.check(bench.irq_error(), "irq_error low after a failed job");
  uint32_t tag = bench.reg_read(ldm::kRegErrTag);
  bench.check((tag >> 24) == tag_high, "ERR_TAG 0x%08x, expected bits [31:24] 0x%02x", tag, tag_high);
  bench.check((tag & 0xFFFFFF) == run.status[0], "ERR_TAG 0x%08x does not carry ITEM %u", tag, run.status[0]);
  bench.check(run.status[2] == 0, "word 14 0x%08x of a failed job, expected zero", run.status[2]);
  bench.check_error_registers();
}

void compare_by_seq(Bench& bench, const Run& failed, const Run& rerun) {
  for (const Consumed& item : failed.packets) {
    if (!item.packet.ok) {
      bench.fail("packet %u of the failed run: %s", item.number, item.packet.error.c_str());
      continue;
    }
    bool found = false;
    for (const Consumed& again : rerun.packets) {
      if (!again.packet.ok || again.packet.seq != item.packet.seq) continue;
      found = true;
      bench.check(again.bytes == item.bytes, "packet SEQ %u differs between the failed run and the rerun",
                  item.packet.seq);
    }
    bench.check(found, "packet SEQ %u of the failed run is missing from the rerun", item.packet.seq);
  }
}

