#include <cstdlib>

#include "scenario.h"

namespace {

constexpr double kClockPeriod = 15.625e-9;  // 64 MHz
constexpr uint64_t kWindowCycles = 2048;
constexpr uint64_t kIdleDelay = 16;      // cycles from the job's completion to the idle window
constexpr size_t kRampBeats = 1024;      // R beats before the gather window opens
constexpr double kOccupancyTarget = 85.0;

std::string window_path(const char* variable) {
  const char* path = std::getenv(variable);
  return path ? path : "";
}

struct WindowStart {
  uint64_t cycle;
  double seconds;
  size_t reads;
  size_t requests;
  uint64_t stream_beats;
};

WindowStart open_window(Bench& bench, const std::string& path) {
  if (!path.empty()) bench.start_trace(path);
  return {bench.cycle(), bench.time_seconds(), bench.reads.size(), bench.requests.size(), bench.sink.beats()};
}

void close_window(Bench& bench, const std::string& path, const char* name, const WindowStart& start) {
  bench.stop_trace();
  std::printf("power window %s: cycles %llu to %llu, %.12e s to %.12e s, %s\n", name,
              static_cast<unsigned long long>(start.cycle), static_cast<unsigned long long>(bench.cycle()),
              start.seconds, bench.time_seconds(), path.empty() ? "no waveform" : path.c_str());
}

}  // namespace

// GATE-LEVEL POWER WINDOWS
// The GATHER of the bandwidth test, with a window while its row reads keep
// the R channel busy and a window of the idle engine that starts sixteen
// cycles after the job's completion. LDM_POWER_GATHER_VCD and
// LDM_POWER_IDLE_VCD name a waveform file for each window. Without them the
// windows are only checked.
LDM_TEST(power_windows_lb, 508) {
  std::string gather_vcd = window_path("LDM_POWER_GATHER_VCD");
  std::string idle_vcd = window_path("LDM_POWER_IDLE_VCD");
  bench.set_clock_period(kClockPeriod);

  // GATHER
  standard_setup(bench, 4);
  bench.axi.timing.read_latency = 40;
  Table table = make_table(0, 64, 4096);
  write_table(bench, table);
  Gather gather = gather_slot(0);
  gather.table = table.number;
  gather.pool = ldm::kPoolSum;
  bags_from_lengths(bench, gather, std::vector<uint32_t>(48, 32), table.rows);
  write_lists(bench, gather);
  write_gather(bench, 0, gather);
  fill_rows(bench, table, used_rows(gather, table.rows), [&](uint32_t, uint32_t) { return random_bf16(bench); });
  bench.doorbell(1);

  // BUSY WINDOW
  size_t before = bench.reads.size();
  bench.wait_until([&] { return bench.reads.size() >= before + kRampBeats; }, 20000, "the row reads");
  WindowStart busy = open_window(bench, gather_vcd);
  bench.tick(static_cast<int>(kWindowCycles));
  close_window(bench, gather_vcd, "gather", busy);
  size_t beats = bench.reads.size() - busy.reads;
  double occupancy = 100.0 * static_cast<double>(beats) / static_cast<double>(kWindowCycles);
  std::printf("  %zu R beats, read-data occupancy %.1f%%\n", beats, occupancy);
  bench.check(bench.status_count() == 0, "the GATHER ended within the gather window");
  bench.check(occupancy >= kOccupancyTarget, "read-data occupancy %.1f%% in the gather window, below %.0f%%",
              occupancy, kOccupancyTarget);

  // IDLE WINDOW
  // Completion is the status write's response, and nothing touches the
  // register port from then until the window closes.
  bench.wait_until([&] { return bench.status_count() >= 1; }, 100000, "the status block");
  bench.wait_until([&] { return !bench.axi.writes_in_flight() && !bench.axil.busy(); }, 1000,
                   "the status write's response");
  bench.tick(static_cast<int>(kIdleDelay));
  WindowStart idle = open_window(bench, idle_vcd);
  // QACTIVE stays high because the done interrupt is left pending.
  uint64_t open_cycles = 0;
  uint64_t register_cycles = 0;
  for (uint64_t i = 0; i < kWindowCycles; i++) {
    bench.tick();
    if (!bench.power_idle()) open_cycles++;
    if (bench.axil.busy()) register_cycles++;
  }
  close_window(bench, idle_vcd, "idle", idle);
  std::printf("  cycles with a clock gate open or an SRAM select high %llu, with a register access %llu\n",
              static_cast<unsigned long long>(open_cycles), static_cast<unsigned long long>(register_cycles));
  bench.check(open_cycles == 0 && register_cycles == 0, "the idle window was not idle");
  bench.check(bench.reads.size() == idle.reads && bench.requests.size() == idle.requests,
              "bus traffic in the idle window");
  bench.check(bench.sink.beats() == idle.stream_beats, "stream beats in the idle window");

  bench.wait_jobs(1);
  bench.finish();
}
