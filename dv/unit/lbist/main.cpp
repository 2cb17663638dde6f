// Unit testbench of the LBIST engine (controller, PRPG, MISR) behind the scan
// port and capture sequencer. The core is a C++ scan-chain model, and the
// expected signatures come from a reference of the run order written from the
// LBIST section of the interface specification.

#include <algorithm>
#include <array>
#include <cstdint>
#include <cstdio>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vbfs_lbist_tb.h"
#include "verilated.h"
#include "../common/unit_suite.h"

#ifndef TB_CHAINS
#error "TB_CHAINS must be defined"
#endif
#ifndef TB_MAX_CHAIN_LEN
#error "TB_MAX_CHAIN_LEN must be defined"
#endif
#ifndef TB_SHIFT_DIV
#error "TB_SHIFT_DIV must be defined"
#endif
#ifndef TB_CORES
#error "TB_CORES must be defined"
#endif

namespace {

constexpr unsigned kChains = TB_CHAINS;
constexpr unsigned kMaxLen = TB_MAX_CHAIN_LEN;
constexpr unsigned kShiftDiv = TB_SHIFT_DIV;
constexpr unsigned kCores = TB_CORES;
constexpr unsigned kGroups = 4;
constexpr unsigned kAllGroups = (1u << kGroups) - 1;
constexpr unsigned kEveryCore = (1u << kCores) - 1;
constexpr unsigned kMaxCores = 8;
constexpr unsigned kSeeds = 16;
constexpr unsigned kRing = 64;
constexpr unsigned kModeLbist = 2;
constexpr uint32_t kPatternTotalLimit = 1u << 20;

// x^64 + x^4 + x^3 + x + 1, low 64 coefficients
constexpr uint64_t kPolyLow = 0x1B;

constexpr uint64_t seed_table_values = 0x1b15'7000'5eed'0001ULL;
constexpr uint64_t seed_x_values = 0x1b15'7000'5eed'0002ULL;
constexpr uint64_t seed_stuck_flip = 0x1b15'7000'5eed'0003ULL;
constexpr uint64_t seed_skip_masks = 0x1b15'7000'5eed'0004ULL;

enum State { kStIdle = 0, kStSelect, kStLoad, kStRun, kStUnload, kStCompare, kStCheck, kStDone };

const char* state_name(int s) {
  static const char* names[] = {"idle", "select", "load", "run", "unload", "compare", "check", "done"};
  return (s >= 0 && s < 8) ? names[s] : "?";
}

// phase shifter taps of the specification: gap triples summing to 64, one per
// rotation class, g1 rising outside and g2 inside, base 35 j mod 64
std::array<unsigned, 3> phase_taps(unsigned chain) {
  unsigned index = 0;
  for (unsigned g1 = 1; g1 < kRing; ++g1) {
    for (unsigned g2 = 1; g1 + g2 < kRing; ++g2) {
      const unsigned g3 = kRing - g1 - g2;
      if (!(g1 < g2 && g1 < g3 && g2 != g3)) continue;
      if (index == chain) {
        const unsigned a = (35 * chain) % kRing;
        return {a, (a + g1) % kRing, (a + g1 + g2) % kRing};
      }
      ++index;
    }
  }
  return {0, 0, 0};
}

const std::vector<std::array<unsigned, 3>>& tap_table() {
  static std::vector<std::array<unsigned, 3>> table = [] {
    std::vector<std::array<unsigned, 3>> t(kChains);
    for (unsigned j = 0; j < kChains; ++j) t[j] = phase_taps(j);
    return t;
  }();
  return table;
}

uint64_t ring_step(uint64_t r) { return (r << 1) ^ ((r >> 63) ? kPolyLow : 0); }

// core k owns chains k x kChains / kCores upward
unsigned chain_core(unsigned j) {
  unsigned owner = 0;
  for (unsigned k = 1; k < kCores; ++k) {
    if (k * kChains / kCores <= j) owner = k;
  }
  return owner;
}
unsigned core_first(unsigned k) { return k * kChains / kCores; }
unsigned core_end(unsigned k) { return (k + 1) * kChains / kCores; }

unsigned core_edge(unsigned slot) { return std::min(slot, kShiftDiv - 1); }

uint8_t phase_bit(uint64_t r, unsigned j) {
  const auto& tap = tap_table()[j];
  return ((r >> tap[0]) ^ (r >> tap[1]) ^ (r >> tap[2])) & 1;
}

// scan chains of the model core: cell 0 takes chain_in, the last cell drives chain_out
struct Core {
  unsigned stride;
  std::vector<unsigned> lengths;
  std::vector<uint8_t> cells;
  std::vector<uint8_t> scratch;

