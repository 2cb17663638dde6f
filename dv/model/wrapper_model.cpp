#include "wrapper_model.h"

#include <algorithm>
#include <stdexcept>

namespace bfs {

namespace {

bool bit_at(const Bits &bits, unsigned index) { return index < bits.size() && (bits[index] & 1); }

}  // namespace

WrapperModel::WrapperModel(const WrapperConfig &config) : config_(config) {
  if (config_.num_chains == 0 || config_.num_chains % kGroups != 0)
    throw std::invalid_argument("wrapper chain count must be a non-zero multiple of 4");
  if (config_.num_inputs == 0 || config_.num_outputs == 0)
    throw std::invalid_argument("wrapper needs at least one input and one output");
  config_.safe_value.resize(config_.num_outputs, 0);
  config_.secret_mask.resize(config_.num_inputs, 0);

  chain_inputs_.assign(config_.num_chains, {});
  chain_outputs_.assign(config_.num_chains, {});
  for (unsigned n = 0; n < config_.num_inputs; n++) chain_inputs_[n % config_.num_chains].push_back(n);
  for (unsigned n = 0; n < config_.num_outputs; n++) chain_outputs_[n % config_.num_chains].push_back(n);

  input_q_.assign(config_.num_inputs, 0);
  output_q_.assign(config_.num_outputs, 0);
  bypass_q_.assign(config_.num_chains, 0);
}

WrapperModel::Inputs WrapperModel::idle_inputs() const {
  Inputs in;
  in.wpi.assign(config_.num_chains, 0);
  in.core_chain_out.assign(config_.num_chains, 0);
  in.terminal_in.assign(config_.num_inputs, 0);
  in.core_out.assign(config_.num_outputs, 0);
  return in;
}

unsigned WrapperModel::boundary_length(unsigned chain, unsigned instruction) const {
  switch (decode(instruction)) {
    case kWpIntest:
    case kWpExtest:
      return unsigned(chain_inputs_[chain].size() + chain_outputs_[chain].size());
    case kWsSafe:
      return 1;
    default:
      return 0;
  }
}

unsigned WrapperModel::wir_update(bool wrstn) const {
  const unsigned stored = wrstn ? update_q_ : 0;
  return (stored & ~force_mask_) | (force_value_ & force_mask_);
}

unsigned WrapperModel::effective(bool wrstn, bool flush) const {
  if (flush) return kWpIntest;
  return decode(wir_update(wrstn));
}

void WrapperModel::set_wir(unsigned shift, unsigned update) {
  shift_q_ = shift & 7;
  update_q_ = update & 7;
}

void WrapperModel::force_update(unsigned mask, unsigned value) {
  force_mask_ = mask & 7;
  force_value_ = value & 7;
}

void WrapperModel::clear_cells() {
  std::fill(input_q_.begin(), input_q_.end(), 0);
  std::fill(output_q_.begin(), output_q_.end(), 0);
  std::fill(bypass_q_.begin(), bypass_q_.end(), 0);
}

bool WrapperModel::any_cell() const {
  for (auto b : input_q_)
    if (b) return true;
  for (auto b : output_q_)
    if (b) return true;
  for (auto b : bypass_q_)
    if (b) return true;
  return false;
}

bool WrapperModel::input_capture(const Inputs &in, unsigned n) const {
  return !config_.secret_mask[n] && bit_at(in.terminal_in, n);
}

// what core chain i takes in WP_INTEST: the last input cell of the chain, or wpi
bool WrapperModel::chain_core_in(const Inputs &in, unsigned chain, unsigned instruction) const {
  if (instruction != kWpIntest) return false;
  const auto &cells = chain_inputs_[chain];
  return cells.empty() ? bit_at(in.wpi, chain) : input_q_[cells.back()];
}

WrapperModel::Outputs WrapperModel::outputs(const Inputs &in) const {
  Outputs out;
  outputs(in, out);
  return out;
}

void WrapperModel::outputs(const Inputs &in, Outputs &out) const {
  const unsigned instruction = effective(in.wrstn, in.flush);
  const unsigned enables = in.clock_enable & 0xF;
  out.instruction = instruction;
  out.so = wir_shift(in.wrstn) & 1;
  out.core_scan_enable = in.scan_enable;
  out.core_clock_enable = (instruction == kWsBypass || instruction == kWpIntest) ? enables : 0;
  out.wbr_clock_enable = (instruction == kWpIntest || instruction == kWpExtest) ? enables : 0;

  out.core_in.resize(config_.num_inputs);
  for (unsigned n = 0; n < config_.num_inputs; n++)
    out.core_in[n] = instruction == kWsBypass ? bit_at(in.terminal_in, n) : input_q_[n];

  out.terminal_out.resize(config_.num_outputs);
  for (unsigned n = 0; n < config_.num_outputs; n++) {
    if (instruction == kWsBypass)
      out.terminal_out[n] = bit_at(in.core_out, n);
    else if (instruction == kWpExtest)
      out.terminal_out[n] = output_q_[n];
    else
      out.terminal_out[n] = config_.safe_value[n];
  }

  out.core_chain_in.resize(config_.num_chains);
  out.wpo.resize(config_.num_chains);
  for (unsigned i = 0; i < config_.num_chains; i++) {
    out.core_chain_in[i] = chain_core_in(in, i, instruction);
    const auto &inputs = chain_inputs_[i];
    const auto &outputs = chain_outputs_[i];
    bool wpo = false;
    switch (instruction) {
      case kWpIntest:
        wpo = outputs.empty() ? bit_at(in.core_chain_out, i) : output_q_[outputs.back()];
        break;
      case kWpExtest:
        if (!outputs.empty())
          wpo = output_q_[outputs.back()];
        else if (!inputs.empty())
          wpo = input_q_[inputs.back()];
        break;
      case kWsSafe:
        wpo = in.flush ? false : bypass_q_[i];
        break;
      default:
        break;
    }
    out.wpo[i] = wpo;
  }
}

void WrapperModel::clock(const Inputs &in) {
  const unsigned instruction = effective(in.wrstn, in.flush);
  const unsigned enables = in.clock_enable & 0xF;
  const unsigned wbr_enables = (instruction == kWpIntest || instruction == kWpExtest) ? enables : 0;

  // boundary cells, every chain from its far end so each cell takes the old value below it
  if (wbr_enables) {
    Bits input_next = input_q_;
    Bits output_next = output_q_;
    for (unsigned i = 0; i < config_.num_chains; i++) {
      if (!((wbr_enables >> (i % kGroups)) & 1)) continue;
      const auto &inputs = chain_inputs_[i];
      const auto &outputs = chain_outputs_[i];
      if (!in.scan_enable) {
        for (unsigned n : inputs) input_next[n] = input_capture(in, n);
        for (unsigned n : outputs) output_next[n] = bit_at(in.core_out, n);
        continue;
      }
      bool carry = bit_at(in.wpi, i);
      for (unsigned n : inputs) {
        input_next[n] = carry;
        carry = input_q_[n];
      }
      if (instruction == kWpIntest) carry = bit_at(in.core_chain_out, i);
      for (unsigned n : outputs) {
        output_next[n] = carry;
        carry = output_q_[n];
      }
    }
    input_q_.swap(input_next);
    output_q_.swap(output_next);
  }

  // bypass flops
  for (unsigned i = 0; i < config_.num_chains; i++) {
    if (in.flush || !in.wrstn)
      bypass_q_[i] = 0;
    else if (instruction == kWsSafe && in.scan_enable && ((enables >> (i % kGroups)) & 1))
      bypass_q_[i] = bit_at(in.wpi, i);
  }

  // wir
  if (!in.wrstn) {
    shift_q_ = 0;
    update_q_ = 0;
    return;
  }
  if (!in.select_wir) return;
  if (int(in.shift) + int(in.capture) + int(in.update) > 1)
    throw std::invalid_argument("two wrapper port strobes in one cycle");
  if (in.shift)
    shift_q_ = (unsigned(in.si) << (kWirWidth - 1)) | (shift_q_ >> 1);
  else if (in.capture)
    shift_q_ = wir_update();
  else if (in.update)
    update_q_ = shift_q_;
}

}  // namespace bfs
