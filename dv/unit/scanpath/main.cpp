#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <cstring>
#include <functional>
#include <map>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "../../model/scan_model.h"
#include "Vbfs_scanpath_tb.h"
#include "verilated.h"

using bfs::Bits;

namespace {

constexpr unsigned kGroups = 4;
constexpr unsigned kAllGroups = (1u << kGroups) - 1;
constexpr unsigned kSlotWidth = 3;

constexpr unsigned kPhaseMask = 1;
constexpr unsigned kPhaseFill = 2;
constexpr unsigned kPhaseShift = 3;
constexpr unsigned kPhaseCapture = 4;

constexpr unsigned kModeMission = 0;
constexpr unsigned kModeLocked = 1;
constexpr unsigned kModeLbist = 2;
constexpr unsigned kModeCompressed = 3;
constexpr unsigned kModeFull = 4;

// cycles from the rise of run to the first strobe, and the capture pulse to
// next-unload distance a full-scan pattern keeps
constexpr unsigned kRunToStrobe = 4;
constexpr unsigned kCaptureSettle = 3;

// the flush check vector must be final this many cycles after the last shift
constexpr unsigned kCheckLatency = 4;

constexpr uint64_t seed_core_content = 0x5ca9'c0de'0001ull;
constexpr uint64_t seed_tick_stream = 0x5ca9'7e57'0002ull;
constexpr uint64_t seed_stall_pattern = 0x5ca9'57a1'0003ull;
constexpr uint64_t seed_closed_noise = 0x5ca9'c105'0004ull;
constexpr uint64_t seed_chain_lengths = 0x5ca9'1e67'0005ull;
constexpr uint64_t seed_lbist_source = 0x5ca9'1b57'0006ull;
constexpr uint64_t seed_core_weights = 0x5ca9'3e16'0007ull;

template <std::size_t W>
bool get_bit(const VlWide<W> &value, unsigned index) {
  return (value[index / 32] >> (index % 32)) & 1;
}

template <std::size_t W>
void set_bit(VlWide<W> &value, unsigned index, bool bit) {
  uint32_t mask = 1u << (index % 32);
  if (bit) {
    value[index / 32] |= mask;
  } else {
    value[index / 32] &= ~mask;
  }
}

// capture function of the core stand-in, the same for the bench and the reference
void capture_chain(Bits &cells, unsigned chain) {
  Bits old = cells;
  size_t length = cells.size();
  for (size_t i = 0; i < length; ++i) {
    uint8_t salt = ((chain * 37 + i * 11) >> 1) & 1;
    cells[i] = old[(i + 1) % length] ^ (old[i] & old[(i + length - 1) % length]) ^ salt;
  }
}

void shift_chain(Bits &cells, uint8_t in) {
  if (cells.empty()) return;
  std::memmove(cells.data() + 1, cells.data(), cells.size() - 1);
  cells[0] = in & 1;
}

struct Core {
  std::vector<Bits> chains;
  std::vector<int> stuck_cell;
  std::vector<uint8_t> stuck_value;

  void resize(const std::vector<unsigned> &lengths) {
    chains.assign(lengths.size(), Bits());
    for (size_t j = 0; j < lengths.size(); ++j) chains[j].assign(lengths[j], 0);
    stuck_cell.assign(lengths.size(), -1);
    stuck_value.assign(lengths.size(), 0);
  }
  void apply_stuck() {
    for (size_t j = 0; j < chains.size(); ++j) {
      if (stuck_cell[j] >= 0) chains[j][stuck_cell[j]] = stuck_value[j];
    }
  }
  Bits outputs() const {
    Bits out(chains.size());
    for (size_t j = 0; j < chains.size(); ++j) out[j] = chains[j].back();
    return out;
  }
  void shift_all(const Bits &in) {
    for (size_t j = 0; j < chains.size(); ++j) shift_chain(chains[j], in[j]);
    apply_stuck();
  }
  // shift and capture only the chains whose core is in the mask
  void shift_cores(const Bits &in, const std::vector<unsigned> &owner, unsigned cores) {
    for (size_t j = 0; j < chains.size(); ++j) {
      if ((cores >> owner[j]) & 1) shift_chain(chains[j], in[j]);
    }
    apply_stuck();
  }
  void capture_cores(const std::vector<unsigned> &owner, unsigned cores) {
    for (size_t j = 0; j < chains.size(); ++j) {
      if (!((cores >> owner[j]) & 1)) continue;
      capture_chain(chains[j], unsigned(j));
      capture_chain(chains[j], unsigned(j));
    }
    apply_stuck();
  }
  void capture_all() {
    for (unsigned group = 0; group < kGroups; ++group) {
      for (int pulse = 0; pulse < 2; ++pulse) {
        for (size_t j = group; j < chains.size(); j += kGroups) capture_chain(chains[j], j);
      }
    }
    apply_stuck();
  }
};

struct Settings {
  unsigned length;
  unsigned fill;
  unsigned dead;
  unsigned gap;
};

// per-core settings of an LBIST run and of a flush
struct Stagger {
  bool on = false;
  std::vector<unsigned> slots;
};

struct Sample {
  bool strobe = false;
  Bits scan_out;
  bool scan_enable = false;
  unsigned clock_enable = 0;
  bool boundary = false;
  bool idle = false;
  unsigned phase = 0;
  bool lbist_start = false;
  bool lbist_shift = false;
  bool lbist_unload = false;
  bool lbist_seed_end = false;
};

struct Expect {
  bool strobe;
  bool scan_enable;
  unsigned clock_enable;
  bool boundary;
  unsigned phase;
};

class Results {
 public:
  void check(bool ok, const std::string &what) {
    if (!ok) {
      ++errors_;
      if (errors_ <= 12) std::printf("  mismatch: %s\n", what.c_str());
    }
  }
  void begin(const std::string &name) {
    name_ = name;
    errors_ = 0;
  }
  void end() {
    if (errors_ == 0) {
      ++passed_;
      std::printf("PASS %s\n", name_.c_str());
    } else {
      ++failed_;
      std::printf("FAIL %s (%u mismatches)\n", name_.c_str(), errors_);
    }
  }
  unsigned passed() const { return passed_; }
  unsigned failed() const { return failed_; }

 private:
  std::string name_;
  unsigned errors_ = 0;
  unsigned passed_ = 0;
  unsigned failed_ = 0;
};

class Bench {
 public:
  explicit Bench(VerilatedContext *context) : top_(new Vbfs_scanpath_tb{context}) {
    top_->clk = 0;
    top_->rst_n = 0;
    top_->eval();
    chains = top_->num_chains_o;
    channels = top_->num_channels_o;
    max_length = top_->max_chain_len_o;
    shift_div = top_->shift_div_o;
    verify = top_->flush_verify_o;
    cores = top_->num_cores_o;
    ratio = chains / channels;
    all_enables = unsigned((uint64_t{1} << (kGroups * cores)) - 1);
    owner.assign(chains, 0);
    for (unsigned j = 0; j < chains; ++j) {
      for (unsigned k = 1; k < cores; ++k) {
        if (k * chains / cores <= j) owner[j] = k;
      }
    }
    idle_controls();
  }
  ~Bench() { top_->final(); }

  Vbfs_scanpath_tb &top() { return *top_; }

