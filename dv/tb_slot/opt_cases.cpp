#include <cstdio>
#include <random>
#include <vector>

#include "ldm_train.h"

using ldm::train::Lfsr;
using ldm::train::Table;

namespace {

std::mt19937_64 rng(20261220);

uint32_t draw(uint32_t lo, uint32_t hi) { return std::uniform_int_distribution<uint32_t>(lo, hi)(rng); }

int32_t gradient_value(uint32_t kind) {
  switch (kind) {
    case 0:
      return static_cast<int32_t>(draw(0, 2000)) - 1000;
    case 1:
      return static_cast<int32_t>(draw(0, 0xFFFFFFFFu));
    case 2:
      return draw(0, 1) ? INT32_MAX : INT32_MIN;
    case 3:
      return static_cast<int32_t>(draw(0, 1u << 22)) - (1 << 21);
    default:
      return 0;
  }
}

// One job of several rows that share the LFSR, in write-back order.
void dump_job(FILE* out, uint32_t optimizer, uint32_t dim, uint32_t lr, uint32_t eps, uint32_t optcfg, uint32_t seed,
              uint32_t rows, uint32_t kind) {
  Table table;
  table.dim = dim;
  table.optimizer = optimizer;
  table.lr = lr;
  table.eps = eps;
  table.optcfg = optcfg;
  Lfsr lfsr(seed);
  std::fprintf(out, "job %u %u %u %u %u %u %u\n", optimizer, dim, lr, eps, optcfg, seed, rows);
  for (uint32_t r = 0; r < rows; r++) {
    std::vector<int32_t> g(dim);
    std::vector<int16_t> w(dim);
    for (auto& x : g) x = gradient_value(kind);
    for (auto& x : w) x = static_cast<int16_t>(draw(0, 0xFFFF));
    uint32_t state = draw(0, 3) == 0 ? draw(0xFFFF0000u, 0xFFFFFFFFu) : draw(0, 1u << 20);
    if (kind == 4) state = 0;
    std::vector<int16_t> after = w;
    auto step = ldm::train::optimize_row(table, g.data(), after.data(), state, lfsr);
    std::fprintf(out, "row %u", state);
    for (auto x : g) std::fprintf(out, " %d", x);
    std::fprintf(out, " |");
    for (auto x : w) std::fprintf(out, " %d", x);
    std::fprintf(out, " |");
    for (auto x : after) std::fprintf(out, " %d", x);
    std::fprintf(out, " | %u\n", optimizer == 1 ? step.state : state);
  }
}

}  // namespace

int main(int argc, char** argv) {
  FILE* out = argc > 1 ? std::fopen(argv[1], "w") : stdout;
  if (!out) return 1;

  // TABLES
  for (uint32_t m = 1; m <= 128; m++) std::fprintf(out, "rd %u %u\n", m, ldm::train::reciprocal(m));
  for (uint32_t i = 16; i < 64; i++) std::fprintf(out, "seed %u %u\n", i, ldm::train::rsqrt_seed(i));

  // INVERSE SQUARE ROOT
  std::vector<uint32_t> values = {1, 2, 3, 4, 0x3FFFFFFF, 0x40000000, 0x7FFFFFFF, 0x80000000, 0xFFFFFFFF};
  for (uint32_t b = 0; b < 32; b++) values.push_back(1u << b);
  for (int n = 0; n < 200; n++) values.push_back(draw(1, 0xFFFFFFFFu) >> draw(0, 31));
  for (uint32_t v : values) {
    if (!v) continue;
    auto r = ldm::train::rsqrt_lq(v);
    std::fprintf(out, "rsqrt %u %u %u\n", v, r.y1, r.p);
  }

  // GRADIENT EXPANSION
  for (int n = 0; n < 400; n++) {
    uint32_t pool = n % 3;
    int32_t g = gradient_value(draw(0, 3));
    uint32_t lookups = draw(1, 32);
    int16_t w = static_cast<int16_t>(draw(0, 1) ? draw(0, 0xFFFF) : (draw(0, 1) ? 0x8000 : 0x7FFF));
    std::fprintf(out, "expand %u %d %u %d %d\n", pool, g, lookups, w, ldm::train::contribution(pool, g, lookups, w));
  }

  // SGD: shifts below, at and above 16, and the largest
  for (uint32_t s : {0u, 5u, 16u, 23u, 40u, 63u})
    for (uint32_t kind = 0; kind < 4; kind++)
      dump_job(out, 0, 8 + 8 * kind, draw(1, 0xFFFF), 0, s, draw(0, 3) ? draw(1, 0xFFFFFFFFu) : 0, 3, kind);

  // Adagrad: square shifts, epsilon and learning rates across their ranges
  const uint32_t dims[] = {8, 13, 16, 32, 64, 100, 128};
  for (uint32_t n = 0; n < 40; n++) {
    uint32_t dim = dims[n % 7];
    uint32_t q = draw(0, 31);
    uint32_t s = draw(0, 63);
    uint32_t eps = draw(0, 3) == 0 ? 0 : (draw(0, 1) ? draw(0, 1000) : draw(0, 0xFFFFFFFFu));
    uint32_t lr = draw(0, 3) == 0 ? 0xFFFF : draw(0x8000, 0xFFFF);
    dump_job(out, 1, dim, lr, eps, s | (q << 8), draw(0, 0xFFFFFFFFu), 3, n % 4);
  }

  // SGD rows whose discarded fraction equals the random bits, so every element
  // sits on the rounding compare's tie
  for (uint32_t n = 0; n < 3; n++) {
    uint32_t seed = draw(1, 0xFFFFFFFFu);
    Lfsr probe(seed);
    Table table;
    table.dim = 16;
    table.lr = 1;
    table.optcfg = 16;
    std::vector<int32_t> g(16);
    std::vector<int16_t> w(16), after(16);
    for (uint32_t e = 0; e < 16; e++) {
      g[e] = static_cast<int32_t>((draw(0, 0x7FFF) << 16) | probe.step());
      w[e] = static_cast<int16_t>(draw(0, 0xFFFF));
    }
    after = w;
    Lfsr lfsr(seed);
    ldm::train::optimize_row(table, g.data(), after.data(), 0, lfsr);
    std::fprintf(out, "job 0 16 1 0 16 %u 1\nrow 0", seed);
    for (auto x : g) std::fprintf(out, " %d", x);
    std::fprintf(out, " |");
    for (auto x : w) std::fprintf(out, " %d", x);
    std::fprintf(out, " |");
    for (auto x : after) std::fprintf(out, " %d", x);
    std::fprintf(out, " | 0\n");
  }

  // Adagrad with a zero state, zero epsilon and zero gradient (v limited to one)
  dump_job(out, 1, 8, 0x8000, 0, 20, 7, 1, 4);
  if (out != stdout) std::fclose(out);
  return 0;
}
