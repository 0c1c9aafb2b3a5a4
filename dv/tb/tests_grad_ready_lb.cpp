#include <algorithm>
#include <cinttypes>
#include <cstdio>
#include <map>
#include <vector>

#include "scenario.h"

// The tests below keep S_AXIS_TVALID high in every cycle in which the
// accelerator has a beat, so every event at the port meets an offered beat.
// The port's own cycle of a stop, a failure or the end of a job cannot be
// seen from outside, so each test sweeps dims, bag lengths, memory latency
// and the delay of the stream against the job widely enough that some runs
// put the event in the cycle of an offered beat.

namespace {

const uint32_t kDims[] = {8, 12, 64, 128};

// Beats taken at the port, by the number of status blocks seen when each
// was taken, and offered beats that were refused.
struct PortLog {
  std::map<size_t, uint64_t> taken;
  uint64_t refused_running = 0;  // refused while a job ran and no flush was due
  uint64_t refused_flush = 0;    // refused while STATUS.FLUSH was set
  uint64_t resumed = 0;          // taken in the cycle after a refusal
  bool last_refused = false;
  uint64_t flush_from = UINT64_MAX;  // first cycle at which FLUSH must hold TREADY high
  uint64_t marked_beat = 0;          // source beat number of a job's last beat
  bool marked_prompt = false;        // that beat was taken in the first cycle it was offered
};

void watch_port(Bench& bench, PortLog& log) {
  bench.cycle_hook = [&bench, &log] {
    bool offered = bench.gradient_offered();
    bool taken = bench.gradient_taken();
    if (taken) log.taken[bench.status_count()]++;
    if (taken && log.last_refused) log.resumed++;
    if (taken && bench.source.beats_taken() + 1 == log.marked_beat) log.marked_prompt = !log.last_refused;
    log.last_refused = offered && !taken;
    if (!offered || taken) return;
    if (bench.flush_expected() && bench.cycle() >= log.flush_from)
      log.refused_flush++;
    else if (bench.job_running())
      log.refused_running++;
  };
}

uint64_t beats_of(const Gather& lists, uint32_t dim) {
  uint32_t bags = lists.bags() - std::min(lists.bags(), lists.start & 0xFFFF);
  return static_cast<uint64_t>(bags) * ((dim + 3) / 4);
}

// Packets that belong to no job, queued behind the last job's packets
void push_junk(Bench& bench, uint32_t dim, uint32_t packets) {
  for (uint32_t p = 0; p < packets; p++) {
    axis::GradientPacket junk;
    junk.job = axis::Source::kNoJob;
    junk.bag = 0xFFFF;
    junk.dim = dim;
    junk.words.resize(4 * ((dim + 3) / 4));
    for (uint32_t& word : junk.words) word = random_f32(bench);
    bench.source.push(junk);
  }
}

Gather bags_in(Bench& bench, uint32_t slot, const Table& table, uint32_t pool,
               const std::vector<uint32_t>& lengths) {
  Gather lists = lists_in(slot, table, pool);
  bags_from_lengths(bench, lists, lengths, table.rows);
  write_lists(bench, lists);
  return lists;
}

std::vector<uint32_t> lengths_of(Bench& bench, uint32_t bags, uint32_t max_lookups, bool empty_last) {
  std::vector<uint32_t> lengths;
  for (uint32_t b = 0; b < bags; b++) lengths.push_back(bench.rng() % (max_lookups + 1));
  if (empty_last) lengths.back() = 0;
  return lengths;
}

// Releases the held stream after the given cycles, or at once.
void release_after(Bench& bench, uint32_t cycles) {
  bench.tick(static_cast<int>(cycles));
  bench.source.resume();
}

// One or two BACKWARDs and an UPDATE of the table, rung together, with every
// packet queued before the doorbell and junk behind the last one. hold
// stops the source that many beats before the end of the first job's packets
// and releases it after release cycles, so the first job's last beats arrive
// at a swept time while the port waits for them.
struct Chain {
  uint32_t dim = 8;
  uint32_t pool = ldm::kPoolSum;
  std::vector<uint32_t> first;
  std::vector<uint32_t> second;  // empty for no second BACKWARD
  uint32_t junk = 0;
  uint32_t delay = 0;    // cycles from the doorbell to the first beat
  uint32_t hold = 0;     // beats of the first job held back, 0 for none
  uint32_t release = 0;  // cycles for which they are held
};

void run_chain(Bench& bench, const Table& table, const Chain& chain, uint32_t slot, PortLog& log,
               const char* what) {
  Gather first = bags_in(bench, slot, table, chain.pool, chain.first);
  Gather second = bags_in(bench, slot + 8, table, (chain.pool + 1) % 3, chain.second);
  bool two = !chain.second.empty();
  uint32_t index = bench.producer();
  bench.source.stop_after(0);
  write_backward(bench, index, first, bench.rng());
  send_gradients(bench, index, first, table.dim);
  if (two) {
    write_backward(bench, index + 1, second, bench.rng());
    send_gradients(bench, index + 1, second, table.dim);
  }
  push_junk(bench, table.dim, chain.junk);
  uint32_t jobs = two ? 3 : 2;
  write_update(bench, index + jobs - 1, table.number, bench.rng());

  uint64_t first_beats = beats_of(first, table.dim);
  uint64_t second_beats = two ? beats_of(second, table.dim) : 0;
  uint64_t taken_before = bench.source.beats_taken();
  size_t before = bench.status_count();
  log.taken.clear();
  log.marked_beat = taken_before + first_beats;
  log.marked_prompt = false;
  bench.doorbell(jobs);
  if (chain.hold > 0 && chain.hold <= first_beats) {
    bench.tick(static_cast<int>(chain.delay));
    bench.source.stop_after(first_beats - chain.hold);
    bench.wait_until([&] { return bench.source.stopped(); }, 200000, "the first job's held beats");
    release_after(bench, chain.release);
  } else {
    release_after(bench, chain.delay);
  }
  bench.wait_jobs(before + jobs, 400000);

  for (size_t job = 0; job < jobs; job++) {
    const Bench::StatusWrite& write = bench.status_writes()[before + job];
    bench.check((write.words[3] & 0xFF) == ldm::kOk, "%s: job %zu status 0x%08x", what, job, write.words[3]);
  }
  bench.check(log.taken[before] == first_beats, "%s: the first BACKWARD took %" PRIu64 " beats, it has %" PRIu64,
              what, log.taken[before], first_beats);
  if (two)
    bench.check(log.taken[before + 1] == second_beats,
                "%s: the second BACKWARD took %" PRIu64 " beats, it has %" PRIu64, what, log.taken[before + 1],
                second_beats);
  bench.check(log.taken[before + jobs - 1] == 0, "%s: %" PRIu64 " beats taken during the UPDATE", what,
              log.taken[before + jobs - 1]);
  uint64_t taken = bench.source.beats_taken() - taken_before;
  bench.check(taken == first_beats + second_beats, "%s: %" PRIu64 " beats taken in all, expected %" PRIu64, what,
              taken, first_beats + second_beats);
  bench.check(bench.source.queued() == chain.junk, "%s: %zu packets left at the port, expected the %u of junk", what,
              bench.source.queued(), chain.junk);
  compare_images(bench, what);
  bench.reg_write(ldm::kRegIrqStatus, ldm::kIrqDone);

  // The accelerator is restarted, which drops the junk.
  bench.source.reset();
}

void setup_tables(Bench& bench, std::vector<Table>& tables) {
  for (uint32_t i = 0; i < 4; i++) {
    Table table = train_table(bench, i, kDims[i], 200, i % 2, 2 * (i % 2));
    fill_train(bench, table);
    tables.push_back(table);
  }
}

}  // namespace

