#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <random>
#include <string>
#include <vector>

#include "bfs_model.h"
#include "puf_model.h"

using namespace bfs;

namespace {

constexpr uint64_t seed_puf_montecarlo = 0x9F0F7A11;

struct Point {
  unsigned repeat;
  unsigned rs_t;
  double rate;
  unsigned trials;
};

// the swept build points at the specified 10% rate, and rates at which failures are frequent
// enough to count in a few ten thousand boots
const Point kPoints[] = {
    {11, 4, 0.10, 20000}, {11, 4, 0.15, 40000}, {11, 4, 0.20, 20000}, {11, 4, 0.25, 10000},
    {5, 2, 0.05, 20000},  {5, 2, 0.10, 20000},  {7, 3, 0.10, 40000},  {9, 8, 0.15, 40000},
    {9, 8, 0.20, 20000},  {11, 2, 0.15, 20000},
};

// one read of the macro: each bit of the nominal value flips with probability q
std::vector<uint32_t> read_puf(const std::vector<uint32_t> &nominal, unsigned words, double q, std::mt19937_64 &rng) {
  std::bernoulli_distribution flip(q);
  std::vector<uint32_t> reads(nominal.begin(), nominal.end());
  for (unsigned w = 0; w < words; w++)
    for (unsigned bit = 0; bit < 32; bit++)
      if (flip(rng)) reads[w] ^= 1u << bit;
  return reads;
}

// a new die, an enrollment read and one boot read per trial, without the enrollment's margin check
unsigned count_failures(const Point &point, std::mt19937_64 &rng) {
  PufGeometry geometry;
  geometry.rs_t = point.rs_t;
  geometry.repeat = point.repeat;
  const double q = puf_flip_probability(point.rate);
  const unsigned words = geometry.helper_words();
  unsigned failures = 0;
  for (unsigned trial = 0; trial < point.trials; trial++) {
    std::vector<uint32_t> nominal(kPufWords);
    for (auto &word : nominal) word = uint32_t(rng());
    PufSecret secret{};
    for (auto &byte : secret) byte = uint8_t(rng());
    const PufEnrollment enrollment = puf_enroll(geometry, secret, read_puf(nominal, words, q, rng));
    const PufReconstruction boot =
        puf_reconstruct(geometry, enrollment.helper, read_puf(nominal, words, q, rng), enrollment.check);
    if (!boot.passed() || boot.key != enrollment.key) failures++;
  }
  return failures;
}

}  // namespace

int main(int argc, char **argv) {
  // --scale N divides the trials, for a quick look
  unsigned scale = 1;
  for (int i = 1; i + 1 < argc; i++)
    if (!std::strcmp(argv[i], "--scale")) scale = std::max(1, std::atoi(argv[i + 1]));
  std::mt19937_64 rng(seed_puf_montecarlo);
  for (Point point : kPoints) {
    point.trials = std::max(1u, point.trials / scale);
    const unsigned failures = count_failures(point, rng);
    std::printf("montecarlo R %u RS_T %u rate %.3f q %.5f trials %u failures %u\n", point.repeat, point.rs_t,
                point.rate, puf_flip_probability(point.rate), point.trials, failures);
    std::fflush(stdout);
  }
  return 0;
}
