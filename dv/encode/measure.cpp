#include <openssl/evp.h>

#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <string>
#include <vector>

#include "encode.h"
#include "scan_model.h"

using namespace bfs;

namespace {

constexpr uint64_t seed_cube_set = 0xE2C0DE5EED000000ull;
constexpr uint64_t seed_model_checks = 0x5CA2D0DE1C0FFEEull;
constexpr unsigned cube_count = 1000;
constexpr unsigned cube_chains = 256;
constexpr unsigned cube_cells = 256;
constexpr double cube_density = 0.02;
constexpr unsigned cube_channels = 8;
constexpr unsigned cube_fill = 12;
constexpr double encodable_target = 0.95;

const ScanConfig sweep_points[] = {
    {64, 2}, {64, 16}, {128, 4}, {256, 8}, {256, 16}, {512, 2}, {512, 16},
};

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

uint64_t next_random(uint64_t &state) {
  state ^= state << 13;
  state ^= state >> 7;
  state ^= state << 17;
  return state;
}

Bits random_bits(uint64_t &state, unsigned count) {
  Bits bits(count);
  for (auto &bit : bits) bit = next_random(state) & 1;
  return bits;
}

// ring step written bit by bit from the specification's equations
uint64_t ring_step_by_bits(const ScanModel &model, uint64_t ring, const Bits &channels) {
  auto inj = [&](unsigned i) {
    for (unsigned c = 0; c < model.num_channels(); ++c) {
      if ((64 * c) / model.num_channels() == i) return unsigned(channels[c]);
    }
    return 0u;
  };
  auto r = [&](unsigned i) { return unsigned((ring >> i) & 1); };
  uint64_t next = uint64_t(r(63) ^ inj(0));
  for (unsigned i = 1; i < 64; ++i) {
    unsigned p = (i == 1 || i == 3 || i == 4) ? 1 : 0;
    next |= uint64_t(r(i - 1) ^ (p & r(63)) ^ inj(i)) << i;
  }
  return next;
}

void check_model(const ScanConfig &config, uint64_t &state) {
  ScanModel model(config);
  std::string point =
      std::to_string(config.num_chains) + "x" + std::to_string(config.num_channels);

  // word and bit forms of the ring step
  bool same = true;
  uint64_t ring = next_random(state);
  for (unsigned i = 0; i < 200; ++i) {
    Bits channels = random_bits(state, config.num_channels);
    uint64_t expected = ring_step_by_bits(model, ring, channels);
    ring = ScanModel::ring_step(ring, model.injection(channels));
    same = same && ring == expected;
  }
  check(same, "ring step by bits at " + point);

  // linear view against the ring
  const unsigned ticks = 150;
  LinearRing linear(model, ticks);
  Bits assignment = random_bits(state, linear.variables());
  model.reset_pattern();
  bool linear_ok = true;
  for (unsigned tick = 0; tick < ticks; ++tick) {
    Bits channels(config.num_channels);
    for (unsigned c = 0; c < config.num_channels; ++c) {
      channels[c] = assignment[linear.variable(tick, c)];
    }
    Bits chains = model.step(channels);
    linear.step();
    for (unsigned chain = 0; chain < config.num_chains; ++chain) {
      linear_ok = linear_ok && linear.chain_input(chain).evaluate(assignment) == chains[chain];
    }
  }
  check(linear_ok, "linear ring against the model at " + point);

  // compactor parity: an unmasked single one reaches its channel only
  Bits mask = random_bits(state, config.num_chains);
  bool compact_ok = true;
  for (unsigned chain = 0; chain < config.num_chains; ++chain) {
    Bits outs(config.num_chains, 0);
    outs[chain] = 1;
    Bits channels = model.compact(outs, mask);
    for (unsigned c = 0; c < config.num_channels; ++c) {
      bool expected = !mask[chain] && c == chain % config.num_channels;
      compact_ok = compact_ok && channels[c] == expected;
    }
  }
  check(compact_ok, "compactor routing at " + point);

  // butterfly keeps every input exactly once
  AesKey key{};
  for (auto &byte : key) byte = next_random(state) & 0xFF;
  Scrambler scrambler(model, key);
  bool permutation_ok = true;
  for (uint64_t pattern = 0; pattern < 3; ++pattern) {
    std::vector<unsigned> seen(config.num_chains, 0);
    for (unsigned chain = 0; chain < config.num_chains; ++chain) {
      Bits one_hot(config.num_chains, 0);
      one_hot[chain] = 1;
      Bits out = scrambler.permute(pattern, one_hot);
      unsigned ones = 0;
      for (unsigned j = 0; j < config.num_chains; ++j) {
        if (out[j]) {
          ++ones;
          ++seen[j];
        }
      }
      permutation_ok = permutation_ok && ones == 1;
    }
    for (unsigned count : seen) permutation_ok = permutation_ok && count == 1;
  }
  check(permutation_ok, "butterfly is a permutation at " + point);
}

// the keystream against libcrypto's own counter mode
void check_keystream(uint64_t &state) {
  AesKey key{};
  for (auto &byte : key) byte = next_random(state) & 0xFF;
  Keystream keystream(key);
  for (uint8_t stream = 0; stream < 2; ++stream) {
    const unsigned blocks = 5;
    AesBlock iv = Keystream::counter_block(stream, 0);
    std::vector<uint8_t> zeros(16 * blocks, 0), ctr(16 * blocks, 0);
    EVP_CIPHER_CTX *context = EVP_CIPHER_CTX_new();
    int length = 0;
    bool ok = EVP_EncryptInit_ex(context, EVP_aes_128_ctr(), nullptr, key.data(), iv.data()) == 1 &&
              EVP_EncryptUpdate(context, ctr.data(), &length, zeros.data(), 16 * blocks) == 1;
    EVP_CIPHER_CTX_free(context);
    bool same = ok;
    for (unsigned i = 0; i < 128 * blocks; ++i) {
      bool expected = (ctr[i / 8] >> (7 - i % 8)) & 1;
      same = same && keystream.bit(stream, i) == expected;
    }
    check(same, "keystream stream " + std::to_string(stream) + " against AES-128-CTR");
  }
}

}  // namespace

