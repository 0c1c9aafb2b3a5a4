#include "select_runs.h"

#include <algorithm>
#include <cinttypes>
#include <cstdio>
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

Run run_select(Bench& bench, Consumer& consumer, const SelectJob& job, const RunOptions& options) {
  Run run;
  uint32_t index = bench.producer();
  write_select(bench, index, job);
  size_t before = bench.status_count();
  size_t logged = consumer.log.size();
  run.prod_before = bench.model.regs.upq_prod;

  // The producer index word must be acknowledged before the status block
  // starts. On AXI4 the earliest response follows its data by the write latency.
  uint32_t paddr = bench.model.regs.upq_paddr;
  uint32_t block = bench.model.entry_address(index) + ldm::kStatusOffset;
  int64_t prod_write = -1;
  int64_t block_start = -1;
  auto beat_before = bench.beat_hook;
  auto address_before = bench.address_hook;
  auto write_before = bench.write_hook;
  auto request_before = bench.request_hook;
  auto read_before = bench.read_hook;
  bench.beat_hook = [&, beat_before](const ahb::Beat& beat) {
    if (beat_before) beat_before(beat);
    if (beat.write && (beat.addr & ~3u) == paddr) prod_write = static_cast<int64_t>(beat.cycle);
  };
  bench.address_hook = [&, address_before](const ahb::Address& address) {
    if (address_before) address_before(address);
    if (address.write && address.addr - block < 16 && block_start < 0)
      block_start = static_cast<int64_t>(address.cycle);
  };
  bench.write_hook = [&, write_before](const axi::WriteBeat& beat) {
    if (write_before) write_before(beat);
    run.write_beats++;
    if ((beat.addr & ~7u) == (paddr & ~7u) && ((beat.strb >> (paddr & 4)) & 0xF))
      prod_write = static_cast<int64_t>(beat.cycle);
  };
  bench.request_hook = [&, request_before](const axi::Request& request) {
    if (request_before) request_before(request);
    if (request.write && uint64_t{request.addr} + 8u * (request.len + 1u) > block && request.addr < uint64_t{block} + 16 &&
        block_start < 0)
      block_start = static_cast<int64_t>(request.cycle);
  };
  bench.read_hook = [&, read_before](const axi::ReadBeat& beat) {
    if (read_before) read_before(beat);
    run.read_beats++;
  };
  bench.doorbell(1);
  run.start = bench.cycle();
  run.read_beats = 0;
  run.write_beats = 0;
  while (bench.status_count() <= before) {
    if (bench.cycle() - run.start > options.max_cycles)
      throw TestAbort("watchdog: SELECT_PACK status block not written within " + std::to_string(options.max_cycles) +
                      " cycles");
    if (options.during) options.during(run);
    if (options.consume)
      consumer.drain(bench, bench.reg_read(ldm::kRegUpqProd));
    else
      bench.tick(16);
  }
  bench.beat_hook = beat_before;
  bench.address_hook = address_before;
  bench.write_hook = write_before;
  bench.request_hook = request_before;
  bench.read_hook = read_before;
  run.end = bench.status_writes()[before].cycle;
  uint32_t code = bench.status_writes()[before].words[3] & 0xFF;
  bool checked = options.publishes && code != ldm::kBadField && code != ldm::kBadTable &&
                 code != ldm::kIndexRange && code != ldm::kBadOpcode && code != ldm::kUnsupported;
  int64_t latency = Bench::lb() ? bench.axi.timing.write_latency : 1;
  if (checked)
    bench.check(prod_write >= 0 && block_start >= 0 && prod_write + latency <= block_start,
                "producer index word written at cycle %" PRId64 ", status block started at %" PRId64, prod_write,
                block_start);
  else
    bench.check(prod_write < 0, "a job that failed its checks wrote the producer index word");
  for (int i = 0; i < 4; i++) run.status[i] = bench.status_writes()[before].words[i];
  bench.wait_jobs(before + 1, options.max_cycles);
  run.prod_after = bench.reg_read(ldm::kRegUpqProd);
  bench.check(run.prod_after == bench.model.regs.upq_prod, "UPQ_PROD %u, expected %u", run.prod_after,
              bench.model.regs.upq_prod);
  consumer.drain(bench, run.prod_after);
  for (size_t n = logged; n < consumer.log.size(); n++)
    if (((consumer.log[n].number - run.prod_before) & 0xFFFF) < ((run.prod_after - run.prod_before) & 0xFFFF))
      run.packets.push_back(consumer.log[n]);
  return run;
}

