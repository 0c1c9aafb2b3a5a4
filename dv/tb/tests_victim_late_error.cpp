#include <algorithm>
#include <cstdio>
#include <map>
#include <vector>

#include "row_recovery.h"
#include "write_error_check.h"

// VICTIM WRITE-BACK THAT FAILS AFTER ANOTHER FAILURE
// A BACKWARD evicts a victim, and another failure of the job (a read error, a
// malformed gradient packet, a failed check or an abort) arrives while the
// victim's write-back is on the bus. The victim's last burst then fails. The row is left
// undefined, so the job must report WRITE_ERROR for it whatever came first.
// Software restores the reported row, continues the BACKWARD from COUNT and
// LOOKUP and runs UPDATE, after which every row must carry its gradient
// exactly once.

namespace {

constexpr uint32_t kDim = 128;
constexpr uint32_t kStride = 256;
constexpr uint32_t kRows = 256;
constexpr uint32_t kHalf = 0x3F000000;  // learning rate 0.5
constexpr uint32_t kVictim = 0x00;
constexpr int kWriteLatency = 300;       // last W beat to BVALID
constexpr uint64_t kShortPacketAt = 160;  // cycles from the doorbell to the offer of the short packet
constexpr int kAbortDelay = 5;           // cycles from the victim's first write address to CTRL.ABORT
constexpr int kSlowReads = 16;           // cycles after the AR of index word 31 in which reads are slow
constexpr int kSlowLatency = 165;        // read latency of those reads

enum class Other { kIndexRead, kShortPacket, kIndexRange, kBagTooLong, kAbort, kGradientRead };

// Gradient packets of every bag from START on. The packet of short_bag ends
// one beat early. Known gradients are sent again, as for a continued job.
void queue_gradients(Bench& bench, uint32_t ring_index, const Gather& lists,
                     std::map<uint32_t, std::vector<uint32_t>>& values, uint32_t short_bag = kAllBags) {
  uint32_t index = ring_index & 0xFFFF;
  std::map<uint32_t, ldm::train::GradientPacket>& model_packets = bench.model.gradients[index];
  model_packets.clear();
  uint32_t beats = (kDim + 3) / 4;
  for (uint32_t b = lists.start & 0xFFFF; b < lists.bags(); b++) {
    axis::GradientPacket packet;
    packet.job = index;
    packet.bag = b;
    packet.dim = kDim;
    packet.words.resize(4 * beats);
    for (uint32_t& word : packet.words) word = random_f32(bench);
    auto known = values.find(b);
    if (known != values.end())
      std::copy(known->second.begin(), known->second.end(), packet.words.begin());
    else
      values[b].assign(packet.words.begin(), packet.words.begin() + kDim);
    ldm::train::GradientPacket expected;
    expected.data.assign(packet.words.begin(), packet.words.begin() + kDim);
    if (b == short_bag) {
      packet.shape = axis::GradientPacket::Shape::kLastEarly;
      packet.last_beat = beats - 2;
      expected.malformed = true;
    }
    bench.source.push(packet);
    model_packets[b] = expected;
  }
}

// The copy with every lookup of the bags applied once. Every row of these
// cases is looked up once in all, so its slot holds its bag's gradient.
void apply_once(Bench& bench, const Table& table, Image& image, const Gather& lists,
                const std::map<uint32_t, std::vector<uint32_t>>& values) {
  uint32_t tdesc[16];
  for (uint32_t i = 0; i < 16; i++) tdesc[i] = bench.memory.read32(kTdescBase + table.number * ldm::kDescBytes + 4 * i);
  ldm::train::Table shape = ldm::train::table_from_descriptor(tdesc, true);
  for (uint32_t b = 0; b < lists.bags(); b++)
    for (uint32_t j = lists.offs[b]; j < lists.offs[b + 1]; j++) {
      uint32_t row = lists.idx[j];
      ldm::train::optimize_row_lb(shape, values.at(b).data(), image.rows[row].data(), image.states[row]);
    }
}

// Cycle of the first error response to a write burst that starts at addr
uint64_t write_error_at(const Bench& bench, uint32_t addr, size_t from) {
  for (size_t i = from; i < bench.write_errors.size(); i++)
    if (bench.write_errors[i].addr == addr) return bench.write_errors[i].cycle;
  return 0;
}

// Memory timing and the failure that meets the victim's write-back
struct LateCase {
  Other other;
  const char* name;
  int write_latency = kWriteLatency;  // LB: last W beat to BVALID
  int last_write_waits = 0;           // LQ: wait states on the last transfer of every write burst
  bool between = true;                // the other failure must come before the victim's error response
  uint64_t short_packet_at = kShortPacketAt;
  uint32_t gradient_bag = 1;     // LQ: bag whose pooled gradient read fails
  uint32_t gradient_offset = 0;  // byte of that gradient
};

// Bag lists of the second BACKWARD: {0x44}, {0x01 to 0x21 but 0x11} and a
// third bag that is {0x40} or, for a failed check, out of range or too long
Gather second_lists(Bench& bench, const Table& table, Other other) {
  Gather lists = lists_in(1, table, ldm::kPoolSum);
  std::vector<uint32_t> middle;
  for (uint32_t row = 0x01; row <= 0x21; row++)
    if (row != 0x11) middle.push_back(row);
  std::vector<uint32_t> last = {0x40};
  if (other == Other::kIndexRange) last = {kRows};
  if (other == Other::kBagTooLong) last.assign(33, 0x40);
  bags_of_rows(bench, lists, {{0x44}, middle, last});
  return lists;
}

// Gradients of the job from the build's own source
void queue_job(Bench& bench, uint32_t index, const Gather& lists, std::map<uint32_t, std::vector<uint32_t>>& values,
               uint32_t seed, uint32_t short_bag = kAllBags) {
  write_backward(bench, index, lists, seed);
  if (Bench::lb()) queue_gradients(bench, index, lists, values, short_bag);
}

// Table of 256 rows of 128 elements at STRIDE 256 with SGD and LR 0.5. Rows
// 0x00, 0x11, 0x22, 0x33 and 0x44 fall into set 0. The first BACKWARD fills
// set 0 with bag {0x00, 0x11, 0x22, 0x33}. In the second, the lookup of 0x44
// in bag 0 evicts 0x00, whose last burst fails (LB bytes 128 to 255, LQ 240
// to 255). LB reads answer after 2 cycles and write responses come late, so
// the other failure arrives while the victim is on the bus.
void late_victim_error(Bench& bench, const LateCase& late) {
  bool lb = Bench::lb();
  Other other = late.other;
  const char* name = late.name;
  standard_setup(bench, 4);
  if (lb) {
    bench.axi.timing.read_latency = 2;
    bench.axi.timing.write_latency = late.write_latency;
  } else {
    bench.ahb.set_waits(0, 0);
    bench.ahb.set_fixed_waits(0, late.last_write_waits);
  }
  Table table = train_table(bench, 0, kDim, kRows, 0, 0, kStride);
  table.lr = lb ? kHalf : 0x8000u;
  if (!lb) table.optcfg = 16;
  fill_train(bench, table);
  for (uint32_t row : {0x00u, 0x11u, 0x22u, 0x33u, 0x44u})
    bench.check(ldm::train::set_of(row, kDim) == 0, "row 0x%02x is not in set 0", row);
  RowTraffic traffic;
  watch_rows(bench, table, &traffic);

  // FIRST BACKWARD
  Gather first = lists_in(0, table, ldm::kPoolSum);
  bags_of_rows(bench, first, {{0x00, 0x11, 0x22, 0x33}});
  if (!lb) write_gradients(bench, first, kDim, 1u << 11);
  std::map<uint32_t, std::vector<uint32_t>> first_values;
  queue_job(bench, bench.producer(), first, first_values, 0x51A7);
  run_jobs(bench, 1);
  bench.check(last_code(bench) == ldm::kOk, "first BACKWARD: status 0x%08x", last_word(bench, 3));
  bench.check(traffic.written.empty(), "first BACKWARD: %zu rows written", traffic.written.size());
  Image copy = take_image(bench, table);

  // SECOND BACKWARD WITH TWO FAILURES
  Gather second = second_lists(bench, table, other);
  if (!lb) write_gradients(bench, second, kDim, 1u << 11);
  std::map<uint32_t, std::vector<uint32_t>> values;
  ldm::WriteBurst last = ldm::write_bursts(table.row_address(kVictim), 2 * kDim, lb).back();
  const uint32_t err_addr = last.first;
  bench.inject_write_error(last.first, static_cast<uint32_t>(last.end - last.first), axi::kSlverr);
  const uint32_t index_word = second.indices + 4 * second.offs[2];
  const uint32_t gradient = second.pooled + 4 * kDim * late.gradient_bag;  // LQ pooled gradient
  if (other == Other::kIndexRead) bench.inject_read_error(index_word, 4, axi::kSlverr);
  if (other == Other::kGradientRead) bench.inject_read_error(gradient + late.gradient_offset, 4, axi::kSlverr);
  if (lb) bench.check(bench.source.idle(), "%s: gradient packets left from the first BACKWARD", name);
  queue_job(bench, bench.producer(), second, values, 0x51A8, other == Other::kShortPacket ? 1 : kAllBags);

  // The short packet ends on the 63rd beat and is held back until its offer
  // time.
  const uint64_t short_end = bench.source.beats_taken() + 32 + 31;
  if (other == Other::kShortPacket) bench.source.stop_after(32);
  uint64_t short_taken = 0;
  // LB reads answer after 2 cycles, except those accepted shortly after the
  // read of index word 31, which carry the rest of the bag list. They answer
  // late, so that bag 2's index word, failing or out of range, comes back
  // while the victim is on the bus.
  const uint32_t word31 = second.indices + 4 * 31;
  uint64_t slow_from = 0;
  size_t requests_before = bench.requests.size();
  if (lb)
    bench.cycle_hook = [&] {
      if (short_taken == 0 && bench.source.beats_taken() >= short_end) short_taken = bench.cycle();
      if (other != Other::kIndexRead && other != Other::kIndexRange) return;
      for (size_t i = requests_before; i < bench.requests.size() && slow_from == 0; i++) {
        const axi::Request& request = bench.requests[i];
        if (!request.write && request.addr <= word31 && word31 < request.addr + 8u * (request.len + 1u))
          slow_from = request.cycle;
      }
      bool slow = slow_from != 0 && bench.cycle() <= slow_from + kSlowReads;
      bench.axi.timing.read_latency = slow ? kSlowLatency : 2;
    };
  traffic.clear();
  size_t errors_before = bench.write_errors.size();
  size_t before = bench.status_count();
  bench.doorbell(1);
  const uint64_t doorbell = bench.cycle();
  uint64_t abort_done = 0;
  if (other == Other::kShortPacket) {
    bench.wait_until([&] { return bench.cycle() >= doorbell + late.short_packet_at || bench.status_count() > before; },
                     late.short_packet_at + 10, "the offer time of the short packet");
    bench.source.resume();
  }
  if (other == Other::kAbort) {
    bench.wait_until([&] { return traffic.first_request.count(kVictim) != 0 || bench.status_count() > before; },
                     200000, "the victim's first write address");
    bench.tick(kAbortDelay);
    if (bench.status_count() == before) {
      bench.abort_job();
      abort_done = bench.cycle();
    }
  }
  bench.wait_jobs(before + 1);
  bench.cycle_hook = nullptr;
  if (lb) bench.axi.timing.read_latency = 2;

  // The victim's failing burst must reach the bus and the other failure must
  // come before its error response, or the case does not test what it names.
  char what[112];
  std::snprintf(what, sizeof what, "BACKWARD with the %s and a failing victim 0x%02x", name, kVictim);
  uint64_t victim_issued = traffic.first_request.count(kVictim) ? traffic.first_request[kVictim] : 0;
  uint64_t victim_failed = write_error_at(bench, err_addr, errors_before);
  uint64_t other_at = 0;
  uint32_t beat_mask = lb ? ~7u : ~3u;
  switch (other) {
    case Other::kIndexRead: other_at = first_read_error(bench, index_word, index_word + 4, doorbell); break;
    case Other::kGradientRead: other_at = first_read_error(bench, gradient, gradient + 4 * kDim, doorbell); break;
    case Other::kShortPacket: other_at = short_taken; break;
    case Other::kAbort: other_at = abort_done; break;
    case Other::kIndexRange:
      other_at = last_read_beat(bench, index_word & beat_mask, (index_word & beat_mask) + 1, doorbell, bench.cycle());
      break;
    case Other::kBagTooLong: {
      uint32_t offset_word = second.offsets + 12;
      other_at = last_read_beat(bench, offset_word & beat_mask, (offset_word & beat_mask) + 1, doorbell, bench.cycle());
      break;
    }
  }
  bench.note("%s: doorbell at cycle %llu, victim issued %llu, other failure %llu, victim error response %llu", what,
             static_cast<unsigned long long>(doorbell), static_cast<unsigned long long>(victim_issued),
             static_cast<unsigned long long>(other_at), static_cast<unsigned long long>(victim_failed));
  bench.check(victim_issued != 0, "%s: the victim was not written", what);
  bench.check(victim_failed != 0, "%s: no error response for the victim's burst at 0x%08x", what, err_addr);
  bench.check(other_at != 0, "%s: the %s was not seen", what, name);
  if (late.between && victim_failed != 0)
    bench.check(other_at < victim_failed, "%s: the %s at cycle %llu does not come before the victim's error response",
                what, name, static_cast<unsigned long long>(other_at));

  // REPORT OF THE VICTIM
  const Bench::StatusWrite& block = bench.status_writes().back();
  bench.note("%s: status 0x%08x ITEM %u COUNT %u LOOKUP %u ERR_TAG 0x%08x ERR_ADDR 0x%08x ERR_COUNT %u", what,
             block.words[3], block.words[0], block.words[1], block.words[2], bench.reg_read(ldm::kRegErrTag),
             bench.reg_read(ldm::kRegErrAddr), bench.reg_read(ldm::kRegErrCount));
  expect_failure(bench, ldm::kWriteError, what);
  expect_write_error(bench, 2, kVictim, err_addr, 1, what);
  uint32_t count = last_word(bench, 1);
  uint32_t lookup = last_word(bench, 2);
  bench.check(count == 0 && lookup == 0, "%s: COUNT %u LOOKUP %u, expected bag 0 lookup 0", what, count, lookup);
  for (uint32_t row : traffic.written) bench.check(row == kVictim, "%s: row 0x%02x written", what, row);
  compare_images(bench, what);
  if (lb) flush_failed(bench, what);

  // RECOVERY
  // Software restores only a row that a WRITE_ERROR names, and mends a bag
  // list that failed its checks.
  bool reported = last_code(bench) == ldm::kWriteError && last_word(bench, 0) < kRows;
  if (reported) restore_from(bench, table, copy, last_word(bench, 0));
  if (other == Other::kIndexRange || other == Other::kBagTooLong) second = second_lists(bench, table, Other::kAbort);
  clear_and_resume(bench);
  second.start = count | (lookup << 16);
  uint32_t index = bench.producer();
  queue_job(bench, index, second, values, 0x51A9);
  write_update(bench, index + 1, table.number, 0x51AA);
  traffic.clear();
  run_jobs(bench, 2);
  std::snprintf(what, sizeof what, "continued BACKWARD and UPDATE after the %s", name);
  const Bench::StatusWrite& backward = bench.status_writes()[bench.status_count() - 2];
  bench.check((backward.words[3] & 0xFF) == ldm::kOk, "%s: BACKWARD status 0x%08x", what, backward.words[3]);
  bench.check(last_code(bench) == ldm::kOk, "%s: UPDATE status 0x%08x", what, last_word(bench, 3));
  bench.check(!bench.model.slots_held(), "%s: the model kept slots", what);
  bench.check(traffic.written.count(kVictim) != 0, "%s: row 0x%02x not written back", what, kVictim);
  compare_images(bench, what);

  // EVERY GRADIENT ONCE
  // LQ rounds stochastically from the job's LFSR, so there the model's image
  // decides, and in LB the copy with one update of every row.
  if (lb) {
    second.start = 0;
    Image once = copy;
    apply_once(bench, table, once, first, first_values);
    apply_once(bench, table, once, second, values);
    uint16_t seen = bench.memory.read16(table.row_address(kVictim));
    bench.note("%s: row 0x%02x element 0 is 0x%04x, 0x%04x with one update, 0x%04x before", what, kVictim, seen,
               once.rows[kVictim][0], copy.rows[kVictim][0]);
    expect_image(bench, table, once, copy, what);
  }
  bench.reg_write(ldm::kRegIrqStatus, ldm::kIrqDone);
  bench.finish();
  unwatch_rows(bench);
}

}  // namespace

