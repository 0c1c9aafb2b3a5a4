#include <cstdint>
#include <vector>

#include "select_region.h"

using namespace select_region;

// NAN, INFINITIES AND THE SCALE LIMITS
// Each group of four values, two NaNs and two signed zeros is a region of its
// own, so its one INT8 packet takes its scale from the group's kmax:
// subnormal and smallest normal (both 2^-24), +inf and the largest finite
// value (both 2^15, with values clamped to 127), 127 x 2^-125, and the two
// sides of the fraction rule at 15.875 = 127 x 2^-3.
LDM_TEST(select_lb_special, 605) {
  UploadRing ring;
  select_setup(bench, ring);
  busy_system(bench, 6);
  Consumer consumer{ring};
  SelectTable table = select_table(4, 40, 100, 84);
  write_select_table(bench, table);

  struct Group {
    uint32_t values[4];
    int32_t exponent;
  };
  const Group groups[] = {
      {{0x00000003, 0x80000001, 0x00000002, 0x007FFFFF}, -24},
      {{0x00800000, 0x80000005, 0x00000080, 0x00400001}, -24},
      {{0x7F800000, 0x3F800000, 0xC7000000, 0x47800000}, 15},
      {{0xFF7FFFFF, 0x7F000000, 0x42FE0000, 0xC6FE0000}, 15},
      {{0x00FE0000, 0x80FE0000, 0x00000001, 0x00000002}, -24},
      {{0x417E0000, 0x3F000000, 0xC0000000, 0x3E800000}, -3},
      {{0x3F000001, 0xC17E0000, 0x417E0001, 0x40000000}, -2},
  };
  const uint32_t group_count = sizeof groups / sizeof groups[0];
  std::vector<uint32_t> accs;
  for (uint32_t g = 0; g < group_count; g++) {
    for (int n = 0; n < 4; n++) accs.push_back(groups[g].values[n]);
    accs.push_back(0x7FC00000);  // NaN, counted and never selected
    accs.push_back(g % 2 ? 0xFFC12345u : 0x7F800001u);
    accs.push_back(0);
    accs.push_back(0x80000000);
  }
  SelectJob all;
  all.table = 4;
  all.first = 7;
  all.count = static_cast<uint32_t>(accs.size());
  all.k = 16384;
  Inputs in = fill_region(bench, table, all, [&](uint32_t i, uint16_t& c, uint16_t& s, uint32_t& r) {
    set_acc(bench.rng, accs[i], c, s, r);
  });
  Expected expected = expect_from(in, all.k);
  bench.check(expected.nan_count == 2 * group_count, "%u NaN elements set up", expected.nan_count);

  // One region per group
  for (uint32_t g = 0; g < group_count; g++) {
    SelectJob job = all;
    job.first = all.first + 8 * g;
    job.count = 8;
    job.res_in = all.res_in + 32 * g;
    job.res_out = all.res_out + 0x100 * g;
    Inputs group_in;
    group_in.cur.assign(in.cur.begin() + 8 * g, in.cur.begin() + 8 * g + 8);
    group_in.snap.assign(in.snap.begin() + 8 * g, in.snap.begin() + 8 * g + 8);
    group_in.res.assign(in.res.begin() + 8 * g, in.res.begin() + 8 * g + 8);
    Run run = run_and_check(bench, consumer, table, job, group_in);
    bench.check(run.packets.size() == 1 && run.packets[0].packet.ok &&
                    run.packets[0].packet.exponent == groups[g].exponent,
                "group %u: scale 2^%d, expected 2^%d", g, run.packets.empty() ? 0 : run.packets[0].packet.exponent,
                groups[g].exponent);
    bench.check((run.status[2] & 0x1FFFFF) == 2, "group %u: word 14 0x%08x counts no two NaNs", g, run.status[2]);
  }

  // The whole region, with small k: +inf and the largest finite values first
  SelectJob top = all;
  top.k = 3;
  top.res_out = kResOutBase + 0x10000;
  run_and_check(bench, consumer, table, top, in);
  top.k = 16384;
  top.res_out = kResOutBase + 0x20000;
  run_and_check(bench, consumer, table, top, in);

  // Raw values: +inf sends +inf with a NaN residual, the largest finite value
  // rounds to an infinity with an infinite residual
  SelectJob raw = all;
  raw.raw = true;
  raw.res_out = kResOutBase + 0x30000;
  run_and_check(bench, consumer, table, raw, in);
  bench.finish();
}
