#include <algorithm>
#include <cinttypes>
#include <cstdio>
#include <cstdlib>

#include "ldm_unpack.h"
#include "scenario.h"

namespace {

// MEMORY MAP
constexpr uint32_t kResidualBase = 0x02000000;
constexpr uint32_t kResidualSpan = 0x00040000;  // two arrays per table
constexpr uint32_t kUploadBase = 0x02800000;
constexpr uint32_t kProdWord = 0x02F00000;
constexpr uint32_t kUploadSlot = 1048;
constexpr uint32_t kUploadLog2 = 6;

// A table with its fixed SELECT_PACK region and its two residual arrays
struct RoundTable {
  Table table;
  uint32_t first = 0;
  uint32_t count = 0;
  uint32_t res_in = 0;
  uint32_t res_out = 0;
};

// Upload ring consumer: reads, decodes and frees every published packet.
struct Consumer {
  uint32_t cons = 0;
  std::vector<ldm::UnpackedPacket> packets;

  void drain(Bench& bench, uint32_t prod) {
    while (cons != (prod & 0xFFFF)) {
      uint32_t at = kUploadBase + (cons & ((1u << kUploadLog2) - 1)) * kUploadSlot;
      std::vector<uint8_t> bytes(kUploadSlot);
      for (uint32_t n = 0; n < kUploadSlot; n++) bytes[n] = bench.memory.read8(at + n);
      packets.push_back(ldm::unpack(bytes.data(), bytes.size()));
      cons = (cons + 1) & 0xFFFF;
      bench.reg_write(ldm::kRegUpqCons, cons);
    }
  }
};

uint32_t pick(std::mt19937& rng, std::initializer_list<uint32_t> values) {
  return *(values.begin() + rng() % values.size());
}

RoundTable round_table(Bench& bench, uint32_t number) {
  std::mt19937& rng = bench.rng;
  RoundTable round;
  uint32_t dim = pick(rng, {8, 12, 16, 24, 32, 40, 64, 100, 128});
  uint32_t rows = 64 + rng() % 500;
  uint32_t pad = rng() % 3 == 0 ? 2 * (1 + rng() % 8) : 0;
  uint32_t offset = rng() % 2 ? 2 : 0;
  round.table = train_table(rng, number, dim, rows, rng() % 2, offset, 2 * dim + pad);
  write_table(bench, round.table);
  fill_train_rows(bench, round.table);

  uint32_t elements = rows * dim;
  round.count = std::min<uint32_t>(elements, 64 + rng() % 2000);
  round.first = rng() % (elements - round.count + 1);
  round.res_in = kResidualBase + number * kResidualSpan;
  round.res_out = round.res_in + kResidualSpan / 2;
  for (uint32_t i = 0; i < round.count; i++) bench.poke32(round.res_in + 4 * i, rng() % 201 - 100);
  return round;
}

// Error feedback on the design's memory: res_in + (cur - snap) equals the sent
// value plus res_out for every element whose acc did not saturate.
void check_feedback(Bench& bench, const RoundTable& round, const std::vector<ldm::UnpackedPacket>& packets,
                    uint32_t region_round) {
  const Table& table = round.table;
  std::vector<int64_t> sent(round.count, 0);
  for (const ldm::UnpackedPacket& packet : packets) {
    if (!packet.ok || packet.round != region_round || packet.table != table.number) continue;
    for (const ldm::UnpackedEntry& entry : packet.entries)
      if (entry.index < round.count) sent[entry.index] = ldm::dequantize_lq(packet, entry);
  }
  uint32_t broken = 0;
  for (uint32_t i = 0; i < round.count; i++) {
    uint32_t flat = round.first + i;
    uint32_t offset = (flat / table.dim) * table.stride + 2 * (flat % table.dim);
    int64_t cur = static_cast<int16_t>(bench.memory.read16(table.base + offset));
    int64_t snap = static_cast<int16_t>(bench.memory.read16(table.snap + offset));
    int64_t res_in = static_cast<int32_t>(bench.memory.read32(round.res_in + 4 * i));
    int64_t res_out = static_cast<int32_t>(bench.memory.read32(round.res_out + 4 * i));
    int64_t left = res_in + cur - snap;
    if (left > INT32_MAX || left < INT32_MIN) continue;
    if (left != sent[i] + res_out && broken++ < 4)
      bench.fail("element %u: res_in + cur - snap = %" PRId64 ", sent %" PRId64 " + res_out %" PRId64, i, left, sent[i],
                 res_out);
  }
  if (broken > 4) bench.fail("error feedback broken on %u elements in all", broken);
}

}  // namespace

