#include <algorithm>
#include <cstdio>
#include <functional>
#include <vector>

#include "select_region.h"
#include "select_runs.h"
#include "write_error_check.h"

// Each test injects one write error on a burst in the middle of a write
// request of several bursts, or on a request that the specification sends as
// a single burst, and checks ITEM, ERR_TAG, ERR_ADDR and ERR_COUNT exactly:
// ERR_ADDR is the first byte that the failing burst writes, with the bursts
// cut as the specification's Write bursts section gives it.

namespace {

// The burst of the request that a test makes fail, and a fault of two
// bytes in the middle of it
struct Target {
  uint32_t request = 0;
  uint32_t bytes = 0;
  size_t burst = 0;
  uint32_t fault = 0;
};

Target target_in(uint32_t request, uint32_t bytes, size_t burst) {
  std::vector<ldm::WriteBurst> bursts = ldm::write_bursts(request, bytes, Bench::lb());
  Target target;
  target.request = request;
  target.bytes = bytes;
  target.burst = burst < bursts.size() ? burst : bursts.size() - 1;
  const ldm::WriteBurst& hit = bursts[target.burst];
  target.fault = (hit.first + (hit.end - hit.first) / 2) & ~1u;
  return target;
}

uint32_t expected_address(const Target& target) {
  return failing_burst_address(target.request, target.bytes, target.fault, 2);
}

// Rows in slots of the table through one BACKWARD with gradients from the
// build's own source
void backward_rows(Bench& bench, const Table& table, uint32_t slot, const std::vector<std::vector<uint32_t>>& bags) {
  Gather lists = lists_in(slot, table, ldm::kPoolSum);
  bags_of_rows(bench, lists, bags);
  if (!Bench::lb()) write_gradients(bench, lists, table.dim);
  uint32_t index = bench.producer();
  write_backward(bench, index, lists, bench.rng());
  if (Bench::lb()) send_gradients(bench, index, lists, table.dim);
  run_jobs(bench, 1);
}

// Lets the engine drop what the gradient source still sends after a failed
// LB BACKWARD, then ends the flush.
void drop_gradients(Bench& bench) {
  bench.source.resume();
  bench.wait_until([&] { return bench.source.idle(); }, 20000, "the engine to drop the rest of the gradient stream");
  bench.tick(4);
  bench.sync_model();
  bench.reg_write(ldm::kRegCtrl, ldm::kCtrlEnable | ldm::kCtrlFlushEnd);
}

// Restores what the failure left undefined and empties the slot buffer. An
// UPDATE that reaches a row held by the failure reports it, and the row is
// restored and UPDATE run again. No fault is left then, so such a report
// names the start of the row's row or state word request and counts no
// failed request.
void clean_update(Bench& bench, const Table& table, const char* what) {
  for (int run = 0; run < 8; run++) {
    clear_and_resume(bench);
    restore_undefined(bench, table);
    write_update(bench, bench.producer(), table.number, bench.rng());
    run_jobs(bench, 1);
    if (last_code(bench) != ldm::kWriteError) break;
    uint32_t row = last_word(bench, 0);
    expect_failure(bench, ldm::kWriteError, what);
    uint32_t tag = bench.reg_read(ldm::kRegErrTag);
    uint32_t addr = bench.reg_read(ldm::kRegErrAddr);
    uint32_t want = (tag >> 24) == 0xC3 ? table.state_address(row) : table.row_address(row);
    bench.check(bench.reg_read(ldm::kRegErrCount) == 0 && addr == want,
                "%s: held row %u reported with ERR_TAG 0x%08x ERR_ADDR 0x%08x ERR_COUNT %u", what, row, tag, addr,
                bench.reg_read(ldm::kRegErrCount));
  }
  bench.check(last_code(bench) == ldm::kOk, "%s: UPDATE after the failure: status 0x%08x", what, last_word(bench, 3));
  compare_images(bench, what);
  bench.reg_write(ldm::kRegIrqStatus, ldm::kIrqDone);
}

// Standard bench with every write observed and a filled table of
// 128-element rows
Table filled_table(Bench& bench, uint32_t number, uint32_t rows, uint32_t optimizer, uint32_t base_offset,
                   uint32_t stride) {
  standard_setup(bench, 4);
  observe_writes(bench);
  memory_waits(bench, 20, 3);
  Table table = train_table(bench, number, 128, rows, optimizer, base_offset, stride);
  fill_train(bench, table);
  return table;
}

// Eight even rows from 16 x round, given slots by one BACKWARD that must pass
std::vector<uint32_t> even_rows(Bench& bench, const Table& table, uint32_t round) {
  std::vector<uint32_t> bag;
  for (uint32_t r = 0; r < 8; r++) bag.push_back(16 * round + 2 * r);
  backward_rows(bench, table, round, {bag});
  bench.check(last_code(bench) == ldm::kOk, "BACKWARD status 0x%08x", last_word(bench, 3));
  return bag;
}

// The report and state of the failed job and the images, then a clean
// UPDATE. A failed LB BACKWARD first drops the rest of its gradient stream.
void expect_row_write_error(Bench& bench, const Table& table, uint32_t client, uint32_t row, uint32_t err_addr,
                            uint32_t err_count, bool backward, const char* what) {
  expect_write_error(bench, client, row, err_addr, err_count, what);
  expect_failure(bench, ldm::kWriteError, what);
  compare_images(bench, what);
  if (backward && Bench::lb()) drop_gradients(bench);
  clean_update(bench, table, what);
}

}  // namespace

