#pragma once

#include <cstdint>
#include <vector>

#include "scan_model.h"

namespace bfs {

struct SpecifiedBit {
  unsigned chain;
  unsigned cell;
  uint8_t value;
};

struct TestCube {
  uint64_t seed = 0;
  unsigned chains = 0;
  unsigned cells = 0;
  std::vector<SpecifiedBit> bits;
};

// every cell is specified with the given probability, values are even
TestCube random_cube(uint64_t seed, unsigned chains, unsigned cells, double density);

// incremental elimination with the lowest column of each row as its pivot
class Gf2System {
 public:
  explicit Gf2System(size_t variables);

  // false when the equation contradicts the ones before it
  bool add(const Gf2Row &row, bool value);
  size_t equations() const { return equations_; }
  size_t rank() const { return rank_; }
  size_t inconsistent() const { return inconsistent_; }
  // one solution with every free variable zero
  Bits solve() const;

 private:
  size_t variables_;
  size_t equations_ = 0;
  size_t rank_ = 0;
  size_t inconsistent_ = 0;
  std::vector<Gf2Row> pivots_;
  std::vector<uint8_t> has_pivot_;
};

struct EncodeResult {
  bool encodable = false;
  size_t specified = 0;
  size_t rank = 0;
  size_t inconsistent = 0;
  // channel bits of every fill and shift tick, in tick order
  std::vector<Bits> ticks;
};

EncodeResult encode_cube(const ScanModel &model, const TestCube &cube, unsigned fill);

// chain contents after a compressed load, indexed [chain][cell]
std::vector<Bits> load_chains(const ScanModel &model, const std::vector<Bits> &ticks,
                              unsigned fill, unsigned cells);

// specified bits that the loaded chains do not hold
size_t count_mismatches(const TestCube &cube, const std::vector<Bits> &chains);

}  // namespace bfs