// LAST OWED BEAT
// The packets of the next BACKWARD, or junk, sit right behind the last
// packet of a BACKWARD, so the port is offered a beat in the cycle after it
// takes the job's last beat. The job must take exactly its own beats, the
// next BACKWARD exactly its own, and the UPDATE behind them none. The
// first job's last one to three beats are also held back and released after
// 0 to 47 cycles, so that they arrive while the port waits with nothing
// else to do, and the last bag is now and then empty, so that its packet
// is taken without lane work.
LDM_TEST(grad_ready_last_beat_lb, 871) {
  standard_setup(bench, 4);
  observe_writes(bench);
  bench.source.gap_percent = 0;
  std::vector<Table> tables;
  setup_tables(bench, tables);
  PortLog log;
  watch_port(bench, log);
  const int latencies[] = {4, 12, 40};
  int cases = 0;
  int prompt = 0;
  for (uint32_t d = 0; d < 4; d++) {
    for (int variant = 0; variant < 10; variant++) {
      const Table& table = tables[d];
      bench.axi.timing.read_latency = latencies[(variant + d) % 3];
      uint32_t beats = (table.dim + 3) / 4;
      Chain chain;
      chain.dim = table.dim;
      chain.pool = variant % 3;
      uint32_t max_lookups = variant % 4 == 3 ? 32 : 6;
      chain.first = lengths_of(bench, 1 + variant % 3, max_lookups, variant % 5 == 4);
      if (variant % 4 != 1) chain.second = lengths_of(bench, 1 + (variant + 1) % 3, 6, variant % 7 == 6);
      chain.junk = variant % 4 == 1 ? 2 : variant % 3 == 2 ? 1 : 0;
      chain.delay = static_cast<uint32_t>(bench.rng() % 64);
      if (variant >= 4) {
        uint32_t held[] = {1, 2, 3, beats};
        chain.hold = std::min<uint32_t>(held[variant % 4], beats * static_cast<uint32_t>(chain.first.size()));
        chain.release = static_cast<uint32_t>((variant * 7 + d * 13) % 48);
      }
      char what[128];
      std::snprintf(what, sizeof what, "dim %u variant %d (bags %zu+%zu, hold %u for %u, latency %d)", table.dim,
                    variant, chain.first.size(), chain.second.size(), chain.hold, chain.release,
                    bench.axi.timing.read_latency);
      run_chain(bench, table, chain, static_cast<uint32_t>(cases % 8), log, what);
      bool behind = !chain.second.empty() || chain.junk > 0;
      if (log.marked_prompt && behind) prompt++;
      cases++;
    }
  }
  std::printf("%d chains run, %d with the first job's last beat taken at once and a beat offered behind it\n", cases,
              prompt);
  bench.check(prompt > 0, "no run took a job's last beat in the cycle it was first offered");
  bench.cycle_hook = nullptr;
  bench.finish();
}