// OPTIMIZER ROW AND STATE WORD IN UPDATE
// Adagrad rows of 128 elements 6 bytes past a bus word, so a row has 17
// bursts in LQ and 3 in LB. The error falls on the middle burst, then on the
// last one, then on the state word, which is a single burst. Only even rows
// hold slots, because the AXI4 memory fails a whole beat and the beat of a
// state word also holds the word of its odd neighbour.
LDM_TEST_BOTH(werr_update_row_burst, 951, 961) {
  Table table = filled_table(bench, 1, 64, 1, 6, 2 * 128 + 8);
  for (uint32_t round = 0; round < 3; round++) {
    std::vector<uint32_t> bag = even_rows(bench, table, round);
    uint32_t row = bag[2 + round];
    uint32_t bytes = 2 * table.dim;
    size_t bursts = burst_count(table.row_address(row), bytes);
    char what[96];
    uint32_t client = 2;
    uint32_t err_addr = 0;
    if (round < 2) {
      Target target = target_in(table.row_address(row), bytes, round == 0 ? bursts / 2 : bursts - 1);
      bench.inject_write_error(target.fault, 2);
      err_addr = expected_address(target);
      std::snprintf(what, sizeof what, "row %u, burst %zu of %zu", row, target.burst, bursts);
    } else {
      client = 3;
      err_addr = table.state_address(row);
      bench.inject_write_error(err_addr, 4);
      std::snprintf(what, sizeof what, "state word of row %u", row);
    }
    write_update(bench, bench.producer(), table.number, bench.rng());
    run_jobs(bench, 1);
    expect_row_write_error(bench, table, client, row, err_addr, 1, false, what);
  }
  bench.finish();
}

