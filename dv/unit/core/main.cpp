#include <array>
#include <cstdint>
#include <cstdio>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vbfs_core_tb.h"
#include "verilated.h"

#ifndef TB_CHAINS
#error "TB_CHAINS must be defined"
#endif
#ifndef TB_LENGTH
#error "TB_LENGTH must be defined"
#endif

namespace {

constexpr unsigned kChains = TB_CHAINS;
constexpr unsigned kLength = TB_LENGTH;
constexpr unsigned kGroups = 4;
constexpr unsigned kQuiesceLimit = 8;

constexpr uint64_t seed_shift = 0x5eed'c0e0'0000'0001ULL;
constexpr uint64_t seed_mission = 0x5eed'c0e0'0000'0002ULL;
constexpr uint64_t seed_dirty_state = 0x5eed'c0e0'0000'0003ULL;
constexpr uint64_t seed_quiesce = 0x5eed'c0e0'0000'0004ULL;
constexpr uint64_t seed_groups = 0x5eed'c0e0'0000'0005ULL;
constexpr uint64_t seed_stuck = 0x5eed'c0e0'0000'0006ULL;

using Bits = std::vector<uint8_t>;
// scan image: image[j][p] is cell p of chain j
using Image = std::vector<Bits>;

// mission function of the sample core
struct MissionModel {
  std::array<uint32_t, 4> secret{};
  uint32_t accum = 0;
  uint32_t crc = 0;
  uint8_t count = 0;

  static uint32_t crc_word(uint32_t crc, uint32_t data) {
    for (int bit = 31; bit >= 0; --bit) {
      const bool feedback = ((crc >> 31) ^ (data >> bit)) & 1;
      crc <<= 1;
      if (feedback) crc ^= 0x04C11DB7u;
    }
    return crc;
  }

  uint32_t process(uint32_t word) {
    const uint32_t key = secret[count & 3];
    const uint32_t product = (word & 0xFFFFu) * ((word >> 16) ^ (key & 0xFFFFu));
    crc = crc_word(crc, word ^ key);
    accum += product;
    const uint32_t above = accum > key;
    const uint32_t match = (crc & 0xFFu) == (key >> 24);
    ++count;
    return accum ^ ((crc << 16) | (crc >> 16)) ^ (above << 1) ^ match;
  }
};

struct Harness {
  std::unique_ptr<VerilatedContext> context;
  std::unique_ptr<Vbfs_core_tb> top;
  std::vector<uint32_t> results;
  uint64_t cycles = 0;

  Harness() : context(new VerilatedContext), top(new Vbfs_core_tb(context.get())) {
    // assertion failures are counted at the end instead of stopping the run
    context->fatalOnError(false);
    top->clk = 0;
    top->rst_n = 1;
    mission_inputs();
    clear_stuck();
    top->eval();
  }

  ~Harness() { top->final(); }

  void mission_inputs() {
    top->scan_enable = 0;
    top->clock_enable = 0xF;
    top->quiesce_req = 0;
    top->mission_valid = 0;
    top->mission_data = 0;
    top->secret_load = 0;
    for (unsigned w = 0; w < 4; ++w) top->secret_data[w] = 0;
    for (unsigned w = 0; w < 16; ++w) top->chain_in[w] = 0;
  }

  void clear_stuck() {
    for (unsigned w = 0; w < 16; ++w) {
      top->stuck_mask[w] = 0;
      top->stuck_value[w] = 0;
    }
  }

  void tick() {
    top->eval();
    top->clk = 1;
    top->eval();
    context->timeInc(1);
    top->clk = 0;
    top->eval();
    context->timeInc(1);
    ++cycles;
    if (top->result_valid && !top->scan_enable && top->clock_enable == 0xF) results.push_back(top->result);
  }

  void reset() {
    mission_inputs();
    top->rst_n = 0;
    top->eval();
    tick();
    tick();
    top->rst_n = 1;
    top->eval();
    results.clear();
  }

  uint8_t out(unsigned j) const { return (top->chain_out[j / 32] >> (j % 32)) & 1; }

  void set_chain_in(const Bits& bits) {
    for (unsigned w = 0; w < 16; ++w) top->chain_in[w] = 0;
    for (unsigned j = 0; j < kChains; ++j) top->chain_in[j / 32] |= uint32_t(bits[j]) << (j % 32);
  }