// STOP WITH THE BAG BUFFER FULL
// Bags of up to 32 lookups keep the lanes busy, so the port holds two bags
// and refuses beats while the accelerator offers one in every cycle. Every
// restart must take each beat once: the sums after the UPDATE must match the
// model bit for bit and the job must take exactly its beats. The test
// requires that the port was seen refusing beats and taking again.
LDM_TEST(grad_ready_stop_full_lb, 872) {
  standard_setup(bench, 4);
  observe_writes(bench);
  bench.source.gap_percent = 0;
  std::vector<Table> tables;
  setup_tables(bench, tables);
  PortLog log;
  watch_port(bench, log);
  int cases = 0;
  for (uint32_t d = 0; d < 4; d++) {
    for (int variant = 0; variant < 4; variant++) {
      const Table& table = tables[d];
      bench.axi.timing.read_latency = variant % 2 ? 40 : 8;
      Chain chain;
      chain.dim = table.dim;
      chain.pool = (variant + d) % 3;
      for (int b = 0; b < 5; b++) chain.first.push_back(20 + bench.rng() % 13);
      if (variant % 2) chain.first[bench.rng() % 5] = 0;
      if (variant >= 2) chain.second = lengths_of(bench, 3, 32, false);
      chain.junk = variant == 1 ? 1 : 0;
      chain.delay = static_cast<uint32_t>(bench.rng() % 32);
      uint64_t refused = log.refused_running;
      uint64_t resumed = log.resumed;
      char what[96];
      std::snprintf(what, sizeof what, "full buffer, dim %u variant %d", table.dim, variant);
      run_chain(bench, table, chain, static_cast<uint32_t>(cases % 8), log, what);
      std::printf("%s: %" PRIu64 " refused cycles, %" PRIu64 " restarts\n", what, log.refused_running - refused,
                  log.resumed - resumed);
      bench.check(log.refused_running > refused && log.resumed > resumed,
                  "%s: the port never stopped and restarted with a beat offered", what);
      cases++;
    }
  }
  bench.cycle_hook = nullptr;
  bench.finish();
}