// TWO FAILING REQUESTS IN ONE UPDATE
// The same Adagrad rows, and one UPDATE in which two write requests fail:
// a burst of a row and the row's state word, which belong to one unit and so
// both reach the bus, first in the row's middle burst and then in its last.
// A third case fails bursts of two rows, the last burst of the earlier row
// and the first of a later one. In LB the memory holds back the BRESP of
// whichever of the two bursts was issued first until the other's error
// response has been taken, and in LQ the AHB answers in bus order. ERR_TAG,
// ERR_ADDR and ITEM name the request answered first, and ERR_COUNT counts
// the failing bursts issued. Both are issued in the first two cases. In the
// third the later row starts while the earlier one is in flight in LB, so
// both are issued, the later one is answered first and reported, and the
// earlier one is held until the clean UPDATE reaches it. In LQ the later row
// is issued when it started before the error, which the test prints.
namespace {

enum class Burst { kFirst, kMiddle, kLast };

PairMember row_member(const Table& table, uint32_t row, Burst which, Bench& bench) {
  uint32_t bytes = 2 * table.dim;
  std::vector<ldm::WriteBurst> bursts = ldm::write_bursts(table.row_address(row), bytes, Bench::lb());
  size_t index = which == Burst::kFirst ? 0 : which == Burst::kMiddle ? bursts.size() / 2 : bursts.size() - 1;
  const char* names[] = {"first row burst", "middle row burst", "last row burst"};
  Target target = target_in(table.row_address(row), bytes, index);
  bench.inject_write_error(target.fault, 2);
  return {names[static_cast<int>(which)], bursts[target.burst], 2, row, expected_address(target)};
}

PairMember state_member(const Table& table, uint32_t row, Bench& bench) {
  bench.inject_write_error(table.state_address(row), 4);
  return {"state word", ldm::write_bursts(table.state_address(row), 4, Bench::lb()).front(), 3, row,
          table.state_address(row)};
}

// Runs the job with the pair watched, and checks the report of the burst
// answered first and the number of failing bursts issued, from issued to
// issued_high
void pair_case(Bench& bench, const Table& table, const PairMember* pair, const char* noun, size_t issued,
               size_t issued_high, bool backward, const std::function<void()>& run) {
  char what[160];
  std::snprintf(what, sizeof what, "%s %u %s and %s %u %s", noun, pair[0].row, pair[0].name, noun, pair[1].row,
                pair[1].name);
  PairWatch watch(bench, pair);
  run();
  if (!watch.finish(what)) return;
  bench.check(watch.issued.size() >= issued && watch.issued.size() <= issued_high,
              "%s: %zu of the two failing bursts issued, expected %zu to %zu", what, watch.issued.size(), issued,
              issued_high);

  const PairMember& first = watch.first();
  expect_row_write_error(bench, table, first.client, first.row, first.err_addr,
                         static_cast<uint32_t>(watch.answered.size()), backward, what);
}

}  // namespace

LDM_TEST_BOTH(werr_update_two_requests, 957, 967) {
  Table table = filled_table(bench, 1, 64, 1, 6, 2 * 128 + 8);
  for (uint32_t round = 0; round < 3; round++) {
    std::vector<uint32_t> bag = even_rows(bench, table, round);

    // Failing bursts
    PairMember pair[2];
    if (round < 2) {
      pair[0] = row_member(table, bag[3 + round], round == 0 ? Burst::kMiddle : Burst::kLast, bench);
      pair[1] = state_member(table, bag[3 + round], bench);
    } else {
      pair[0] = row_member(table, bag[2], Burst::kLast, bench);
      pair[1] = row_member(table, bag[4], Burst::kFirst, bench);
    }
    size_t issued = round < 2 || Bench::lb() ? 2 : 1;
    pair_case(bench, table, pair, "row", issued, 2, false, [&] {
      write_update(bench, bench.producer(), table.number, bench.rng());
      run_jobs(bench, 1);
    });
  }
  bench.finish();
}

// VICTIM ROW IN BACKWARD
// Five rows of one set at 128 elements: the fifth evicts the first, whose
// write-back fails on its middle burst. BACKWARD then reports the victim.
LDM_TEST_BOTH(werr_evict_row_burst, 952, 962) {
  Table table = filled_table(bench, 2, 256, 0, 2, 2 * 128 + 4);
  for (uint32_t round = 0; round < 2; round++) {
    std::vector<uint32_t> set = rows_in_set(table, 3 + 5 * round, 5);
    uint32_t victim = set[0];
    uint32_t bytes = 2 * table.dim;
    size_t bursts = burst_count(table.row_address(victim), bytes);
    Target target = target_in(table.row_address(victim), bytes, round == 0 ? bursts / 2 : 1);
    bench.inject_write_error(target.fault, 2);
    char what[96];
    std::snprintf(what, sizeof what, "victim row %u, burst %zu of %zu", victim, target.burst, bursts);
    backward_rows(bench, table, round, {{set[0], set[1], set[2], set[3]}, {set[4]}});
    expect_row_write_error(bench, table, 2, victim, expected_address(target), 1, true, what);
  }
  bench.finish();
}