// ROUNDS OF GATHER, BACKWARD, UPDATE AND SELECT_PACK
// LDM_ROUNDS sets the number of rounds (make rounds runs 200).
LDM_TEST(rounds_short, 701) {
  uint32_t rounds = 6;
  if (const char* text = std::getenv("LDM_ROUNDS")) rounds = static_cast<uint32_t>(std::strtoul(text, nullptr, 0));
  std::mt19937& rng = bench.rng;
  bench.set_cycle_limit(UINT64_MAX);
  bench.poke32(kProdWord, 0);
  bench.reg_write(ldm::kRegUpqBase, kUploadBase);
  bench.reg_write(ldm::kRegUpqSlot, kUploadSlot);
  bench.reg_write(ldm::kRegUpqCount, kUploadLog2);
  bench.reg_write(ldm::kRegUpqPaddr, kProdWord);
  standard_setup(bench, 4);
  observe_writes(bench);
  bench.log_reads = false;

  std::vector<RoundTable> tables;
  uint32_t table_count = 1 + rng() % 8;
  for (uint32_t n = 0; n < table_count; n++) tables.push_back(round_table(bench, n));
  Consumer consumer;

  uint32_t passed = 0;
  uint32_t failed = 0;
  for (uint32_t r = 0; r < rounds; r++) {
    int errors_before = bench.errors();
    RoundTable& round = tables[rng() % tables.size()];
    const Table& table = round.table;
    int waits = static_cast<int>(rng() % 50);
    bench.ahb.set_waits(waits, 1 + static_cast<int>(rng() % 4));

    // Bag lists, shared by GATHER and BACKWARD
    Gather gather = gather_slot(0);
    gather.table = table.number;
    gather.pool = rng() % 3;
    uint32_t bags = 1 + rng() % 12;
    uint32_t hot = rng() % 3 == 0 ? 1 + rng() % 8 : table.rows;  // a few hot rows force repeats and evictions
    random_bags(bench, gather, bags, 1, rng() % 4 == 0 ? 32 : 12, hot, 10);
    write_lists(bench, gather);
    Gather backward = gather;
    backward.pool = rng() % 3;
    backward.pooled = gather_slot(1).pooled;
    write_gradients(bench, backward, table.dim, 1u << (12 + rng() % 12));

    // SELECT_PACK of the table's region
    bool raw = rng() % 2;
    uint32_t k = rng() % 5 == 0 ? round.count + rng() % 100 : rng() % (round.count / 2 + 1);
    uint32_t payload = 64 + rng() % 961;
    uint32_t select[16] = {};
    select[0] = ldm::control_word(ldm::kOpSelectPack, table.number, true, 0, raw);
    select[2] = round.first;
    select[3] = round.count;
    select[4] = std::min<uint32_t>(k, 16384);
    select[5] = round.res_in;
    select[6] = round.res_out;
    select[7] = 0x100 + r;
    select[8] = payload;

    uint32_t index = bench.producer();
    write_gather(bench, index, gather);
    write_backward(bench, index + 1, backward, rng());
    write_update(bench, index + 2, table.number, rng());
    write_descriptor(bench, index + 3, select);
    size_t before = bench.status_count();
    size_t packets_before = consumer.packets.size();
    bench.doorbell(4);
    uint64_t start = bench.cycle();
    while (bench.status_count() < before + 4) {
      if (bench.cycle() - start > 3000000) throw TestAbort("watchdog: round " + std::to_string(r) + " did not end");
      bench.tick(64);
      consumer.drain(bench, bench.reg_read(ldm::kRegUpqProd));
    }
    bench.wait_jobs(before + 4);
    consumer.drain(bench, bench.reg_read(ldm::kRegUpqProd));
    for (size_t n = 0; n < 4; n++) {
      uint32_t status = bench.status_writes()[before + n].words[3];
      bench.check((status & 0xFF) == ldm::kOk, "round %u job %zu: status 0x%08x", r, n, status);
    }

    // Packets, residuals, images, registers and interrupt lines
    std::vector<ldm::UnpackedPacket> sent(consumer.packets.begin() + packets_before, consumer.packets.end());
    for (size_t n = 0; n < sent.size(); n++)
      bench.check(sent[n].ok, "round %u packet %zu: %s", r, n, sent[n].error.c_str());
    bench.check(sent.size() == bench.status_writes()[before + 3].words[1], "round %u: %zu packets read, COUNT %u", r,
                sent.size(), bench.status_writes()[before + 3].words[1]);
    check_feedback(bench, round, sent, 0x100 + r);
    bench.reg_expect(ldm::kRegUpqProd, bench.model.regs.upq_prod, "UPQ_PROD");
    bench.reg_expect(ldm::kRegStatus, bench.model.status_idle(false), "STATUS");
    bench.reg_expect(ldm::kRegIrqStatus, bench.model.regs.irq_status, "IRQ_STATUS");
    bench.check(bench.irq_done(), "round %u: irq_done low", r);
    bench.check(!bench.irq_error(), "round %u: irq_error high", r);
    compare_images(bench, "round");
    bench.reg_write(ldm::kRegIrqStatus, 3);
    std::swap(round.res_in, round.res_out);

    bool ok = bench.errors() == errors_before;
    ok ? passed++ : failed++;
    std::printf("round %u: table %u dim %u %s pool %u/%u bags %u lookups %zu k %u N %u payload %u %s waits %d%%: %s\n",
                r, table.number, table.dim, table.optimizer ? "Adagrad" : "SGD", gather.pool, backward.pool, bags,
                gather.idx.size(), select[4], round.count, payload, raw ? "raw" : "int8", waits, ok ? "pass" : "FAIL");
    std::fflush(stdout);
  }
  std::printf("%u passed, %u failed\n", passed, failed);
  bench.finish();
}