  explicit Core(unsigned length) : stride(std::max(length, 1u)), lengths(kChains), cells(kChains * stride, 0) {
    for (unsigned j = 0; j < kChains; ++j) {
      const unsigned shorter = j % 3;
      lengths[j] = length > shorter + 1 ? length - shorter : 1;
    }
    scratch.resize(kChains * stride);
  }

  unsigned length(unsigned j) const { return lengths[j]; }
  uint8_t cell(unsigned j, unsigned k) const { return cells[j * stride + k]; }
  uint8_t out(unsigned j) const { return cell(j, lengths[j] - 1); }
  void clear() { std::fill(cells.begin(), cells.end(), 0); }

  void shift(unsigned j, uint8_t in) {
    uint8_t* chain = &cells[j * stride];
    for (unsigned k = lengths[j] - 1; k > 0; --k) chain[k] = chain[k - 1];
    chain[0] = in;
  }

  // Functional capture of one cell, reading cells of neighbouring chains in other groups of
  // the same core. A core reads no other core, as its wrapper isolates it, so the capture
  // order of the cores does not change a signature.
  uint8_t next_cell(unsigned j, unsigned k) const {
    const unsigned core = chain_core(j);
    const unsigned first = core_first(core);
    const unsigned count = core_end(core) - first;
    const unsigned up = first + (j - first + 1) % count;
    const unsigned up2 = first + (j - first + 2) % count;
    const unsigned down = first + (j - first + count - 1) % count;
    const uint8_t a = cell(up, k % length(up));
    const uint8_t b = cell(up2, (k + 1) % length(up2));
    const uint8_t c = cell(down, length(down) - 1 - (k % length(down)));
    return cell(j, k) ^ (a & b) ^ c ^ uint8_t((k + j) % 3 == 0);
  }

  // every enabled group of every core captures at once from the state before the edge;
  // bit 4k + g enables group g of core k
  static bool enabled(unsigned enables, unsigned j) { return (enables >> (kGroups * chain_core(j) + j % kGroups)) & 1; }
  void capture(unsigned enables) {
    for (unsigned j = 0; j < kChains; ++j) {
      if (!enabled(enables, j)) continue;
      for (unsigned k = 0; k < length(j); ++k) scratch[j * stride + k] = next_cell(j, k);
    }
    for (unsigned j = 0; j < kChains; ++j) {
      if (!enabled(enables, j)) continue;
      for (unsigned k = 0; k < length(j); ++k) cells[j * stride + k] = scratch[j * stride + k];
    }
  }
};

unsigned every_group(unsigned core_mask) {
  unsigned enables = 0;
  for (unsigned k = 0; k < kCores; ++k) {
    if ((core_mask >> k) & 1) enables |= kAllGroups << (kGroups * k);
  }
  return enables;
}

struct Table {
  unsigned seeds_in_use = 1;
  std::vector<uint64_t> seed;
  std::vector<uint32_t> count;
  // skip mask of each seed, bit k leaves core k out; none when empty
  std::vector<unsigned> skip = {};

  unsigned cores(unsigned i) const { return kEveryCore & ~(i < skip.size() ? skip[i] : 0u); }
};

struct Settings {
  unsigned length = 8;
  unsigned dead = 2;
  unsigned gap = 1;
  unsigned core_length = 8;
  std::vector<uint8_t> mask = std::vector<uint8_t>(kChains, 0);
  bool stagger = false;
  std::vector<unsigned> slots = reset_slots();