// SELECT_PACK WRITE CLIENTS
// A region of 2,048 elements whose acc is its residual-in, all non-zero, and
// k = N, so every element is sent in INT8 packets of up to 1,024 bytes and
// the corrections of a packet are consecutive words, cut into runs of 16.
// Each case fails one burst of a request after the first of its write:
// residual-out of the delta pass, packet 1 in its slot, and a correction run
// of packet 1 (armed once packet 0 is on the bus).
namespace {

void fill_select(Bench& bench, const SelectTable& table, const SelectJob& job) {
  for (uint32_t i = 0; i < job.count; i++) {
    uint32_t flat = job.first + i;
    uint32_t offset = (flat / table.dim) * table.stride + 2 * (flat % table.dim);
    uint16_t value = Bench::lb() ? random_bf16(bench) : static_cast<uint16_t>(bench.rng() % 8001 - 4000);
    bench.poke16(table.base + offset, value);
    bench.poke16(table.snap + offset, value);
    uint32_t residual = 0;
    if (Bench::lb()) {
      residual = random_f32(bench);
    } else {
      int32_t magnitude = 1 + static_cast<int32_t>(bench.rng() % 20000);
      residual = static_cast<uint32_t>(bench.rng() % 2 ? magnitude : -magnitude);
    }
    bench.poke32(job.res_in + 4 * i, residual);
  }
}

// Whether the fault fails a burst of exactly one of the requests
bool fails_one(const std::vector<ldm::WriteRequest>& requests, uint32_t fault) {
  int failed = 0;
  for (const ldm::WriteRequest& request : requests)
    if (failing_burst_address(request.addr, request.bytes, fault, 2) != 0) failed++;
  return failed == 1;
}

// A fault in burst `burst` of request `index`, or with split set, in the first
// burst after request 0 that the whole write, taken as one request from
// `whole`, would report at another address. Zero bytes when there is none.
Target request_target(const std::vector<ldm::WriteRequest>& requests, size_t index, size_t burst, bool split,
                      uint32_t whole) {
  const ldm::WriteRequest& last = requests.back();
  uint32_t whole_bytes = last.addr + last.bytes - whole;
  if (!split) {
    const ldm::WriteRequest& request = requests[index < requests.size() ? index : requests.size() - 1];
    return target_in(request.addr, request.bytes, burst);
  }
  for (size_t n = 1; n < requests.size(); n++) {
    for (size_t b = 0; b < burst_count(requests[n].addr, requests[n].bytes); b++) {
      Target target = target_in(requests[n].addr, requests[n].bytes, b);
      if (!fails_one(requests, target.fault)) continue;
      if (failing_burst_address(whole, whole_bytes, target.fault, 2) != expected_address(target)) return target;
    }
  }
  return Target();
}

// Residual-out, a packet and a correction run, each failing in a request
// after the first. With split set, each case takes a burst that the whole
// write, cut as one request, would report at another ERR_ADDR or ITEM.
void select_request_cases(Bench& bench, const UploadRing& ring, Consumer& consumer, const SelectJob& job, bool split) {
  uint32_t words[16];
  descriptor_words(job, words);
  uint32_t tdesc[16];
  for (int i = 0; i < 16; i++) tdesc[i] = bench.model.mem.read32(kTdescBase + 4 * i);
  sel::Result plan = sel::plan(bench.model.mem, words, tdesc, bench.model.regs.upq_slot, Bench::lb());
  bench.check(plan.packets.size() >= 3, "%zu packets, the test needs three", plan.packets.size());
  if (plan.packets.size() < 3) return;
  char what[128];

  // Delta pass: residual-out
  {
    std::vector<ldm::WriteRequest> requests =
        ldm::write_requests(job.res_out, 4 * job.count, ldm::kResidualRequestBytes);
    Target target = request_target(requests, requests.size() / 2 + 1, 1, split, job.res_out);
    bench.check(target.bytes != 0, "residual-out at 0x%08x: no burst that the request split decides", job.res_out);
    if (target.bytes != 0) {
      bench.inject_write_error(target.fault, 2);
      Run failed = run_select(bench, consumer, job);
      uint32_t addr = expected_address(target);
      std::snprintf(what, sizeof what, "residual-out at 0x%08x, request at 0x%08x, burst %zu", job.res_out,
                    target.request, target.burst);
      expect_write_error(bench, 4, (addr - job.res_out) / 4, addr, 1, what);
      expect_failed(bench, failed, ldm::kWriteError, 0xC4);
      clear_and_resume(bench);
    }
  }

  // Packet 1 in its slot
  {
    uint32_t slot = slot_of(ring, bench.model.regs.upq_prod + 1);
    uint32_t bytes = static_cast<uint32_t>(sel::slot_image(plan.packets[1]).size());
    std::vector<ldm::WriteRequest> requests = ldm::write_requests(slot, bytes, ldm::kPacketRequestBytes);
    Target target = request_target(requests, requests.size() / 2, 0, split, slot);
    bench.check(target.bytes != 0, "packet 1 at 0x%08x: no burst that the request split decides", slot);
    if (target.bytes != 0) {
      bench.inject_write_error(target.fault, 2);
      Run failed = run_select(bench, consumer, job);
      std::snprintf(what, sizeof what, "packet 1 at 0x%08x, request at 0x%08x, burst %zu", slot, target.request,
                    target.burst);
      expect_write_error(bench, 5, plan.packets[1].entries[0].index, expected_address(target), 1, what);
      expect_failed(bench, failed, ldm::kWriteError, 0xC5);
      clear_and_resume(bench);
    }
  }

  // Correction run of packet 1
  {
    const std::vector<sel::Entry>& entries = plan.packets[1].entries;
    bench.check(entries.back().index - entries.front().index + 1 == entries.size(),
                "packet 1 does not hold consecutive elements");
    std::vector<ldm::WriteRequest> runs = sel::correction_runs(plan.packets[1], job.res_out);
    Target target = request_target(runs, runs.size() / 2, 0, split, runs.front().addr);
    bench.check(target.bytes != 0, "corrections of packet 1: no burst that the request split decides");
    if (target.bytes == 0) return;
    bool armed = false;
    auto arm = [&](uint32_t addr) {
      if (armed || addr < ring.base || addr >= ring.base + (ring.slot << ring.count_log2)) return;
      if (Bench::lb())
        bench.axi.inject_write_error(target.fault, 2);
      else
        bench.ahb.inject_write_error(target.fault, 2);
      ldm::BusFault fault{target.fault, 2, true};
      fault.emit_only = true;
      bench.model.faults.push_back(fault);
      armed = true;
    };
    bench.write_hook = [&](const axi::WriteBeat& beat) {
      for (uint32_t i = 0; i < 8; i++)
        if ((beat.strb >> i) & 1) bench.model.observe_write(beat.addr + i, 1, beat.resp != axi::kOkay);
      arm(beat.addr);
    };
    bench.beat_hook = [&](const ahb::Beat& beat) {
      if (!beat.write) return;
      bench.model.observe_write(beat.addr, 1u << beat.size, beat.error);
      arm(beat.addr);
    };
    Run failed = run_select(bench, consumer, job);
    observe_writes(bench);
    bench.check(armed, "no packet write was seen");
    uint32_t addr = expected_address(target);
    std::snprintf(what, sizeof what, "correction run of packet 1 at 0x%08x, burst %zu", target.request,
                  target.burst);
    expect_write_error(bench, 5, (addr - job.res_out) / 4, addr, 1, what);
    expect_failed(bench, failed, ldm::kWriteError, 0xC5);
    clear_and_resume(bench);
  }
}

// Observed writes, 15/3 memory waits and table 0 of 16-element rows
SelectTable select_bench(Bench& bench, UploadRing& ring) {
  select_setup(bench, ring);
  observe_writes(bench);
  memory_waits(bench, 15, 3);
  SelectTable table = select_table(0, 16, 128);
  write_select_table(bench, table);
  return table;
}

// N = k = 2,048 in packets of up to 1,024 bytes
SelectJob every_element_job() {
  SelectJob job;
  job.count = 2048;
  job.k = 2048;
  job.payload = 1024;
  return job;
}

SelectJob select_job(Bench& bench, const SelectTable& table) {
  SelectJob job = every_element_job();
  fill_select(bench, table, job);
  return job;
}

}  // namespace

