#include <algorithm>
#include <cstdio>
#include <cstdlib>
#include <string>

#include "merge_runs.h"
#include "select_region.h"

using namespace select_region;

namespace {

constexpr uint32_t kResidualSpan = 0x00040000;  // two arrays per table
constexpr uint32_t kSnapSpan = 0x00040000;      // LB snapshots
constexpr uint32_t kUploadSlot = 1048;
constexpr uint32_t kUploadLog2 = 6;
constexpr uint32_t kSnapOutBase = 0x03400000;  // second snapshot array of each table
constexpr uint32_t kSnapOutSpan = 0x00040000;
constexpr uint32_t kDownlinkBase = 0x03800000;

// A table with its two snapshot arrays, its fixed SELECT_PACK region and its
// two residual arrays
struct RoundTable {
  Table table;
  uint32_t snap = 0;
  uint32_t snap_area = 0;   // array that holds the snapshot
  uint32_t spare_area = 0;  // array that the next MERGE writes
  uint32_t first = 0;
  uint32_t count = 0;
  uint32_t res_in = 0;
  uint32_t res_out = 0;
};

uint32_t pick(std::mt19937& rng, std::initializer_list<uint32_t> values) {
  return *(values.begin() + rng() % values.size());
}

RoundTable round_table(Bench& bench, uint32_t number) {
  bool lb = Bench::lb();
  std::mt19937& rng = bench.rng;
  RoundTable round;
  uint32_t dim = pick(rng, {8, 12, 16, 24, 32, 40, 64, 100, 128});
  uint32_t rows = 64 + rng() % 500;
  uint32_t pad = rng() % 3 == 0 ? 2 * (1 + rng() % 8) : 0;
  uint32_t offset = rng() % 2 ? 2 : 0;
  round.table = train_table(bench, number, dim, rows, rng() % 2, offset, 2 * dim + pad);
  fill_train(bench, round.table);
  round.snap = round.table.snap;

  // LB snapshot: most elements equal to the row, the rest drawn afresh
  if (lb) {
    round.snap = kSnapBase + number * kSnapSpan + (rng() % 2 ? 2 : 0);
    bench.poke32(kTdescBase + number * ldm::kDescBytes + 16, round.snap);
    for (uint32_t r = 0; r < rows; r++)
      for (uint32_t e = 0; e < dim; e++) {
        uint32_t at = r * round.table.stride + 2 * e;
        uint16_t value = bench.memory.read16(round.table.base + at);
        bench.poke16(round.snap + at, rng() % 4 ? value : random_bf16(bench));
      }
  }

  round.snap_area = round.snap & ~7u;
  round.spare_area = kSnapOutBase + number * kSnapOutSpan;

  // Region and residual-in words, int32 (LQ) or binary32 (LB)
  uint32_t elements = rows * dim;
  round.count = std::min<uint32_t>(elements, 64 + rng() % 2000);
  round.first = rng() % (elements - round.count + 1);
  round.res_in = kResInBase + number * kResidualSpan;
  round.res_out = round.res_in + kResidualSpan / 2;
  for (uint32_t i = 0; i < round.count; i++) {
    uint32_t value = 0;
    if (!lb)
      value = static_cast<uint32_t>(rng() % 201 - 100);
    else if (rng() % 3)
      value = float_bits(static_cast<float>(static_cast<int>(rng() % 2001) - 1000) / 4096.0f);
    bench.poke32(round.res_in + 4 * i, value);
  }
  return round;
}

// The region's inputs as the given image holds them
Inputs region_inputs(const SparseMem& image, const RoundTable& round) {
  Inputs in;
  SelectTable shape = select_table(round.table.number, round.table.dim, round.table.rows, round.table.stride);
  shape.base = round.table.base;
  shape.snap = round.snap;
  SelectJob job;
  job.first = round.first;
  job.count = round.count;
  for (uint32_t i = 0; i < round.count; i++) {
    in.cur.push_back(image.read16(current_address(shape, job, i)));
    in.snap.push_back(image.read16(snapshot_address(shape, job, i)));
    in.res.push_back(image.read32(round.res_in + 4 * i));
  }
  return in;
}

// Raw values and INT8 scales of the size of a local update: int16 within
// 2,000 LSBs and scales of 1 to 16 LSBs (LQ), bfloat16 of 2^-15 to 2 and
// scales of 2^-14 to 2^-7 (LB). The packets keep their entries and lengths.
void ordinary_values(std::mt19937& server, std::vector<ldm::DownlinkPacket>& packets) {
  bool lb = Bench::lb();
  for (ldm::DownlinkPacket& packet : packets) {
    if (!packet.raw) {
      uint32_t exponent = lb ? 1 + server() % 8 : 15 + server() % 5;
      packet.scale = static_cast<uint16_t>(exponent << 10);
      continue;
    }
    for (ldm::DownlinkEntry& entry : packet.entries) {
      if (lb)
        entry.value = static_cast<uint16_t>(((server() & 1) << 15) | ((112 + server() % 16) << 7) | (server() & 0x7F));
      else
        entry.value = static_cast<uint16_t>(static_cast<int16_t>(server() % 4001) - 2000);
    }
  }
}

// A server update of the round's region: no entry, every element named or a
// random share, INT8 or raw values, and a random payload limit. The slot
// stride fits the limit and now and then leaves room to spare.
struct ServerUpdate {
  MergeJob merge;
  bool raw = false;
  bool full_range = false;
  uint32_t entries = 0;
  std::vector<ldm::DownlinkPacket> packets;
};

ServerUpdate server_update(Bench& bench, std::mt19937& server, const RoundTable& round, uint32_t number) {
  ServerUpdate update;
  MergeJob& merge = update.merge;
  merge.table = round.table.number;
  merge.first = round.first;
  merge.count = round.count;
  merge.round = 0x100 + number;
  merge.pkt_base = kDownlinkBase;
  merge.snap_out = round.spare_area + 2 * (server() % 4);
  uint32_t payload = 64 + server() % 961;
  merge.pkt_stride = merge_stride(payload) + (server() % 4 == 0 ? 8 * (server() % 64) : 0);
  double density = 0;
  switch (server() % 6) {
    case 0: density = 0; break;
    case 1: density = 1; break;
    case 2: density = 0.005; break;
    default: density = std::uniform_real_distribution<double>(0.01, 0.9)(server); break;
  }
  update.raw = server() % 2;
  if (density > 0) update.packets = ldm::random_downlink(server, downlink_of(merge), density, update.raw, payload);

  // The builder's values span the whole format, specials included. Kept in
  // every round, they soon leave much of a region at extreme values (in LB
  // also infinite or NaN), where training no longer moves it and SELECT_PACK
  // finds little to send. One update in eight keeps them.
  update.full_range = server() % 8 == 0;
  if (!update.full_range) ordinary_values(server, update.packets);
  update.entries = place_update(bench, merge, update.packets);
  return update;
}

// ROUNDS
// GATHER, BACKWARD, UPDATE, SELECT_PACK and MERGE of one table per round, or
// GATHER, SELECT_PACK and MERGE alone. BACKWARD takes its gradients from the
// build's own source. LDM_ROUNDS sets the number of rounds.
void run_rounds(Bench& bench, bool training) {
  bool lb = Bench::lb();
  uint32_t rounds = lb ? 4 : 6;
  if (const char* text = std::getenv("LDM_ROUNDS")) rounds = static_cast<uint32_t>(std::strtoul(text, nullptr, 0));
  std::mt19937& rng = bench.rng;
  bench.set_cycle_limit(UINT64_MAX);

  // The server's updates draw from a generator of their own, seeded from a
  // copy of the bench's, so that the rounds keep the stimulus they had
  // before MERGE joined them.
  std::mt19937 seed_source = bench.rng;
  std::mt19937 server(seed_source() ^ 0x5EB7E5A1u);
  UploadRing ring;
  ring.slot = kUploadSlot;
  ring.count_log2 = kUploadLog2;
  select_setup(bench, ring);
  observe_writes(bench);
  bench.log_reads = false;
  Consumer consumer{ring};

  std::vector<RoundTable> tables;
  uint32_t table_count = 1 + rng() % 8;
  for (uint32_t n = 0; n < table_count; n++) tables.push_back(round_table(bench, n));

  uint32_t passed = 0;
  uint32_t failed = 0;
  for (uint32_t r = 0; r < rounds; r++) {
    int errors_before = bench.errors();
    RoundTable& round = tables[rng() % tables.size()];
    const Table& table = round.table;
    int waits = 0;
    if (lb) {
      busy_system(bench, 2 + static_cast<int>(rng() % 40));
      bench.sink.stall_percent = static_cast<int>(rng() % 50);
    } else {
      waits = static_cast<int>(rng() % 50);
      bench.ahb.set_waits(waits, 1 + static_cast<int>(rng() % 4));
    }
    bench.reads.clear();
    bench.requests.clear();

    // Bag list, with a few hot rows now and then to force repeats and evictions
    Gather gather = gather_slot(0);
    gather.table = table.number;
    gather.pool = rng() % 3;
    uint32_t bags = 1 + rng() % 12;
    uint32_t hot = rng() % 3 == 0 ? 1 + rng() % 8 : table.rows;
    random_bags(bench, gather, bags, 1, rng() % 4 == 0 ? 32 : 12, hot, 10);
    write_lists(bench, gather);
    Gather backward = gather;
    backward.pooled = gather_slot(1).pooled;

    // The LQ gradients are drawn ahead of the SELECT_PACK fields and the LB
    // pooling mode after them, so that each build keeps the stimulus of its
    // release rounds.
    if (!lb) {
      backward.pool = rng() % 3;
      write_gradients(bench, backward, table.dim, 1u << (12 + rng() % 12));
    }

    // SELECT_PACK of the table's region
    SelectJob select;
    select.table = table.number;
    select.raw = rng() % 2;
    select.first = round.first;
    select.count = round.count;
    select.k = std::min<uint32_t>(rng() % 5 == 0 ? round.count + rng() % 100 : rng() % (round.count / 2 + 1), 16384);
    select.res_in = round.res_in;
    select.res_out = round.res_out;
    select.round = 0x100 + r;
    select.payload = 64 + rng() % 961;

    uint32_t index = bench.producer();
    uint32_t jobs = 0;
    write_gather(bench, index + jobs++, gather);
    if (lb) backward.pool = rng() % 3;
    if (training) {
      write_backward(bench, index + jobs, backward, rng());
      if (lb) send_gradients(bench, index + jobs, backward, table.dim);
      jobs++;
      write_update(bench, index + jobs++, table.number, rng());
    }
    write_select(bench, index + jobs++, select);
    ServerUpdate update = server_update(bench, server, round, r);
    const MergeJob& merge = update.merge;
    write_merge(bench, index + jobs++, merge);

    // MERGE rewrites the region of the table, so the inputs of SELECT_PACK
    // are taken from the model once the job before it has ended. SELECT_PACK
    // changes none of them.
    size_t before = bench.status_count();
    size_t logged = consumer.log.size();
    uint32_t prod_before = bench.model.regs.upq_prod;
    bench.doorbell(jobs);
    uint64_t start = bench.cycle();
    Inputs in;
    bool captured = false;
    while (bench.status_count() < before + jobs) {
      if (bench.cycle() - start > 3000000) throw TestAbort("watchdog: round " + std::to_string(r) + " did not end");
      bench.tick();
      if (!captured && bench.status_count() >= before + jobs - 2) {
        bench.check(bench.status_count() < before + jobs,
                    "round %u: MERGE ended before the SELECT_PACK inputs were taken", r);
        bench.sync_model();
        in = region_inputs(bench.model.mem, round);
        captured = true;
      }
      if ((bench.cycle() - start) % 64 == 0) consumer.drain(bench, bench.reg_read(ldm::kRegUpqProd));
    }
    bench.wait_jobs(before + jobs);
    consumer.drain(bench, bench.reg_read(ldm::kRegUpqProd));
    for (uint32_t n = 0; n < jobs; n++) {
      uint32_t status = bench.status_writes()[before + n].words[3];
      bench.check((status & 0xFF) == ldm::kOk, "round %u job %u: status 0x%08x", r, n, status);
    }
    if (lb) {
      bench.drain_stream(400);
      bench.check_stream(false);
    }

    // Packets, error feedback and residuals against the stable sort
    Run run;
    for (int i = 0; i < 4; i++) run.status[i] = bench.status_writes()[before + jobs - 2].words[i];
    run.prod_before = prod_before;
    run.prod_after = bench.model.regs.upq_prod;
    for (size_t n = logged; n < consumer.log.size(); n++) run.packets.push_back(consumer.log[n]);
    Expected expected = expect_from(in, select.k);
    check_packets(bench, select, expected, run, nullptr);
    bench.check(run.packets.size() == run.status[1], "round %u: %zu packets read, COUNT %u", r, run.packets.size(),
                run.status[1]);
    if (lb)
      bench.check((run.status[2] & 0x1FFFFF) == expected.nan_count,
                  "round %u: word 14 0x%08x, expected %u NaN elements", r, run.status[2], expected.nan_count);
    dump_job(bench, select, in, run);

    // MERGE status, then the new snapshot for the next round
    const uint32_t* merged = bench.status_writes()[before + jobs - 1].words;
    bench.check(merged[1] == update.entries, "round %u: MERGE COUNT %u, expected %u entries", r, merged[1],
                update.entries);
    bench.check(merged[0] == 0 && merged[2] == 0, "round %u: MERGE words 12 and 14 0x%08x 0x%08x, expected zero", r,
                merged[0], merged[2]);
    std::string what = "round " + std::to_string(r) + " MERGE";
    if ((merged[3] & 0xFF) == ldm::kOk)
      check_merged(bench, merge, MergeShape{table.base, round.snap, table.dim, table.stride}, update.packets,
                   what.c_str());

    // Images, registers and interrupt lines against the model
    compare_images(bench, "round");
    bench.reg_expect(ldm::kRegUpqProd, bench.model.regs.upq_prod, "UPQ_PROD");
    bench.reg_expect(ldm::kRegStatus, bench.model.status_idle(false), "STATUS");
    bench.reg_expect(ldm::kRegIrqStatus, bench.model.regs.irq_status, "IRQ_STATUS");
    bench.check(bench.irq_done(), "round %u: irq_done low", r);
    bench.check(!bench.irq_error(), "round %u: irq_error high", r);
    bench.reg_write(ldm::kRegIrqStatus, 3);
    std::swap(round.res_in, round.res_out);

    // Only this region of the table is ever selected, so its MERGE is the
    // last of the table's round and SNAP moves to SNAP_OUT at once.
    bench.poke32(kTdescBase + table.number * ldm::kDescBytes + 16, merge.snap_out);
    round.snap = merge.snap_out;
    round.table.snap = merge.snap_out;
    std::swap(round.snap_area, round.spare_area);

    bool ok = bench.errors() == errors_before;
    ok ? passed++ : failed++;
    char timing[32] = "";
    if (!lb) std::snprintf(timing, sizeof timing, " waits %d%%", waits);
    std::printf("round %u: table %u dim %u %s pool %u/%u bags %u lookups %zu k %u N %u payload %u %s sent %u "
                "packets, merge P %u entries %u stride %u %s%s%s: %s\n",
                r, table.number, table.dim, training ? (table.optimizer ? "Adagrad" : "SGD") : "no training",
                gather.pool, backward.pool, bags, gather.idx.size(), select.k, round.count, select.payload,
                select.raw ? "raw" : "int8", run.status[1], merge.packets, update.entries, merge.pkt_stride,
                update.raw ? "raw" : "int8", update.full_range ? " full range" : "", timing, ok ? "pass" : "FAIL");
    std::fflush(stdout);
    if (!ok && (bench.reg_read(ldm::kRegStatus) & ldm::kStatusHalted))
      throw TestAbort("round " + std::to_string(r) + " halted the ring");
  }
  std::printf("%u passed, %u failed\n", passed, failed);
  bench.finish();
}

}  // namespace

// make rounds and make rounds-lb run 200 rounds of the first.
LDM_TEST_NAMED(rounds_short, rounds_short_lb, 701, 711) { run_rounds(bench, true); }

LDM_TEST_LB(rounds_select_lb, 712) { run_rounds(bench, false); }
