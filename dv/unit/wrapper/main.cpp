// Unit testbench of one core wrapper. Every output is compared each cycle with the
// wrapper model of dv/model, and the directed cases also check their outputs against
// values written from the Core wrappers section of the interface specification.

#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vbfs_wrapper_tb.h"
#include "verilated.h"
#include "../../model/wrapper_model.h"
#include "../common/unit_suite.h"

namespace {

using bfs::Bits;
using bfs::WrapperModel;

#if defined(WRAPPER_POINT_ODD)
constexpr unsigned kChains = 4, kInputs = 5, kOutputs = 3;
constexpr uint64_t kSafeValue = 0b101;
const char* const kPointName = "odd";
bool secret(unsigned n) { return (0b01010u >> n) & 1; }
#elif defined(WRAPPER_POINT_NARROW)
constexpr unsigned kChains = 8, kInputs = 3, kOutputs = 2;
constexpr uint64_t kSafeValue = 0b10;
const char* const kPointName = "narrow";
bool secret(unsigned n) { return n == 2; }
#else
constexpr unsigned kChains = 64, kInputs = 162, kOutputs = 34;
constexpr uint64_t kSafeValue = 0;
const char* const kPointName = "sample";
bool secret(unsigned n) { return n >= 34; }
#endif

bool safe_bit(unsigned n) { return n < 64 && ((kSafeValue >> n) & 1); }

constexpr unsigned kBypass = bfs::kWsBypass, kIntest = bfs::kWpIntest, kExtest = bfs::kWpExtest, kSafe = bfs::kWsSafe;

constexpr uint64_t kCycleBudget = 2'000'000;

// seeds
constexpr uint64_t seed_parallel_data = 0x3A11'0000'0001ULL;
constexpr uint64_t seed_serial_traffic = 0x3A11'0000'0002ULL;
constexpr uint64_t seed_random_traffic = 0x3A11'0000'0003ULL;

bfs::WrapperConfig make_config() {
  bfs::WrapperConfig config;
  config.num_chains = kChains;
  config.num_inputs = kInputs;
  config.num_outputs = kOutputs;
  config.safe_value.assign(kOutputs, 0);
  for (unsigned n = 0; n < kOutputs; n++) config.safe_value[n] = safe_bit(n);
  config.secret_mask.assign(kInputs, 0);
  for (unsigned n = 0; n < kInputs; n++) config.secret_mask[n] = secret(n);
  return config;
}

// ports of any width
template <typename T>
void put_bits(T& port, const Bits& bits) {
  T value = 0;
  for (size_t i = 0; i < bits.size(); i++)
    if (bits[i] & 1) value |= T(1) << i;
  port = value;
}
template <std::size_t N>
void put_bits(VlWide<N>& port, const Bits& bits) {
  for (std::size_t w = 0; w < N; w++) port[w] = 0;
  for (size_t i = 0; i < bits.size(); i++)
    if (bits[i] & 1) port[i / 32] |= 1u << (i % 32);
}
template <typename T>
bool bit_of(const T& port, unsigned i) {
  return (uint64_t(port) >> i) & 1;
}
template <std::size_t N>
bool bit_of(const VlWide<N>& port, unsigned i) {
  return (port[i / 32] >> (i % 32)) & 1;
}

void randomize(Bits& bits, std::mt19937_64& rng) {
  for (auto& b : bits) b = rng() & 1;
}

class Bench {
 public:
  explicit Bench(VerilatedContext* context)
      : top_(new Vbfs_wrapper_tb{context}), model_(make_config()), rng_(seed_parallel_data) {
    in = model_.idle_inputs();
    // no reset reaches the WIR or the cells before the first wsp_wrstn
    model_.set_unknown(true, true);
    top_->clk = 0;
    drive();
    top_->eval();
  }

  Vbfs_wrapper_tb* top() { return top_.get(); }
  WrapperModel& model() { return model_; }
  uint64_t cycle() const { return cycle_; }
  int errors() const { return errors_; }
  void error(const std::string& what) {
    if (errors_ < 20 || trace_) std::printf("  error at cycle %llu: %s\n", (unsigned long long)cycle_, what.c_str());
    errors_++;
  }

  WrapperModel::Inputs in;
  WrapperModel::Outputs expected;
  bool random_parallel = false;
  std::mt19937_64 rng_;
  uint64_t instruction_cycles[4] = {0, 0, 0, 0};
  uint64_t compared_bits = 0, unknown_bits = 0;