// RES_OUT sits on a 4 KB boundary and the ring's slots are 1,048 bytes apart,
// so the packet bursts start off the 128-byte grid. The producer index word
// and a status block follow, which are single bursts.
LDM_TEST_BOTH(werr_select_bursts, 953, 963) {
  UploadRing ring;
  SelectTable table = select_bench(bench, ring);
  SelectJob job = select_job(bench, table);
  Consumer consumer(ring);
  select_request_cases(bench, ring, consumer, job, false);

  // Producer index word
  {
    bench.inject_write_error(ring.paddr, 4);
    Run failed = run_select(bench, consumer, job);
    expect_write_error(bench, 6, 0, ring.paddr, 1, "producer index");
    expect_failed(bench, failed, ldm::kWriteError, 0xC6);
    clear_and_resume(bench);
  }

  // Status block of a job that would succeed
  {
    uint32_t block = bench.model.entry_address(bench.producer()) + ldm::kStatusOffset;
    bench.inject_write_error(block + 8, 2);
    run_select(bench, consumer, job);
    const Bench::StatusWrite& written = bench.status_writes().back();
    bench.tick(4);
    uint32_t tag = bench.reg_read(ldm::kRegErrTag);
    uint32_t want = 0xC0000000u | (written.words[0] & 0xFFFFFF);
    bench.check(tag == want, "status block: ERR_TAG 0x%08x, expected 0x%08x", tag, want);
    uint32_t addr = bench.reg_read(ldm::kRegErrAddr);
    bench.check(addr == block, "status block: ERR_ADDR 0x%08x, expected 0x%08x", addr, block);
    bench.check_error_registers();
    clear_and_resume(bench);
  }

  // The same job once more, clean
  Run clean = run_select(bench, consumer, job);
  bench.check(clean.code() == ldm::kOk, "clean run: status 0x%08x", clean.status[3]);
  bench.reg_write(ldm::kRegIrqStatus, ldm::kIrqDone);
  bench.finish();
}