  unsigned chains;
  unsigned channels;
  unsigned max_length;
  unsigned shift_div;
  unsigned verify;
  unsigned ratio;
  unsigned cores;
  unsigned all_enables;
  // the core of each chain: core k owns chains k x chains / cores upward
  std::vector<unsigned> owner;

  // the same four group bits on every core of a mask
  unsigned every_core(unsigned groups, unsigned core_mask) const {
    unsigned enables = 0;
    for (unsigned k = 0; k < cores; ++k) {
      if ((core_mask >> k) & 1) enables |= (groups & kAllGroups) << (kGroups * k);
    }
    return enables;
  }
  unsigned every_core(unsigned groups) const { return every_core(groups, (1u << cores) - 1); }
  unsigned core_bits(unsigned enables, unsigned core) const { return (enables >> (kGroups * core)) & kAllGroups; }

  Core core;
  std::vector<Bits> stream;
  size_t strobes = 0;
  std::vector<Bits> unloads;
  std::vector<unsigned> unload_phases;
  std::vector<uint64_t> strobe_cycles;
  std::vector<Sample> trace;
  uint64_t cycle = 0;
  Sample now;

  void idle_controls() {
    top_->mode_i = kModeMission;
    top_->open_i = 0;
    top_->run_i = 0;
    top_->stop_i = 0;
    top_->scan_enable_i = 0;
    top_->flush_shift_i = 0;
    top_->flush_check_i = 0;
    top_->flush_clear_i = 0;
    top_->hold_i = 0;
    top_->tick_allow_i = 1;
    top_->key_valid_i = 1;
    top_->control_ready_i = 1;
    top_->flush_stagger_i = 0;
    top_->lbist_go_i = 0;
    top_->lbist_unload_i = 0;
    top_->lbist_cores_i = 0;
  }

  // the edge slots of the active configuration and of the running flush
  void slots(const Stagger &active, const Stagger &flush) {
    top_->stagger_i = active.on;
    top_->slots_i = pack_slots(active.slots);
    top_->flush_slots_i = pack_slots(flush.slots);
  }
  static uint32_t pack_slots(const std::vector<unsigned> &slots) {
    uint32_t packed = 0;
    for (size_t k = 0; k < slots.size(); ++k) packed |= uint32_t(slots[k] & 7) << (kSlotWidth * k);
    return packed;
  }

  void settings(const Settings &s) {
    top_->chain_length_i = s.length;
    top_->fill_i = s.fill;
    top_->dead_cycles_i = s.dead;
    top_->group_gap_i = s.gap;
  }

  void reset(unsigned cycles) {
    top_->rst_n = 0;
    for (unsigned i = 0; i < cycles; ++i) step();
    top_->rst_n = 1;
  }

  void clear_records() {
    strobes = 0;
    unloads.clear();
    unload_phases.clear();
    strobe_cycles.clear();
    trace.clear();
    cycle = 0;
  }

  // settles the inputs of this cycle and reads the outputs
  void sample() {
    for (unsigned j = 0; j < chains; ++j) set_bit(top_->chain_out_i, j, core.chains[j].back());
    unsigned in = 0;
    if (strobes < stream.size()) {
      for (unsigned c = 0; c < channels; ++c) in |= unsigned(stream[strobes][c] & 1) << c;
    }
    top_->scan_in_i = in;
    top_->clk = 0;
    top_->eval();

    now.strobe = top_->scan_strobe_o;
    now.scan_out.assign(channels, 0);
    for (unsigned c = 0; c < channels; ++c) now.scan_out[c] = (top_->scan_out_o >> c) & 1;
    now.scan_enable = top_->core_scan_enable_o;
    now.clock_enable = top_->core_clock_enable_o;
    now.boundary = top_->at_boundary_o;
    now.idle = top_->idle_o;
    now.phase = top_->phase_o;
    now.lbist_start = top_->lbist_start_o;
    now.lbist_shift = top_->lbist_shift_o;
    now.lbist_unload = top_->lbist_unload_o;
    now.lbist_seed_end = top_->lbist_seed_end_o;
    trace.push_back(now);
    if (now.strobe) {
      unloads.push_back(now.scan_out);
      unload_phases.push_back(now.phase);
      strobe_cycles.push_back(cycle);
      ++strobes;
    }
  }

  // rising edge of the block and of the core stand-in
  void edge() {
    Bits chain_in(chains);
    for (unsigned j = 0; j < chains; ++j) chain_in[j] = get_bit(top_->chain_in_o, j);
    bool scan_enable = top_->core_scan_enable_o;
    unsigned clock_enable = top_->core_clock_enable_o;

    top_->clk = 0;
    top_->eval();
    top_->clk = 1;
    top_->eval();

    for (unsigned j = 0; j < chains; ++j) {
      if (!((clock_enable >> (kGroups * owner[j] + j % kGroups)) & 1)) continue;
      if (scan_enable) {
        shift_chain(core.chains[j], chain_in[j]);
      } else {
        capture_chain(core.chains[j], j);
      }
    }
    core.apply_stuck();
    ++cycle;
  }

  void step() {
    sample();
    edge();
  }

  bool outputs_zero() {
    bool zero = top_->scan_out_o == 0 && !top_->scan_strobe_o && !top_->core_scan_enable_o &&
                top_->core_clock_enable_o == 0;
    for (unsigned j = 0; j < chains; ++j) {
      zero = zero && !get_bit(top_->chain_in_o, j) && !get_bit(top_->check_vector_o, j);
    }
    return zero;
  }

  Bits check_vector() {
    Bits vector(chains);
    for (unsigned j = 0; j < chains; ++j) vector[j] = get_bit(top_->check_vector_o, j);
    return vector;
  }