  // drives this cycle's inputs, compares every output, then clocks the edge
  void step() {
    auto* t = top_.get();
    if (cycle_ >= kCycleBudget) throw CycleBudgetExceeded("cycle budget of " + std::to_string(kCycleBudget) + " exceeded");
    if (random_parallel) new_parallel_data();
    drive();
    t->clk = 0;
    t->eval();
    model_.outputs(in, expected);
    compare();
    if (!expected.instruction_unknown) instruction_cycles[expected.instruction]++;
    model_.clock(in);
    t->clk = 1;
    t->eval();
    cycle_++;
    in.wrstn = true;
  }
  void steps(int n) {
    for (int i = 0; i < n; i++) step();
  }

  void new_parallel_data() {
    randomize(in.wpi, rng_);
    randomize(in.core_chain_out, rng_);
    randomize(in.terminal_in, rng_);
    randomize(in.core_out, rng_);
    in.clock_enable = rng_() & 0xF;
  }

  // one serial operation: strobes for one cycle, then back to idle
  void serial(bool shift, bool capture, bool update, bool si = false) {
    in.select_wir = true;
    in.shift = shift;
    in.capture = capture;
    in.update = update;
    in.si = si;
    step();
    in.select_wir = in.shift = in.capture = in.update = in.si = false;
  }
  // a code enters least significant bit first; the update makes it the instruction
  void load(unsigned code) {
    for (unsigned b = 0; b < 3; b++) serial(true, false, false, (code >> b) & 1);
    serial(false, false, true);
  }
  void wir_reset() {
    in.wrstn = false;
    step();
  }

  // bit helpers on the design's outputs
  bool wpo(unsigned i) const { return bit_of(top_->wpo, i); }
  bool core_chain_in(unsigned i) const { return bit_of(top_->core_chain_in, i); }
  bool core_in(unsigned n) const { return bit_of(top_->core_in, n); }
  bool terminal_out(unsigned n) const { return bit_of(top_->terminal_out, n); }

 private:
  void drive() {
    auto* t = top_.get();
    t->wsp_wrstn = in.wrstn;
    t->wsp_select_wir = in.select_wir;
    t->wsp_shift = in.shift;
    t->wsp_capture = in.capture;
    t->wsp_update = in.update;
    t->wsp_si = in.si;
    t->core_wrap_flush = in.flush;
    t->scan_enable = in.scan_enable;
    t->clock_enable = in.clock_enable & 0xF;
    put_bits(t->wpi, in.wpi);
    put_bits(t->core_chain_out, in.core_chain_out);
    put_bits(t->terminal_in, in.terminal_in);
    put_bits(t->core_out, in.core_out);
  }

  template <typename Port>
  void compare_bits(const char* name, const Port& port, const Bits& value, const Bits& unknown, unsigned count) {
    for (unsigned i = 0; i < count; i++) {
      if (unknown[i]) {
        unknown_bits++;
        continue;
      }
      compared_bits++;
      if (bit_of(port, i) != bool(value[i])) {
        error(std::string(name) + "[" + std::to_string(i) + "] " + std::to_string(bit_of(port, i)) +
              ", model " + std::to_string(value[i]) + " (instruction " + std::to_string(expected.instruction) +
              (in.flush ? ", override" : "") + ")");
        return;
      }
    }
  }

  void compare() {
    auto* t = top_.get();
    const auto& e = expected;
    if (!e.so_unknown && bool(t->wsp_so) != e.so) error("wsp_so " + std::to_string(t->wsp_so) + ", model " + std::to_string(e.so));
    if (bool(t->core_scan_enable) != e.core_scan_enable) error("core_scan_enable differs from the model");
    if (!e.instruction_unknown && unsigned(t->core_clock_enable) != e.core_clock_enable)
      error("core_clock_enable " + std::to_string(t->core_clock_enable) + ", model " + std::to_string(e.core_clock_enable) +
            " (instruction " + std::to_string(e.instruction) + ")");
    compare_bits("wpo", t->wpo, e.wpo, e.wpo_unknown, kChains);
    compare_bits("core_chain_in", t->core_chain_in, e.core_chain_in, e.core_chain_in_unknown, kChains);
    compare_bits("core_in", t->core_in, e.core_in, e.core_in_unknown, kInputs);
    compare_bits("terminal_out", t->terminal_out, e.terminal_out, e.terminal_out_unknown, kOutputs);
  }

