#include <array>
#include <cstdint>
#include <cstdio>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vbfs_decomp_tb.h"
#include "verilated.h"

#ifndef TB_CHAINS
#error "TB_CHAINS must be defined"
#endif
#ifndef TB_CHANNELS
#error "TB_CHANNELS must be defined"
#endif

namespace {

constexpr unsigned kChains = TB_CHAINS;
constexpr unsigned kChannels = TB_CHANNELS;
constexpr unsigned kRatio = kChains / kChannels;
constexpr unsigned kRing = 64;

constexpr uint64_t seed_ring_stream = 0x5eed'0001'a11c'e5d1ULL;
constexpr uint64_t seed_ring_multiply = 0x5eed'0002'0f00'7ba5ULL;
constexpr uint64_t seed_compactor = 0x5eed'0003'c0de'cafeULL;
constexpr uint64_t seed_mask_bits = 0x5eed'0004'0bad'f00dULL;
constexpr uint64_t seed_misr = 0x5eed'0005'5167'0a7eULL;

// x^64 + x^4 + x^3 + x + 1, low 64 coefficients
constexpr uint64_t kPolyLow = (1ULL << 0) | (1ULL << 1) | (1ULL << 3) | (1ULL << 4);

using Bits = std::vector<uint8_t>;

// ring generator and phase shifter of the specification
// tap gap triples summing to 64, one per rotation class, base 35 j mod 64
std::array<unsigned, 3> phase_taps(unsigned chain) {
  unsigned index = 0;
  for (unsigned g1 = 1; g1 < 64; ++g1) {
    for (unsigned g2 = 1; g1 + g2 < 64; ++g2) {
      const unsigned g3 = 64 - g1 - g2;
      if (!(g1 < g2 && g1 < g3 && g2 != g3)) continue;
      if (index == chain) {
        const unsigned a = (35 * chain) % 64;
        return {a, (a + g1) % 64, (a + g1 + g2) % 64};
      }
      ++index;
    }
  }
  return {0, 0, 0};
}

struct RingModel {
  std::array<uint8_t, kRing> r{};

  void clear() { r.fill(0); }

  static unsigned inject_position(unsigned channel) { return (kRing * channel) / kChannels; }

  void step(const Bits& inject) {
    std::array<uint8_t, kRing> injected{};
    for (unsigned c = 0; c < kChannels; ++c) injected[inject_position(c)] ^= inject[c];
    std::array<uint8_t, kRing> next{};
    const uint8_t feedback = r[kRing - 1];
    next[0] = feedback ^ injected[0];
    for (unsigned i = 1; i < kRing; ++i) {
      const uint8_t p = (kPolyLow >> i) & 1;
      next[i] = r[i - 1] ^ (p & feedback) ^ injected[i];
    }
    r = next;
  }

  uint8_t chain(unsigned j) const {
    const std::array<unsigned, 3> tap = phase_taps(j);
    return r[tap[0]] ^ r[tap[1]] ^ r[tap[2]];
  }

  uint64_t as_poly() const {
    uint64_t value = 0;
    for (unsigned i = 0; i < kRing; ++i) value |= uint64_t(r[i]) << i;
    return value;
  }
};

// GF(2)[x] modulo p(x), independent of the step formula
uint64_t poly_mulmod(uint64_t a, uint64_t b) {
  uint64_t low = 0, high = 0;
  for (unsigned i = 0; i < 64; ++i) {
    if ((b >> i) & 1) {
      low ^= a << i;
      if (i) high ^= a >> (64 - i);
    }
  }
  // reduce bits 127..64 by long division, x^64 = x^4 + x^3 + x + 1
  for (int i = 63; i >= 0; --i) {
    if ((high >> i) & 1) {
      high ^= 1ULL << i;
      const unsigned shift = unsigned(i);
      const unsigned __int128 term = (unsigned __int128)kPolyLow << shift;
      low ^= uint64_t(term);
      high ^= uint64_t(term >> 64);
    }
  }
  return low;
}

uint64_t poly_powmod(uint64_t base, unsigned __int128 exponent) {
  uint64_t result = 1;
  while (exponent) {
    if (exponent & 1) result = poly_mulmod(result, base);
    base = poly_mulmod(base, base);
    exponent >>= 1;
  }
  return result;
}

// the first 64 phase shifter outputs are independent, so invert them
struct StateDecoder {
  std::array<uint64_t, 64> inverse{};