  static std::vector<unsigned> reset_slots() {
    std::vector<unsigned> slots;
    for (unsigned k = 0; k < kCores; ++k) slots.push_back(k % kShiftDiv);
    return slots;
  }
};

// shifts, capture pulses and the chain_in stream of each core
struct Expect {
  std::vector<uint64_t> signature;
  std::array<uint64_t, kMaxCores> shifts{};
  std::array<uint64_t, kMaxCores> pulses{};
  std::array<uint64_t, kMaxCores> digest{};
  unsigned fail_cores = 0;
};

uint64_t digest_add(uint64_t digest, const std::vector<uint8_t>& in) {
  for (uint8_t bit : in) digest = (digest ^ bit) * 0x100000001b3ULL;
  return digest * 0x9e3779b97f4a7c15ULL + 1;
}

// the fold leaves out the masked chains and the chains of the cores left out of the seed
uint64_t misr_step(uint64_t misr, const Core& core, const std::vector<uint8_t>& mask, unsigned cores) {
  uint64_t fold = 0;
  for (unsigned j = 0; j < kChains; ++j)
    if (!mask[j] && ((cores >> chain_core(j)) & 1)) fold ^= uint64_t(core.out(j)) << (j % 64);
  return (misr << 1) ^ ((misr >> 63) ? kPolyLow : 0) ^ fold;
}

std::vector<uint8_t> core_bits(const std::vector<uint8_t>& in, unsigned k) {
  return std::vector<uint8_t>(in.begin() + core_first(k), in.begin() + core_end(k));
}

// Run order of the specification, from flushed chains. Only the cores of a seed shift and
// capture; stagger moves their edges in time only, so it does not enter here.
Expect reference(const Settings& settings, const Table& table) {
  Expect e;
  Core core(settings.core_length);
  std::vector<uint8_t> in(kChains);
  std::vector<uint8_t> zero(kChains, 0);
  auto shift = [&](const std::vector<uint8_t>& bits, unsigned cores) {
    for (unsigned j = 0; j < kChains; ++j) {
      if ((cores >> chain_core(j)) & 1) core.shift(j, bits[j]);
    }
    for (unsigned k = 0; k < kCores; ++k) {
      if (!((cores >> k) & 1)) continue;
      e.digest[k] = digest_add(e.digest[k], core_bits(bits, k));
      e.shifts[k]++;
    }
  };
  for (unsigned i = 0; i < table.seeds_in_use; ++i) {
    const unsigned cores = table.cores(i);
    uint64_t prpg = table.seed[i];
    uint64_t misr = 0;
    for (uint32_t p = 0; p < table.count[i]; ++p) {
      for (unsigned t = 0; t < settings.length; ++t) {
        for (unsigned j = 0; j < kChains; ++j) in[j] = phase_bit(prpg, j);
        misr = misr_step(misr, core, settings.mask, cores);
        shift(in, cores);
        prpg = ring_step(prpg);
      }
      // launch and capture pulse per group, groups in turn
      for (unsigned g = 0; g < kGroups; ++g) {
        core.capture(every_group(cores) & (0x11111111u << g));
        core.capture(every_group(cores) & (0x11111111u << g));
      }
      for (unsigned k = 0; k < kCores; ++k) {
        if ((cores >> k) & 1) e.pulses[k] += 2 * kGroups;
      }
    }
    for (unsigned t = 0; t < settings.length; ++t) {
      misr = misr_step(misr, core, settings.mask, cores);
      shift(zero, cores);
    }
    e.signature.push_back(misr);
  }
  return e;
}

template <std::size_t N>
void put_bit(VlWide<N>& word, unsigned bit, bool value) {
  if (value) word[bit / 32] |= (1u << (bit % 32));
  else word[bit / 32] &= ~(1u << (bit % 32));
}
inline void put_bit(QData& word, unsigned bit, bool value) {
  if (value) word |= (1ULL << bit);
  else word &= ~(1ULL << bit);
}
template <std::size_t N>
bool get_bit(const VlWide<N>& word, unsigned bit) {
  return (word[bit / 32] >> (bit % 32)) & 1;
}
inline bool get_bit(QData word, unsigned bit) { return (word >> bit) & 1; }

template <typename Port>
void put_field(Port& port, unsigned lsb, unsigned width, uint64_t value) {
  for (unsigned b = 0; b < width; ++b) put_bit(port, lsb + b, (value >> b) & 1);
}

struct Status {
  unsigned raw;
  bool config_error() const { return raw & 1; }
  unsigned first_fail() const { return (raw >> 1) & 0xF; }
  bool pass() const { return (raw >> 5) & 1; }
  bool done() const { return (raw >> 6) & 1; }
  bool running() const { return (raw >> 7) & 1; }
};

// run watchdog: every test ends within its cycle budget, so a hang fails
constexpr uint64_t kCycleBudget = 80'000'000;

class Bench {
 public:
  explicit Bench(VerilatedContext* context) : top_(new Vbfs_lbist_tb{context}), core_(kMaxLen) {}

  Vbfs_lbist_tb* top() { return top_.get(); }
  uint64_t cycle() const { return cycle_; }
  int errors() const { return errors_; }
  void error(const std::string& what) {
    if (errors_ < 20) std::printf("  error at cycle %llu: %s\n", (unsigned long long)cycle_, what.c_str());
    errors_++;
  }
  Status status() const { return Status{top_->status_o}; }
  int state() const { return top_->lbist_state_o; }

