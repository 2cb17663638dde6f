#pragma once

#include <cstdint>
#include <vector>

#include "scan_model.h"

namespace bfs {

enum WrapperInstruction : unsigned {
  kWsBypass = 0,
  kWpIntest = 1,
  kWpExtest = 2,
  kWsSafe = 3,
};

struct WrapperConfig {
  unsigned num_chains = 4;
  unsigned num_inputs = 1;
  unsigned num_outputs = 1;
  Bits safe_value;   // one bit per output, zero when short
  Bits secret_mask;  // one bit per input, zero when short
};

// One bfs_wrapper, clocked edge by edge. State is the WIR, the boundary cells
// and the bypass flops; outputs() gives the ports as they are before the edge
// for the state and the inputs of that cycle.
class WrapperModel {
 public:
  static constexpr unsigned kGroups = 4;
  static constexpr unsigned kWirWidth = 3;

  struct Inputs {
    // wrapper serial port and override
    bool wrstn = true;
    bool select_wir = false;
    bool shift = false;
    bool capture = false;
    bool update = false;
    bool si = false;
    bool flush = true;
    // parallel port
    bool scan_enable = false;
    unsigned clock_enable = 0;
    Bits wpi;             // num_chains
    Bits core_chain_out;  // num_chains
    // functional terminals
    Bits terminal_in;  // num_inputs
    Bits core_out;     // num_outputs
    // optional: a set bit marks the input of the same name as unknown, empty means known
    bool si_unknown = false;
    Bits wpi_unknown;
    Bits core_chain_out_unknown;
    Bits terminal_in_unknown;
    Bits core_out_unknown;
  };

  struct Outputs {
    bool so = false;
    Bits wpo;  // num_chains
    bool core_scan_enable = false;
    unsigned core_clock_enable = 0;
    Bits core_chain_in;  // num_chains
    Bits core_in;        // num_inputs
    Bits terminal_out;   // num_outputs
    // not ports: the decode behind them
    unsigned instruction = kWsBypass;
    unsigned wbr_clock_enable = 0;
    // unknown flags of the outputs; an unknown instruction makes every output unknown
    bool instruction_unknown = false;
    bool so_unknown = false;
    Bits wpo_unknown;
    Bits core_chain_in_unknown;
    Bits core_in_unknown;
    Bits terminal_out_unknown;
  };

  explicit WrapperModel(const WrapperConfig &config);

  const WrapperConfig &config() const { return config_; }
  unsigned num_chains() const { return config_.num_chains; }
  unsigned num_inputs() const { return config_.num_inputs; }
  unsigned num_outputs() const { return config_.num_outputs; }
  // inputs sized for this wrapper, every pin at its reset level
  Inputs idle_inputs() const;

  // cell order on chain i from wpi_i[i]: input cells, then output cells
  const std::vector<unsigned> &input_cells(unsigned chain) const { return chain_inputs_[chain]; }
  const std::vector<unsigned> &output_cells(unsigned chain) const { return chain_outputs_[chain]; }
  // boundary cells of chain i in an instruction, without the core chain
  unsigned boundary_length(unsigned chain, unsigned instruction) const;

  // instruction decode
  static unsigned decode(unsigned code) { return code <= kWsSafe ? code : kWsSafe; }
  unsigned effective(bool wrstn, bool flush) const;
  unsigned wir_shift(bool wrstn = true) const { return wrstn ? shift_q_ : 0; }
  unsigned wir_update(bool wrstn = true) const;

  // combinational outputs of the cycle
  void outputs(const Inputs &in, Outputs &out) const;
  Outputs outputs(const Inputs &in) const;
  // one clk edge; a wrstn low in the cycle clears the WIR and bypass flops at the edge
  void clock(const Inputs &in);

  // state for a bench that loads or inspects it directly
  bool input_cell(unsigned n) const { return input_q_[n]; }
  bool output_cell(unsigned n) const { return output_q_[n]; }
  bool bypass(unsigned chain) const { return bypass_q_[chain]; }
  void set_input_cell(unsigned n, bool value) { input_q_[n] = value; }
  void set_output_cell(unsigned n, bool value) { output_q_[n] = value; }
  void set_bypass(unsigned chain, bool value) { bypass_q_[chain] = value; }
  void set_wir(unsigned shift, unsigned update);
  // every boundary cell and bypass flop to zero, as after a flush
  void clear_cells();
  bool any_cell() const;

  // update stage bits held by a fault: bits in mask read as value; a released bit keeps
  // that value until the stage is written, as a released force does
  void force_update(unsigned mask, unsigned value);

  // Unknown tracking for power-on, where the boundary cells have no reset. A cell is
  // unknown until a known value is shifted or captured into it.
  void set_unknown(bool wir, bool cells);
  bool any_unknown() const;
  bool input_unknown(unsigned n) const { return input_x_[n]; }
  bool output_unknown(unsigned n) const { return output_x_[n]; }
  bool bypass_unknown(unsigned chain) const { return bypass_x_[chain]; }
  bool instruction_unknown(bool wrstn, bool flush) const;

 private:
  bool input_capture(const Inputs &in, unsigned n) const;
  bool chain_core_in(const Inputs &in, unsigned chain, unsigned instruction) const;

  WrapperConfig config_;
  std::vector<std::vector<unsigned>> chain_inputs_;
  std::vector<std::vector<unsigned>> chain_outputs_;
  unsigned shift_q_ = 0;
  unsigned update_q_ = 0;
  unsigned force_mask_ = 0;
  unsigned force_value_ = 0;
  Bits input_q_;
  Bits output_q_;
  Bits bypass_q_;
  unsigned shift_x_ = 0;
  unsigned update_x_ = 0;
  Bits input_x_;
  Bits output_x_;
  Bits bypass_x_;
};

}  // namespace bfs