  StateDecoder() {
    std::array<uint64_t, 64> rows{};
    for (unsigned a = 0; a < 64; ++a) {
      const std::array<unsigned, 3> tap = phase_taps(a);
      rows[a] = (1ULL << tap[0]) | (1ULL << tap[1]) | (1ULL << tap[2]);
      inverse[a] = 1ULL << a;
    }
    for (unsigned col = 0; col < 64; ++col) {
      unsigned pivot = col;
      while (pivot < 64 && !((rows[pivot] >> col) & 1)) ++pivot;
      if (pivot == 64) {
        ok = false;
        return;
      }
      std::swap(rows[pivot], rows[col]);
      std::swap(inverse[pivot], inverse[col]);
      for (unsigned row = 0; row < 64; ++row) {
        if (row != col && ((rows[row] >> col) & 1)) {
          rows[row] ^= rows[col];
          inverse[row] ^= inverse[col];
        }
      }
    }
  }

  // rows of the inverse give each state bit as a parity of outputs
  uint64_t decode(uint64_t outputs) const {
    uint64_t state = 0;
    for (unsigned i = 0; i < 64; ++i)
      state |= uint64_t(__builtin_parityll(inverse[i] & outputs)) << i;
    return state;
  }

  bool ok = true;
};

struct Harness {
  std::unique_ptr<VerilatedContext> context;
  std::unique_ptr<Vbfs_decomp_tb> top;
  uint64_t cycles = 0;

  Harness() : context(new VerilatedContext), top(new Vbfs_decomp_tb(context.get())) {
    // assertion failures are counted at the end instead of stopping the run
    context->fatalOnError(false);
    top->clk = 0;
    top->rst_n = 1;
    idle();
    top->eval();
  }

  ~Harness() { top->final(); }

  void idle() {
    top->clear_i = 0;
    top->step_i = 0;
    top->inject_i = 0;
    top->mask_shift_i = 0;
    top->mask_in_i = 0;
    top->misr_clear_i = 0;
    top->misr_step_i = 0;
    for (unsigned w = 0; w < 16; ++w) top->compact_chains_i[w] = 0;
  }

  void tick() {
    top->clk = 1;
    top->eval();
    context->timeInc(1);
    top->clk = 0;
    top->eval();
    context->timeInc(1);
    ++cycles;
  }

  void reset() {
    idle();
    top->rst_n = 0;
    top->eval();
    tick();
    tick();
    top->rst_n = 1;
    top->eval();
  }

  uint8_t chain(unsigned j) const { return (top->chains_o[j / 32] >> (j % 32)) & 1; }

  uint64_t first_chains() const {
    return uint64_t(top->chains_o[0]) | (uint64_t(top->chains_o[1]) << 32);
  }

  uint8_t channel(unsigned c) const { return (top->channels_o >> c) & 1; }

  void set_inject(const Bits& bits) {
    unsigned value = 0;
    for (unsigned c = 0; c < kChannels; ++c) value |= unsigned(bits[c]) << c;
    top->inject_i = value;
  }

  void set_mask_in(const Bits& bits) {
    unsigned value = 0;
    for (unsigned c = 0; c < kChannels; ++c) value |= unsigned(bits[c]) << c;
    top->mask_in_i = value;
  }