// CHECKS
bool check_packet_header(Bench& bench, const SelectJob& job, size_t n, const Consumed& item,
                         const sel::Result* plan) {
  const ldm::UnpackedPacket& packet = item.packet;
  bench.check(packet.ok, "packet %zu (ring %u): %s", n, item.number, packet.error.c_str());
  if (!packet.ok) return false;
  bench.check(packet.table == job.table, "packet %zu: TABLE %u, expected %u", n, packet.table, job.table);
  uint32_t format = (job.raw ? 1u : 0u) | (Bench::lb() ? 2u : 0u);
  bench.check(packet.format == format, "packet %zu: FORMAT 0x%02x, expected 0x%02x", n, packet.format, format);
  bench.check(packet.round == job.round, "packet %zu: ROUND 0x%08x, expected 0x%08x", n, packet.round, job.round);
  bench.check(packet.region == job.first, "packet %zu: REGION %u, expected %u", n, packet.region, job.first);
  bench.check(packet.seq == n, "packet %zu: SEQ %u", n, packet.seq);
  bench.check(packet.length <= job.payload, "packet %zu: LENGTH %u above PAYLOAD %u", n, packet.length, job.payload);
  if (plan && n < plan->packets.size())
    bench.check(item.bytes == plan->packets[n].bytes, "packet %zu: bytes differ from the model", n);
  return true;
}

void check_close_rule(Bench& bench, const SelectJob& job, const Run& run) {
  uint32_t value_bytes = job.raw ? 2 : 1;
  for (size_t n = 0; n + 1 < run.packets.size(); n++) {
    const ldm::UnpackedPacket& packet = run.packets[n].packet;
    const ldm::UnpackedPacket& next = run.packets[n + 1].packet;
    if (!packet.ok || !next.ok || packet.entries.empty() || next.entries.empty()) continue;
    uint32_t delta = next.entries[0].index - packet.entries.back().index;
    bench.check(packet.length + leb128_bytes(delta) + value_bytes > job.payload,
                "packet %zu closed at %u bytes although its next entry (%u bytes) fits in %u", n, packet.length,
                leb128_bytes(delta) + value_bytes, job.payload);
  }
}

void check_selection(Bench& bench, const std::vector<uint32_t>& sent_index, const std::vector<uint32_t>& selected,
                     uint32_t m, const std::vector<uint32_t>& key, const char* key_format) {
  bench.check(sent_index == selected, "%zu elements sent, expected %zu (stable sort of the keys)", sent_index.size(),
              selected.size());
  bench.check(sent_index.size() == m, "%zu elements sent, expected min(k, nonzero) = %u", sent_index.size(), m);
  std::vector<bool> is_sent(key.size(), false);
  for (uint32_t i : sent_index)
    if (i < is_sent.size()) is_sent[i] = true;
  uint32_t least_sent = UINT32_MAX;
  uint32_t most_kept = 0;
  for (uint32_t i = 0; i < key.size(); i++) {
    if (is_sent[i])
      least_sent = std::min(least_sent, key[i]);
    else
      most_kept = std::max(most_kept, key[i]);
  }
  if (sent_index.empty()) return;
  char kept[16];
  char sent[16];
  std::snprintf(kept, sizeof kept, key_format, most_kept);
  std::snprintf(sent, sizeof sent, key_format, least_sent);
  bench.check(least_sent >= most_kept, "a withheld key %s is above a sent key %s", kept, sent);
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

