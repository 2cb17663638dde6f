#include "lbist_dump.h"

#include <algorithm>
#include <cstdio>
#include <exception>

#include "bench.h"
#include "complex_model.h"
#include "lbist_model.h"

namespace bfs {

namespace {

// run of the measurement: one seed of 4,096 patterns over the longest wrapper chain
constexpr uint64_t kMeasureSeed = 0x5EED0F0A11C0FFEEull;
constexpr unsigned kMeasurePatterns = 4096;
constexpr unsigned kMeasureDead = 1;
constexpr unsigned kMeasureGap = 0;
// one core per seed: the seeds of cores 1 and up run a few patterns each
constexpr uint64_t kOtherCoreSeedBase = 0x5EED0F0A11C00000ull;
constexpr unsigned kOtherCorePatterns = 64;

std::string hex(const Bits &bits) {
  std::string text;
  for (size_t top = (bits.size() + 3) / 4; top-- > 0;) {
    unsigned digit = 0;
    for (unsigned k = 0; k < 4; k++) {
      const size_t index = 4 * top + k;
      if (index < bits.size() && bits[index]) digit |= 1u << k;
    }
    text += "0123456789abcdef"[digit];
  }
  return text;
}

Bits words_bits(const uint32_t *words, unsigned width) {
  Bits bits(width);
  for (unsigned k = 0; k < width; k++) bits[k] = (words[k / 32] >> (k % 32)) & 1;
  return bits;
}

Bits first_chains(const Bits &bits, unsigned chains) { return Bits(bits.begin(), bits.begin() + chains); }

// cells of wrapper chain i from its input: input cells, core chain, output cells
std::string chain_cells(const WrapperModel &wrapper, unsigned chain, unsigned core_length) {
  const unsigned chains = wrapper.num_chains();
  std::string text;
  for (unsigned n : wrapper.input_cells(chain)) text += " in" + std::to_string(n);
  for (unsigned p = 0; p < core_length; p++) text += " core" + std::to_string(p * chains + chain);
  for (unsigned n : wrapper.output_cells(chain)) text += " out" + std::to_string(n);
  return text;
}

}  // namespace

LbistDump::LbistDump(const std::string &path, unsigned chains)
    : out_(path), chains_(chains), wrapper_(ComplexModel::wrapper_config(chains)) {
  // WS_BYPASS from the WIR check of the boot flush
  wrapper_.set_wir(kWsBypass, kWsBypass);
  wrapper_.clear_cells();
}

LbistDump::~LbistDump() { flush_hold(); }

void LbistDump::config(const std::string &key, const std::string &value) {
  out_ << "config " << key << ' ' << value << '\n';
}

void LbistDump::flush_hold() {
  if (hold_count_) out_ << "H " << hold_scan_enable_ << ' ' << hold_count_ << '\n';
  hold_count_ = 0;
}

// the values core 0 and its wrapper take at the coming rising edge, recorded while the core is quiesced
void LbistDump::sample(Bench &bench) {
  Vtb_top &top = *bench.top;
  const Bits chain_in = first_chains(bench.chain_in(), chains_);
  WrapperModel::Inputs port = wrapper_.idle_inputs();
  port.wrstn = top.wsp_wrstn;
  port.select_wir = top.wsp_select_wir;
  port.shift = top.wsp_shift;
  port.capture = top.wsp_capture;
  port.update = top.wsp_update;
  port.si = top.wsp_si;
  port.flush = top.core_wrap_flush;
  port.scan_enable = top.core_scan_enable;
  port.clock_enable = top.core_clock_enable & 0xF;
  port.wpi = chain_in;
  Bits bypass(chains_);
  for (unsigned i = 0; i < chains_; i++) bypass[i] = wrapper_.bypass(i);
  const std::string wir = std::to_string(wrapper_.wir_shift()) + ' ' + std::to_string(wrapper_.wir_update()) + ' ' +
                          hex(bypass);
  wrapper_.clock(port);
  if (!top.quiesce_req || !top.rst_n) return;
  edges++;

  const uint32_t data = top.mission_data;
  std::string side = std::to_string(top.quiesce_req) + ' ' + std::to_string(top.mission_valid) + ' ' +
                     std::to_string(top.secret_load) + ' ' + hex(words_bits(&data, 32)) + ' ' +
                     hex(words_bits(top.secret_data.data(), 128));
  for (bool pin : {port.wrstn, port.select_wir, port.shift, port.capture, port.update, port.si, port.flush})
    side += pin ? " 1" : " 0";
  if (side != side_ || wir != wir_) {
    flush_hold();
    if (side != side_) out_ << "I " << side << '\n';
    if (wir != wir_) out_ << "W " << wir << '\n';
    side_ = side;
    wir_ = wir;
  }

  const unsigned scan_enable = top.core_scan_enable;
  const unsigned enable = top.core_clock_enable & 0xF;
  if (enable == 0) {
    if (hold_count_ && hold_scan_enable_ != scan_enable) flush_hold();
    hold_scan_enable_ = scan_enable;
    hold_count_++;
    return;
  }
  flush_hold();
  if (scan_enable && enable == 0xF)
    out_ << "S " << hex(chain_in) << ' ' << hex(first_chains(bench.chain_out(), chains_)) << '\n';
  else
    out_ << "E " << scan_enable << ' ' << std::hex << enable << std::dec << ' ' << hex(chain_in) << '\n';
}

int dump_lbist(const char *path, bool one_core_per_seed) {
  BenchOptions options;
  options.watchdog_cycles = 6000000;
  Bench b("dump_lbist", options, default_personality());
  ComplexModel reference(b.config.num_chains, b.config.num_cores, b.core_chain_length);
  reference.set_instructions(kWpIntest);
  reference.set_override(false);
  const unsigned chains = reference.chains_per_core();
  const unsigned length = reference.longest_chain();
  LbistDump dump(path, chains);
  bool done = false;
  try {
    b.power_on(build_otp(default_personality(), b.config.rs_t));
    b.wait_boot();
    uint32_t codes = 0;
    for (unsigned k = 0; k < b.config.num_cores; k++) codes |= kWpIntest << (3 * k);
    dump.config("core", "0");
    dump.config("chains", std::to_string(chains));
    dump.config("chain_length", std::to_string(length));
    dump.config("core_chain_length", std::to_string(b.core_chain_length));
    dump.config("instructions", "WP_INTEST in each of " + std::to_string(b.config.num_cores) + " cores");
    dump.config("seed", "0x5eed0f0a11c0ffee");
    dump.config("patterns", std::to_string(kMeasurePatterns));
    const unsigned seeds = one_core_per_seed ? std::min(b.config.num_cores, kLbistSeeds) : 1;
    if (one_core_per_seed)
      dump.config("schedule", "one core per seed with stagger, seed i runs core i, " +
                                  std::to_string(kOtherCorePatterns) + " patterns in each seed after the first");
    dump.config("timing", "L " + std::to_string(length) + " D " + std::to_string(kMeasureDead) + " G " +
                              std::to_string(kMeasureGap));
    dump.config("lbist_mask", "empty");
    for (unsigned i = 0; i < chains; i++)
      dump.config("chain", std::to_string(i) + chain_cells(reference.wrapper(0), i, b.core_chain_length));
    b.config_write(kCfgScan, length | (b.config.min_fill() << 16));
    b.config_write(kCfgTiming, kMeasureDead | (kMeasureGap << 8) | (64u << 16));
    b.config_write(kCfgLbist, seeds);
    b.config_write(kCfgWrapper, codes);
    uint64_t total = 0;
    for (unsigned i = 0; i < seeds; i++) {
      const uint64_t seed = i == 0 ? kMeasureSeed : kOtherCoreSeedBase + i;
      const uint32_t count = i == 0 ? kMeasurePatterns : kOtherCorePatterns;
      const uint32_t skip = one_core_per_seed ? ((1u << b.config.num_cores) - 1) & ~(1u << i) : 0;
      b.config_write(kCfgSeedBase + 2 * i, uint32_t(seed));
      b.config_write(kCfgSeedBase + 2 * i + 1, uint32_t(seed >> 32));
      b.config_write(kCfgCountBase + i, count | skip << kSkipShift);
      total += count;
    }
    b.config_write(kCfgMode, kModeLbist | (one_core_per_seed ? kModeStaggerBit : 0));
    b.monitors.push_back([&dump](Bench &bench) { dump.sample(bench); });
    b.authenticate(kLevelLbist);
    done = b.run_until([&] { return dump.edges > 0 && !b.top->quiesce_req; },
                       total * (8 * length + 64) + uint64_t(seeds) * 8 * length + 200000);
    b.monitors.clear();
  } catch (const std::exception &e) {
    b.fail(e.what());
  }
  b.monitors.clear();
  if (!done) b.fail("the LBIST session did not return to mission");
  if (!dump.good()) b.fail(std::string("cannot write ") + path);
  const bool ok = b.errors == 0;
  std::printf("lbist dump: %llu edges to %s\n%d passed, %d failed\n", (unsigned long long)dump.edges, path,
              ok ? 1 : 0, ok ? 0 : 1);
  return ok ? 0 : 1;
}

}  // namespace bfs
