#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <memory>
#include <string>

#include "Vbfs_decompressor_wrap.h"
#include "encode.h"
#include "scan_model.h"
#include "verilated.h"

using namespace bfs;

namespace {

constexpr uint64_t seed_cube_set = 0xE2C0DE5EED000000ull;
constexpr uint64_t seed_random_steps = 0xDEC0A1B2C3D4E5F6ull;
constexpr unsigned random_cycles = 4000;
constexpr unsigned cube_cells = 256;
constexpr double cube_density = 0.02;
constexpr unsigned cube_fill = 12;
constexpr unsigned shift_div = 4;
constexpr unsigned max_cycles = 2000000;

unsigned passed = 0;
unsigned failed = 0;

void check(bool ok, const std::string &what) {
  if (ok) {
    ++passed;
  } else {
    ++failed;
    std::printf("FAIL %s\n", what.c_str());
  }
}

class Harness {
 public:
  explicit Harness(const ScanModel &model) : model_(model), dut_(new Vbfs_decompressor_wrap) {
    dut_->clk = 0;
    dut_->rst_n = 0;
    dut_->clear_i = 0;
    dut_->step_i = 0;
    dut_->inject_i = 0;
    dut_->eval();
    cycle();
    cycle();
    dut_->rst_n = 1;
    cycle();
  }

  ~Harness() { dut_->final(); }

  // one clk cycle with the given inputs, outputs read after the edge
  void cycle(bool clear = false, bool step = false, const Bits *channels = nullptr) {
    if (++cycles_ > max_cycles) {
      std::printf("FAIL cycle watchdog\n");
      std::printf("%u passed, %u failed\n", passed, failed + 1);
      std::exit(1);
    }
    dut_->clear_i = clear;
    dut_->step_i = step;
    uint32_t inject = 0;
    if (channels) {
      for (unsigned c = 0; c < model_.num_channels(); ++c) inject |= uint32_t((*channels)[c] & 1) << c;
    }
    dut_->inject_i = inject;
    dut_->clk = 0;
    dut_->eval();
    dut_->clk = 1;
    dut_->eval();
    dut_->clear_i = 0;
    dut_->step_i = 0;
    dut_->inject_i = 0;
    dut_->clk = 0;
    dut_->eval();
  }

  Bits chains() const {
    Bits result(model_.num_chains());
    for (unsigned j = 0; j < model_.num_chains(); ++j) {
      result[j] = (dut_->chains_o[j / 32] >> (j % 32)) & 1;
    }
    return result;
  }

 private:
  const ScanModel &model_;
  std::unique_ptr<Vbfs_decompressor_wrap> dut_;
  unsigned cycles_ = 0;
};

std::string bits_text(const Bits &bits) {
  std::string text;
  for (size_t i = bits.size(); i-- > 0;) text += bits[i] ? '1' : '0';
  return text;
}

// random clears, steps and idle cycles against the model
void check_random(Harness &harness, ScanModel &model) {
  uint64_t state = seed_random_steps;
  auto next = [&]() {
    state ^= state << 13;
    state ^= state >> 7;
    state ^= state << 17;
    return state;
  };

  harness.cycle(true);
  model.reset_pattern();
  unsigned mismatches = 0;
  for (unsigned i = 0; i < random_cycles; ++i) {
    uint64_t draw = next();
    bool clear = (draw & 0x3F) == 0;
    bool step = (draw >> 8) & 1;
    Bits channels(model.num_channels());
    for (unsigned c = 0; c < model.num_channels(); ++c) channels[c] = (draw >> (16 + c)) & 1;
    harness.cycle(clear, step, &channels);
    if (clear) {
      model.reset_pattern();
    } else if (step) {
      model.step(channels);
    }
    Bits expected = model.phase_shift();
    Bits seen = harness.chains();
    if (seen != expected && mismatches++ < 3) {
      std::printf("random cycle %u clear %d step %d inject %s\n  expected %s\n  seen     %s\n", i,
                  clear, step, bits_text(channels).c_str(), bits_text(expected).c_str(),
                  bits_text(seen).c_str());
    }
  }
  check(mismatches == 0, "random steps against the model (" + std::to_string(mismatches) +
                             " cycles differ)");
}

// solved cubes driven through the decompressor at the shift rate
void check_cubes(Harness &harness, const ScanModel &model, unsigned cubes) {
  // a cube that does not encode is still driven with the solution of its
  // consistent equations, so the loads can be compared with the model
  for (unsigned index = 0; index < cubes; ++index) {
    uint64_t seed = seed_cube_set + index;
    TestCube cube = random_cube(seed, model.num_chains(), cube_cells, cube_density);
    EncodeResult result = encode_cube(model, cube, cube_fill);

    auto expected = load_chains(model, result.ticks, cube_fill, cube_cells);
    std::vector<Bits> loaded(model.num_chains(), Bits(cube_cells, 0));
    harness.cycle(true);
    for (unsigned tick = 0; tick < cube_fill + cube_cells; ++tick) {
      if (tick >= cube_fill) {
        Bits chain_in = harness.chains();
        unsigned shift = tick - cube_fill;
        for (unsigned j = 0; j < model.num_chains(); ++j) loaded[j][cube_cells - 1 - shift] = chain_in[j];
      }
      harness.cycle(false, true, &result.ticks[tick]);
      for (unsigned idle = 1; idle < shift_div; ++idle) harness.cycle();
    }

    if (result.encodable) {
      size_t wrong = count_mismatches(cube, loaded);
      check(wrong == 0, "cube " + std::to_string(index) + ": " + std::to_string(wrong) +
                            " specified bits wrong in the decompressor");
    }
    check(loaded == expected, "cube " + std::to_string(index) + " chain loads equal the model");
  }
}

}  // namespace

int main(int argc, char **argv) {
  Verilated::commandArgs(argc, argv);
  unsigned chains = 256;
  unsigned channels = 8;
  unsigned cubes = 0;
  for (int i = 1; i < argc; ++i) {
    if (!std::strcmp(argv[i], "--chains") && i + 1 < argc) {
      chains = std::strtoul(argv[++i], nullptr, 0);
    } else if (!std::strcmp(argv[i], "--channels") && i + 1 < argc) {
      channels = std::strtoul(argv[++i], nullptr, 0);
    } else if (!std::strcmp(argv[i], "--cubes") && i + 1 < argc) {
      cubes = std::strtoul(argv[++i], nullptr, 0);
    } else if (argv[i][0] != '+') {
      std::printf("unknown argument %s\n0 passed, 1 failed\n", argv[i]);
      return 1;
    }
  }

  ScanModel model({chains, channels});
  Harness harness(model);
  std::printf("decompressor %u chains, %u channels\n", chains, channels);
  check_random(harness, model);
  if (cubes) check_cubes(harness, model, cubes);

  std::printf("%u passed, %u failed\n", passed, failed);
  return failed ? 1 : 0;
}
