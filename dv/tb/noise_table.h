#pragma once

#include <cstdint>
#include <string>
#include <vector>

namespace ldm {
namespace noise_table {

// ALIAS TABLE
constexpr uint32_t kEntries = 128;
constexpr uint32_t kThresholdBits = 48;
constexpr uint64_t kUnit = uint64_t(1) << kThresholdBits;  // mass of one entry
constexpr uint64_t kTotal = kUnit * kEntries;              // 2^55
constexpr uint32_t kTableBytes = 8 * kEntries;

// Mass of each magnitude |z| = 0 to 127 in units of 2^-55, summing to kTotal.
using Mass = std::vector<uint64_t>;

struct Entry {
  uint64_t threshold = 0;  // T_e, below kUnit
  uint32_t alias = 0;      // A_e
};

using Table = std::vector<Entry>;

// The discrete Gaussian of sigma grid steps over |z| from 0 to 127:
// P(0) = p0 and P(|z| = m) = 2 pm, with pm = exp(-m^2 / (2 sigma^2)),
// normalized to kTotal. Each mass is rounded down and the remainder of the
// total goes one unit at a time to the largest fractions, lowest m first on a
// tie, so the masses sum to kTotal exactly.
Mass gaussian_mass(double sigma);

// Every unit of mass on magnitude m.
Mass point_mass(uint32_t m);

// Vose's alias construction on integers. An entry whose whole mass stays with
// it gets itself as alias, because a 48-bit threshold cannot express 2^48.
Table build(const Mass& mass);

// The mass that each magnitude receives from the table: T_e to e and
// kUnit - T_e to A_e.
Mass table_mass(const Table& table);

// The 1,024 bytes of the noise block's table, entry e at 8e as a
// little-endian word with the threshold in [47:0] and the alias in [54:48].
// filler goes into the ignored bits [63:55] of every entry.
std::vector<uint8_t> table_bytes(const Table& table, uint32_t filler = 0);

// CHI-SQUARE
struct ChiSquare {
  std::vector<int32_t> low;  // lowest z of each bin
  std::vector<int32_t> high;
  std::vector<double> expected;
  std::vector<uint64_t> observed;
  uint32_t freedom = 0;  // degrees of freedom, bins - 1
  double statistic = 0;
  double p_value = 0;
  double alpha = 0;
  double critical = 0;  // statistic at p = alpha
  uint64_t outside = 0;  // samples beyond |z| = 127
  bool pass = false;
  std::string summary() const;
};

// Pearson's test of signed samples against the magnitude masses, with the
// sign of a non-zero magnitude taken as fair. Bins are the single values
// -M to M, where M is the largest magnitude whose one-sided expected count
// is at least min_expected, and the two outer bins also hold the tail
// beyond M. A sample beyond 127 in magnitude fails the test outright.
ChiSquare chi_square(const std::vector<int32_t>& z, const Mass& mass, double alpha = 0.001,
                     double min_expected = 5.0);

// The same test against the discrete Gaussian of sigma grid steps.
ChiSquare chi_square_gaussian(const std::vector<int32_t>& z, double sigma, double alpha = 0.001);

// Upper tail of the chi-square distribution with k degrees of freedom.
double chi_square_upper(double x, uint32_t k);

}  // namespace noise_table
}  // namespace ldm
