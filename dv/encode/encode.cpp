#include "encode.h"

#include <algorithm>

namespace bfs {

namespace {

uint64_t splitmix(uint64_t &state) {
  uint64_t z = (state += 0x9E3779B97F4A7C15ull);
  z = (z ^ (z >> 30)) * 0xBF58476D1CE4E5B9ull;
  z = (z ^ (z >> 27)) * 0x94D049BB133111EBull;
  return z ^ (z >> 31);
}

}  // namespace

TestCube random_cube(uint64_t seed, unsigned chains, unsigned cells, double density) {
  TestCube cube;
  cube.seed = seed;
  cube.chains = chains;
  cube.cells = cells;
  uint64_t state = seed;
  uint64_t threshold = static_cast<uint64_t>(density * 9007199254740992.0);
  for (unsigned chain = 0; chain < chains; ++chain) {
    for (unsigned cell = 0; cell < cells; ++cell) {
      uint64_t draw = splitmix(state);
      if ((draw >> 11) < threshold) {
        cube.bits.push_back({chain, cell, static_cast<uint8_t>(draw & 1)});
      }
    }
  }
  return cube;
}

Gf2System::Gf2System(size_t variables)
    : variables_(variables), pivots_(variables), has_pivot_(variables, 0) {}

bool Gf2System::add(const Gf2Row &row, bool value) {
  Gf2Row work(variables_ + 1);
  std::copy(row.words().begin(), row.words().end(), work.words().begin());
  work.set(variables_, value);
  ++equations_;

  auto &words = work.words();
  for (size_t word = 0; word < words.size(); ++word) {
    while (true) {
      uint64_t bits = words[word];
      if (word == variables_ / 64) bits &= (uint64_t{1} << (variables_ % 64)) - 1;
      if (!bits) break;
      size_t column = word * 64 + __builtin_ctzll(bits);
      if (!has_pivot_[column]) {
        pivots_[column] = work;
        has_pivot_[column] = 1;
        ++rank_;
        return true;
      }
      // a pivot row has no bit below its column, so earlier words stay clear
      const auto &pivot = pivots_[column].words();
      for (size_t i = word; i < words.size(); ++i) words[i] ^= pivot[i];
    }
  }

  if (work.get(variables_)) {
    ++inconsistent_;
    return false;
  }
  return true;
}

Bits Gf2System::solve() const {
  Bits solution(variables_, 0);
  for (size_t column = variables_; column-- > 0;) {
    if (!has_pivot_[column]) continue;
    const Gf2Row &row = pivots_[column];
    bool value = row.get(variables_);
    for (size_t other = column + 1; other < variables_; ++other) {
      if (row.get(other) && solution[other]) value = !value;
    }
    solution[column] = value;
  }
  return solution;
}

EncodeResult encode_cube(const ScanModel &model, const TestCube &cube, unsigned fill) {
  const unsigned length = cube.cells;
  const size_t ticks = fill + length;
  LinearRing ring(model, ticks);
  Gf2System system(ring.variables());

  // cell c is loaded at shift tick length - 1 - c
  std::vector<std::vector<const SpecifiedBit *>> by_tick(length);
  for (const auto &bit : cube.bits) by_tick[length - 1 - bit.cell].push_back(&bit);

  // a shift loads the current ring state and then steps the ring, so the
  // bits of the last shift tick reach no chain
  for (unsigned tick = 0; tick < fill; ++tick) ring.step();
  for (unsigned shift = 0; shift < length; ++shift) {
    for (const SpecifiedBit *bit : by_tick[shift]) {
      system.add(ring.chain_input(bit->chain), bit->value);
    }
    ring.step();
  }

  EncodeResult result;
  result.specified = cube.bits.size();
  result.rank = system.rank();
  result.inconsistent = system.inconsistent();
  result.encodable = system.inconsistent() == 0;

  Bits solution = system.solve();
  result.ticks.assign(ticks, Bits(model.num_channels(), 0));
  for (size_t tick = 0; tick < ticks; ++tick) {
    for (unsigned channel = 0; channel < model.num_channels(); ++channel) {
      result.ticks[tick][channel] = solution[ring.variable(tick, channel)];
    }
  }
  return result;
}

std::vector<Bits> load_chains(const ScanModel &model, const std::vector<Bits> &ticks,
                              unsigned fill, unsigned cells) {
  ScanModel ring(model.config());
  std::vector<Bits> chains(model.num_chains(), Bits(cells, 0));
  ring.reset_pattern();
  for (unsigned tick = 0; tick < fill; ++tick) ring.step(ticks[tick]);
  for (unsigned shift = 0; shift < cells; ++shift) {
    Bits chain_in = ring.phase_shift();
    ring.step(ticks[fill + shift]);
    for (unsigned chain = 0; chain < model.num_chains(); ++chain) {
      chains[chain][cells - 1 - shift] = chain_in[chain];
    }
  }
  return chains;
}

size_t count_mismatches(const TestCube &cube, const std::vector<Bits> &chains) {
  size_t mismatches = 0;
  for (const auto &bit : cube.bits) {
    if (chains[bit.chain][bit.cell] != bit.value) ++mismatches;
  }
  return mismatches;
}

}  // namespace bfs