// REQUESTS AFTER THE FIRST
// RES_OUT sits 4 bytes into a bus word in LB and 8 bytes below a 1 KB
// boundary in LQ, and in LQ the slot of packet 1 starts 8 bytes below a 1 KB
// boundary. The requests after the first of residual-out, of a packet and of
// its corrections then start off the burst grid of the write's first word,
// and each case fails a burst there.
LDM_TEST_BOTH(werr_select_requests, 955, 965) {
  UploadRing ring;
  if (!Bench::lb()) ring.base = kUploadBase + 992;
  SelectTable table = select_bench(bench, ring);
  SelectJob job = select_job(bench, table);
  job.res_out = kResOutBase + 0x10000 + (Bench::lb() ? 4092 : 4088);
  Consumer consumer(ring);
  select_request_cases(bench, ring, consumer, job, true);

  Run clean = run_select(bench, consumer, job);
  bench.check(clean.code() == ldm::kOk, "clean run: status 0x%08x", clean.status[3]);
  bench.reg_write(ldm::kRegIrqStatus, ldm::kIrqDone);
  bench.finish();
}

// TWO FAILING REQUESTS AGAINST THEIR ISSUE ORDER
// Each case fails two write requests of one job. In LB the memory holds back
// the BRESP of whichever failing burst is issued first until the other's
// error response has been taken, and in LQ the AHB answers in bus order. The
// report must name the request answered first, and ERR_COUNT counts every
// failing request that met its error on the bus.
namespace {

// A failing burst in the middle of a write request of a SELECT_PACK
PairMember request_member(const char* name, uint32_t client, uint32_t request, uint32_t bytes, size_t burst,
                          uint32_t item_base, bool by_word, uint32_t packet_item, Bench& bench) {
  Target target = target_in(request, bytes, burst);
  bench.inject_write_error(target.fault, 2);
  std::vector<ldm::WriteBurst> bursts = ldm::write_bursts(request, bytes, Bench::lb());
  uint32_t addr = expected_address(target);
  uint32_t item = by_word ? (addr - item_base) / 4 : packet_item;
  return {name, bursts[target.burst], client, item, addr};
}

}  // namespace

// Two victims at once in BACKWARD. An Adagrad victim whose middle row burst
// and state word both fail, which leave as one unit. Then the victims of two
// consecutive lookups in two sets, the first failing on its last row burst
// and the second on its first. A victim is read only once the write-back of
// the one before it has been acknowledged, so the second victim never reaches
// the bus and one failing request is issued in that case.
LDM_TEST_BOTH(werr_evict_two_requests, 958, 968) {
  Table table = filled_table(bench, 2, 1024, 1, 6, 2 * 128 + 8);
  for (uint32_t round = 0; round < 2; round++) {
    std::vector<uint32_t> low = rows_in_set(table, 3 + 5 * round, 5);
    std::vector<uint32_t> high = rows_in_set(table, 9 + 5 * round, 5);
    PairMember pair[2];
    std::vector<std::vector<uint32_t>> bags;
    if (round == 0) {
      pair[0] = row_member(table, low[0], Burst::kMiddle, bench);
      pair[1] = state_member(table, low[0], bench);
      bags = {{low[0], low[1], low[2], low[3]}, {low[4]}};
    } else {
      pair[0] = row_member(table, low[0], Burst::kLast, bench);
      pair[1] = row_member(table, high[0], Burst::kFirst, bench);
      bags = {{low[0], low[1], low[2], low[3], high[0], high[1], high[2], high[3]}, {low[4], high[4]}};
    }
    size_t issued = round == 0 ? 2 : 1;
    pair_case(bench, table, pair, "victim", issued, issued, true,
              [&] { backward_rows(bench, table, round, bags); });
  }
  bench.finish();
}