// JOB FAILURE WITH BEATS OFFERED
// A BACKWARD fails on an index out of range in bag b, on a packet without
// TLAST, or on an abort at a swept cycle, while its later packets and junk
// are offered in every cycle. Before its status block the job may take only
// its own beats, at least those of the bags it applied. Once the status
// block is written STATUS.FLUSH must be set and every offered beat dropped,
// with TREADY high, until CTRL.FLUSH_END. The next BACKWARD and an UPDATE
// then run clean and match the model.
namespace {

enum class Failure { kIndex, kTlast, kAbort };

struct FailCase {
  Failure failure = Failure::kIndex;
  uint32_t bag = 0;      // failing bag
  uint32_t at = 0;       // abort cycles after the doorbell
  uint32_t delay = 0;    // cycles from the doorbell to the first beat
  uint32_t max_lookups = 6;
};

void run_failure(Bench& bench, const Table& table, const FailCase& c, uint32_t slot, PortLog& log,
                 const char* what) {
  std::vector<uint32_t> lengths = lengths_of(bench, 6, c.max_lookups, false);
  lengths[c.bag] = std::max<uint32_t>(lengths[c.bag], 2);
  Gather bad = lists_in(slot, table, ldm::kPoolWeighted);
  bags_from_lengths(bench, bad, lengths, table.rows);
  if (c.failure == Failure::kIndex) bad.idx[bad.offs[c.bag] + 1] = table.rows + c.bag;
  write_lists(bench, bad);
  GradientPlan plan;
  if (c.failure == Failure::kTlast) {
    plan.malformed_bag = c.bag;
    plan.last_missing = true;
  }
  uint32_t index = bench.producer();
  bench.source.stop_after(0);
  write_backward(bench, index, bad, bench.rng());
  send_gradients(bench, index, bad, table.dim, plan);
  push_junk(bench, table.dim, 2);
  uint64_t all_beats = beats_of(bad, table.dim);
  uint64_t taken_before = bench.source.beats_taken();
  size_t before = bench.status_count();
  log.taken.clear();
  log.flush_from = UINT64_MAX;
  bench.doorbell(1);
  uint64_t rung = bench.cycle();
  if (c.failure == Failure::kAbort && c.at < c.delay) {
    bench.tick(static_cast<int>(c.at));
    bench.abort_job();
    release_after(bench, c.delay > c.at ? c.delay - c.at : 0);
  } else {
    release_after(bench, c.delay);
    if (c.failure == Failure::kAbort) {
      while (bench.cycle() < rung + c.at && bench.status_count() == before) bench.tick();
      if (bench.status_count() == before) bench.abort_job();
    }
  }
  bench.wait_until([&] { return bench.status_count() > before; }, 400000, "the failing BACKWARD's status block");
  log.flush_from = bench.cycle() + 16;
  bench.wait_jobs(before + 1, 1000);

  uint32_t code = last_code(bench);
  uint32_t count = last_word(bench, 1);
  uint32_t lookup = last_word(bench, 2);
  uint64_t in_job = log.taken[before];
  std::printf("%s: status 0x%08x COUNT %u LOOKUP %u, %" PRIu64 " of %" PRIu64 " beats taken by the job\n", what,
              last_word(bench, 3), count, lookup, in_job, all_beats);
  // Packets come in bag order, so the job took at least every packet up to
  // the last bag with a lookup applied. An empty bag waits for no packet.
  uint32_t beats = (table.dim + 3) / 4;
  uint64_t needed = 0;
  for (uint32_t b = 0; b < count + (lookup > 0 ? 1 : 0) && b < lengths.size(); b++)
    if (lengths[b] > 0) needed = static_cast<uint64_t>(b + 1) * beats;
  bench.check(in_job <= all_beats, "%s: the job took %" PRIu64 " beats, it has %" PRIu64, what, in_job, all_beats);
  bench.check(in_job >= needed, "%s: the job applied bags up to COUNT %u and took only %" PRIu64 " beats", what, count, in_job);
  if (code == ldm::kOk) {
    // An abort after the job had taken its last packet has no effect.
    bench.check(c.failure == Failure::kAbort, "%s: the job did not fail", what);
    bench.check(in_job == all_beats && bench.source.queued() == 2, "%s: %" PRIu64 " beats taken, %zu packets left",
                what, in_job, bench.source.queued());
    bench.reg_write(ldm::kRegIrqStatus, ldm::kIrqDone);
    bench.source.reset();
  } else {
    uint32_t want = c.failure == Failure::kIndex   ? ldm::kIndexRange
                    : c.failure == Failure::kTlast ? ldm::kStreamError
                                                   : ldm::kAborted;
    expect_failure(bench, want, what);
    compare_images(bench, what);
    expect_flush(bench, true, what);

    // The accelerator is left running, so the port drops the rest of the job
    // and the junk behind it.
    bench.tick(40);
    end_flush(bench);
    expect_flush(bench, false, what);
    bench.check(bench.source.idle(), "%s: %zu packets left after the flush", what, bench.source.queued());
    uint64_t taken = bench.source.beats_taken() - taken_before;
    bench.check(taken == all_beats + 2 * beats, "%s: %" PRIu64 " beats taken up to FLUSH_END, expected %" PRIu64,
                what, taken, all_beats + 2 * beats);
    clear_and_resume(bench);
  }
  log.flush_from = UINT64_MAX;

  // The next BACKWARD and the UPDATE run clean.
  Chain next;
  next.dim = table.dim;
  next.pool = ldm::kPoolMean;
  next.first = lengths_of(bench, 3, 6, false);
  next.junk = 1;
  char clean[160];
  std::snprintf(clean, sizeof clean, "%s, next BACKWARD", what);
  run_chain(bench, table, next, slot + 4, log, clean);
}

}  // namespace