  void step() {
    auto* t = top_.get();
    if (cycle_ >= kCycleBudget) throw CycleBudgetExceeded("cycle budget of " + std::to_string(kCycleBudget) + " exceeded");
    for (unsigned j = 0; j < kChains; ++j) {
      uint8_t out = core_.out(j);
      if (x_chain_[j]) out = x_rng_() & 1;
      if (j == flip_chain_ && shift_cycles_ == flip_at_shift_) out ^= 1;
      put_bit(t->chain_out_i, j, out);
    }
    t->clk = 0;
    t->eval();

    // pins of this cycle act on the core at the edge
    const unsigned ce = t->core_clock_enable_o;
    const bool se = t->core_scan_enable_o;
    if (ce && !t->rst_n) error("core enables in reset");
    unsigned cores_on = 0;
    for (unsigned k = 0; k < kCores; ++k) {
      const unsigned groups = (ce >> (kGroups * k)) & kAllGroups;
      if (groups) cores_on |= 1u << k;
      if (se && groups && groups != kAllGroups) error("shift without every group of a core enabled");
      if (!se && (groups & (groups - 1))) error("two capture groups of a core in one cycle");
    }
    if (ce && se) {
      for (unsigned j = 0; j < kChains; ++j) in_[j] = get_bit(t->chain_in_o, j);
      for (unsigned j = 0; j < kChains; ++j) {
        if ((cores_on >> chain_core(j)) & 1) core_.shift(j, in_[j]);
      }
      for (unsigned k = 0; k < kCores; ++k) {
        if (!((cores_on >> k) & 1)) continue;
        digest_[k] = digest_add(digest_[k], core_bits(in_, k));
        shifts_[k]++;
      }
      shift_cycles_++;
      last_shift_cycle_ = cycle_;
    } else if (ce) {
      if (stagger_ && (cores_on & (cores_on - 1))) error("two cores capture in one cycle under stagger");
      core_.capture(ce);
      for (unsigned k = 0; k < kCores; ++k) pulses_[k] += (cores_on >> k) & 1;
      pulse_cycles_++;
    }
    if (ce && stopped_) error("core enable after the stop");

    t->clk = 1;
    t->eval();
    cycle_++;
  }

  void steps(uint64_t n) {
    for (uint64_t i = 0; i < n; ++i) step();
  }

  void reset() {
    auto* t = top_.get();
    // an edge on rst_n whatever its random start value
    t->rst_n = 1;
    t->clk = 0;
    t->eval();
    t->rst_n = 0;
    t->eval();
    t->mode_i = kModeLbist;
    t->run_i = 0;
    t->stop_i = 0;
    t->scan_enable_i = 1;
    t->hold_i = 0;
    t->table_refused_i = 0;
    t->budget_refused_i = 0;
    steps(3);
    t->rst_n = 1;
    steps(2);
  }

  void program(const Settings& settings, const Table& table, const std::vector<uint64_t>& signature) {
    auto* t = top_.get();
    t->chain_length_i = settings.length;
    t->dead_cycles_i = settings.dead;
    t->group_gap_i = settings.gap;
    t->seeds_i = table.seeds_in_use;
    for (unsigned i = 0; i < kSeeds; ++i) {
      put_field(t->seed_i, 64 * i, 64, i < table.seed.size() ? table.seed[i] : 0);
      put_field(t->count_i, 21 * i, 21, i < table.count.size() ? table.count[i] : 0);
      put_field(t->signature_i, 64 * i, 64, i < signature.size() ? signature[i] : 0);
    }
    for (unsigned j = 0; j < kChains; ++j) put_bit(t->mask_i, j, settings.mask[j]);
    t->stagger_i = settings.stagger;
    uint32_t slots = 0;
    for (unsigned k = 0; k < kCores; ++k) slots |= uint32_t(settings.slots[k] & 7) << (3 * k);
    t->slots_i = slots;
    stagger_ = settings.stagger;
    for (unsigned i = 0; i < kSeeds; ++i) {
      put_field(t->skip_i, kMaxCores * i, kMaxCores, i < table.skip.size() ? table.skip[i] : 0);
    }
  }

  // chains flushed as the transition would before the session opens
  void flush_core(unsigned core_length) {
    core_ = Core(core_length);
    shifts_ = {};
    pulses_ = {};
    digest_ = {};
    shift_cycles_ = 0;
    pulse_cycles_ = 0;
    stopped_ = false;
  }

  bool wait_done(uint64_t timeout) {
    for (uint64_t i = 0; i < timeout; ++i) {
      if (top_->done_o) return true;
      step();
    }
    error("run not done");
    return false;
  }

  bool wait_state(int s, uint64_t timeout) {
    for (uint64_t i = 0; i < timeout; ++i) {
      if (state() == s) return true;
      step();
    }
    error(std::string("state not reached: ") + state_name(s));
    return false;
  }

  void stop() {
    auto* t = top_.get();
    t->run_i = 0;
    t->stop_i = 1;
    step();
    t->stop_i = 0;
    stopped_ = true;
  }