 private:
  std::unique_ptr<Vbfs_scanpath_tb> top_;
};

std::vector<unsigned> chain_lengths(unsigned chains, unsigned longest, unsigned spread,
                                    uint64_t seed) {
  std::mt19937_64 random(seed);
  std::vector<unsigned> lengths(chains);
  for (auto &length : lengths) {
    unsigned cut = spread ? unsigned(random() % (spread + 1)) : 0;
    length = std::max(1u, longest - std::min(cut, longest - 1));
  }
  lengths[0] = longest;
  return lengths;
}

void randomize_core(Core &core, uint64_t seed) {
  std::mt19937_64 random(seed);
  for (auto &chain : core.chains) {
    for (auto &cell : chain) cell = random() & 1;
  }
  core.apply_stuck();
}

std::vector<Bits> random_stream(size_t ticks, unsigned channels, uint64_t seed) {
  std::mt19937_64 random(seed);
  std::vector<Bits> stream(ticks, Bits(channels));
  for (auto &tick : stream) {
    for (auto &bit : tick) bit = random() & 1;
  }
  return stream;
}

unsigned capture_length(const Settings &s) {
  return 2 * s.dead + 2 * kGroups + s.gap * (kGroups - 1);
}

// tick phases of one pattern
std::vector<unsigned> pattern_phases(unsigned mode, unsigned ratio, const Settings &s) {
  std::vector<unsigned> phases;
  if (mode == kModeCompressed) {
    phases.insert(phases.end(), ratio, kPhaseMask);
    phases.insert(phases.end(), s.fill, kPhaseFill);
    phases.insert(phases.end(), s.length, kPhaseShift);
  } else {
    phases.insert(phases.end(), size_t(ratio) * s.length, kPhaseShift);
  }
  return phases;
}

// pin activity of back-to-back patterns without stalls, from the first strobe
std::vector<Expect> timing_model(const Bench &bench, unsigned mode, unsigned ratio, const Settings &s,
                                 unsigned shift_div, unsigned patterns) {
  std::vector<Expect> out;
  std::vector<unsigned> phases = pattern_phases(mode, ratio, s);
  uint64_t last_capture_pulse = 0;
  for (unsigned p = 0; p < patterns; ++p) {
    if (p > 0 && mode != kModeCompressed) {
      while (out.size() < last_capture_pulse + kCaptureSettle) {
        out.push_back({false, true, 0, false, phases[0]});
      }
    }
    for (size_t t = 0; t < phases.size(); ++t) {
      bool shift = phases[t] == kPhaseShift;
      out.push_back({true, true, shift ? bench.all_enables : 0, false, phases[t]});
      if (t + 1 < phases.size()) {
        for (unsigned i = 1; i < shift_div; ++i) out.push_back({false, true, 0, false, phases[t + 1]});
      }
    }
    unsigned length = capture_length(s);
    for (unsigned c = 0; c < length; ++c) {
      unsigned enables = 0;
      for (unsigned g = 0; g < kGroups; ++g) {
        unsigned launch = s.dead + g * (2 + s.gap);
        if (c == launch || c == launch + 1) enables |= 1u << g;
      }
      if (enables) last_capture_pulse = out.size();
      out.push_back({false, false, bench.every_core(enables), c + 1 == length, kPhaseCapture});
    }
  }
  return out;
}

unsigned core_edge(unsigned slot, unsigned shift_div) { return std::min(slot, shift_div - 1); }

// The pins of an LBIST run from the pin cycle of its first tick: patterns with their capture
// phases, then the unload. With stagger core k shifts e(k) cycles after each tick's first edge,
// the last tick of a pattern keeps all its edges, and the cores of the seed capture one after
// the other.
std::vector<Expect> lbist_timing_model(const Bench &bench, const Settings &s, unsigned core_mask,
                                       const Stagger &stagger, unsigned patterns, std::vector<uint64_t> &ticks) {
  const unsigned shift_div = bench.shift_div;
  std::vector<Expect> out;
  uint64_t last_capture_pulse = 0;
  auto idle = [&]() { out.push_back({false, true, 0, false, kPhaseShift}); };
  for (unsigned p = 0; p <= patterns; ++p) {
    if (p > 0) {
      while (out.size() < last_capture_pulse + kCaptureSettle) idle();
    }
    for (unsigned t = 0; t < s.length; ++t) {
      ticks.push_back(out.size());
      if (stagger.on) {
        for (unsigned o = 0; o < shift_div; ++o) {
          unsigned enables = 0;
          for (unsigned k = 0; k < bench.cores; ++k) {
            if (((core_mask >> k) & 1) && core_edge(stagger.slots[k], shift_div) == o) {
              enables |= bench.every_core(kAllGroups, 1u << k);
            }
          }
          out.push_back({false, true, enables, false, kPhaseShift});
        }
      } else {
        out.push_back({false, true, bench.every_core(kAllGroups, core_mask), false, kPhaseShift});
        if (t + 1 < s.length) {
          for (unsigned i = 1; i < shift_div; ++i) idle();
        }
      }
    }
    if (p == patterns) break;

    // capture phase
    std::vector<unsigned> order;
    if (stagger.on) {
      for (unsigned k = 0; k < bench.cores; ++k) {
        if ((core_mask >> k) & 1) order.push_back(1u << k);
      }
    } else {
      order.push_back(core_mask);
    }
    std::vector<unsigned> capture(s.dead, 0);
    for (size_t c = 0; c < order.size(); ++c) {
      for (unsigned g = 0; g < kGroups; ++g) {
        capture.push_back(bench.every_core(1u << g, order[c]));
        capture.push_back(bench.every_core(1u << g, order[c]));
        if (g + 1 < kGroups || c + 1 < order.size()) capture.insert(capture.end(), s.gap, 0);
      }
    }
    capture.insert(capture.end(), s.dead, 0);
    for (size_t c = 0; c < capture.size(); ++c) {
      if (capture[c]) last_capture_pulse = out.size();
      out.push_back({false, false, capture[c], c + 1 == capture.size(), kPhaseCapture});
    }
  }
  return out;
}

// expected unloads of a run of patterns, advancing the reference core
std::vector<Bits> reference_patterns(unsigned mode, const bfs::ScanConfig &config,
                                     const Settings &s, const std::vector<Bits> &stream,
                                     unsigned patterns, Core &reference) {
  bfs::ScanModel model(config);
  unsigned channels = config.num_channels;
  unsigned ratio = model.chains_per_channel();
  std::vector<Bits> expected;
  size_t base = 0;
  Bits head(channels, 0);
  for (unsigned p = 0; p < patterns; ++p) {
    if (mode == kModeCompressed) {
      std::vector<Bits> mask_ticks(stream.begin() + base, stream.begin() + base + ratio);
      Bits mask = model.mask_from_ticks(mask_ticks);
      for (unsigned t = 0; t < ratio + s.fill; ++t) expected.push_back(Bits(channels, 0));
      model.reset_pattern();
      for (unsigned f = 0; f < s.fill; ++f) model.step(stream[base + ratio + f]);
      for (unsigned k = 0; k < s.length; ++k) {
        expected.push_back(model.compact(reference.outputs(), mask));
        reference.shift_all(model.phase_shift());
        model.step(stream[base + ratio + s.fill + k]);
      }
      base += ratio + s.fill + s.length;
    } else {
      for (unsigned k = 0; k < ratio * s.length; ++k) {
        Bits outputs = reference.outputs();
        expected.push_back(model.stitch_out(outputs));
        reference.shift_all(model.stitch_in(head, outputs));
        head = stream[base + k];
      }
      base += size_t(ratio) * s.length;
    }
    reference.capture_all();
  }
  return expected;
}

std::string bits_text(const Bits &bits) {
  std::string text;
  for (size_t i = bits.size(); i-- > 0;) text += bits[i] ? '1' : '0';
  return text;
}

// A full flush: clear, then every chain shifts zeros; check marks the shifts whose output is
// ORed into the vector. A staggered flush gives a pulse every SHIFT_DIV cycles, with hold high
// in between, and core k shifts e(k) cycles after the pin cycle of each pulse. last_shift_cycle
// is the pulse of the last core's last shift, counted as its own pulse cycle plus its edge.
void run_flush(Bench &bench, bool slow, const Stagger &stagger, const std::function<bool(unsigned)> &check,
               Results &results, uint64_t &last_shift_cycle) {
  auto &top = bench.top();
  top.mode_i = kModeCompressed;
  top.open_i = 0;
  top.run_i = 0;
  top.scan_enable_i = 1;
  top.hold_i = 1;
  top.flush_stagger_i = stagger.on;
  if (stagger.on) top.flush_slots_i = Bench::pack_slots(stagger.slots);
  top.flush_clear_i = 1;
  bench.step();
  top.flush_clear_i = 0;
  const unsigned total = bench.max_length + bench.verify;
  std::vector<unsigned> edges(bench.cores, 0);
  unsigned last_edge = 0;
  if (stagger.on) {
    for (unsigned k = 0; k < bench.cores; ++k) {
      edges[k] = core_edge(stagger.slots[k], bench.shift_div);
      last_edge = std::max(last_edge, edges[k]);
    }
  }
  std::map<uint64_t, unsigned> expected;
  unsigned shifts = 0;
  unsigned waited = 0;
  unsigned wrong_enables = 0;
  unsigned wrong_inputs = 0;
  auto check_pins = [&]() {
    bool zero_in = true;
    for (unsigned j = 0; j < bench.chains; ++j) zero_in = zero_in && !get_bit(top.chain_in_o, j);
    unsigned want = expected.count(bench.cycle) ? expected[bench.cycle] : 0;
    if (bench.now.clock_enable != want && wrong_enables++ == 0) {
      results.check(false, "flush cycle " + std::to_string(bench.cycle) + " enables " +
                               std::to_string(bench.now.clock_enable) + " expected " + std::to_string(want));
    }
    if (!zero_in && wrong_inputs++ == 0) results.check(false, "non-zero chain_in in the flush");
  };
  while (shifts < total) {
    bool shift = !(slow || stagger.on) || waited + 1 >= bench.shift_div;
    top.flush_shift_i = shift;
    top.flush_check_i = shift && check(shifts);
    top.hold_i = !shift;
    bench.sample();
    check_pins();
    if (shift) {
      for (unsigned k = 0; k < bench.cores; ++k) {
        expected[bench.cycle + 1 + edges[k]] |= bench.every_core(kAllGroups, 1u << k);
      }
      last_shift_cycle = bench.cycle + last_edge;
      ++shifts;
      waited = 0;
    } else {
      ++waited;
    }
    bench.edge();
  }
  top.flush_shift_i = 0;
  top.flush_check_i = 0;
  top.hold_i = 1;
  while (bench.cycle < last_shift_cycle + kCheckLatency) {
    bench.sample();
    check_pins();
    bench.edge();
  }
  results.check(wrong_enables == 0 && wrong_inputs == 0,
                std::to_string(wrong_enables) + " flush cycles with wrong enables, " +
                    std::to_string(wrong_inputs) + " with a non-zero chain_in");
}

Bits reference_flush(const Core &initial, unsigned total, const std::function<bool(unsigned)> &check) {
  Core core = initial;
  Bits vector(core.chains.size(), 0);
  Bits zeros(core.chains.size(), 0);
  for (unsigned s = 0; s < total; ++s) {
    Bits outputs = core.outputs();
    if (check(s)) {
      for (size_t j = 0; j < vector.size(); ++j) vector[j] |= outputs[j];
    }
    core.shift_all(zeros);
  }
  return vector;
}

void test_reset(Bench &bench, Results &results) {
  results.begin("outputs zero in reset, also under random inputs");
  std::mt19937_64 random(seed_closed_noise);
  auto &top = bench.top();
  bench.core.resize(std::vector<unsigned>(bench.chains, 8));
  randomize_core(bench.core, seed_core_content);
  top.rst_n = 0;
  for (unsigned i = 0; i < 40; ++i) {
    top.mode_i = random() % 5;
    top.open_i = random() & 1;
    top.run_i = random() & 1;
    top.scan_enable_i = random() & 1;
    top.flush_shift_i = random() & 1;
    top.flush_check_i = random() & 1;
    top.flush_clear_i = random() & 1;
    top.hold_i = random() & 1;
    bench.stream = random_stream(1, bench.channels, random());
    bench.strobes = 0;
    bench.sample();
    results.check(bench.outputs_zero(), "an output is non-zero in reset");
    bench.edge();
  }
  bench.idle_controls();
  top.rst_n = 1;
  bench.step();
  results.end();
}

void test_mission(Bench &bench, Results &results) {
  results.begin("clock enables in mission, locked, hold and idle scan modes");
  auto &top = bench.top();
  struct Case {
    unsigned mode;
    bool scan_enable;
    bool hold;
    unsigned enables;
    bool scan_enable_out;
  };
  const Case cases[] = {
      {kModeMission, false, false, bench.all_enables, false}, {kModeMission, false, true, 0, false},
      {kModeLocked, false, false, bench.all_enables, false},  {kModeMission, true, false, 0, true},
      {kModeCompressed, true, false, 0, true},         {kModeFull, false, false, 0, false},
      {kModeCompressed, true, true, 0, true},
  };
  for (const auto &c : cases) {
    bench.idle_controls();
    top.mode_i = c.mode;
    top.scan_enable_i = c.scan_enable;
    top.hold_i = c.hold;
    bench.step();
    bench.sample();
    results.check(bench.now.clock_enable == c.enables && bench.now.scan_enable == c.scan_enable_out,
                  "mode " + std::to_string(c.mode) + " hold " + std::to_string(c.hold) +
                      " gives enables " + std::to_string(bench.now.clock_enable));
    results.check(!bench.now.strobe && bench.now.idle, "strobe or busy outside a pattern");
    bench.edge();
  }
  bench.idle_controls();
  results.end();
}

void test_flush(Bench &bench, Results &results, const std::string &name, bool slow,
                const std::vector<std::pair<unsigned, int>> &stuck, const std::function<bool(unsigned)> &check,
                const std::function<void(Core &)> &prepare, const Stagger &stagger = Stagger{}) {
  results.begin(name);
  std::vector<unsigned> lengths =
      chain_lengths(bench.chains, bench.max_length, bench.max_length / 4, seed_chain_lengths);
  bench.core.resize(lengths);
  randomize_core(bench.core, seed_core_content);
  for (auto [chain, value] : stuck) {
    bench.core.stuck_cell[chain] = int(lengths[chain] / 2);
    bench.core.stuck_value[chain] = uint8_t(value);
  }
  prepare(bench.core);
  bench.core.apply_stuck();
  Bits expected = reference_flush(bench.core, bench.max_length + bench.verify, check);

  uint64_t last_shift = 0;
  run_flush(bench, slow, stagger, check, results, last_shift);
  Bits seen = bench.check_vector();
  results.check(seen == expected, "check vector " + bits_text(seen) + " expected " + bits_text(expected));
  for (unsigned i = 0; i < 3; ++i) bench.step();
  results.check(bench.check_vector() == expected, "check vector moved after it was final");

  for (unsigned j = 0; j < bench.chains; ++j) {
    if (bench.core.stuck_cell[j] >= 0) continue;
    bool zero = std::all_of(bench.core.chains[j].begin(), bench.core.chains[j].end(),
                            [](uint8_t cell) { return cell == 0; });
    results.check(zero, "chain " + std::to_string(j) + " not zero after the flush");
  }

  auto &top = bench.top();
  top.flush_clear_i = 1;
  bench.step();
  top.flush_clear_i = 0;
  bench.sample();
  Bits cleared = bench.check_vector();
  results.check(std::none_of(cleared.begin(), cleared.end(), [](uint8_t b) { return b != 0; }),
                "flush_clear left bits in the check vector");
  bench.edge();
  bench.idle_controls();
  bench.core.stuck_cell.assign(bench.chains, -1);
  results.end();
}

// flush to zero, open the pins and run patterns back to back, then let run fall
// in the middle of the last one
struct PatternRun {
  unsigned mode;
  Settings settings;
  unsigned patterns;
  bool stalls;
  bool open;
  uint64_t seed;
};

void test_patterns(Bench &bench, Results &results, const std::string &name, const PatternRun &run) {
  results.begin(name);
  auto &top = bench.top();
  const Settings &s = run.settings;
  bfs::ScanConfig config{bench.chains, bench.channels};

  std::vector<unsigned> lengths = chain_lengths(bench.chains, s.length, 3, seed_chain_lengths ^ run.seed);
  bench.core.resize(lengths);
  randomize_core(bench.core, seed_core_content ^ run.seed);
  uint64_t last_shift = 0;
  run_flush(bench, false, Stagger{}, [](unsigned) { return false; }, results, last_shift);

  std::vector<unsigned> phases = pattern_phases(run.mode, bench.ratio, s);
  size_t ticks = phases.size() * run.patterns;
  std::vector<Bits> stream = random_stream(ticks, bench.channels, seed_tick_stream ^ run.seed);

  Core reference = bench.core;
  std::vector<Bits> expected_unloads =
      reference_patterns(run.mode, config, s, stream, run.patterns, reference);

  // closed pins see chain noise so a leak would show
  if (!run.open) randomize_core(bench.core, seed_closed_noise ^ run.seed);

  bench.clear_records();
  bench.stream = stream;
  top.mode_i = run.mode;
  top.scan_enable_i = 1;
  top.hold_i = 0;
  top.open_i = run.open;
  bench.settings(s);
  bench.step();
  bench.step();

  std::mt19937_64 stall_random(seed_stall_pattern ^ run.seed);
  uint64_t run_rise = bench.cycle;
  top.run_i = 1;
  unsigned boundaries = 0;
  unsigned shift_cycles = 0;
  bool run_dropped = false;
  uint64_t last_boundary = bench.cycle;
  uint64_t limit = bench.cycle + 40 * (ticks * bench.shift_div + run.patterns * 64) + 200;
  uint64_t idle_cycle = 0;
  while (bench.cycle < limit) {
    // a stall withholds the tick through the scan port's own gate, the keystream or the
    // butterfly control, which holds back only the first tick of a compressed pattern
    if (run.stalls) {
      const bool stall = (stall_random() % 10) >= 6;
      const unsigned source = unsigned(stall_random() % 3);
      top.tick_allow_i = !(stall && source == 0);
      top.key_valid_i = !(stall && source == 1);
      top.control_ready_i = !(stall && source == 2);
    }
    bench.sample();
    const Sample &now = bench.now;
    if (now.boundary) ++boundaries;
    if (now.scan_enable && now.clock_enable == bench.all_enables) ++shift_cycles;
    if (now.boundary) last_boundary = bench.cycle;
    if (!run_dropped && boundaries == run.patterns - 1 &&
        bench.cycle >= last_boundary + phases.size() * bench.shift_div / 2) {
      top.run_i = 0;
      run_dropped = true;
    }
    if (run_dropped && now.idle) {
      idle_cycle = bench.cycle;
      bench.edge();
      break;
    }
    bench.edge();
  }
  top.tick_allow_i = 1;
  top.key_valid_i = 1;
  top.control_ready_i = 1;
  results.check(idle_cycle != 0, "the run never went idle");
  for (unsigned i = 0; i < 24; ++i) {
    bench.sample();
    results.check(!bench.now.strobe && bench.now.clock_enable == 0 && bench.now.idle && !bench.now.boundary,
                  "activity after the final boundary");
    bench.edge();
  }
  results.check(boundaries == run.patterns,
                "boundaries " + std::to_string(boundaries) + " expected " + std::to_string(run.patterns));

  size_t shifts_per_pattern = std::count(phases.begin(), phases.end(), kPhaseShift);
  results.check(shift_cycles == shifts_per_pattern * run.patterns,
                "core shift cycles " + std::to_string(shift_cycles) + " expected " +
                    std::to_string(shifts_per_pattern * run.patterns));

  if (!run.open) {
    bool quiet = std::all_of(bench.trace.begin(), bench.trace.end(), [](const Sample &sample) {
      return !sample.strobe && std::none_of(sample.scan_out.begin(), sample.scan_out.end(),
                                            [](uint8_t b) { return b != 0; });
    });
    results.check(quiet, "scan pins active while closed");
    bench.idle_controls();
    results.end();
    return;
  }

  // phase tick counts
  std::vector<unsigned> expected_phases;
  for (unsigned p = 0; p < run.patterns; ++p) expected_phases.insert(expected_phases.end(), phases.begin(), phases.end());
  results.check(bench.unload_phases == expected_phases,
                "strobes by phase differ: " + std::to_string(bench.unload_phases.size()) + " strobes, " +
                    std::to_string(expected_phases.size()) + " expected");

  // strobe spacing
  for (size_t i = 1; i < bench.strobe_cycles.size(); ++i) {
    uint64_t gap = bench.strobe_cycles[i] - bench.strobe_cycles[i - 1];
    results.check(gap >= bench.shift_div, "strobes " + std::to_string(gap) + " cycles apart");
  }

  // unloads against the reference
  size_t compared = std::min(bench.unloads.size(), expected_unloads.size());
  for (size_t t = 0; t < compared; ++t) {
    results.check(bench.unloads[t] == expected_unloads[t],
                  "tick " + std::to_string(t) + " scan_out " + bits_text(bench.unloads[t]) + " expected " +
                      bits_text(expected_unloads[t]));
  }

  // chain contents after the last capture
  bool same = true;
  for (unsigned j = 0; j < bench.chains; ++j) same = same && bench.core.chains[j] == reference.chains[j];
  results.check(same, "core state after the run differs from the reference");

  // cycle timing without stalls
  if (!run.stalls && !bench.strobe_cycles.empty()) {
    uint64_t first = bench.strobe_cycles[0];
    results.check(first == run_rise + kRunToStrobe,
                  "first strobe " + std::to_string(first - run_rise) + " cycles after run");
    for (uint64_t c = run_rise; c < first && c < bench.trace.size(); ++c) {
      results.check(bench.trace[c].clock_enable == 0 && bench.trace[c].scan_enable,
                    "enables before the first strobe");
    }
    std::vector<Expect> expected = timing_model(bench, run.mode, bench.ratio, s, bench.shift_div, run.patterns);
    results.check(first + expected.size() <= bench.trace.size(), "trace shorter than the timing model");
    for (size_t i = 0; i < expected.size() && first + i < bench.trace.size(); ++i) {
      const Sample &seen = bench.trace[first + i];
      const Expect &want = expected[i];
      bool ok = seen.strobe == want.strobe && seen.scan_enable == want.scan_enable &&
                seen.clock_enable == want.clock_enable && seen.boundary == want.boundary &&
                seen.phase == want.phase;
      results.check(ok, "cycle " + std::to_string(i) + " after the first strobe: strobe " +
                            std::to_string(seen.strobe) + "/" + std::to_string(want.strobe) + " se " +
                            std::to_string(seen.scan_enable) + "/" + std::to_string(want.scan_enable) +
                            " ce " + std::to_string(seen.clock_enable) + "/" +
                            std::to_string(want.clock_enable) + " boundary " + std::to_string(seen.boundary) +
                            "/" + std::to_string(want.boundary) + " phase " + std::to_string(seen.phase) +
                            "/" + std::to_string(want.phase));
    }
    if (first + expected.size() < bench.trace.size()) {
      results.check(bench.trace[first + expected.size()].idle, "not idle right after the last boundary");
    }
  }
  bench.idle_controls();
  results.end();
}

// stop while a group sits between its launch and capture pulses, or in a shift
void test_stop(Bench &bench, Results &results, const std::string &name, unsigned mode, const Settings &s,
               unsigned stop_group, bool in_shift) {
  results.begin(name);
  auto &top = bench.top();
  std::vector<unsigned> lengths = chain_lengths(bench.chains, s.length, 2, seed_chain_lengths);
  bench.core.resize(lengths);
  randomize_core(bench.core, seed_core_content);
  uint64_t last_shift = 0;
  run_flush(bench, false, Stagger{}, [](unsigned) { return false; }, results, last_shift);

  std::vector<unsigned> phases = pattern_phases(mode, bench.ratio, s);
  bench.clear_records();
  bench.stream = random_stream(phases.size() * 2, bench.channels, seed_tick_stream);
  top.mode_i = mode;
  top.scan_enable_i = 1;
  top.hold_i = 0;
  top.open_i = 1;
  bench.settings(s);
  bench.step();
  top.run_i = 1;

  bool stopped = false;
  uint64_t limit = bench.cycle + 4 * phases.size() * bench.shift_div + 400;
  unsigned shifts_seen = 0;
  while (bench.cycle < limit && !stopped) {
    bench.sample();
    const Sample &now = bench.now;
    bool launch = now.phase == kPhaseCapture && !now.scan_enable &&
                  now.clock_enable == bench.every_core(1u << stop_group);
    bool shift = now.scan_enable && now.clock_enable == bench.all_enables;
    if (shift) ++shifts_seen;
    if ((in_shift && shift && shifts_seen == 3) || (!in_shift && launch)) {
      top.stop_i = 1;
      top.run_i = 0;
      stopped = true;
    }
    bench.edge();
  }
  results.check(stopped, "the stop point was never reached");
  top.stop_i = 0;
  for (unsigned i = 0; i < 40; ++i) {
    bench.sample();
    results.check(bench.now.clock_enable == 0, "clock enable " + std::to_string(bench.now.clock_enable) + " " +
                                                   std::to_string(i + 1) + " cycles after stop");
    results.check(!bench.now.strobe && !bench.now.boundary, "strobe or boundary after stop");
    results.check(i < 1 || bench.now.idle, "not idle after stop");
    bench.edge();
  }
  bench.idle_controls();
  results.end();
}

// reset in the middle of a pattern, then run rises in the first cycle after it
void test_reset_in_pattern(Bench &bench, Results &results, const Settings &s) {
  results.begin("reset in mid-pattern, run in the first cycle after it");
  auto &top = bench.top();
  std::vector<unsigned> lengths = chain_lengths(bench.chains, s.length, 2, seed_chain_lengths);
  bench.core.resize(lengths);
  randomize_core(bench.core, seed_core_content);
  bench.clear_records();
  bench.stream = random_stream(1024, bench.channels, seed_tick_stream);
  top.mode_i = kModeCompressed;
  top.scan_enable_i = 1;
  top.open_i = 1;
  bench.settings(s);
  bench.step();
  top.run_i = 1;
  while (bench.strobes < bench.ratio + s.fill + 3 && bench.cycle < 4000) bench.step();
  results.check(bench.strobes >= bench.ratio + s.fill + 3, "the pattern never reached its shift phase");

  top.rst_n = 0;
  top.clk = 0;
  top.eval();
  results.check(bench.outputs_zero(), "outputs not zero as soon as rst_n falls");
  for (unsigned i = 0; i < 3; ++i) {
    bench.sample();
    results.check(bench.outputs_zero() && bench.now.idle, "outputs not zero during reset");
    bench.edge();
  }

  top.rst_n = 1;
  uint64_t released = bench.cycle;
  uint64_t first_strobe = 0;
  for (unsigned i = 0; i < 12; ++i) {
    bench.sample();
    if (i == 0) results.check(bench.outputs_zero(), "outputs not zero in the first cycle after reset");
    if (bench.now.strobe && first_strobe == 0) first_strobe = bench.cycle;
    bench.edge();
  }
  results.check(first_strobe == released + kRunToStrobe,
                "first strobe after reset " + std::to_string(first_strobe - released) + " cycles after run");
  top.stop_i = 1;
  top.run_i = 0;
  bench.step();
  bench.idle_controls();
  bench.step();
  results.end();
}

// An LBIST seed as the scan port sees it: the bench stands in for the controller (go, unload
// and the cores of the seed) and offers new PRPG bits every cycle, so every core must take the
// bits of its tick's pin cycle. Expected pins, folds and core contents come from the timing
// model above and a reference core that shifts and captures in the order of the specification.
struct LbistRun {
  Settings settings;
  unsigned patterns;
  unsigned core_mask;
  Stagger stagger;
  uint64_t seed;
  // stop in the cycle after the pin cycle of this tick, or never
  int stop_tick = -1;
};

void test_lbist(Bench &bench, Results &results, const std::string &name, const LbistRun &run) {
  results.begin(name);
  auto &top = bench.top();
  const Settings &s = run.settings;
  const unsigned shift_div = bench.shift_div;

  std::vector<unsigned> lengths = chain_lengths(bench.chains, s.length, 3, seed_chain_lengths ^ run.seed);
  bench.core.resize(lengths);
  randomize_core(bench.core, seed_core_content ^ run.seed);

  std::mt19937_64 weight_random(seed_core_weights ^ run.seed);
  uint64_t weights = 0;
  for (unsigned k = 0; k < bench.cores; ++k) weights |= (weight_random() & 0xFF) << (8 * k);

  bench.clear_records();
  bench.idle_controls();
  top.mode_i = kModeLbist;
  top.scan_enable_i = 1;
  top.hold_i = 0;
  top.open_i = 0;
  bench.settings(s);
  bench.slots(run.stagger, Stagger{false, run.stagger.slots});
  top.weights_i = weights;
  top.lbist_cores_i = run.core_mask;
  bench.step();
  bench.step();
  // the core as the first tick finds it, after the enables of the previous mode have fallen
  Core start_state = bench.core;

  // new source bits every cycle, kept by cycle
  std::mt19937_64 source_random(seed_lbist_source ^ run.seed);
  std::vector<Bits> source;
  std::map<uint64_t, Bits> fold_seen;
  std::vector<Bits> chain_in_seen;
  const uint64_t run_rise = bench.cycle;
  top.run_i = 1;
  top.lbist_go_i = 1;
  unsigned starts = 0;
  bool stopped = false;
  uint64_t stop_cycle = 0;
  unsigned shift_ticks = 0;
  const uint64_t limit = bench.cycle + uint64_t(run.patterns + 1) *
      (uint64_t(s.length + 2) * shift_div + 2 * s.dead + bench.cores * (8 + 4 * s.gap) + 16) + 200;
  uint64_t idle_cycle = 0;
  while (bench.cycle < limit) {
    while (source.size() <= bench.cycle) {
      Bits bits(bench.chains);
      for (auto &bit : bits) bit = source_random() & 1;
      source.push_back(bits);
    }
    for (unsigned j = 0; j < bench.chains; ++j) set_bit(top.lbist_chains_i, j, source[bench.cycle][j]);
    // the controller leaves go after the start of the unload
    top.lbist_unload_i = starts >= run.patterns;
    top.lbist_go_i = !stopped && starts <= run.patterns;
    bench.sample();
    if (bench.now.lbist_shift) {
      Bits fold(bench.chains);
      for (unsigned j = 0; j < bench.chains; ++j) fold[j] = get_bit(top.fold_chains_o, j);
      fold_seen[bench.cycle] = fold;
    }
    chain_in_seen.resize(bench.cycle + 1);
    chain_in_seen[bench.cycle].resize(bench.chains);
    for (unsigned j = 0; j < bench.chains; ++j) chain_in_seen[bench.cycle][j] = get_bit(top.chain_in_o, j);
    if (bench.now.lbist_start) ++starts;
    if (bench.now.lbist_shift) ++shift_ticks;
    if (run.stop_tick >= 0 && !stopped && bench.now.lbist_shift && shift_ticks == unsigned(run.stop_tick) + 1) {
      top.stop_i = 1;
      top.run_i = 0;
      top.lbist_go_i = 0;
      stopped = true;
      stop_cycle = bench.cycle;
    } else {
      top.stop_i = 0;
    }
    if (starts > run.patterns && bench.now.idle && !stopped) {
      idle_cycle = bench.cycle;
      bench.edge();
      break;
    }
    if (stopped && bench.cycle >= stop_cycle + 40) {
      bench.edge();
      break;
    }
    bench.edge();
  }
  top.stop_i = 0;
  top.run_i = 0;
  top.lbist_go_i = 0;

  if (stopped) {
    // a stop clears the later edges of the tick in flight
    for (uint64_t c = stop_cycle + 1; c < bench.trace.size(); ++c) {
      results.check(bench.trace[c].clock_enable == 0,
                    "enables " + std::to_string(bench.trace[c].clock_enable) + " " +
                        std::to_string(c - stop_cycle) + " cycles after the stop");
      results.check(c < stop_cycle + 2 || bench.trace[c].idle, "not idle after the stop");
    }
    bench.idle_controls();
    for (unsigned i = 0; i < 8; ++i) bench.step();
    results.end();
    return;
  }
  results.check(idle_cycle != 0, "the run never went idle");

  // pins against the timing model from the first tick's pin cycle
  const uint64_t first = run_rise + kRunToStrobe;
  std::vector<uint64_t> tick_cycles;
  std::vector<Expect> expected =
      lbist_timing_model(bench, s, run.core_mask, run.stagger, run.patterns, tick_cycles);
  for (auto &tick : tick_cycles) tick += first;
  for (uint64_t c = run_rise; c < first; ++c) {
    results.check(bench.trace[c].clock_enable == 0 && bench.trace[c].scan_enable, "enables before the first tick");
  }
  results.check(first + expected.size() <= bench.trace.size(), "trace shorter than the timing model");
  for (size_t i = 0; i < expected.size() && first + i < bench.trace.size(); ++i) {
    const Sample &seen = bench.trace[first + i];
    const Expect &want = expected[i];
    bool ok = seen.scan_enable == want.scan_enable && seen.clock_enable == want.clock_enable &&
              seen.boundary == want.boundary && seen.phase == want.phase && !seen.strobe;
    results.check(ok, "cycle " + std::to_string(i) + " after the first tick: se " + std::to_string(seen.scan_enable) +
                          "/" + std::to_string(want.scan_enable) + " ce " + std::to_string(seen.clock_enable) + "/" +
                          std::to_string(want.clock_enable) + " boundary " + std::to_string(seen.boundary) + "/" +
                          std::to_string(want.boundary) + " phase " + std::to_string(seen.phase) + "/" +
                          std::to_string(want.phase));
  }
  for (uint64_t c = first + expected.size(); c < bench.trace.size(); ++c) {
    results.check(bench.trace[c].clock_enable == 0, "enables after the unload");
  }

  // folds, tick flags and chain inputs, against the reference core
  Core reference = start_state;
  const unsigned pattern_ticks = run.patterns * s.length;
  std::vector<uint64_t> folds;
  for (uint64_t c = 0; c < bench.trace.size(); ++c) {
    if (bench.trace[c].lbist_shift) folds.push_back(c);
  }
  results.check(folds.size() == tick_cycles.size(),
                "fold ticks " + std::to_string(folds.size()) + " expected " + std::to_string(tick_cycles.size()));
  Bits zeros(bench.chains, 0);
  size_t fold_mismatches = 0;
  size_t input_mismatches = 0;
  for (size_t i = 0; i < tick_cycles.size(); ++i) {
    const uint64_t c = tick_cycles[i];
    const bool unload = i >= pattern_ticks;
    const Bits &bits = unload ? zeros : source[c - 1];
    if (i < folds.size()) {
      results.check(folds[i] == c + 1, "tick " + std::to_string(i) + " folded " + std::to_string(folds[i]) +
                                           " expected " + std::to_string(c + 1));
      const Sample &fold = bench.trace[folds[i]];
      results.check(fold.lbist_unload == unload, "tick " + std::to_string(i) + " unload flag");
      results.check(fold.lbist_seed_end == (i + 1 == tick_cycles.size()), "tick " + std::to_string(i) + " seed end");
      // the fold holds the chain outputs of the tick's pin cycle, before any core shifted
      if (fold_seen[folds[i]] != reference.outputs() && fold_mismatches++ == 0) {
        results.check(false, "fold of tick " + std::to_string(i) + " differs from the reference chain outputs");
      }
    }
    const unsigned held = run.stagger.on ? shift_div : 1;
    for (unsigned o = 0; o < held && c + o < chain_in_seen.size(); ++o) {
      if (chain_in_seen[c + o] != bits && input_mismatches++ == 0) {
        results.check(false, "chain_in " + std::to_string(o) + " cycles into tick " + std::to_string(i));
      }
    }
    reference.shift_cores(bits, bench.owner, run.core_mask);
    if (!unload && (i + 1) % s.length == 0) reference.capture_cores(bench.owner, run.core_mask);
  }
  results.check(fold_mismatches == 0 && input_mismatches == 0,
                std::to_string(fold_mismatches) + " fold and " + std::to_string(input_mismatches) +
                    " chain_in mismatches");

  bool same = true;
  for (unsigned j = 0; j < bench.chains; ++j) same = same && bench.core.chains[j] == reference.chains[j];
  results.check(same, "core state after the seed differs from the reference");
  bench.idle_controls();
  bench.step();
  results.end();
}

}  // namespace