LDM_TEST(grad_ready_failure_lb, 873) {
  standard_setup(bench, 4);
  observe_writes(bench);
  bench.source.gap_percent = 0;
  std::vector<Table> tables;
  setup_tables(bench, tables);
  PortLog log;
  watch_port(bench, log);
  int cases = 0;
  for (uint32_t d = 0; d < 4; d++) {
    for (int variant = 0; variant < 7; variant++) {
      const Table& table = tables[d];
      bench.axi.timing.read_latency = variant % 2 ? 30 : 6;
      FailCase c;
      c.failure = variant < 3 ? Failure::kIndex : variant < 5 ? Failure::kAbort : Failure::kTlast;
      c.bag = 1 + static_cast<uint32_t>((variant + d) % 5);
      c.delay = static_cast<uint32_t>(bench.rng() % 80);
      c.max_lookups = variant % 3 == 0 ? 32 : 6;
      c.at = 40 + static_cast<uint32_t>(bench.rng() % (60 * (d + 2)));
      char what[128];
      static const char* names[] = {"index error", "missing TLAST", "abort"};
      std::snprintf(what, sizeof what, "%s, dim %u variant %d (bag %u, delay %u, abort at %u)",
                    names[static_cast<int>(c.failure)], table.dim, variant, c.bag, c.delay, c.at);
      run_failure(bench, table, c, static_cast<uint32_t>(cases % 4), log, what);
      bench.check(log.refused_flush == 0, "%s: %" PRIu64 " offered beats refused while STATUS.FLUSH was set", what,
                  log.refused_flush);
      log.refused_flush = 0;
      cases++;
    }
  }
  bench.cycle_hook = nullptr;
  bench.finish();
}