  Core core_;
  std::vector<uint8_t> in_ = std::vector<uint8_t>(kChains);
  std::vector<uint8_t> x_chain_ = std::vector<uint8_t>(kChains, 0);
  std::mt19937_64 x_rng_{seed_x_values};
  unsigned flip_chain_ = ~0u;
  uint64_t flip_at_shift_ = 0;
  std::array<uint64_t, kMaxCores> shifts_{};
  std::array<uint64_t, kMaxCores> pulses_{};
  std::array<uint64_t, kMaxCores> digest_{};
  uint64_t shift_cycles_ = 0;
  uint64_t pulse_cycles_ = 0;
  bool stagger_ = false;
  uint64_t last_shift_cycle_ = 0;
  bool stopped_ = false;

 private:
  std::unique_ptr<Vbfs_lbist_tb> top_;
  uint64_t cycle_ = 0;
  int errors_ = 0;
};

// cycles of one pattern at most, with margin for the pause between seeds
uint64_t run_budget(const Settings& s, const Table& table) {
  uint64_t patterns = 0;
  for (unsigned i = 0; i < table.seeds_in_use; ++i) patterns += table.count[i] + 1;
  const uint64_t pattern =
      uint64_t(s.length + 2) * kShiftDiv + 2 * s.dead + kCores * (kGroups * (2 + s.gap) + s.gap) + 16;
  return patterns * pattern + 64 * table.seeds_in_use + 1000;
}

// one run from flushed chains; signatures from the reference, with some corrupted
bool run_and_check(Bench& b, const Settings& s, const Table& table, const std::vector<unsigned>& corrupt,
                   int expect_first_fail, const std::string& what, uint64_t flip = 0) {
  const Expect e = reference(s, table);
  std::vector<uint64_t> signature = e.signature;
  for (unsigned i : corrupt) signature[i] ^= flip ? flip : 1ULL << ((23 * i + 5) % 64);
  b.program(s, table, signature);
  b.flush_core(s.core_length);
  auto* t = b.top();
  t->run_i = 1;
  b.step();
  b.step();
  bool ok = expect(b, b.status().running() && !b.status().done(), what + ": running at the start");
  ok &= b.wait_done(run_budget(s, table));
  t->run_i = 0;
  b.steps(4);
  const Status st = b.status();
  ok &= expect(b, !st.running() && st.done(), what + ": done");
  ok &= expect(b, st.pass() == (expect_first_fail < 0), what + ": pass flag");
  ok &= expect(b, int(st.first_fail()) == std::max(expect_first_fail, 0),
               what + ": first failing seed " + std::to_string(st.first_fail()));
  for (unsigned k = 0; k < kCores; ++k) {
    const std::string core = what + ": core " + std::to_string(k);
    ok &= expect(b, b.shifts_[k] == e.shifts[k],
                 core + " shifts " + std::to_string(b.shifts_[k]) + " expected " + std::to_string(e.shifts[k]));
    ok &= expect(b, b.pulses_[k] == e.pulses[k],
                 core + " capture pulses " + std::to_string(b.pulses_[k]) + " expected " + std::to_string(e.pulses[k]));
    ok &= expect(b, b.digest_[k] == e.digest[k], core + " chain_in stream");
  }
  // a seed fails when its signature is corrupted, or from the flip the caller placed in it
  unsigned fail_cores = expect_first_fail >= 0 ? table.cores(unsigned(expect_first_fail)) : 0;
  for (unsigned i : corrupt) fail_cores |= table.cores(i);
  ok &= expect(b, t->fail_cores_o == fail_cores,
               what + ": failing cores " + std::to_string(t->fail_cores_o) + " expected " + std::to_string(fail_cores));
  ok &= expect(b, !t->budget_error_o, what + ": no budget error");
  ok &= expect(b, t->idle_o && b.state() == kStIdle, what + ": idle after the run");
  return ok;
}

Table random_table(std::mt19937_64& rng, unsigned seeds, unsigned max_count) {
  Table table;
  table.seeds_in_use = seeds;
  for (unsigned i = 0; i < seeds; ++i) {
    uint64_t seed = rng();
    if (seed == 0) seed = 1;
    table.seed.push_back(seed);
    table.count.push_back(rng() % (max_count + 1));
  }
  return table;
}

Settings default_settings() {
  Settings s;
  s.length = std::min(12u, kMaxLen);
  s.core_length = s.length;
  return s;
}

// abort placed in one controller state, then a clean run from flushed chains
bool abort_in(Bench& b, int at_state, bool at_launch) {
  b.reset();
  std::mt19937_64 rng(seed_table_values + at_state);
  Settings s = default_settings();
  Table table = random_table(rng, 3, 3);
  table.count[0] = 2;
  const Expect e = reference(s, table);
  b.program(s, table, e.signature);
  b.flush_core(s.core_length);
  b.top()->run_i = 1;
  bool ok = true;
  if (at_launch) {
    // stop in the cycle of a launch pulse at the pins, so its capture pulse never comes
    ok &= b.wait_state(kStRun, 1000);
    for (int i = 0; i < 20000; ++i) {
      if (b.top()->core_clock_enable_o && !b.top()->core_scan_enable_o) break;
      b.step();
    }
    ok &= expect(b, b.top()->core_clock_enable_o && !b.top()->core_scan_enable_o, "launch pulse seen");
    const uint64_t pulses = b.pulse_cycles_;
    b.stop();
    ok &= expect(b, b.pulse_cycles_ == pulses + 1, "launch taken, capture cut");
  } else {
    ok &= b.wait_state(at_state, 20000);
    if (at_state == kStRun || at_state == kStUnload) b.steps(3 * kShiftDiv);
    b.stop();
  }
  b.steps(200);
  const Status st = b.status();
  ok &= expect(b, !st.running(), "not running after the abort");
  ok &= expect(b, st.done() == (at_state == kStDone), "done only for a finished run");
  ok &= expect(b, b.state() == kStIdle && b.top()->idle_o, "idle after the abort");

  // the next run starts from its first seed
  b.top()->run_i = 0;
  b.steps(4);
  ok &= run_and_check(b, s, table, {}, -1, "run after the abort");
  return ok;
}

}  // namespace

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  context->fatalOnError(false);
  Suite<Bench> suite{context.get()};
  std::printf("LBIST engine: %u chains, MAX_CHAIN_LEN %u, SHIFT_DIV %u\n", kChains, kMaxLen, kShiftDiv);

  suite.run("one seed, one pattern", [](Bench& b) {
    b.reset();
    Settings s = default_settings();
    Table table{1, {0x0123'4567'89ab'cdefULL}, {1}};
    return run_and_check(b, s, table, {}, -1, "one pattern");
  });

  suite.run("counts of zero and one", [](Bench& b) {
    b.reset();
    Settings s = default_settings();
    Table table{4, {0x8000'0000'0000'0000ULL, 1, 0xdead'beef'0000'0001ULL, 0x5555'5555'5555'5555ULL}, {0, 1, 0, 1}};
    bool ok = run_and_check(b, s, table, {}, -1, "zero and one");
    ok &= run_and_check(b, s, table, {2}, 2, "failing count-zero seed");
    return ok;
  });

  suite.run("sixteen seeds pass", [](Bench& b) {
    b.reset();
    std::mt19937_64 rng(seed_table_values);
    Settings s = default_settings();
    return run_and_check(b, s, random_table(rng, 16, 4), {}, -1, "sixteen seeds");
  });

  suite.run("first failing seed, every seed runs", [](Bench& b) {
    b.reset();
    std::mt19937_64 rng(seed_table_values + 1);
    Settings s = default_settings();
    Table table = random_table(rng, 16, 3);
    bool ok = run_and_check(b, s, table, {5, 9}, 5, "seeds 5 and 9");
    ok &= run_and_check(b, s, table, {15}, 15, "last seed");
    ok &= run_and_check(b, s, table, {0, 1, 2}, 0, "first seed");
    ok &= run_and_check(b, s, table, {}, -1, "results replaced by the next run");
    return ok;
  });

  suite.run("every signature bit is compared", [](Bench& b) {
    b.reset();
    Settings s = default_settings();
    s.length = 2;
    s.core_length = 2;
    Table table{2, {0x0f0f'0000'1234'5678ULL, 0x8000'0000'0000'0001ULL}, {1, 1}};
    bool ok = true;
    for (unsigned bit = 0; bit < 64; ++bit)
      ok &= run_and_check(b, s, table, {1}, 1, "signature bit " + std::to_string(bit), 1ULL << bit);
    return ok;
  });

  suite.run("seeds in use and chain length", [](Bench& b) {
    b.reset();
    std::mt19937_64 rng(seed_table_values + 2);
    bool ok = true;
    for (unsigned length : {1u, 2u, 7u, kMaxLen}) {
      Settings s = default_settings();
      s.length = length;
      s.core_length = length;
      s.dead = length % 3;
      s.gap = length % 2;
      Table table = random_table(rng, 1 + length % 5, 2);
      table.count[0] = 1;
      ok &= run_and_check(b, s, table, {}, -1, "L " + std::to_string(length));
    }
    // chains shorter than L leave zeros in the unload
    Settings s = default_settings();
    s.core_length = s.length / 2;
    ok &= run_and_check(b, s, random_table(rng, 3, 3), {}, -1, "short chains");
    return ok;
  });

  suite.run("chain length zero runs captures only", [](Bench& b) {
    b.reset();
    Settings s = default_settings();
    s.length = 0;
    s.core_length = 4;
    Table table{2, {3, 5}, {3, 0}};
    return run_and_check(b, s, table, {}, -1, "L 0");
  });

  suite.run("static mask removes unknown chains", [](Bench& b) {
    b.reset();
    std::mt19937_64 rng(seed_table_values + 3);
    Settings s = default_settings();
    for (unsigned j : {1u, 5u, kChains - 1}) {
      s.mask[j] = 1;
      b.x_chain_[j] = 1;
    }
    Table table = random_table(rng, 4, 3);
    return run_and_check(b, s, table, {}, -1, "masked unknown chains");
  });

  suite.run("one flipped chain output fails its seed", [](Bench& b) {
    b.reset();
    std::mt19937_64 rng(seed_stuck_flip);
    Settings s = default_settings();
    Table table = random_table(rng, 4, 2);
    table.count = {1, 2, 1, 2};
    // a flip during seed 2's patterns, unmasked, then the same flip masked
    const uint64_t seed2_start = uint64_t(s.length) * (1 + 1 + 2 + 1);
    b.flip_chain_ = 3;
    b.flip_at_shift_ = seed2_start + 2;
    bool ok = run_and_check(b, s, table, {}, 2, "flip unmasked");
    s.mask[3] = 1;
    ok &= run_and_check(b, s, table, {}, -1, "flip masked");
    return ok;
  });

  suite.run("abort in every controller state", [](Bench& b) {
    bool ok = true;
    for (int st : {kStSelect, kStLoad, kStRun, kStUnload, kStCompare, kStCheck, kStDone}) {
      const bool one = abort_in(b, st, false);
      if (!one) std::printf("  abort in %s failed\n", state_name(st));
      ok &= one;
    }
    return ok;
  });

  suite.run("abort between launch and capture", [](Bench& b) { return abort_in(b, kStRun, true); });

  suite.run("run ends at the pattern boundary when run falls", [](Bench& b) {
    b.reset();
    Settings s = default_settings();
    Table table{2, {77, 99}, {50, 50}};
    const Expect e = reference(s, table);
    b.program(s, table, e.signature);
    b.flush_core(s.core_length);
    auto* t = b.top();
    t->run_i = 1;
    bool ok = b.wait_state(kStRun, 100);
    b.steps(uint64_t(3 * s.length + s.length / 2) * kShiftDiv);
    const uint64_t pulses = b.pulse_cycles_;
    t->run_i = 0;
    for (int i = 0; i < 4000 && !t->idle_o; ++i) b.step();
    b.steps(200);
    ok &= expect(b, t->idle_o && b.pulse_cycles_ == pulses + 2 * kGroups, "pattern finished with its capture");
    ok &= expect(b, b.shift_cycles_ % s.length == 0, "whole pattern shifted");
    const Status st = b.status();
    ok &= expect(b, !st.running() && !st.done(), "run ended without done");
    return ok;
  });

  suite.run("seed table refusal flag", [](Bench& b) {
    b.reset();
    auto* t = b.top();
    t->table_refused_i = 1;
    b.step();
    t->table_refused_i = 0;
    b.step();
    bool ok = expect(b, b.status().config_error() && !b.status().running(), "config error set");
    Settings s = default_settings();
    Table table{1, {42}, {1}};
    ok &= run_and_check(b, s, table, {}, -1, "run after a refusal");
    ok &= expect(b, !b.status().config_error(), "config error cleared by the next run");
    return ok;
  });

  suite.run("signatures equal with stagger on and off", [](Bench& b) {
    b.reset();
    std::mt19937_64 rng(seed_table_values + 5);
    Settings s = default_settings();
    Table table = random_table(rng, 4, 3);
    bool ok = run_and_check(b, s, table, {}, -1, "stagger off");
    s.stagger = true;
    ok &= run_and_check(b, s, table, {}, -1, "stagger at the reset slots");
    // slots at or above SHIFT_DIV take the last edge, and cores share edges
    for (unsigned k = 0; k < kCores; ++k) s.slots[k] = k % 2 ? 7 : (k / 2) % kShiftDiv;
    s.dead = 0;
    s.gap = 0;
    ok &= run_and_check(b, s, table, {2}, 2, "shared and clamped slots, no dead cycles or gap");
    return ok;
  });

  suite.run("skip masks leave cores and their chains out", [](Bench& b) {
    b.reset();
    std::mt19937_64 rng(seed_skip_masks);
    Settings s = default_settings();
    Table table = random_table(rng, 6, 3);
    // core 1 runs in no seed, and its chains give unknown values
    const unsigned absent = kCores > 1 ? 1 : 0;
    for (unsigned i = 0; i < table.seeds_in_use; ++i) {
      unsigned skip = unsigned(rng()) & kEveryCore;
      if (kCores > 1) skip |= 1u << absent;
      if ((skip & kEveryCore) == kEveryCore) skip &= ~1u;
      table.skip.push_back(skip);
    }
    if (kCores > 1) {
      for (unsigned j = core_first(absent); j < core_end(absent); ++j) b.x_chain_[j] = 1;
    }
    bool ok = run_and_check(b, s, table, {}, -1, "skip masks");
    s.stagger = true;
    ok &= run_and_check(b, s, table, {}, -1, "skip masks with stagger");
    return ok;
  });

  suite.run("failing cores collect the cores of the failing seeds", [](Bench& b) {
    b.reset();
    std::mt19937_64 rng(seed_skip_masks + 1);
    Settings s = default_settings();
    Table table = random_table(rng, kCores + 1, 2);
    // one core per seed, then every core
    for (unsigned i = 0; i < kCores; ++i) table.skip.push_back(kEveryCore & ~(1u << i));
    table.skip.push_back(0);
    bool ok = run_and_check(b, s, table, {1 % kCores}, int(1 % kCores), "one failing seed of one core");
    ok &= run_and_check(b, s, table, {0, kCores - 1}, 0, "two failing seeds");
    s.stagger = true;
    ok &= run_and_check(b, s, table, {kCores}, int(kCores), "failing seed of every core, stagger");
    ok &= run_and_check(b, s, table, {}, -1, "failing cores cleared by the next run");
    return ok;
  });

  suite.run("a stuck output fails only its seed and core", [](Bench& b) {
    b.reset();
    std::mt19937_64 rng(seed_stuck_flip + 1);
    Settings s = default_settings();
    s.stagger = true;
    Table table = random_table(rng, kCores, 1);
    for (unsigned i = 0; i < kCores; ++i) {
      table.count[i] = 1;
      table.skip.push_back(kEveryCore & ~(1u << (kCores - 1 - i)));
    }
    // every seed runs one pattern and its unload, so seed i shifts from cycle 2L i on
    const unsigned seed = kCores > 1 ? 1 : 0;
    const unsigned core = kCores - 1 - seed;
    b.flip_chain_ = core_first(core);
    b.flip_at_shift_ = uint64_t(s.length) * 2 * seed + 1;
    b.step();
    const Expect e = reference(s, table);
    b.program(s, table, e.signature);
    b.flush_core(s.core_length);
    b.top()->run_i = 1;
    bool ok = b.wait_done(run_budget(s, table));
    b.top()->run_i = 0;
    b.steps(4);
    ok &= expect(b, b.status().first_fail() == seed && !b.status().pass(), "first failing seed");
    ok &= expect(b, b.top()->fail_cores_o == (1u << core), "failing core " + std::to_string(b.top()->fail_cores_o));
    return ok;
  });

  suite.run("budget refusal flags", [](Bench& b) {
    b.reset();
    auto* t = b.top();
    t->table_refused_i = 1;
    t->budget_refused_i = 1;
    b.step();
    t->table_refused_i = 0;
    t->budget_refused_i = 0;
    b.step();
    bool ok = expect(b, b.status().config_error() && t->budget_error_o && !b.status().running(),
                     "configuration and budget error set");
    t->table_refused_i = 1;
    b.step();
    t->table_refused_i = 0;
    b.step();
    ok &= expect(b, b.status().config_error() && t->budget_error_o, "a table refusal keeps the budget error");
    Settings s = default_settings();
    Table table{1, {42}, {1}};
    ok &= run_and_check(b, s, table, {}, -1, "run after a budget refusal");
    ok &= expect(b, !b.status().config_error() && !t->budget_error_o, "both errors cleared by the next run");
    return ok;
  });

  // the 2^20-pattern total runs at the smallest point only, to bound the suite time
  if (kChains <= 64) suite.run("large total at a small size", [](Bench& b) {
    b.reset();
    std::mt19937_64 rng(seed_table_values + 4);
    Settings s;
    s.length = 2;
    s.core_length = 2;
    s.dead = 0;
    s.gap = 0;
    Table table = random_table(rng, 16, 0);
    for (auto& c : table.count) c = kPatternTotalLimit / 16;
    return run_and_check(b, s, table, {7}, 7, "2^20 patterns");
  });

  std::printf("%d passed, %d failed\n", suite.passed, suite.failed);
  return suite.failed ? 1 : 0;
}