  std::unique_ptr<Vbfs_wrapper_tb> top_;
  WrapperModel model_;
  uint64_t cycle_ = 0;
  int errors_ = 0;
  bool trace_ = std::getenv("WRAPPER_TRACE") != nullptr;
};

// the wrapper out of reset, with its instruction loaded and the override low
void start(Bench& b, unsigned code) {
  b.in.flush = true;
  b.wir_reset();
  b.steps(2);
  b.load(code);
  b.in.flush = false;
  b.step();
}

// every cell flushed to zero by shifting zeros under the override
void flush_cells(Bench& b) {
  bool random = b.random_parallel;
  b.random_parallel = false;
  b.in.flush = true;
  b.in.scan_enable = true;
  b.in.clock_enable = 0xF;
  std::fill(b.in.wpi.begin(), b.in.wpi.end(), 0);
  std::fill(b.in.core_chain_out.begin(), b.in.core_chain_out.end(), 0);
  b.steps(kInputs + kOutputs + 2);
  b.in.scan_enable = false;
  b.random_parallel = random;
}

}  // namespace

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  context->fatalOnError(false);
  Suite<Bench> suite{context.get()};
  std::printf("core wrapper, %s point: %u chains, %u inputs, %u outputs\n", kPointName, kChains, kInputs, kOutputs);

  suite.run("every code through the serial port", [](Bench& b) {
    bool ok = true;
    start(b, kBypass);
    flush_cells(b);
    b.in.flush = false;
    b.random_parallel = true;
    for (unsigned code = 0; code < 8; code++) {
      b.load(code);
      ok &= expect(b, b.model().wir_update() == code, "the model holds the code shifted in");
      for (int i = 0; i < 60; i++) {
        b.in.scan_enable = (i / 15) % 2;
        b.step();
      }
      // read the WIR back through the shift stage
      b.serial(false, true, false);
      unsigned read = 0;
      for (unsigned bit = 0; bit < 3; bit++) {
        read |= unsigned(b.top()->wsp_so) << bit;
        b.serial(true, false, false, 0);
      }
      ok &= expect(b, read == code, "capture and shift read the code back, least significant bit first");
    }
    return ok;
  });

  suite.run("WS_BYPASS gives wpo zero", [](Bench& b) {
    start(b, kBypass);
    b.random_parallel = true;
    bool ok = true;
    for (int i = 0; i < 300; i++) {
      b.in.scan_enable = (i / 20) % 2;
      b.step();
      auto* t = b.top();
      for (unsigned c = 0; c < kChains; c++) {
        if (b.wpo(c) || b.core_chain_in(c)) {
          ok &= expect(b, false, "wpo and core_chain_in zero in WS_BYPASS");
          break;
        }
      }
      (void)t;
    }
    return ok;
  });

  suite.run("WS_BYPASS passes the terminals and the enables", [](Bench& b) {
    start(b, kBypass);
    bool ok = true;
    for (int i = 0; i < 100; i++) {
      b.new_parallel_data();
      b.in.scan_enable = i % 3 == 0;
      b.step();
      // the outputs after the edge are combinational from the inputs just driven
      b.top()->clk = 0;
      b.top()->eval();
      for (unsigned n = 0; n < kInputs; n++)
        if (b.core_in(n) != bool(b.in.terminal_in[n])) ok &= expect(b, false, "core_in follows its terminal");
      for (unsigned n = 0; n < kOutputs; n++)
        if (b.terminal_out(n) != bool(b.in.core_out[n])) ok &= expect(b, false, "terminal_o follows the core output");
      ok &= expect(b, unsigned(b.top()->core_clock_enable) == b.in.clock_enable, "core clock enables passed");
    }
    return ok;
  });

  suite.run("secret inputs capture zero in WP_EXTEST", [](Bench& b) {
    bool ok = true;
    start(b, kExtest);
    flush_cells(b);
    b.in.flush = false;
    std::fill(b.in.terminal_in.begin(), b.in.terminal_in.end(), 1);
    b.in.scan_enable = false;
    b.in.clock_enable = 0xF;
    b.step();
    b.in.clock_enable = 0;
    b.step();
    for (unsigned n = 0; n < kInputs; n++) {
      ok &= expect(b, b.model().input_cell(n) == !secret(n), "model input cell after the capture");
      if (b.core_in(n) != !secret(n)) {
        ok &= expect(b, false, "input cell " + std::to_string(n) + (secret(n) ? " (secret) reads 0" : " reads 1"));
        break;
      }
    }
    // the cells also shift out zero for a secret input
    b.in.scan_enable = true;
    b.in.clock_enable = 0xF;
    b.steps(kInputs / kChains + 2);
    return ok;
  });

  suite.run("input cells hold at a capture in WP_INTEST and under the override", [](Bench& b) {
    bool ok = true;
    for (unsigned code : {kIntest, kBypass}) {
      start(b, code);
      flush_cells(b);
      // the override makes a WS_BYPASS wrapper act as WP_INTEST
      b.in.flush = code == kBypass;

      // ones shifted into every input cell
      std::fill(b.in.wpi.begin(), b.in.wpi.end(), 1);
      b.in.scan_enable = true;
      b.in.clock_enable = 0xF;
      b.steps(kInputs / kChains + 1);

      // a launch and a capture pulse with every terminal at zero
      std::fill(b.in.wpi.begin(), b.in.wpi.end(), 0);
      std::fill(b.in.terminal_in.begin(), b.in.terminal_in.end(), 0);
      b.in.scan_enable = false;
      b.steps(2);
      b.in.clock_enable = 0;
      b.step();
      for (unsigned n = 0; n < kInputs; n++) {
        ok &= expect(b, b.model().input_cell(n), "model input cell holds at the capture");
        if (!b.core_in(n)) {
          ok &= expect(b, false, "input cell " + std::to_string(n) + " holds its shifted one");
          break;
        }
      }
    }
    return ok;
  });

  suite.run("reserved codes act as WS_SAFE", [](Bench& b) {
    bool ok = true;
    for (unsigned code = 3; code < 8; code++) {
      start(b, kIntest);
      flush_cells(b);
      b.in.flush = false;
      // no capture while the code is shifted in, so the input cells stay flushed
      b.in.clock_enable = 0;
      b.load(code);
      Bits bypass(kChains, 0);
      for (int i = 0; i < 200; i++) {
        b.new_parallel_data();
        b.in.scan_enable = (i / 7) % 3 != 0;
        const WrapperModel::Inputs now = b.in;
        b.step();
        b.top()->clk = 0;
        b.top()->eval();
        for (unsigned n = 0; n < kOutputs; n++)
          if (b.terminal_out(n) != safe_bit(n)) ok &= expect(b, false, "terminal_o at SAFE_VALUE");
        ok &= expect(b, b.top()->core_clock_enable == 0, "core clock enables zero");
        for (unsigned c = 0; c < kChains; c++) {
          if (now.scan_enable && ((now.clock_enable >> (c % 4)) & 1)) bypass[c] = now.wpi[c];
          if (b.wpo(c) != bool(bypass[c]) || b.core_chain_in(c)) {
            ok &= expect(b, false, "wpo from the bypass flop of chain " + std::to_string(c));
            break;
          }
        }
        // the input cells hold, because the WBR clock enables are zero
        for (unsigned n = 0; n < kInputs; n++)
          if (b.core_in(n)) ok &= expect(b, false, "core_in from the flushed input cells");
      }
    }
    return ok;
  });

  suite.run("override acts as WP_INTEST and clears the bypass flops", [](Bench& b) {
    bool ok = true;
    for (unsigned code = 0; code < 8; code++) {
      start(b, code);
      b.random_parallel = true;
      b.in.scan_enable = true;
      b.steps(10);
      b.in.flush = true;
      for (int i = 0; i < 30; i++) {
        b.in.scan_enable = i % 5 != 0;
        b.step();
        ok &= expect(b, b.expected.instruction == kIntest, "WP_INTEST under the override");
      }
      b.random_parallel = false;
      b.in.flush = false;
      b.in.scan_enable = false;
      b.step();
      if (WrapperModel::decode(code) == kSafe) {
        for (unsigned c = 0; c < kChains; c++)
          if (b.wpo(c)) ok &= expect(b, false, "bypass flops cleared by the override");
      }
      b.random_parallel = false;
    }
    return ok;
  });

  suite.run("wsp_wrstn in mid-operation", [](Bench& b) {
    bool ok = true;
    std::mt19937_64 rng(seed_serial_traffic);
    for (int at = 0; at < 5; at++) {
      for (unsigned code : {kIntest, kExtest, kSafe, 5u}) {
        start(b, code);
        b.random_parallel = true;
        b.in.scan_enable = true;
        b.steps(5);
        unsigned next = rng() & 7;
        // shift part of the next code, then reset the WIR in a strobe cycle or between strobes
        for (int bit = 0; bit < at && bit < 3; bit++) b.serial(true, false, false, (next >> bit) & 1);
        b.in.wrstn = false;
        if (at == 3) {
          b.in.select_wir = b.in.update = true;
        } else if (at == 4) {
          b.in.select_wir = b.in.capture = true;
        }
        b.step();
        b.in.select_wir = b.in.update = b.in.capture = false;
        // the WIR cleared at once: the cycle of the reset already ran as WS_BYPASS
        ok &= expect(b, b.model().wir_update() == 0 && b.model().wir_shift() == 0, "model WIR cleared");
        b.top()->clk = 0;
        b.top()->eval();
        ok &= expect(b, !b.top()->wsp_so, "wsp_so zero after the reset");
        for (unsigned c = 0; c < kChains; c++)
          if (b.wpo(c)) ok &= expect(b, false, "wpo zero in WS_BYPASS after the reset");
        b.steps(20);
        b.random_parallel = false;
      }
    }
    // a WIR reset also clears the bypass flops
    start(b, kSafe);
    b.in.scan_enable = true;
    b.in.clock_enable = 0xF;
    std::fill(b.in.wpi.begin(), b.in.wpi.end(), 1);
    b.step();
    b.in.scan_enable = false;
    b.wir_reset();
    b.load(kSafe);
    b.step();
    b.top()->clk = 0;
    b.top()->eval();
    for (unsigned c = 0; c < kChains; c++)
      if (b.wpo(c)) ok &= expect(b, false, "bypass flops cleared by wsp_wrstn");
    return ok;
  });

  bool has_empty_chain = false;
  {
    bfs::WrapperModel probe(make_config());
    for (unsigned c = 0; c < kChains; c++) has_empty_chain |= probe.boundary_length(c, kExtest) == 0;
  }
  if (has_empty_chain) {
    suite.run("empty WP_EXTEST chains give wpo zero", [](Bench& b) {
      bool ok = true;
      start(b, kExtest);
      b.random_parallel = true;
      for (int i = 0; i < 300; i++) {
        b.in.scan_enable = (i / 9) % 2;
        b.step();
        for (unsigned c = 0; c < kChains; c++)
          if (b.model().boundary_length(c, kExtest) == 0 && b.wpo(c))
            ok &= expect(b, false, "wpo of empty chain " + std::to_string(c) + " zero");
      }
      return ok;
    });
  } else {
    std::printf("no chain of this point is empty in WP_EXTEST, so the empty chain case runs at the narrow point\n");
  }

  suite.run("random traffic", [](Bench& b) {
    std::mt19937_64 rng(seed_random_traffic);
    b.rng_.seed(seed_random_traffic + 1);
    b.random_parallel = true;
    b.in.flush = true;
    b.wir_reset();
    int loads = 0, resets = 0;
    for (int i = 0; i < 40000; i++) {
      unsigned pick = rng() % 100;
      if (rng() % 40 == 0) b.in.flush = !b.in.flush;
      if (rng() % 12 == 0) b.in.scan_enable = !b.in.scan_enable;
      if (pick < 3) {
        b.load(rng() & 7);
        loads++;
      } else if (pick < 4) {
        b.wir_reset();
        resets++;
      } else if (pick < 12) {
        b.serial(true, false, false, rng() & 1);
      } else if (pick < 15) {
        b.serial(false, true, false);
      } else if (pick < 17) {
        b.serial(false, false, true);
      } else if (pick < 20) {
        // strobes without select do nothing
        b.in.shift = rng() & 1;
        b.in.capture = !b.in.shift && (rng() & 1);
        b.in.update = !b.in.shift && !b.in.capture;
        b.in.si = rng() & 1;
        b.step();
        b.in.shift = b.in.capture = b.in.update = b.in.si = false;
      } else {
        b.step();
      }
    }
    std::printf("  %d loads, %d WIR resets; cycles in WS_BYPASS %llu, WP_INTEST %llu, WP_EXTEST %llu, WS_SAFE %llu\n",
                loads, resets, (unsigned long long)b.instruction_cycles[0], (unsigned long long)b.instruction_cycles[1],
                (unsigned long long)b.instruction_cycles[2], (unsigned long long)b.instruction_cycles[3]);
    std::printf("  %llu output bits compared, %llu left out as unknown\n", (unsigned long long)b.compared_bits,
                (unsigned long long)b.unknown_bits);
    bool mix = true;
    for (auto count : b.instruction_cycles) mix &= count > 1000;
    return expect(b, mix, "every instruction ran") &&
           expect(b, b.unknown_bits * 100 < b.compared_bits, "under one percent of the output bits unknown");
  });

  std::printf("%d passed, %d failed\n", suite.passed, suite.failed);
  return suite.failed ? 1 : 0;
}