  void set_stuck(unsigned chain, bool value) {
    top->stuck_mask[chain / 32] |= 1u << (chain % 32);
    if (value) top->stuck_value[chain / 32] |= 1u << (chain % 32);
  }

  // shift once with the given chain inputs, returns the outputs seen before the edge
  Bits shift(const Bits& in, unsigned enables = 0xF) {
    Bits seen(kChains);
    top->scan_enable = 1;
    top->clock_enable = enables;
    set_chain_in(in);
    top->eval();
    for (unsigned j = 0; j < kChains; ++j) seen[j] = out(j);
    tick();
    return seen;
  }

  // loads an image; cell L-1 goes in first
  void load(const Image& image, unsigned enables = 0xF) {
    for (unsigned s = 0; s < kLength; ++s) {
      Bits in(kChains);
      for (unsigned j = 0; j < kChains; ++j) in[j] = image[j][kLength - 1 - s];
      shift(in, enables);
    }
  }

  // unloads with zeros in, leaving the flushed state behind
  Image unload() {
    Image image(kChains, Bits(kLength));
    const Bits zeros(kChains, 0);
    for (unsigned s = 0; s < kLength; ++s) {
      const Bits seen = shift(zeros);
      for (unsigned j = 0; j < kChains; ++j) image[j][kLength - 1 - s] = seen[j];
    }
    return image;
  }

  void capture(unsigned enables) {
    top->scan_enable = 0;
    top->clock_enable = enables;
    tick();
  }

  void enter_mission() {
    top->scan_enable = 0;
    top->clock_enable = 0xF;
    set_chain_in(Bits(kChains, 0));
  }

  // offers one transfer and waits until it is taken, returns the wait in cycles
  unsigned send(uint32_t word, bool secret = false, const std::array<uint32_t, 4>* key = nullptr) {
    top->mission_valid = 1;
    top->mission_data = word;
    top->secret_load = secret;
    if (key)
      for (unsigned w = 0; w < 4; ++w) top->secret_data[w] = (*key)[w];
    unsigned waited = 0;
    for (;;) {
      top->eval();
      const bool taken = top->mission_ready;
      tick();
      if (taken) break;
      if (++waited > 64) break;
    }
    top->mission_valid = 0;
    top->secret_load = 0;
    return waited;
  }

  void idle_cycles(unsigned count) {
    for (unsigned n = 0; n < count; ++n) tick();
  }
};

struct Tally {
  unsigned passed = 0;
  unsigned failed = 0;