  void set_chains(const Bits& bits) {
    for (unsigned w = 0; w < 16; ++w) top->compact_chains_i[w] = 0;
    for (unsigned j = 0; j < kChains; ++j) top->compact_chains_i[j / 32] |= uint32_t(bits[j]) << (j % 32);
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

Bits random_bits(std::mt19937_64& rng, unsigned count, unsigned density_percent = 50) {
  Bits bits(count);
  for (auto& bit : bits) bit = (rng() % 100) < density_percent;
  return bits;
}

// compares every chain output and the decoded ring state with the model
bool ring_matches(const Harness& h, const RingModel& model, const StateDecoder& decoder,
                  unsigned& reports) {
  bool ok = true;
  for (unsigned j = 0; j < kChains; ++j) {
    if (h.chain(j) != model.chain(j)) {
      ok = false;
      if (reports < 8) {
        ++reports;
        std::printf("  cycle %llu chain %u: expected %u seen %u\n", (unsigned long long)h.cycles, j,
                    model.chain(j), h.chain(j));
      }
      break;
    }
  }
  if (decoder.decode(h.first_chains()) != model.as_poly()) ok = false;
  return ok;
}

void test_ring_reset(Harness& h, Tally& tally) {
  RingModel model;
  StateDecoder decoder;
  unsigned reports = 0;
  h.reset();
  tally.record("ring zero after reset", ring_matches(h, model, decoder, reports));

  // a step during reset is ignored
  Bits ones(kChannels, 1);
  h.set_inject(ones);
  h.top->step_i = 1;
  h.top->rst_n = 0;
  h.top->eval();
  h.tick();
  h.top->rst_n = 1;
  h.idle();
  h.top->eval();
  tally.record("ring holds zero in reset", ring_matches(h, model, decoder, reports));
}

void test_ring_stream(Harness& h, Tally& tally) {
  std::mt19937_64 rng(seed_ring_stream);
  RingModel model;
  StateDecoder decoder;
  unsigned reports = 0;
  bool ok = true;
  unsigned clears = 0, both = 0, steps = 0;
  h.reset();
  for (unsigned cycle = 0; cycle < 20000; ++cycle) {
    const bool clear = (rng() % 64) == 0;
    const bool step = (rng() % 4) != 0;
    const Bits inject = random_bits(rng, kChannels, cycle < 10000 ? 50 : 10);
    h.top->clear_i = clear;
    h.top->step_i = step;
    h.set_inject(inject);
    h.tick();
    if (clear) {
      model.clear();
      ++clears;
      both += step;
    } else if (step) {
      model.step(inject);
      ++steps;
    }
    if (!ring_matches(h, model, decoder, reports)) ok = false;
  }
  h.idle();
  std::printf("  ring stream: %u steps, %u clears (%u with step)\n", steps, clears, both);
  tally.record("ring random stream with clear and step", ok && clears > 0 && both > 0);
}

void test_ring_injectors(Harness& h, Tally& tally) {
  // one channel at a time from zero: one step sets exactly the injector bit
  StateDecoder decoder;
  bool ok = true;
  for (unsigned c = 0; c < kChannels; ++c) {
    h.reset();
    Bits inject(kChannels, 0);
    inject[c] = 1;
    h.top->step_i = 1;
    h.set_inject(inject);
    h.tick();
    h.idle();
    const uint64_t expected = 1ULL << ((64 * c) / kChannels);
    if (decoder.decode(h.first_chains()) != expected) {
      ok = false;
      std::printf("  channel %u: expected state %016llx seen %016llx\n", c, (unsigned long long)expected,
                  (unsigned long long)decoder.decode(h.first_chains()));
    }
  }
  tally.record("injector positions", ok);
}

void test_ring_multiply(Harness& h, Tally& tally) {
  std::mt19937_64 rng(seed_ring_multiply);
  RingModel model;
  StateDecoder decoder;
  bool single_ok = true, run_ok = true;
  h.reset();
  const uint64_t x = 2;
  for (unsigned trial = 0; trial < 400; ++trial) {
    // walk to a fresh random state
    for (unsigned walk = 0; walk < 16; ++walk) {
      const Bits inject = random_bits(rng, kChannels);
      h.top->step_i = 1;
      h.set_inject(inject);
      h.tick();
      model.step(inject);
    }
    h.idle();
    const uint64_t state = decoder.decode(h.first_chains());
    if (state != model.as_poly()) single_ok = false;

    h.top->step_i = 1;
    h.tick();
    const uint64_t after_one = decoder.decode(h.first_chains());
    if (after_one != poly_mulmod(state, x)) {
      single_ok = false;
      std::printf("  state %016llx: x*s expected %016llx seen %016llx\n", (unsigned long long)state,
                  (unsigned long long)poly_mulmod(state, x), (unsigned long long)after_one);
    }

    const unsigned extra = 1 + rng() % 300;
    for (unsigned n = 0; n < extra; ++n) h.tick();
    h.idle();
    const uint64_t after_run = decoder.decode(h.first_chains());
    const uint64_t expected = poly_mulmod(state, poly_powmod(x, extra + 1));
    if (after_run != expected) run_ok = false;

    // keep the model in step for the next walk
    const Bits none(kChannels, 0);
    for (unsigned n = 0; n < extra + 1; ++n) model.step(none);
  }
  tally.record("ring step is multiplication by x", single_ok);
  tally.record("ring runs are multiplication by x^n", run_ok);
}

bool is_prime(uint64_t n) {
  if (n < 2) return false;
  for (uint64_t d = 2; d * d <= n; ++d)
    if (n % d == 0) return false;
  return true;
}

void test_ring_period(Tally& tally) {
  // order of x modulo p(x) is 2^64 - 1 exactly when p(x) is primitive
  const std::array<uint64_t, 7> factors = {3, 5, 17, 257, 641, 65537, 6700417};
  const uint64_t order = ~0ULL;
  unsigned __int128 product = 1;
  bool factors_ok = true;
  for (uint64_t q : factors) {
    product *= q;
    factors_ok = factors_ok && is_prime(q);
  }
  factors_ok = factors_ok && product == (unsigned __int128)order;
  bool ok = factors_ok && poly_powmod(2, order) == 1;
  for (uint64_t q : factors) ok = ok && poly_powmod(2, order / q) != 1;
  tally.record("ring polynomial has period 2^64-1", ok);
}

void test_decoder(Tally& tally) {
  StateDecoder decoder;
  tally.record("phase shifter state decoder", decoder.ok);
}

// X-mask register and space compactor of the specification
struct CompactorModel {
  Bits mask = Bits(kChains, 0);

  void shift(const Bits& mask_in) {
    Bits next(kChains, 0);
    for (unsigned j = 0; j + kChannels < kChains; ++j) next[j] = mask[j + kChannels];
    for (unsigned c = 0; c < kChannels; ++c) next[kChains - kChannels + c] = mask_in[c];
    mask = next;
  }

  Bits compact(const Bits& chains) const {
    Bits channels(kChannels, 0);
    for (unsigned j = 0; j < kChains; ++j) channels[j % kChannels] ^= chains[j] & !mask[j];
    return channels;
  }
};

bool channels_match(const Harness& h, const Bits& expected, unsigned& reports) {
  for (unsigned c = 0; c < kChannels; ++c) {
    if (h.channel(c) != expected[c]) {
      if (reports < 8) {
        ++reports;
        std::printf("  cycle %llu channel %u: expected %u seen %u\n", (unsigned long long)h.cycles, c,
                    expected[c], h.channel(c));
      }
      return false;
    }
  }
  return true;
}

void test_compactor_stream(Harness& h, Tally& tally) {
  std::mt19937_64 rng(seed_compactor);
  CompactorModel model;
  unsigned reports = 0;
  bool ok = true;
  h.reset();
  ok = channels_match(h, Bits(kChannels, 0), reports);
  for (unsigned cycle = 0; cycle < 20000; ++cycle) {
    const bool shift = (rng() % 4) == 0;
    const Bits mask_in = random_bits(rng, kChannels, (cycle / 2000) % 2 ? 80 : 30);
    const Bits chains = random_bits(rng, kChains, (cycle / 1000) % 3 == 2 ? 3 : 50);
    h.top->mask_shift_i = shift;
    h.set_mask_in(mask_in);
    h.set_chains(chains);
    const Bits expected = model.compact(chains);
    h.tick();
    if (shift) model.shift(mask_in);
    if (!channels_match(h, expected, reports)) ok = false;
  }
  h.idle();
  tally.record("compactor random stream, one cycle latency", ok);
}

void test_mask_bits(Harness& h, Tally& tally) {
  // after a full mask load, bit t x C + c holds channel c of mask tick t
  std::mt19937_64 rng(seed_mask_bits);
  unsigned reports = 0;
  bool ok = true;
  for (unsigned trial = 0; trial < 32 && ok; ++trial) {
    h.reset();
    const unsigned tick = rng() % kRatio;
    const unsigned channel = rng() % kChannels;
    for (unsigned t = 0; t < kRatio; ++t) {
      Bits mask_in(kChannels, 0);
      if (t == tick) mask_in[channel] = 1;
      h.top->mask_shift_i = 1;
      h.set_mask_in(mask_in);
      h.tick();
    }
    h.idle();

    const unsigned masked = tick * kChannels + channel;
    const unsigned neighbour = ((tick + 1) % kRatio) * kChannels + channel;
    Bits chains(kChains, 0);
    chains[masked] = 1;
    h.set_chains(chains);
    h.tick();
    Bits expected(kChannels, 0);
    if (!channels_match(h, expected, reports)) ok = false;

    chains[neighbour] = 1;
    h.set_chains(chains);
    h.tick();
    expected[channel] = 1;
    if (!channels_match(h, expected, reports)) ok = false;
    if (!ok)
      std::printf("  mask tick %u channel %u (chain %u), neighbour chain %u\n", tick, channel, masked,
                  neighbour);
  }
  h.idle();
  tally.record("mask bit t x C + c masks chain t x C + c", ok);
}

// MISR: fold chain j into bit j mod 64 and add one step of p(x)
uint64_t misr_step(uint64_t misr, const Bits& chains) {
  uint64_t fold = 0;
  for (unsigned j = 0; j < kChains; ++j) fold ^= uint64_t(chains[j]) << (j % 64);
  return poly_mulmod(misr, 2) ^ fold;
}

void test_misr(Harness& h, Tally& tally) {
  std::mt19937_64 rng(seed_misr);
  uint64_t model = 0;
  bool ok = true;
  h.reset();
  ok = h.top->signature_o == 0;
  for (unsigned cycle = 0; cycle < 10000; ++cycle) {
    const bool clear = (rng() % 500) == 0;
    const bool step = (rng() % 3) != 0;
    const Bits chains = random_bits(rng, kChains);
    h.top->misr_clear_i = clear;
    h.top->misr_step_i = step;
    h.set_chains(chains);
    h.tick();
    if (clear)
      model = 0;
    else if (step)
      model = misr_step(model, chains);
    if (h.top->signature_o != model) {
      if (ok)
        std::printf("  cycle %u: signature expected %016llx seen %016llx\n", cycle,
                    (unsigned long long)model, (unsigned long long)h.top->signature_o);
      ok = false;
    }
  }
  h.idle();
  tally.record("misr random stream", ok);
}

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  std::printf("decompressor and compactor: %u chains, %u channels\n", kChains, kChannels);
  Tally tally;
  Harness h;

  test_decoder(tally);
  test_ring_period(tally);
  test_ring_reset(h, tally);
  test_ring_injectors(h, tally);
  test_ring_stream(h, tally);
  test_ring_multiply(h, tally);
  test_compactor_stream(h, tally);
  test_mask_bits(h, tally);
  test_misr(h, tally);

  tally.record("no assertion failed", !h.context->gotError());
  std::printf("%u passed, %u failed\n", tally.passed, tally.failed);
  return tally.failed ? 1 : 0;
}
