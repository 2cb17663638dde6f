#include "wrapper_env.h"

#include <algorithm>
#include <cstdio>
#include <map>
#include <random>
#include <sstream>

#include "apb_model.h"
#include "tests.h"

namespace bfs {

namespace {

// cycles from update-dr until a command acts in the clk domain
constexpr uint64_t kCrossing = 16;
// a rise of the override is followed by the WIR check of its flush after the dead cycles
constexpr uint64_t kRiseToCheck = 64;

std::string hex_text(uint32_t value) {
  char text[16];
  std::snprintf(text, sizeof text, "0x%08x", value);
  return text;
}

}  // namespace

// codes

uint32_t codes_word(const Codes &codes) {
  uint32_t word = 0;
  for (unsigned k = 0; k < codes.size(); k++) word |= (codes[k] & 7u) << (kWirBits * k);
  return word;
}

Codes uniform_codes(unsigned cores, unsigned code) { return Codes(cores, code); }

Codes one_core(unsigned cores, unsigned core, unsigned code, unsigned others) {
  Codes codes(cores, others);
  codes[core] = code;
  return codes;
}

std::string codes_text(const Codes &codes) {
  static const char *names[] = {"BYPASS", "INTEST", "EXTEST", "SAFE"};
  std::string text;
  for (unsigned k = 0; k < codes.size(); k++) {
    if (k) text += ' ';
    text += codes[k] < 4 ? names[codes[k]] : "reserved" + std::to_string(codes[k]);
  }
  return text;
}

WrapperFlags wrapper_flags(const Status &status) {
  WrapperFlags flags;
  flags.load_failed = status.wrapper_load_failed;
  flags.check_failed = status.wrapper_check_failed;
  flags.config_error = status.wrapper_config_error;
  return flags;
}

uint32_t WrapperStatus::word() const {
  return (load_cores & 0xFF) | ((check_cores & 0xFF) << 8) | (uint32_t(load_failed) << 16) |
         (uint32_t(check_failed) << 17) | (uint32_t(flush_override) << 18);
}

WrapperStatus WrapperStatus::decode(uint32_t word) {
  WrapperStatus s;
  s.load_cores = word & 0xFF;
  s.check_cores = (word >> 8) & 0xFF;
  s.load_failed = (word >> 16) & 1;
  s.check_failed = (word >> 17) & 1;
  s.flush_override = (word >> 18) & 1;
  return s;
}

// WIR chain

void WirChain::reset() {
  for (unsigned k = 0; k < cores(); k++) {
    if (stuck(faults_.reset_stuck, k)) continue;
    shift_[k] = update_[k] = 0;
    shift_known_[k] = update_known_[k] = 7;
  }
}

unsigned WirChain::code(unsigned core) const {
  return update_[core] | (stuck(faults_.update_stuck, core) ? 1u : 0u);
}

bool WirChain::known(unsigned core) const {
  const unsigned wanted = stuck(faults_.update_stuck, core) ? 6u : 7u;
  return (update_known_[core] & wanted) == wanted;
}

bool WirChain::input(unsigned core, bool si, bool &known) const {
  bool value = si;
  known = true;
  for (unsigned k = 0; k < core; k++) {
    if (stuck(faults_.skip, k)) continue;
    value = shift_[k] & 1;
    known = shift_known_[k] & 1;
  }
  return value;
}

bool WirChain::so() const {
  if (faults_.so_stuck) return faults_.so_stuck_value;
  bool known = true;
  return input(cores(), false, known);
}

bool WirChain::so_known() const {
  if (faults_.so_stuck) return true;
  bool known = true;
  // with every wrapper skipped the port's own wsp_si comes back, which the checker does not follow
  bool all_skipped = true;
  for (unsigned k = 0; k < cores(); k++) all_skipped = all_skipped && stuck(faults_.skip, k);
  if (all_skipped) return false;
  input(cores(), false, known);
  return known;
}

void WirChain::clock(bool shift, bool capture, bool update, bool si) {
  const unsigned n = cores();
  if (shift) {
    std::vector<unsigned> next(n), next_known(n);
    for (unsigned k = 0; k < n; k++) {
      bool known = true;
      const bool in = input(k, si, known);
      next[k] = (shift_[k] >> 1) | (unsigned(in) << 2);
      next_known[k] = (shift_known_[k] >> 1) | (unsigned(known) << 2);
    }
    shift_ = next;
    shift_known_ = next_known;
  }
  if (capture)
    for (unsigned k = 0; k < n; k++) {
      shift_[k] = code(k);
      shift_known_[k] = update_known_[k] | (stuck(faults_.update_stuck, k) ? 1u : 0u);
    }
  if (update)
    for (unsigned k = 0; k < n; k++) {
      update_[k] = shift_[k];
      update_known_[k] = shift_known_[k];
    }
}

// operations

std::string WspOperation::step() const {
  const unsigned n = unsigned(codes.size());
  if (kind == kCheck) return "WIR check";
  if (complete) return "complete";
  if (cycles == 0) return "before the load";
  const unsigned last = cycles - 1;
  if (last < 3 * n) return "shift-in";
  if (last == 3 * n) return "update";
  if (last == 3 * n + 1) return "capture";
  return "read-back";
}

WspChecker::WspChecker(unsigned cores) : cores_(cores), chain_(cores) {}

void WspChecker::report(Bench &b, const std::string &message) {
  if (reported_++ < 12) b.fail("wrapper port: " + message);
}

Codes WspChecker::instructions() const {
  Codes codes(cores_);
  for (unsigned k = 0; k < cores_; k++) codes[k] = chain_.code(k);
  return codes;
}

bool WspChecker::all_bypass() const {
  for (unsigned k = 0; k < cores_; k++)
    if (!chain_.known(k) || chain_.code(k) != kWsBypass) return false;
  return true;
}

std::vector<WspOperation> WspChecker::since(size_t mark) const {
  return std::vector<WspOperation>(operations.begin() + std::min(mark, operations.size()), operations.end());
}

const WspOperation *WspChecker::last(WspOperation::Kind kind) const {
  for (size_t i = operations.size(); i-- > 0;)
    if (operations[i].kind == kind) return &operations[i];
  return nullptr;
}

void WspChecker::start(Bench &b, WspOperation::Kind kind) {
  current_ = WspOperation{};
  current_.kind = kind;
  current_.start = kind == WspOperation::kCheck ? b.cycle - 1 : b.cycle;
  current_.codes.assign(cores_, 0);
  phase_ = kind == WspOperation::kCheck ? kCheck : kLoad;
  position_ = kind == WspOperation::kCheck ? 1 : 0;
  if (kind == WspOperation::kCheck) rise_pending_ = 0;
}

void WspChecker::finish(Bench &b, bool complete) {
  WspOperation &op = current_;
  const unsigned n = cores_;
  op.complete = complete;
  op.end = b.cycle;
  op.cycles = op.kind == WspOperation::kCheck ? position_ : position_;
  // expected read-back: s(j) for a load, zero for a check
  Bits expected(3 * n, 0);
  if (op.kind == WspOperation::kLoad)
    for (unsigned j = 0; j < 3 * n; j++) expected[j] = (op.codes[n - 1 - j / 3] >> (j % 3)) & 1;
  op.passed = complete && op.readback.size() == 3 * n;
  op.predicted_pass = op.passed;
  for (unsigned j = 0; j < op.readback.size(); j++) {
    if (op.readback[j] != expected[j]) {
      op.passed = false;
      op.cores |= 1u << (n - 1 - j / 3);
    }
    if (op.predicted[j] != expected[j]) {
      op.predicted_pass = false;
      op.predicted_cores |= 1u << (n - 1 - j / 3);
    }
  }
  operations.push_back(op);
  phase_ = kIdle;

  // STATUS bits 61 and 62 follow the WIR chain's prediction of each operation that ran to its end
  if (!complete) return;
  if (!op.predicted_known) {
    report(b, std::string("the WIR chain cannot predict the ") + (op.kind == WspOperation::kLoad ? "load" : "WIR check") +
                  " ending at cycle " + std::to_string(b.cycle));
  } else if (op.kind == WspOperation::kLoad) {
    b.model.wrapper_load_done(op.predicted_cores);
  } else {
    b.model.wrapper_check_done(op.predicted_cores);
  }
}

void WspChecker::check_cycle(Bench &b, bool shift, bool capture, bool update, bool si, bool so) {
  const unsigned n = cores_;
  if (position_ == 1) {
    if (!capture) report(b, "WIR check cycle 1 without wsp_capture");
  } else if (position_ <= 3 * n + 1) {
    if (!shift) report(b, "WIR check cycle " + std::to_string(position_) + " without wsp_shift");
    current_.readback.push_back(so);
    current_.predicted.push_back(chain_.so());
    current_.predicted_known = current_.predicted_known && chain_.so_known();
  } else {
    report(b, "WIR check longer than " + std::to_string(3 * n + 1) + " pin cycles");
  }
  if (update) report(b, "wsp_update in a WIR check");
  if (si) report(b, "wsp_si high in a WIR check");
  position_++;
}

void WspChecker::load_cycle(Bench &b, bool shift, bool capture, bool update, bool si, bool so) {
  const unsigned n = cores_;
  const unsigned p = position_;
  auto s = [&](unsigned j) { return bool((current_.codes[n - 1 - j / 3] >> (j % 3)) & 1); };
  if (p < 3 * n) {
    if (!shift) report(b, "load cycle " + std::to_string(p) + " without wsp_shift");
    current_.codes[n - 1 - p / 3] |= unsigned(si) << (p % 3);
  } else if (p == 3 * n) {
    if (!update || si) report(b, "load cycle 3N without wsp_update alone");
  } else if (p == 3 * n + 1) {
    if (!capture || si) report(b, "load cycle 3N + 1 without wsp_capture alone");
  } else if (p <= 6 * n + 1) {
    const unsigned j = p - 3 * n - 2;
    if (!shift) report(b, "read-back cycle " + std::to_string(j) + " without wsp_shift");
    if (si != !s(j)) report(b, "read-back cycle " + std::to_string(j) + " shifts in " + std::to_string(si) + ", not the complement of s(j)");
    current_.readback.push_back(so);
    current_.predicted.push_back(chain_.so());
    current_.predicted_known = current_.predicted_known && chain_.so_known();
  } else {
    report(b, "load longer than 6N + 2 pin cycles");
  }
  position_++;
}

void WspChecker::sample(Bench &b) {
  auto &top = *b.top;
  const bool rst = top.rst_n;
  const bool wrstn = top.wsp_wrstn;
  const bool select = top.wsp_select_wir;
  const bool shift = top.wsp_shift;
  const bool capture = top.wsp_capture;
  const bool update = top.wsp_update;
  const bool si = top.wsp_si;
  const bool so = top.wsp_so;
  const bool flush = top.core_wrap_flush;
  const bool strobe = top.scan_strobe;
  const bool quiesce = top.quiesce_req;
  const unsigned clock_enable = top.core_clock_enable & 0xF;
  const bool pins_out = top.scan_out != 0;

  if (!rst) {
    if (wrstn || select || shift || capture || update || si) report(b, "wrapper port not at rest in reset");
    if (!flush) report(b, "core_wrap_flush low in reset");
    if (phase_ == kCheck || phase_ == kLoad) finish(b, false);
    chain_.reset();
    phase_ = kIdle;
    booting_ = true;
    in_reset_ = true;
    bypass_session_ = false;
    override_ = true;
    previous_quiesce_ = true;
    rise_pending_ = 0;
    return;
  }
  in_reset_ = false;

  // wsp_wrstn clears at once, so the cycle's wsp_so already shows it
  if (!wrstn) chain_.reset();
  if (compare_so && chain_.so_known() && so != chain_.so())
    report(b, "wsp_so " + std::to_string(so) + " at cycle " + std::to_string(b.cycle) + ", WIR chain gives " +
           std::to_string(chain_.so()));

  // the override
  const bool active = select || shift || capture || update || !wrstn;
  if (!flush && active) report(b, "wrapper port operation with the override low");
  if (!flush) override_low_cycles++;
  if (flush && (strobe || pins_out)) report(b, "scan pins active while the override is high");
  if (flush && !quiesce) report(b, "override high with quiesce_req low");
  if (!quiesce) {
    for (unsigned k = 0; k < cores_; k++)
      if (chain_.known(k) && chain_.code(k) != kWsBypass) {
        report(b, "wrapper " + std::to_string(k) + " decodes code " + std::to_string(chain_.code(k)) + " in mission");
        break;
      }
  }
  if (override_ && !flush) {
    Fall fall{b.cycle, kFallSession, {}};
    const WspOperation *op = operations.empty() ? nullptr : &operations.back();
    const bool quiesce_fall = !quiesce && previous_quiesce_;
    if (phase_ != kIdle) report(b, "override fell during an operation");
    if (!op || !op->complete || !op->passed) {
      report(b, "override fell at cycle " + std::to_string(b.cycle) + " without a passed load or WIR check before it");
    } else if (!rises.empty() && op->start < rises.back()) {
      report(b, "override fell at cycle " + std::to_string(b.cycle) + " with no load or WIR check since it rose");
    }
    if (quiesce_fall) {
      fall.kind = kFallMission;
      if (op && op->kind != WspOperation::kCheck) report(b, "override fell into mission after a load, not a WIR check");
    } else if (op && op->kind == WspOperation::kLoad) {
      fall.kind = kFallSession;
      fall.codes = op->codes;
      if (clock_enable != 0 || strobe) report(b, "clock enables in the cycle the override fell");
      for (unsigned k = 0; k < cores_; k++)
        if (chain_.known(k) && chain_.code(k) != WrapperModel::decode(op->codes[k]) &&
            chain_.code(k) != op->codes[k])
          report(b, "wrapper " + std::to_string(k) + " decodes " + std::to_string(chain_.code(k)) +
                 " when the override falls, loaded " + std::to_string(op->codes[k]));
    } else {
      fall.kind = kFallBypassSession;
      bypass_session_ = true;
      if (!all_bypass()) report(b, "override fell into a WS_BYPASS session with a WIR not in WS_BYPASS");
    }
    falls.push_back(fall);
  }
  if (bypass_session_ && !flush && clock_enable != 0) report(b, "core clock enables in a memory BIST or enrollment session");
  if (!override_ && flush) {
    bypass_session_ = false;
    rises.push_back(b.cycle);
    rise_pending_ = b.cycle;
  }
  if (rise_pending_ && b.cycle > rise_pending_ + kRiseToCheck) {
    report(b, "override rose at cycle " + std::to_string(rise_pending_) + " and no WIR check followed within " +
           std::to_string(kRiseToCheck) + " cycles");
    rise_pending_ = 0;
  }
  override_ = flush;
  previous_quiesce_ = quiesce;

  // strobes
  const unsigned count = unsigned(shift) + unsigned(capture) + unsigned(update);
  if (count > 1) report(b, "two wrapper strobes in one cycle");
  if (count && !select) report(b, "wrapper strobe without wsp_select_wir");
  if (select && count == 0) report(b, "wsp_select_wir high without a strobe");
  if (count && strobe) report(b, "wrapper strobe in a scan_strobe cycle");
  if (count) strobes++;

  // operations
  switch (phase_) {
    case kIdle:
    case kResetLow:
      if (!wrstn) {
        if (phase_ == kResetLow && !booting_) report(b, "wsp_wrstn low for more than one cycle");
        if (select) report(b, "wsp_select_wir high with wsp_wrstn low");
        phase_ = kResetLow;
      } else if (phase_ == kResetLow) {
        // after rst_n the pin may rise before the boot flush starts its own pulse
        if (!select) {
          if (!booting_) report(b, "wsp_wrstn pulse without the capture of a WIR check after it");
          phase_ = kIdle;
        } else {
          start(b, WspOperation::kCheck);
          check_cycle(b, shift, capture, update, si, so);
        }
        booting_ = false;
      } else if (select) {
        if (!shift) report(b, "operation starts without a wsp_wrstn pulse or a shift");
        start(b, WspOperation::kLoad);
        if (clock_enable != 0) report(b, "chains not still in a load");
        load_cycle(b, shift, capture, update, si, so);
      }
      break;
    case kCheck:
      if (!wrstn) {
        report(b, "wsp_wrstn low inside a WIR check");
        finish(b, false);
        phase_ = kResetLow;
      } else if (!select) {
        if (position_ != 3 * cores_ + 2) report(b, "WIR check cut after " + std::to_string(position_) + " pin cycles");
        finish(b, position_ == 3 * cores_ + 2);
      } else {
        check_cycle(b, shift, capture, update, si, so);
      }
      break;
    case kLoad:
      if (!wrstn || !select) {
        finish(b, position_ == 6 * cores_ + 2);
        if (!wrstn) phase_ = kResetLow;
      } else {
        if (clock_enable != 0 || strobe || pins_out) report(b, "chains or pins not still in a load");
        load_cycle(b, shift, capture, update, si, so);
      }
      break;
  }

  chain_.clock(select && shift, select && capture, select && update, si);
}

std::shared_ptr<WspChecker> wrapper_port_checker(Bench &b) {
  static std::map<const Bench *, std::weak_ptr<WspChecker>> checkers;
  std::shared_ptr<WspChecker> checker = checkers[&b].lock();
  if (checker) return checker;
  checker = std::make_shared<WspChecker>(b.config.num_cores);
  checkers[&b] = checker;
  b.monitors.push_back([checker](Bench &bb) { checker->sample(bb); });
  return checker;
}

// secret cells

SecretMonitor::SecretMonitor(unsigned cores, unsigned chains_per_core, unsigned core_chain_length)
    : cores_(cores), chains_(chains_per_core), core_length_(core_chain_length) {}

unsigned SecretMonitor::length(unsigned code, unsigned chain) const {
  const unsigned inputs = chain < ComplexModel::kInputs ? (ComplexModel::kInputs - 1 - chain) / chains_ + 1 : 0;
  const unsigned outputs = chain < ComplexModel::kOutputs ? (ComplexModel::kOutputs - 1 - chain) / chains_ + 1 : 0;
  if (code == kWpIntest) return inputs + core_length_ + outputs;
  if (code == kWpExtest) return inputs + outputs;
  return 0;
}

void SecretMonitor::sample(Bench &b) {
  auto &top = *b.top;
  if (!top.rst_n || top.core_wrap_flush) {
    captured_ = false;
    return;
  }
  const bool scan_enable = top.core_scan_enable;
  const unsigned enables = top.core_clock_enable & 0xF;
  if (!scan_enable && enables) {
    captured_ = true;
    shifts_ = 0;
    return;
  }
  if (!(scan_enable && enables == 0xF) || !captured_) return;
  const Bits out = b.chain_out();
  for (unsigned k = 0; k < cores_ && k < codes_.size(); k++) {
    const unsigned code = codes_[k];
    // input cells hold at a capture in WP_INTEST, so only WP_EXTEST unloads captured terminals
    if (code != kWpExtest) continue;
    for (unsigned i = 0; i < chains_; i++) {
      const unsigned len = length(code, i);
      const unsigned inputs = i < ComplexModel::kInputs ? (ComplexModel::kInputs - 1 - i) / chains_ + 1 : 0;
      if (shifts_ >= len || len - 1 - shifts_ >= inputs) continue;
      const unsigned n = i + (len - 1 - shifts_) * chains_;
      const bool bit = out[k * chains_ + i];
      if (n >= ComplexModel::kInSecretData) {
        secret_bits_checked++;
        if (bit && reported_++ < 6)
          b.fail("secret input cell " + std::to_string(n) + " of core " + std::to_string(k) + " unloads a one");
      } else if (n == ComplexModel::kInSecretLoad && k == 0 && expect_secret_load) {
        plain_bits_checked++;
        if (!bit && reported_++ < 6) b.fail("secret_load input cell of core 0 unloads a zero while driven high");
      }
    }
  }
  shifts_++;
}

// environment

WrapperEnv::WrapperEnv(Bench &bench) : b(bench) {
  cores = b.config.num_cores;
  port = wrapper_port_checker(b);
  complex = std::make_shared<CoreChecker>(b);
  auto model = complex;
  b.monitors.push_back([model](Bench &bb) { model->sample(bb); });
}

void WrapperEnv::apply_faults() {
  b.set_complex_faults(faults);
  port->set_faults(faults);
}

void WrapperEnv::clear_faults() {
  faults = ComplexFaults{};
  apply_faults();
}

void WrapperEnv::set_tap_codes(const Codes &codes) {
  const uint32_t word = codes_word(codes);
  b.config_write(kCfgWrapper, word);
  b.model.config_write(kCfgWrapper, word);
}

uint32_t WrapperEnv::read_tap_word(unsigned address) {
  uint32_t data = 0;
  b.config_read(address, data);
  return data;
}

WrapperStatus WrapperEnv::read_status_tap() { return WrapperStatus::decode(read_tap_word(kCfgWrapperStatus)); }

ApbAgent::Result WrapperEnv::apb(bool write, unsigned address, uint32_t data) {
  b.run_until([&] { return !b.apb.busy(); }, 64);
  b.apb_start(write, address, data, 0, 0xF);
  b.run_until([&] { return !b.apb.busy(); }, 64);
  if (!b.apb.result.done) b.fail("APB access to " + hex_text(address) + " never completed");
  return b.apb.result;
}

WrapperStatus WrapperEnv::read_status_apb() {
  const ApbAgent::Result r = apb(false, kApbWrapperStatus);
  b.check(!r.error, "WRAPPER_STATUS read over APB raised pslverr");
  return WrapperStatus::decode(r.data);
}

bool WrapperEnv::check_status(const std::string &where, const WrapperFlags &expected, const StatusMask &mask) {
  // tck may have been stopped, so the first capture can hold an older snapshot
  b.read_status();
  const Status seen = b.read_status();
  const WrapperFlags flags = wrapper_flags(seen);
  bool ok = true;
  auto flag = [&](const char *name, bool want, bool got) {
    if (want != got) {
      b.fail(where + ": STATUS " + name + " " + std::to_string(got) + ", expected " + std::to_string(want));
      ok = false;
    }
  };
  flag("wrapper_load_failed", expected.load_failed, flags.load_failed);
  flag("wrapper_check_failed", expected.check_failed, flags.check_failed);
  flag("wrapper_config_error", expected.config_error, flags.config_error);
  const std::string diff = status_diff(b.model.expected_status(), seen, mask);
  if (!diff.empty()) {
    b.fail(where + ": status " + diff);
    ok = false;
  }
  if (bool(b.top->alarm_o) != b.model.alarm) b.fail(where + ": alarm_o " + std::to_string(b.top->alarm_o));
  return ok;
}

void WrapperEnv::check_wrapper_status(const std::string &where, const WrapperStatus &expected) {
  const WrapperStatus tap = read_status_tap();
  const WrapperStatus cpu = read_status_apb();
  b.check(tap.word() == expected.word(), where + ": WRAPPER_STATUS over CONFIG " + hex_text(tap.word()) +
                                             ", expected " + hex_text(expected.word()));
  b.check(cpu.word() == expected.word(), where + ": WRAPPER_STATUS over APB " + hex_text(cpu.word()) +
                                             ", expected " + hex_text(expected.word()));
  const ApbAgent::Result fault = apb(false, kApbFault);
  const bool bit = fault.data & kFaultWrapperBit;
  b.check(bit == (expected.load_failed || expected.check_failed),
          where + ": FAULT bit 7 " + std::to_string(bit) + ", FAULT " + hex_text(fault.data));
}

unsigned WrapperEnv::longest_chain(const Codes &codes) const {
  const unsigned chains = b.config.num_chains / cores;
  unsigned longest = 1;
  for (unsigned code : codes)
    for (unsigned i = 0; i < chains; i++) {
      const unsigned inputs = i < ComplexModel::kInputs ? (ComplexModel::kInputs - 1 - i) / chains + 1 : 0;
      const unsigned outputs = i < ComplexModel::kOutputs ? (ComplexModel::kOutputs - 1 - i) / chains + 1 : 0;
      unsigned len = 1;
      if (code == kWpIntest) len = inputs + b.core_chain_length + outputs;
      if (code == kWpExtest) len = inputs + outputs;
      longest = std::max(longest, len);
    }
  return longest;
}

unsigned WrapperEnv::session_length(const Codes &codes) const {
  return std::min(b.config.max_chain_len, longest_chain(codes) + 4);
}

void WrapperEnv::expect_session(const std::string &where, const Codes &codes) {
  const WspOperation *load = port->last(WspOperation::kLoad);
  if (!load) return b.fail(where + ": no instruction load seen");
  b.check(load->complete && load->passed, where + ": last load " + load->step() + (load->passed ? "" : ", mismatched"));
  b.check(load->codes == codes, where + ": loaded " + codes_text(load->codes) + ", bank holds " + codes_text(codes));
  if (port->falls.empty() || port->falls.back().kind != WspChecker::kFallSession || port->falls.back().cycle < load->end)
    b.fail(where + ": the override did not fall after the load");
  b.check(!port->override_high(), where + ": override high in the session");
}

void WrapperEnv::expect_mission(const std::string &where) {
  b.check(!port->override_high(), where + ": override high in mission");
  b.check(port->all_bypass(), where + ": WIRs " + codes_text(port->instructions()) + " in mission, expected WS_BYPASS");
  if (port->falls.empty() || port->falls.back().kind != WspChecker::kFallMission)
    b.fail(where + ": the last fall of the override was not a return to mission");
}

bool WrapperEnv::open_scan(unsigned mode, const Codes &codes, unsigned length) {
  set_tap_codes(codes);
  b.configure_scan(mode, length ? length : session_length(codes));
  if (!b.authenticate(scan_level(mode))) return false;
  if (!b.wait_open(b.config.grant_to_open_limit() + 4000)) {
    b.fail("pins did not open with " + codes_text(codes) + ": " + b.read_status().describe());
    return false;
  }
  last_grant_to_open = b.pins.first_strobe - b.pins.last_quiesce_rise;
  if (last_grant_to_open > b.config.grant_to_open_limit())
    b.fail("grant to open " + std::to_string(last_grant_to_open) + " cycles, limit " +
           std::to_string(b.config.grant_to_open_limit()));
  b.model.opened(b.model.entry());
  expect_session("session open", codes);
  return true;
}

bool WrapperEnv::run_patterns(uint64_t count) {
  const uint64_t target = b.pins.patterns + count;
  const uint64_t per = (2 * b.config.chains_per_channel() * b.config.max_chain_len + 200) * b.config.shift_div + 400;
  if (!b.run_until([&] { return b.pins.patterns >= target; }, per * count + 2000)) {
    b.fail("patterns stopped at " + std::to_string(b.pins.patterns));
    return false;
  }
  return true;
}

bool WrapperEnv::abort_tap(const std::string &where) {
  b.config_op(kCfgOpAbort, 0, 0);
  const uint64_t start = b.last_update;
  b.pins.closing(start + kCrossing);
  b.model.abort();
  const uint64_t bound = b.config.abort_to_mission_limit() + kCrossing;
  if (!b.run_until([&] { return b.pins.mission() && b.pins.mission_since > start; }, bound + 2000)) {
    b.fail(where + ": abort did not reach mission");
    return false;
  }
  const uint64_t took = b.pins.mission_since - start;
  if (took > bound) b.fail(where + ": abort to mission " + std::to_string(took) + " cycles, bound " + std::to_string(bound));
  b.pins.close();
  b.model.flush_passed();
  expect_mission(where);
  return true;
}

// lbist of the tap

LbistPlan WrapperEnv::lbist_plan(const std::vector<uint32_t> &counts, unsigned length, uint64_t seed) {
  std::mt19937_64 rng(seed);
  LbistPlan plan;
  plan.seeds_in_use = unsigned(counts.size());
  for (unsigned i = 0; i < counts.size(); i++) {
    plan.counts[i] = counts[i];
    do plan.seeds[i] = rng();
    while (plan.seeds[i] == 0);
  }
  plan.mask.assign(b.config.num_chains, 0);
  plan.length = length;
  return plan;
}

LbistOutcome WrapperEnv::predict_lbist(const LbistPlan &plan, const Codes &codes, const ComplexFaults &with,
                                       const Bits &stuck_mask) {
  ComplexModel complex(b.config.num_chains, cores, b.core_chain_length);
  complex.set_faults(with);
  // stuck-at-0 cells, as the testbench forces them
  if (!stuck_mask.empty()) complex.set_stuck(stuck_mask, Bits(stuck_mask.size(), 0));
  complex.set_instructions(codes);
  complex.set_override(false);
  return lbist_outcome(ScanConfig{b.config.num_chains, b.config.num_channels}, complex, plan);
}

bool WrapperEnv::lbist_tap(LbistPlan plan, const Codes &codes, const LbistOutcome &expected, const std::string &where) {
  set_tap_codes(codes);
  for (auto [address, data] : plan.table_words(b.config.num_chains)) {
    b.config_write(address, data);
    b.model.config_write(address, data);
  }
  const uint32_t scan = plan.length | (b.config.min_fill() << 16);
  b.config_write(kCfgScan, scan);
  b.model.config_write(kCfgScan, scan);
  b.config_write(kCfgMode, kModeLbist);
  b.model.config_write(kCfgMode, kModeLbist);
  const uint64_t start = b.cycle;
  if (!b.authenticate(kLevelLbist)) return false;
  b.pins.close();
  const BfsModel::Entry entry = b.model.entry();
  if (!entry.opens) {
    b.fail(where + ": model refuses the LBIST entry");
    return false;
  }
  if (!b.run_until([&] { return !port->falls.empty() && port->falls.back().cycle > start; },
                   b.config.grant_to_open_limit() + 4000)) {
    b.fail(where + ": override never fell into the LBIST run");
    return false;
  }
  b.model.opened(entry);
  expect_session(where, codes);
  const uint64_t pattern = uint64_t(plan.length) * b.config.shift_div + 2 * plan.dead + 8 + 3 * plan.gap + 16;
  const uint64_t budget = plan.total() * pattern + plan.seeds_in_use * (pattern + 32) + 2 * b.config.flush_length() + 4000;
  const uint64_t opened = b.cycle;
  if (!b.run_until([&] { return b.pins.mission() && b.pins.mission_since > opened; }, budget)) {
    b.fail(where + ": run did not reach mission, " + b.read_status().describe());
    return false;
  }
  b.model.lbist_finished(expected.pass, expected.first_fail, expected.fail_cores);
  b.model.flush_passed();
  expect_mission(where);
  b.read_status();
  std::printf("  [%s] %s: %s, %u seeds, %llu patterns, model %s", b.name.c_str(), where.c_str(), codes_text(codes).c_str(),
              plan.seeds_in_use, (unsigned long long)plan.total(), expected.pass ? "pass" : "fail");
  if (!expected.pass) std::printf(", first failing seed %u", expected.first_fail);
  std::printf("\n");
  return check_status(where, WrapperFlags{});
}

// mission traffic

std::vector<uint32_t> WrapperEnv::mission_stimulus(unsigned count, uint64_t seed) {
  std::mt19937_64 rng(seed);
  std::vector<uint32_t> stimulus(count);
  for (auto &word : stimulus) word = uint32_t(rng());
  return stimulus;
}

// The cores leave every flush in their reset state, so a batch of traffic in mission is
// predicted by a model of the line from reset, under the same valid and ready handshake.
bool WrapperEnv::mission_traffic(const std::string &where, unsigned count, uint64_t seed) {
  const std::vector<uint32_t> stimulus = mission_stimulus(count, seed);
  ComplexModel line(b.config.num_chains, cores, b.core_chain_length);
  line.reset_cores();
  line.set_instructions(kWsBypass);
  ComplexModel::Inputs in;
  in.scan_enable = false;
  in.clock_enable = 0xF;
  in.chain_in.assign(b.config.num_chains, 0);
  in.quiesce_req = false;
  in.flush = false;
  in.wrstn = true;
  std::vector<uint32_t> expected;
  size_t next = 0;
  const uint64_t drain = 64 * cores + 200;
  uint64_t left = drain;
  for (uint64_t cycle = 0; cycle < 64 * uint64_t(count) + 2000 && left > 0; cycle++) {
    in.mission_valid = next < stimulus.size();
    in.mission_data = in.mission_valid ? stimulus[next] : 0;
    const ComplexModel::Outputs out = line.outputs(in);
    if (out.result_valid) expected.push_back(out.result);
    if (in.mission_valid && out.mission_ready) next++;
    line.clock(in);
    if (next >= stimulus.size()) left--;
  }

  if (!b.pins.mission()) {
    b.fail(where + ": mission traffic outside mission");
    return false;
  }
  b.mission.stimulus = stimulus;
  b.mission.next = 0;
  b.mission.results.clear();
  b.mission.enabled = true;
  const bool taken = b.run_until([&] { return b.mission.next >= stimulus.size(); }, 64 * uint64_t(count) + 2000);
  b.run(drain);
  b.mission.enabled = false;
  if (!taken) b.fail(where + ": mission traffic stalled after " + std::to_string(b.mission.next) + " words");
  const bool equal = b.mission.results == expected;
  if (!equal) {
    size_t first = 0;
    while (first < expected.size() && first < b.mission.results.size() && expected[first] == b.mission.results[first]) first++;
    b.fail(where + ": " + std::to_string(b.mission.results.size()) + " results, model " + std::to_string(expected.size()) +
           ", first difference at result " + std::to_string(first));
  }
  b.check(!expected.empty(), where + ": the model gives no result");
  return equal && taken;
}

}  // namespace bfs
