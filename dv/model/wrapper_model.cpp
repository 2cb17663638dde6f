#include "wrapper_model.h"

#include <algorithm>
#include <stdexcept>

namespace bfs {

namespace {

bool bit_at(const Bits &bits, unsigned index) { return index < bits.size() && (bits[index] & 1); }

bool any_of(const Bits &bits) {
  for (auto b : bits)
    if (b) return true;
  return false;
}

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
  input_x_.assign(config_.num_inputs, 0);
  output_x_.assign(config_.num_outputs, 0);
  bypass_x_.assign(config_.num_chains, 0);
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

bool WrapperModel::instruction_unknown(bool wrstn, bool flush) const {
  if (flush || !wrstn) return false;
  const unsigned unknown = update_x_ & ~force_mask_ & 7;
  if (!unknown) return false;
  // unknown unless every value of the unknown bits decodes alike
  const unsigned known = wir_update() & ~unknown;
  const unsigned first = decode(known);
  for (unsigned fill = 0; fill < 8; fill++)
    if ((fill & ~unknown) == 0 && decode(known | fill) != first) return true;
  return false;
}

void WrapperModel::set_wir(unsigned shift, unsigned update) {
  shift_q_ = shift & 7;
  update_q_ = update & 7;
  shift_x_ = 0;
  update_x_ = 0;
}

void WrapperModel::force_update(unsigned mask, unsigned value) {
  // a released bit keeps the forced value until the stage is next written
  const unsigned released = force_mask_ & ~mask & 7;
  update_q_ = (update_q_ & ~released) | (force_value_ & released);
  update_x_ &= ~released;
  force_mask_ = mask & 7;
  force_value_ = value & 7;
}

void WrapperModel::clear_cells() {
  std::fill(input_q_.begin(), input_q_.end(), 0);
  std::fill(output_q_.begin(), output_q_.end(), 0);
  std::fill(bypass_q_.begin(), bypass_q_.end(), 0);
  std::fill(input_x_.begin(), input_x_.end(), 0);
  std::fill(output_x_.begin(), output_x_.end(), 0);
  std::fill(bypass_x_.begin(), bypass_x_.end(), 0);
}

bool WrapperModel::any_cell() const { return any_of(input_q_) || any_of(output_q_) || any_of(bypass_q_); }

void WrapperModel::set_unknown(bool wir, bool cells) {
  if (wir) {
    shift_x_ = 7;
    update_x_ = 7;
  }
  if (cells) {
    std::fill(input_x_.begin(), input_x_.end(), 1);
    std::fill(output_x_.begin(), output_x_.end(), 1);
    std::fill(bypass_x_.begin(), bypass_x_.end(), 1);
  }
}

bool WrapperModel::any_unknown() const {
  return shift_x_ || (update_x_ & ~force_mask_ & 7) || any_of(input_x_) || any_of(output_x_) || any_of(bypass_x_);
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
  const bool lost = instruction_unknown(in.wrstn, in.flush);
  out.instruction = instruction;
  out.instruction_unknown = lost;
  out.so = wir_shift(in.wrstn) & 1;
  out.so_unknown = in.wrstn && (shift_x_ & 1);
  out.core_scan_enable = in.scan_enable;
  out.core_clock_enable = (instruction == kWsBypass || instruction == kWpIntest) ? enables : 0;
  out.wbr_clock_enable = (instruction == kWpIntest || instruction == kWpExtest) ? enables : 0;

  out.core_in.resize(config_.num_inputs);
  out.core_in_unknown.resize(config_.num_inputs);
  for (unsigned n = 0; n < config_.num_inputs; n++) {
    const bool terminal = instruction == kWsBypass;
    out.core_in[n] = terminal ? bit_at(in.terminal_in, n) : input_q_[n];
    out.core_in_unknown[n] = lost || (terminal ? bit_at(in.terminal_in_unknown, n) : input_x_[n]);
  }

  out.terminal_out.resize(config_.num_outputs);
  out.terminal_out_unknown.resize(config_.num_outputs);
  for (unsigned n = 0; n < config_.num_outputs; n++) {
    bool value = config_.safe_value[n];
    bool unknown = false;
    if (instruction == kWsBypass) {
      value = bit_at(in.core_out, n);
      unknown = bit_at(in.core_out_unknown, n);
    } else if (instruction == kWpExtest) {
      value = output_q_[n];
      unknown = output_x_[n];
    }
    out.terminal_out[n] = value;
    out.terminal_out_unknown[n] = lost || unknown;
  }

  out.core_chain_in.resize(config_.num_chains);
  out.core_chain_in_unknown.resize(config_.num_chains);
  out.wpo.resize(config_.num_chains);
  out.wpo_unknown.resize(config_.num_chains);
  for (unsigned i = 0; i < config_.num_chains; i++) {
    const auto &inputs = chain_inputs_[i];
    const auto &outputs = chain_outputs_[i];
    out.core_chain_in[i] = chain_core_in(in, i, instruction);
    out.core_chain_in_unknown[i] =
        lost || (instruction == kWpIntest &&
                 (inputs.empty() ? bit_at(in.wpi_unknown, i) : bool(input_x_[inputs.back()])));
    bool wpo = false;
    bool unknown = false;
    switch (instruction) {
      case kWpIntest:
        if (outputs.empty()) {
          wpo = bit_at(in.core_chain_out, i);
          unknown = bit_at(in.core_chain_out_unknown, i);
        } else {
          wpo = output_q_[outputs.back()];
          unknown = output_x_[outputs.back()];
        }
        break;
      case kWpExtest:
        if (!outputs.empty()) {
          wpo = output_q_[outputs.back()];
          unknown = output_x_[outputs.back()];
        } else if (!inputs.empty()) {
          wpo = input_q_[inputs.back()];
          unknown = input_x_[inputs.back()];
        }
        break;
      case kWsSafe:
        wpo = bypass_q_[i];
        unknown = bypass_x_[i];
        break;
      default:
        break;
    }
    out.wpo[i] = wpo;
    out.wpo_unknown[i] = lost || unknown;
  }
}

void WrapperModel::clock(const Inputs &in) {
  const unsigned instruction = effective(in.wrstn, in.flush);
  const bool lost = instruction_unknown(in.wrstn, in.flush);
  const unsigned enables = in.clock_enable & 0xF;
  const unsigned wbr_enables = (lost || instruction == kWpIntest || instruction == kWpExtest) ? enables : 0;

  // boundary cells, each taking the old value of the cell before it
  if (wbr_enables) {
    Bits input_next = input_q_, input_x_next = input_x_;
    Bits output_next = output_q_, output_x_next = output_x_;
    for (unsigned i = 0; i < config_.num_chains; i++) {
      if (!((wbr_enables >> (i % kGroups)) & 1)) continue;
      const auto &inputs = chain_inputs_[i];
      const auto &outputs = chain_outputs_[i];
      if (lost) {
        for (unsigned n : inputs) input_x_next[n] = 1;
        for (unsigned n : outputs) output_x_next[n] = 1;
        continue;
      }
      if (!in.scan_enable) {
        // input cells hold at a capture in WP_INTEST and under the override
        if (instruction == kWpExtest) {
          for (unsigned n : inputs) {
            input_next[n] = input_capture(in, n);
            input_x_next[n] = !config_.secret_mask[n] && bit_at(in.terminal_in_unknown, n);
          }
        }
        // output cells hold at a capture in WP_EXTEST
        if (instruction != kWpExtest) {
          for (unsigned n : outputs) {
            output_next[n] = bit_at(in.core_out, n);
            output_x_next[n] = bit_at(in.core_out_unknown, n);
          }
        }
        continue;
      }
      bool carry = bit_at(in.wpi, i);
      bool carry_x = bit_at(in.wpi_unknown, i);
      for (unsigned n : inputs) {
        input_next[n] = carry;
        input_x_next[n] = carry_x;
        carry = input_q_[n];
        carry_x = input_x_[n];
      }
      if (instruction == kWpIntest) {
        carry = bit_at(in.core_chain_out, i);
        carry_x = bit_at(in.core_chain_out_unknown, i);
      }
      for (unsigned n : outputs) {
        output_next[n] = carry;
        output_x_next[n] = carry_x;
        carry = output_q_[n];
        carry_x = output_x_[n];
      }
    }
    input_q_.swap(input_next);
    input_x_.swap(input_x_next);
    output_q_.swap(output_next);
    output_x_.swap(output_x_next);
  }

  // bypass flops
  for (unsigned i = 0; i < config_.num_chains; i++) {
    const bool enabled = in.scan_enable && ((enables >> (i % kGroups)) & 1);
    if (in.flush || !in.wrstn) {
      bypass_q_[i] = 0;
      bypass_x_[i] = 0;
    } else if (lost && enabled) {
      bypass_x_[i] = 1;
    } else if (instruction == kWsSafe && enabled) {
      bypass_q_[i] = bit_at(in.wpi, i);
      bypass_x_[i] = bit_at(in.wpi_unknown, i);
    }
  }

  // wir
  if (!in.wrstn) {
    shift_q_ = update_q_ = 0;
    shift_x_ = update_x_ = 0;
    return;
  }
  if (!in.select_wir) return;
  if (int(in.shift) + int(in.capture) + int(in.update) > 1)
    throw std::invalid_argument("two wrapper port strobes in one cycle");
  if (in.shift) {
    shift_q_ = (unsigned(in.si) << (kWirWidth - 1)) | (shift_q_ >> 1);
    shift_x_ = (unsigned(in.si_unknown) << (kWirWidth - 1)) | (shift_x_ >> 1);
  } else if (in.capture) {
    shift_q_ = wir_update();
    shift_x_ = update_x_ & ~force_mask_ & 7;
  } else if (in.update) {
    update_q_ = shift_q_;
    update_x_ = shift_x_;
  }
}

}  // namespace bfs
