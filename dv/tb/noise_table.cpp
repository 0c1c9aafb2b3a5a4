#include "noise_table.h"

#include <algorithm>
#include <cmath>
#include <cstdio>
#include <sstream>

namespace ldm {
namespace noise_table {

// MASSES

Mass gaussian_mass(double sigma) {
  std::vector<long double> weight(kEntries);
  long double sum = 0;
  long double two_variance = 2.0L * sigma * sigma;
  for (uint32_t m = 0; m < kEntries; m++) {
    long double p = std::exp(-static_cast<long double>(m) * m / two_variance);
    weight[m] = m == 0 ? p : 2 * p;
    sum += weight[m];
  }

  Mass mass(kEntries);
  std::vector<long double> fraction(kEntries);
  uint64_t given = 0;
  for (uint32_t m = 0; m < kEntries; m++) {
    long double exact = weight[m] / sum * static_cast<long double>(kTotal);
    long double whole = std::floor(exact);
    mass[m] = static_cast<uint64_t>(whole);
    fraction[m] = exact - whole;
    given += mass[m];
  }

  // Remainder to the largest fractions
  std::vector<uint32_t> order(kEntries);
  for (uint32_t m = 0; m < kEntries; m++) order[m] = m;
  std::stable_sort(order.begin(), order.end(), [&](uint32_t a, uint32_t b) { return fraction[a] > fraction[b]; });
  for (uint32_t n = 0; given < kTotal; n++, given++) mass[order[n % kEntries]]++;
  return mass;
}

Mass point_mass(uint32_t m) {
  Mass mass(kEntries, 0);
  mass[m % kEntries] = kTotal;
  return mass;
}

// ALIAS CONSTRUCTION

Table build(const Mass& mass) {
  Table table(kEntries);
  std::vector<uint64_t> left(mass.begin(), mass.end());
  left.resize(kEntries, 0);
  std::vector<uint32_t> small;
  std::vector<uint32_t> large;
  for (uint32_t e = kEntries; e-- > 0;) (left[e] < kUnit ? small : large).push_back(e);

  while (!small.empty() && !large.empty()) {
    uint32_t s = small.back();
    small.pop_back();
    uint32_t l = large.back();
    table[s].threshold = left[s];
    table[s].alias = l;
    left[l] -= kUnit - left[s];
    if (left[l] < kUnit) {
      large.pop_back();
      small.push_back(l);
    }
  }

  // Whole entries. With exact masses that sum to kTotal nothing is left in
  // small, so a leftover there means the masses were wrong.
  for (uint32_t e : large) {
    table[e].threshold = 0;
    table[e].alias = e;
  }
  for (uint32_t e : small) {
    table[e].threshold = left[e];
    table[e].alias = e;
  }
  return table;
}

Mass table_mass(const Table& table) {
  Mass mass(kEntries, 0);
  for (uint32_t e = 0; e < table.size() && e < kEntries; e++) {
    const Entry& entry = table[e];
    if (entry.alias == e) {
      mass[e] += kUnit;
      continue;
    }
    mass[e] += entry.threshold;
    mass[entry.alias % kEntries] += kUnit - entry.threshold;
  }
  return mass;
}

std::vector<uint8_t> table_bytes(const Table& table, uint32_t filler) {
  std::vector<uint8_t> bytes(kTableBytes, 0);
  for (uint32_t e = 0; e < kEntries; e++) {
    uint64_t word = (table[e].threshold & (kUnit - 1)) | (uint64_t(table[e].alias & 0x7F) << 48) |
                    (uint64_t(filler & 0x1FF) << 55);
    for (uint32_t b = 0; b < 8; b++) bytes[8 * e + b] = static_cast<uint8_t>(word >> (8 * b));
  }
  return bytes;
}

// CHI-SQUARE

namespace {

// Regularized lower incomplete gamma P(a, x) by its series, and the upper
// Q(a, x) by its continued fraction, each where it converges fast.
double lower_series(double a, double x) {
  double term = 1.0 / a;
  double sum = term;
  for (int n = 1; n < 100000; n++) {
    term *= x / (a + n);
    sum += term;
    if (std::fabs(term) < std::fabs(sum) * 1e-16) break;
  }
  return sum * std::exp(-x + a * std::log(x) - std::lgamma(a));
}

double upper_fraction(double a, double x) {
  const double tiny = 1e-300;
  double b = x + 1 - a;
  double c = 1 / tiny;
  double d = 1 / b;
  double h = d;
  for (int n = 1; n < 100000; n++) {
    double an = -n * (n - a);
    b += 2;
    d = an * d + b;
    if (std::fabs(d) < tiny) d = tiny;
    c = b + an / c;
    if (std::fabs(c) < tiny) c = tiny;
    d = 1 / d;
    double step = d * c;
    h *= step;
    if (std::fabs(step - 1) < 1e-16) break;
  }
  return std::exp(-x + a * std::log(x) - std::lgamma(a)) * h;
}

}  // namespace

double chi_square_upper(double x, uint32_t k) {
  if (x <= 0) return 1.0;
  double a = k / 2.0;
  double half = x / 2;
  if (half < a + 1) return 1.0 - lower_series(a, half);
  return upper_fraction(a, half);
}

ChiSquare chi_square(const std::vector<int32_t>& z, const Mass& mass, double alpha, double min_expected) {
  ChiSquare test;
  double n = static_cast<double>(z.size());
  auto probability = [&](uint32_t m) { return static_cast<double>(mass[m]) / static_cast<double>(kTotal); };

  // BINS
  uint32_t edge = 0;
  for (uint32_t m = 1; m < kEntries; m++)
    if (n * probability(m) / 2 >= min_expected) edge = m;
  double tail = 0;
  for (uint32_t m = edge + 1; m < kEntries; m++) tail += probability(m) / 2;
  int32_t top = static_cast<int32_t>(edge);
  for (int32_t v = -top; v <= top; v++) {
    uint32_t m = static_cast<uint32_t>(v < 0 ? -v : v);
    double p = m == 0 ? probability(0) : probability(m) / 2;
    if (m == edge && m != 0) p += tail;
    test.low.push_back(v == -top && top != 0 ? -127 : v);
    test.high.push_back(v == top && top != 0 ? 127 : v);
    test.expected.push_back(n * p);
    test.observed.push_back(0);
  }

  // COUNTS
  for (int32_t v : z) {
    if (v < -127 || v > 127) {
      test.outside++;
      continue;
    }
    int32_t clamped = std::max(-top, std::min(top, v));
    test.observed[static_cast<size_t>(clamped + top)]++;
  }

  // STATISTIC
  for (size_t b = 0; b < test.expected.size(); b++) {
    double difference = static_cast<double>(test.observed[b]) - test.expected[b];
    test.statistic += difference * difference / test.expected[b];
  }
  test.freedom = static_cast<uint32_t>(test.expected.size()) - 1;
  test.p_value = test.freedom ? chi_square_upper(test.statistic, test.freedom) : 1.0;
  double lo = 0;
  double hi = 1e6;
  for (int step = 0; step < 200 && test.freedom; step++) {
    double mid = (lo + hi) / 2;
    (chi_square_upper(mid, test.freedom) > alpha ? lo : hi) = mid;
  }
  test.critical = hi;
  test.alpha = alpha;
  test.pass = test.outside == 0 && test.freedom > 0 && test.p_value >= alpha;
  return test;
}

ChiSquare chi_square_gaussian(const std::vector<int32_t>& z, double sigma, double alpha) {
  return chi_square(z, gaussian_mass(sigma), alpha);
}

std::string ChiSquare::summary() const {
  char text[256];
  int edge = static_cast<int>(expected.size() / 2);
  std::snprintf(text, sizeof text, "%zu bins (z from -%d to %d, tails in the outer bins), %u dof, chi2 %.2f, "
                "p %.4f, threshold %.2f at p %.3f%s",
                expected.size(), edge, edge, freedom, statistic, p_value, critical, alpha,
                outside ? ", samples beyond 127" : "");
  return text;
}

}  // namespace noise_table
}  // namespace ldm