// A test of the LQ build alone in a file of both builds
#define LATE_TEST_LQ(name, seed)                                                \
  static void test_##name(Bench& bench);                                        \
  static TestRegistrar registrar_##name(#name, nullptr, seed, 0, test_##name); \
  static void test_##name(Bench& bench)

// The read of bag 2's index word answers SLVERR while victim 0x00 is on the
// bus. Expected WRITE_ERROR for row 0x00 with COUNT 0 and LOOKUP 0.
LDM_TEST_LB(victim_late_error_index_read, 995) {
  LateCase late{Other::kIndexRead, "bag 2 index read error"};
  late_victim_error(bench, late);
}

// Bag 1's packet ends one beat early and is offered 160 cycles after the
// doorbell, and again 280 cycles after it, well after the victim's first
// write address.
LDM_TEST_LB(victim_late_error_short_packet, 996) {
  LateCase late{Other::kShortPacket, "short packet of bag 1"};
  late_victim_error(bench, late);
}

LDM_TEST_LB(victim_late_error_short_packet_late, 997) {
  LateCase late{Other::kShortPacket, "short packet of bag 1 offered late"};
  late.short_packet_at = 280;
  late_victim_error(bench, late);
}

// A failed check of bag 2 takes effect once bags 0 and 1 are applied, and
// bag 0 waits for the victim, whose write-back fails. In LB the out-of-range
// index returns while the victim is on the bus, and the over-long bag is seen
// in the offsets before the victim is written. Software mends the bag list
// before it continues.
LDM_TEST_BOTH(victim_late_error_index_range, 998, 999) {
  LateCase late{Other::kIndexRange, "index out of range in bag 2"};
  late.between = Bench::lb();
  late_victim_error(bench, late);
}

LDM_TEST_BOTH(victim_late_error_bag_too_long, 1000, 1001) {
  LateCase late{Other::kBagTooLong, "bag 2 too long"};
  late.between = false;
  late_victim_error(bench, late);
}

// CTRL.ABORT written 5 cycles after the victim's first write address
LDM_TEST_BOTH(victim_late_error_abort, 1002, 1003) {
  LateCase late{Other::kAbort, "abort"};
  late_victim_error(bench, late);
}

// LQ reads the pooled gradient of bag 2 while the victim is written, so a
// read error on it meets the victim on the bus. Wait states on the last
// transfer of every write burst keep the victim there longer.
LATE_TEST_LQ(victim_late_error_gradient_read, 1004) {
  LateCase late{Other::kGradientRead, "bag 2 gradient read error"};
  late.last_write_waits = 40;
  late.gradient_bag = 2;
  late.gradient_offset = 0x100;
  late_victim_error(bench, late);
}