  void record(const std::string& name, bool ok) {
    if (ok) {
      ++passed;
    } else {
      ++failed;
      std::printf("FAIL %s\n", name.c_str());
    }
  }
};

Image random_image(std::mt19937_64& rng) {
  Image image(kChains, Bits(kLength));
  for (auto& chain : image)
    for (auto& cell : chain) cell = rng() & 1;
  return image;
}

bool all_zero(const Image& image) {
  for (const auto& chain : image)
    for (uint8_t cell : chain)
      if (cell) return false;
  return true;
}

void test_reset_image(Harness& h, Tally& tally) {
  h.reset();
  tally.record("reset state unloads as all zero", all_zero(h.unload()));
}

void test_pure_shift(Harness& h, Tally& tally) {
  std::mt19937_64 rng(seed_shift);
  h.reset();
  std::vector<Bits> history;
  bool ok = true;
  unsigned reports = 0;
  for (unsigned s = 0; s < 4 * kLength; ++s) {
    Bits in(kChains);
    for (auto& bit : in) bit = rng() & 1;
    const Bits seen = h.shift(in);
    if (s >= kLength) {
      for (unsigned j = 0; j < kChains; ++j) {
        if (seen[j] != history[s - kLength][j]) {
          ok = false;
          if (reports++ < 4) std::printf("  shift %u chain %u: expected %u seen %u\n", s, j, history[s - kLength][j], seen[j]);
        }
      }
    }
    history.push_back(in);
  }
  tally.record("every chain is a shift register of CHAIN_LENGTH cells", ok);

  // a random image loaded and unloaded comes back unchanged
  const Image image = random_image(rng);
  h.load(image);
  tally.record("load then unload returns the image", h.unload() == image);
}

std::array<uint32_t, 4> mission_key(std::mt19937_64& rng) {
  std::array<uint32_t, 4> key{};
  for (auto& word : key) word = uint32_t(rng());
  return key;
}

// mission traffic from the current state: secret load, then words with idle gaps
std::vector<uint32_t> run_traffic(Harness& h, uint64_t seed) {
  std::mt19937_64 rng(seed);
  const auto key = mission_key(rng);
  h.enter_mission();
  h.results.clear();
  h.send(0, true, &key);
  for (unsigned n = 0; n < 40; ++n) {
    h.send(uint32_t(rng()));
    h.idle_cycles(rng() % 3);
  }
  h.idle_cycles(8);
  return h.results;
}

std::vector<uint32_t> model_traffic(uint64_t seed) {
  std::mt19937_64 rng(seed);
  MissionModel model;
  model.secret = mission_key(rng);
  std::vector<uint32_t> results;
  for (unsigned n = 0; n < 40; ++n) {
    results.push_back(model.process(uint32_t(rng())));
    rng();
  }
  return results;
}

void quiesce(Harness& h) {
  h.top->quiesce_req = 1;
  for (unsigned n = 0; n < 16 && !h.top->quiesce_ack; ++n) h.tick();
}

void test_flush_equals_reset(Harness& h, Tally& tally) {
  const auto expected = model_traffic(seed_mission);

  h.reset();
  const auto from_reset = run_traffic(h, seed_mission);
  tally.record("mission results from reset match the model", from_reset == expected);
  if (from_reset.size() != expected.size())
    std::printf("  %zu results, expected %zu\n", from_reset.size(), expected.size());

  // dirty every cell: mission work, a random scan load and staggered captures, then a zero flush
  std::mt19937_64 rng(seed_dirty_state);
  run_traffic(h, seed_dirty_state);
  quiesce(h);
  h.load(random_image(rng));
  for (unsigned n = 0; n < 6; ++n) {
    h.top->mission_valid = rng() & 1;
    h.top->mission_data = uint32_t(rng());
    h.capture(1u << (n % kGroups));
    h.capture(unsigned(rng() % 16));
  }
  h.top->mission_valid = 0;
  const Image dirty = h.unload();
  h.load(Image(kChains, Bits(kLength, 0)));
  h.top->quiesce_req = 0;
  const auto after_flush = run_traffic(h, seed_mission);
  tally.record("scan state was dirty before the flush", !all_zero(dirty));
  tally.record("mission results after a zero flush equal those from reset", after_flush == from_reset);

  // the same after mission traffic only, leaving fillers and registers busy
  run_traffic(h, seed_dirty_state);
  quiesce(h);
  const Image busy = h.unload();
  h.top->quiesce_req = 0;
  const auto after_busy = run_traffic(h, seed_mission);
  tally.record("mission traffic leaves non-zero filler and register state", !all_zero(busy));
  tally.record("mission results after quiesce and unload equal those from reset", after_busy == from_reset);
}

void test_quiesce(Harness& h, Tally& tally) {
  std::mt19937_64 rng(seed_quiesce);
  h.reset();
  h.enter_mission();
  MissionModel model;
  const auto key = mission_key(rng);
  model.secret = key;
  h.send(0, true, &key);
  h.results.clear();
  std::vector<uint32_t> expected;

  bool rise_ok = true, hold_ok = true, fall_ok = true, refuse_ok = true, finished_ok = true;
  unsigned worst = 0;
  for (unsigned trial = 0; trial < 200; ++trial) {
    const uint32_t word = uint32_t(rng());
    h.send(word);
    expected.push_back(model.process(word));
    h.idle_cycles(rng() % 5);

    // request, count to the acknowledge
    h.top->quiesce_req = 1;
    unsigned waited = 0;
    do {
      h.tick();
      ++waited;
    } while (!h.top->quiesce_ack && waited <= 2 * kQuiesceLimit);
    worst = std::max(worst, waited);
    if (waited > kQuiesceLimit) rise_ok = false;
    if (h.results.size() != expected.size()) finished_ok = false;

    // held: acknowledge stays, no transfer taken
    const unsigned hold = 1 + rng() % 20;
    h.top->mission_valid = 1;
    h.top->mission_data = uint32_t(rng());
    for (unsigned n = 0; n < hold; ++n) {
      h.top->eval();
      if (h.top->mission_ready) refuse_ok = false;
      h.tick();
      if (!h.top->quiesce_ack) hold_ok = false;
    }
    h.top->mission_valid = 0;

    // release: acknowledge falls on the next edge
    h.top->quiesce_req = 0;
    h.tick();
    if (h.top->quiesce_ack) fall_ok = false;
  }
  h.idle_cycles(8);
  std::printf("  worst acknowledge %u cycles\n", worst);
  tally.record("quiesce_ack within 8 cycles of quiesce_req", rise_ok);
  tally.record("quiesce_ack held while quiesce_req is high", hold_ok);
  tally.record("no mission transfer taken while quiesced", refuse_ok);
  tally.record("quiesce_ack falls after quiesce_req falls", fall_ok);
  tally.record("the operation in flight finishes before quiesce_ack", finished_ok);
  tally.record("mission results across quiesce match the model", h.results == expected);
}

void test_groups(Harness& h, Tally& tally) {
  std::mt19937_64 rng(seed_groups);
  bool capture_ok = true, shift_ok = true, differs = false;
  for (unsigned trial = 0; trial < 4; ++trial) {
    h.reset();
    h.top->quiesce_req = rng() & 1;
    h.top->mission_valid = rng() & 1;
    h.top->mission_data = uint32_t(rng());
    const Image image = random_image(rng);

    h.load(image);
    h.capture(0xF);
    const Image captured = h.unload();
    if (captured != image) differs = true;

    for (unsigned group = 0; group < kGroups; ++group) {
      h.load(image);
      h.capture(1u << group);
      const Image partial = h.unload();
      for (unsigned j = 0; j < kChains; ++j) {
        const Bits& want = (j % kGroups == group) ? captured[j] : image[j];
        if (partial[j] != want) capture_ok = false;
      }

      // shift only this group: the other chains keep their cells
      h.load(image);
      const Image fresh = random_image(rng);
      h.load(fresh, 1u << group);
      const Image mixed = h.unload();
      for (unsigned j = 0; j < kChains; ++j) {
        const Bits& want = (j % kGroups == group) ? fresh[j] : image[j];
        if (mixed[j] != want) shift_ok = false;
      }
    }
  }
  h.top->quiesce_req = 0;
  h.top->mission_valid = 0;
  tally.record("capture changes the scan state", differs);
  tally.record("a capture enable clocks only its own group", capture_ok);
  tally.record("a shift enable shifts only its own group", shift_ok);
}

void test_stuck(Harness& h, Tally& tally) {
  std::mt19937_64 rng(seed_stuck);
  bool ok = true;
  for (unsigned trial = 0; trial < 6; ++trial) {
    h.reset();
    h.clear_stuck();
    const unsigned first = rng() % kChains;
    const unsigned second = (first + 1 + rng() % (kChains - 1)) % kChains;
    // the fill is the opposite of the stuck value, so every fault shows
    const bool fill = trial % 2;
    const bool stuck_value = !fill;
    h.set_stuck(first, stuck_value);
    if (trial >= 2) h.set_stuck(second, stuck_value);

    h.load(random_image(rng));
    const Bits filler(kChains, fill);
    for (unsigned n = 0; n < 2 * kLength; ++n) h.shift(filler);
    // the stuck cell also replaces everything shifted up from below it
    const Image tail = h.unload();
    for (unsigned j = 0; j < kChains; ++j) {
      const bool stuck = j == first || (trial >= 2 && j == second);
      for (unsigned p = 0; p < kLength; ++p) {
        const uint8_t want = stuck ? stuck_value : fill;
        if (tail[j][p] != want) ok = false;
      }
    }
  }
  h.clear_stuck();
  h.reset();
  tally.record("stuck-at shift path faults on one and two chains", ok);
  tally.record("no fault when the stuck mask is clear", all_zero(h.unload()));
}

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  std::printf("sample core: %u chains of %u cells\n", kChains, kLength);
  Tally tally;
  Harness h;

  test_reset_image(h, tally);
  test_pure_shift(h, tally);
  test_flush_equals_reset(h, tally);
  test_quiesce(h, tally);
  test_groups(h, tally);
  test_stuck(h, tally);

  tally.record("no assertion failed", !h.context->gotError());
  std::printf("%u passed, %u failed\n", tally.passed, tally.failed);
  return tally.failed ? 1 : 0;
}