int main(int argc, char **argv) {
  VerilatedContext context;
  context.commandArgs(argc, argv);
  context.fatalOnError(false);
  Bench bench(&context);
  Results results;
  std::printf("scan path: %u chains, %u channels, MAX_CHAIN_LEN %u, SHIFT_DIV %u\n", bench.chains,
              bench.channels, bench.max_length, bench.shift_div);

  bench.core.resize(std::vector<unsigned>(bench.chains, 8));
  bench.reset(4);
  test_reset(bench, results);
  test_mission(bench, results);

  auto no_prepare = [](Core &) {};
  auto last_window = [&](unsigned s) { return s >= bench.max_length; };
  test_flush(bench, results, "flush of good chains leaves a zero check vector", false, {}, last_window,
             no_prepare);
  test_flush(bench, results, "flush with one stuck-at-1 chain", false, {{5, 1}}, last_window, no_prepare);
  test_flush(bench, results, "flush with two stuck-at-1 chains on one fold", false,
             {{3, 1}, {3 + bench.channels, 1}}, last_window, no_prepare);
  test_flush(bench, results, "slow flush with two stuck chains", true, {{1, 1}, {bench.chains - 1, 1}}, last_window,
             no_prepare);
  test_flush(bench, results, "flush with a stuck-at-0 chain", false, {{7, 0}}, last_window, no_prepare);

  // a single 1 leaves chain 9 at one known shift, so only that shift may set its bit
  constexpr unsigned kSingleShift = 20;
  auto single_one = [](Core &core) {
    for (auto &chain : core.chains) std::fill(chain.begin(), chain.end(), 0);
    Bits &chain = core.chains[9];
    chain[chain.size() - 1 - kSingleShift] = 1;
  };
  test_flush(bench, results, "check window covers exactly the marked shift", false, {},
             [](unsigned s) { return s == kSingleShift; }, single_one);
  test_flush(bench, results, "check window excludes the shifts next to the marked ones", false, {},
             [](unsigned s) { return s == kSingleShift - 1 || s == kSingleShift + 1; }, single_one);

  const Settings compressed_a{24, 12, 4, 2};
  const Settings compressed_b{10, unsigned(64 / bench.channels + 4), 1, 0};
  const Settings full_a{6, 0, 4, 2};
  const Settings full_b{3, 0, 1, 0};

  test_patterns(bench, results, "compressed scan, three patterns, run falls in the third",
                {kModeCompressed, compressed_a, 3, false, true, 0x11});
  test_patterns(bench, results, "compressed scan, short dead time and no group gap",
                {kModeCompressed, compressed_b, 2, false, true, 0x12});
  test_patterns(bench, results, "full scan, two patterns", {kModeFull, full_a, 2, false, true, 0x13});
  test_patterns(bench, results, "full scan, one dead cycle and no group gap",
                {kModeFull, full_b, 3, false, true, 0x14});
  test_patterns(bench, results, "compressed scan with keystream stalls",
                {kModeCompressed, compressed_a, 2, true, true, 0x15});
  test_patterns(bench, results, "full scan with keystream stalls", {kModeFull, full_a, 2, true, true, 0x16});
  test_patterns(bench, results, "pins stay zero while closed", {kModeCompressed, compressed_a, 2, false, false, 0x17});
  test_patterns(bench, results, "single pattern, run falls in it", {kModeCompressed, compressed_b, 1, false, true, 0x18});

  test_reset_in_pattern(bench, results, compressed_a);
  test_patterns(bench, results, "compressed scan after a reset in mid-pattern",
                {kModeCompressed, compressed_a, 2, false, true, 0x19});

  test_stop(bench, results, "stop between launch and capture of group 1", kModeCompressed, compressed_a, 1, false);
  test_stop(bench, results, "stop between launch and capture of group 3", kModeFull, full_a, 3, false);
  test_stop(bench, results, "stop in the middle of a shift phase", kModeFull, full_a, 0, true);

  // power-aware LBIST: per-core enables, stagger, staggered capture and flush, skip masks
  const unsigned every = (1u << bench.cores) - 1;
  Stagger reset_slots{true, {}};
  Stagger shared_slots{true, {}};
  unsigned late_core = 0;
  for (unsigned k = 0; k < bench.cores; ++k) {
    reset_slots.slots.push_back(k % bench.shift_div);
    // slots at or above SHIFT_DIV take the last edge, and some cores share an edge
    shared_slots.slots.push_back(k % 2 ? 7 : (k / 2) % bench.shift_div);
    if (core_edge(reset_slots.slots[k], bench.shift_div) >= core_edge(reset_slots.slots[late_core], bench.shift_div)) {
      late_core = k;
    }
  }
  const Stagger no_stagger{false, reset_slots.slots};
  const Settings lbist_a{5, 0, 2, 1};
  const Settings lbist_b{3, 0, 0, 0};
  const Settings lbist_c{4, 0, 1, 3};
  const unsigned left_out = bench.cores > 1 ? every & ~2u : every;

  test_lbist(bench, results, "lbist seed, every core, no stagger", {lbist_a, 2, every, no_stagger, 0x21});
  test_lbist(bench, results, "lbist seed, every core, stagger at the reset slots", {lbist_a, 2, every, reset_slots, 0x22});
  test_lbist(bench, results, "lbist seed, stagger with shared and clamped slots", {lbist_c, 2, every, shared_slots, 0x23});
  test_lbist(bench, results, "lbist seed, a core left out, no stagger", {lbist_a, 2, left_out, no_stagger, 0x24});
  test_lbist(bench, results, "lbist seed, a core left out, stagger", {lbist_a, 2, left_out, reset_slots, 0x25});
  test_lbist(bench, results, "lbist seed, stagger without dead cycles or group gap", {lbist_b, 3, every, reset_slots, 0x26});
  test_lbist(bench, results, "lbist seed, last core alone, stagger",
             {lbist_c, 1, 1u << (bench.cores - 1), shared_slots, 0x27});
  test_lbist(bench, results, "stop after the first edge of a staggered tick",
             {lbist_a, 2, every, reset_slots, 0x28, int(lbist_a.length + 2)});

  test_flush(bench, results, "staggered flush with stuck chains in the first and last core", true,
             {{0, 1}, {bench.chains - 1, 1}}, last_window, no_prepare, reset_slots);
  test_flush(bench, results, "staggered flush with shared and clamped slots", true, {{bench.chains / 2, 1}}, last_window,
             no_prepare, shared_slots);
  // a single 1 in the first chain of the core on the last edge
  const unsigned late_chain = late_core * bench.chains / bench.cores;
  auto late_one = [&](Core &core) {
    for (auto &chain : core.chains) std::fill(chain.begin(), chain.end(), 0);
    Bits &chain = core.chains[late_chain];
    chain[chain.size() - 1 - kSingleShift] = 1;
  };
  test_flush(bench, results, "staggered check window covers exactly the marked shift of the last edge", true, {},
             [](unsigned s) { return s == kSingleShift; }, late_one, reset_slots);
  test_flush(bench, results, "staggered check window excludes the shifts next to the marked ones", true, {},
             [](unsigned s) { return s == kSingleShift - 1 || s == kSingleShift + 1; }, late_one, reset_slots);
  test_flush(bench, results, "slow flush after a staggered one keeps every core on one edge", true,
             {{1, 1}}, last_window, no_prepare);

  unsigned failed = results.failed();
  if (context.gotError()) {
    std::printf("FAIL an assertion of the scan path fired\n");
    ++failed;
  }
  std::printf("%u passed, %u failed\n", results.passed(), failed);
  return failed == 0 ? 0 : 1;
}
