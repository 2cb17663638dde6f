#include "complex_model.h"

#include <algorithm>
#include <stdexcept>

namespace bfs {

namespace {

bool any_of(const Bits &bits) {
  for (auto b : bits)
    if (b) return true;
  return false;
}

}  // namespace

WrapperConfig ComplexModel::wrapper_config(unsigned chains) {
  WrapperConfig config;
  config.num_chains = chains;
  config.num_inputs = kInputs;
  config.num_outputs = kOutputs;
  config.safe_value.assign(kOutputs, 0);
  config.secret_mask.assign(kInputs, 0);
  for (unsigned n = kInSecretData; n < kInputs; n++) config.secret_mask[n] = 1;
  return config;
}

ComplexModel::ComplexModel(unsigned num_chains, unsigned num_cores, unsigned core_chain_length)
    : num_chains_(num_chains), num_cores_(num_cores), core_chain_length_(core_chain_length) {
  if (num_cores_ == 0 || num_chains_ % num_cores_ != 0)
    throw std::invalid_argument("block chains do not split evenly over the cores");
  chains_per_core_ = num_chains_ / num_cores_;
  for (unsigned k = 0; k < num_cores_; k++) {
    cores_.emplace_back(chains_per_core_, core_chain_length_);
    wrappers_.emplace_back(wrapper_config(chains_per_core_));
  }
  wrapper_in_.resize(num_cores_);
  wrapper_out_.resize(num_cores_);
  core_in_.resize(num_cores_);
  for (unsigned k = 0; k < num_cores_; k++) wrapper_in_[k] = wrappers_[k].idle_inputs();
  set_instructions(kWpIntest);
  session_.chain_in.assign(num_chains_, 0);
}

void ComplexModel::reset_cores() {
  for (auto &core : cores_) core.reset();
}

void ComplexModel::power_on() {
  for (auto &core : cores_) core.set_unknown();
  for (auto &wrapper : wrappers_) wrapper.set_unknown(true, true);
}

void ComplexModel::set_stuck(const Bits &mask, const Bits &value) {
  const unsigned c = chains_per_core_;
  for (unsigned k = 0; k < num_cores_; k++) {
    Bits core_mask(c, 0), core_value(c, 0);
    for (unsigned i = 0; i < c; i++) {
      const unsigned j = k * c + i;
      core_mask[i] = j < mask.size() ? mask[j] & 1 : 0;
      core_value[i] = j < value.size() ? value[j] & 1 : 0;
    }
    cores_[k].set_stuck(core_mask, core_value);
  }
}

void ComplexModel::set_faults(const ComplexFaults &faults) {
  faults_ = faults;
  for (unsigned k = 0; k < num_cores_; k++) wrappers_[k].force_update((faults_.update_stuck >> k) & 1, 1);
}

void ComplexModel::set_instructions(const std::vector<unsigned> &codes) {
  for (unsigned k = 0; k < num_cores_; k++) {
    const unsigned code = k < codes.size() ? codes[k] & 7 : unsigned(kWpIntest);
    wrappers_[k].set_wir(~code & 7, code);
  }
}

std::vector<unsigned> ComplexModel::instructions() const {
  std::vector<unsigned> codes;
  for (const auto &wrapper : wrappers_) codes.push_back(wrapper.wir_update());
  return codes;
}

// result valid and result of core `link` on their way to core `link + 1`
void ComplexModel::apply_link_fault(unsigned link, Bits &values, Bits &unknown) const {
  const ComplexFaults &f = faults_;
  if (f.link_kind == ComplexFaults::kLinkNone || f.link != link) return;
  if (f.wire >= kLineWires) return;
  if (f.link_kind == ComplexFaults::kLinkStuck) {
    values[f.wire] = f.value;
    unknown[f.wire] = 0;
    return;
  }
  if (f.link_kind != ComplexFaults::kLinkBridge || f.wire2 >= kLineWires) return;
  const bool a = values[f.wire], b = values[f.wire2];
  const bool ax = unknown[f.wire], bx = unknown[f.wire2];
  const bool value = a && b;
  // a known zero on either wire decides the wired-AND
  const bool x = (ax || bx) && !(!ax && !a) && !(!bx && !b);
  values[f.wire] = values[f.wire2] = value;
  unknown[f.wire] = unknown[f.wire2] = x;
}

void ComplexModel::evaluate(const Inputs &in) const {
  const unsigned c = chains_per_core_;
  bool si = in.si;
  bool si_unknown = false;
  for (unsigned k = 0; k < num_cores_; k++) {
    const CoreModel &core = cores_[k];
    WrapperModel::Inputs &w = wrapper_in_[k];
    w.wrstn = in.wrstn || ((faults_.reset_stuck >> k) & 1);
    w.select_wir = in.select_wir;
    w.shift = in.shift;
    w.capture = in.capture;
    w.update = in.update;
    w.si = si;
    w.si_unknown = si_unknown;
    w.flush = in.flush;
    w.scan_enable = in.scan_enable;
    w.clock_enable = core_enables(in, k);
    w.wpi.resize(c);
    for (unsigned i = 0; i < c; i++) w.wpi[i] = k * c + i < in.chain_in.size() ? in.chain_in[k * c + i] & 1 : 0;
    w.core_chain_out = core.chain_out();
    w.core_chain_out_unknown = core.chain_out_unknown();

    // functional inputs: core 0's line terminals from the testbench, the others from the core before
    w.terminal_in.assign(kInputs, 0);
    w.terminal_in_unknown.assign(kInputs, 0);
    if (k == 0) {
      w.terminal_in[kInMissionValid] = in.mission_valid;
      for (unsigned b = 0; b < 32; b++) w.terminal_in[kInMissionData + b] = (in.mission_data >> b) & 1;
    } else {
      const WrapperModel::Outputs &before = wrapper_out_[k - 1];
      Bits values(before.terminal_out.begin(), before.terminal_out.begin() + kLineWires);
      Bits unknown(before.terminal_out_unknown.begin(), before.terminal_out_unknown.begin() + kLineWires);
      apply_link_fault(k - 1, values, unknown);
      for (unsigned n = 0; n < kLineWires; n++) {
        w.terminal_in[n] = values[n];
        w.terminal_in_unknown[n] = unknown[n];
      }
    }
    w.terminal_in[kInSecretLoad] = in.secret_load;
    for (unsigned b = 0; b < 128; b++) w.terminal_in[kInSecretData + b] = (in.secret_data[b / 32] >> (b % 32)) & 1;

    // functional outputs of the core
    w.core_out.assign(kOutputs, 0);
    w.core_out_unknown.assign(kOutputs, 0);
    w.core_out[kOutResultValid] = core.result_valid();
    w.core_out_unknown[kOutResultValid] = core.field_unknown(CoreModel::kResultValid, 1);
    const uint32_t result = core.result();
    const bool result_unknown = core.field_unknown(CoreModel::kResult, 32);
    for (unsigned b = 0; b < 32; b++) {
      w.core_out[kOutResult + b] = (result >> b) & 1;
      w.core_out_unknown[kOutResult + b] = result_unknown;
    }
    w.core_out[kOutMissionReady] = core.mission_ready(in.quiesce_req);
    w.core_out_unknown[kOutMissionReady] = core.mission_ready_unknown();

    WrapperModel::Outputs &o = wrapper_out_[k];
    wrappers_[k].outputs(w, o);

    // the core's own ports behind the wrapper
    CoreModel::Inputs &ci = core_in_[k];
    ci.scan_enable = o.core_scan_enable;
    ci.clock_enable = o.core_clock_enable;
    ci.clock_unknown = o.instruction_unknown && w.clock_enable != 0;
    ci.chain_in = o.core_chain_in;
    ci.chain_in_unknown = o.core_chain_in_unknown;
    ci.quiesce_req = in.quiesce_req;
    ci.mission_valid = o.core_in[kInMissionValid];
    ci.mission_data = 0;
    for (unsigned b = 0; b < 32; b++) ci.mission_data |= uint32_t(o.core_in[kInMissionData + b] & 1) << b;
    ci.secret_load = o.core_in[kInSecretLoad];
    ci.secret_data = {};
    for (unsigned b = 0; b < 128; b++) ci.secret_data[b / 32] |= uint32_t(o.core_in[kInSecretData + b] & 1) << (b % 32);
    ci.inputs_unknown = any_of(o.core_in_unknown);

    // wir daisy chain, a skipped wrapper passing on what it takes
    if (!((faults_.skip >> k) & 1)) {
      si = o.so;
      si_unknown = o.so_unknown;
    }
  }
  block_so_ = faults_.so_stuck ? faults_.so_stuck_value : si;
  block_so_unknown_ = faults_.so_stuck ? false : si_unknown;
}

void ComplexModel::outputs(const Inputs &in, Outputs &out) const {
  evaluate(in);
  const unsigned c = chains_per_core_;
  out.chain_out.assign(num_chains_, 0);
  out.chain_out_unknown.assign(num_chains_, 0);
  out.quiesce_ack = true;
  out.quiesce_ack_unknown = false;
  bool ack_zero = false;
  bool ready_zero = false;
  out.mission_ready = true;
  out.mission_ready_unknown = false;
  for (unsigned k = 0; k < num_cores_; k++) {
    const WrapperModel::Outputs &o = wrapper_out_[k];
    for (unsigned i = 0; i < c; i++) {
      out.chain_out[k * c + i] = o.wpo[i];
      out.chain_out_unknown[k * c + i] = o.wpo_unknown[i];
    }
    const CoreModel &core = cores_[k];
    const bool ack_unknown = core.field_unknown(CoreModel::kQuiesceAck, 1);
    if (!core.quiesce_ack() && !ack_unknown) ack_zero = true;
    out.quiesce_ack = out.quiesce_ack && core.quiesce_ack();
    out.quiesce_ack_unknown = out.quiesce_ack_unknown || ack_unknown;
    const bool ready = o.terminal_out[kOutMissionReady];
    const bool ready_unknown = o.terminal_out_unknown[kOutMissionReady];
    if (!ready && !ready_unknown) ready_zero = true;
    out.mission_ready = out.mission_ready && ready;
    out.mission_ready_unknown = out.mission_ready_unknown || ready_unknown;
  }
  // a known zero decides the AND
  if (ack_zero) out.quiesce_ack_unknown = false;
  if (ready_zero) out.mission_ready_unknown = false;
  const WrapperModel::Outputs &last = wrapper_out_[num_cores_ - 1];
  out.result_valid = last.terminal_out[kOutResultValid];
  out.result_valid_unknown = last.terminal_out_unknown[kOutResultValid];
  out.result = 0;
  out.result_unknown = false;
  for (unsigned b = 0; b < 32; b++) {
    out.result |= uint32_t(last.terminal_out[kOutResult + b] & 1) << b;
    out.result_unknown = out.result_unknown || last.terminal_out_unknown[kOutResult + b];
  }
  out.wsp_so = block_so_;
  out.wsp_so_unknown = block_so_unknown_;
}

ComplexModel::Outputs ComplexModel::outputs(const Inputs &in) const {
  Outputs out;
  outputs(in, out);
  return out;
}

void ComplexModel::clock(const Inputs &in) {
  evaluate(in);
  for (unsigned k = 0; k < num_cores_; k++) {
    cores_[k].clock(core_in_[k]);
    wrappers_[k].clock(wrapper_in_[k]);
  }
}

uint32_t ComplexModel::spread(unsigned groups, unsigned cores, unsigned num_cores) {
  uint32_t word = 0;
  for (unsigned k = 0; k < num_cores; k++)
    if ((cores >> k) & 1) word |= uint32_t(groups & 0xF) << (4 * k);
  return word;
}

void ComplexModel::shift(const Bits &chain_in, unsigned cores) {
  Inputs in = session_;
  in.scan_enable = true;
  in.clock_enable = 0xF;
  in.per_core = true;
  in.core_clock_enable = spread(0xF, cores, num_cores_);
  in.chain_in = chain_in;
  clock(in);
}

void ComplexModel::pulse(unsigned clock_enable, unsigned cores) {
  Inputs in = session_;
  in.scan_enable = false;
  in.clock_enable = clock_enable;
  in.per_core = true;
  in.core_clock_enable = spread(clock_enable, cores, num_cores_);
  in.quiesce_req = true;
  in.chain_in.assign(num_chains_, 0);
  clock(in);
}

Bits ComplexModel::chain_out() const {
  Inputs in = session_;
  in.scan_enable = true;
  in.clock_enable = 0xF;
  return outputs(in).chain_out;
}

unsigned ComplexModel::chain_length(unsigned chain) const {
  const unsigned k = chain / chains_per_core_;
  const unsigned i = chain % chains_per_core_;
  const WrapperModel &w = wrappers_[k];
  const unsigned instruction = w.effective(session_.wrstn || ((faults_.reset_stuck >> k) & 1), session_.flush);
  const unsigned core = instruction == kWpIntest ? core_chain_length_ : 0;
  return w.boundary_length(i, instruction) + core;
}

unsigned ComplexModel::longest_chain() const {
  unsigned longest = 0;
  for (unsigned j = 0; j < num_chains_; j++) longest = std::max(longest, chain_length(j));
  return longest;
}

bool ComplexModel::any() const {
  for (const auto &core : cores_)
    if (core.any()) return true;
  for (const auto &wrapper : wrappers_)
    if (wrapper.any_cell()) return true;
  return false;
}

bool ComplexModel::any_unknown() const {
  for (const auto &core : cores_)
    if (core.any_unknown()) return true;
  for (const auto &wrapper : wrappers_)
    if (wrapper.any_unknown()) return true;
  return false;
}

}  // namespace bfs