// Two failing requests in one SELECT_PACK: the second burst of a
// residual-out request of the delta pass and the first burst of the next,
// then two requests of packet 1 in its slot. After each failure the job runs
// again and must be bit-exact with the model, and every packet published by
// the failed run must come back unchanged under its SEQ.
LDM_TEST_BOTH(werr_select_two_requests, 959, 969) {
  UploadRing ring;
  SelectTable table = select_bench(bench, ring);
  SelectJob job = every_element_job();
  select_region::Inputs in =
      select_region::fill_region(bench, table, job, select_region::random_values(bench, select_region::Spread::kWide));
  select_region::Expected expected = select_region::expect_from(in, job.k);
  sel::Result plan = select_region::plan_of(bench, table, job, expected);
  bench.check(plan.packets.size() >= 2, "%zu packets, the test needs two", plan.packets.size());
  if (plan.packets.size() < 2) {
    bench.finish();
    return;
  }
  Consumer consumer(ring);

  for (int round = 0; round < 2; round++) {
    PairMember pair[2];
    uint32_t code_tag = 0xC4;
    if (round == 0) {
      std::vector<ldm::WriteRequest> requests =
          ldm::write_requests(job.res_out, 4 * job.count, ldm::kResidualRequestBytes);
      const ldm::WriteRequest& a = requests[3];
      const ldm::WriteRequest& b = requests[4];
      pair[0] = request_member("residual-out request 3", 4, a.addr, a.bytes, 1, job.res_out, true, 0, bench);
      pair[1] = request_member("residual-out request 4", 4, b.addr, b.bytes, 0, job.res_out, true, 0, bench);
    } else {
      code_tag = 0xC5;
      uint32_t slot = slot_of(ring, bench.model.regs.upq_prod + 1);
      uint32_t bytes = static_cast<uint32_t>(sel::slot_image(plan.packets[1]).size());
      std::vector<ldm::WriteRequest> requests = ldm::write_requests(slot, bytes, ldm::kPacketRequestBytes);
      bench.check(requests.size() >= 4, "packet 1 has %zu requests", requests.size());
      uint32_t item = plan.packets[1].entries[0].index;
      pair[0] = request_member("packet 1 request 2", 5, requests[2].addr, requests[2].bytes, 0, 0, false, item, bench);
      pair[1] = request_member("packet 1 request 3", 5, requests[3].addr, requests[3].bytes, 0, 0, false, item, bench);
    }
    char what[160];
    std::snprintf(what, sizeof what, "%s and %s", pair[0].name, pair[1].name);
    PairWatch watch(bench, pair);
    Run failed = run_select(bench, consumer, job);
    if (!watch.finish(what)) continue;
    if (Bench::lb())
      bench.check(watch.issued.size() == 2, "%s: %zu of the two failing bursts issued", what, watch.issued.size());

    const PairMember& first = watch.first();
    expect_write_error(bench, first.client, first.row, first.err_addr,
                       static_cast<uint32_t>(watch.answered.size()), what);
    expect_failed(bench, failed, ldm::kWriteError, code_tag);
    if (round == 1)
      bench.check(failed.status[1] == 1, "%s: COUNT %u, expected packet 0 alone published", what, failed.status[1]);
    select_region::check_residual_in(bench, job, in);

    // Bit-exact rerun
    clear_and_resume(bench);
    Run rerun = run_select(bench, consumer, job);
    select_region::check_success(bench, job, expected, rerun, plan);
    compare_by_seq(bench, failed, rerun);
    bench.reg_write(ldm::kRegIrqStatus, ldm::kIrqDone);
  }
  bench.finish();
}