int main(int argc, char **argv) {
  unsigned cubes = cube_count;
  for (int i = 1; i < argc; ++i) {
    if (!std::strcmp(argv[i], "--cubes") && i + 1 < argc) {
      cubes = static_cast<unsigned>(std::strtoul(argv[++i], nullptr, 0));
    } else {
      std::printf("unknown argument %s\n", argv[i]);
      std::printf("0 passed, 1 failed\n");
      return 1;
    }
  }

  // model self-checks
  uint64_t state = seed_model_checks;
  for (const auto &config : sweep_points) check_model(config, state);
  check_keystream(state);

  // encodability
  ScanModel model({cube_chains, cube_channels});
  unsigned encodable = 0;
  size_t specified_total = 0;
  std::vector<std::string> misses;
  for (unsigned index = 0; index < cubes; ++index) {
    uint64_t seed = seed_cube_set + index;
    TestCube cube = random_cube(seed, cube_chains, cube_cells, cube_density);
    EncodeResult result = encode_cube(model, cube, cube_fill);
    specified_total += result.specified;
    if (!result.encodable) {
      char line[160];
      std::snprintf(line, sizeof line,
                    "miss cube %u seed 0x%016llx specified %zu rank %zu deficiency %zu "
                    "inconsistent %zu",
                    index, static_cast<unsigned long long>(seed), result.specified, result.rank,
                    result.specified - result.rank, result.inconsistent);
      misses.push_back(line);
      continue;
    }
    ++encodable;
    auto chains = load_chains(model, result.ticks, cube_fill, cube_cells);
    size_t wrong = count_mismatches(cube, chains);
    check(wrong == 0, "cube " + std::to_string(index) + " solution leaves " +
                          std::to_string(wrong) + " specified bits wrong in the model");
  }

  for (const auto &line : misses) std::printf("%s\n", line.c_str());
  double fraction = cubes ? double(encodable) / cubes : 0.0;
  std::printf(
      "encodability %u of %u cubes (%.1f%%), %ux%u cells, %.0f%% specified (%.1f bits per cube), "
      "fill %u, %u channels, target %.0f%%\n",
      encodable, cubes, 100.0 * fraction, cube_chains, cube_cells, 100.0 * cube_density,
      cubes ? double(specified_total) / cubes : 0.0, cube_fill, cube_channels,
      100.0 * encodable_target);
  check(cubes > 0 && fraction >= encodable_target, "encodability target");

  std::printf("%u passed, %u failed\n", passed, failed);
  return failed ? 1 : 0;
}
