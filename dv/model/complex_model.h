#pragma once

#include <array>
#include <cstdint>
#include <vector>

#include "core_model.h"
#include "scan_model.h"
#include "wrapper_model.h"

namespace bfs {

// testbench fault knobs of the core complex
struct ComplexFaults {
  enum LinkKind : unsigned { kLinkNone = 0, kLinkStuck = 1, kLinkBridge = 2 };

  // bit k: wrapper k's wsp_wrstn held high
  unsigned reset_stuck = 0;
  // the block's wsp_so forced
  bool so_stuck = false;
  bool so_stuck_value = false;
  // bit k: bit 0 of wrapper k's WIR update stage stuck at 1
  unsigned update_stuck = 0;
  // bit k: wrapper k's WIR left out of the daisy chain
  unsigned skip = 0;
  // one fault on the line between core `link` and core `link + 1`
  unsigned link_kind = kLinkNone;
  unsigned link = 0;
  unsigned wire = 0;
  unsigned wire2 = 0;
  bool value = false;
};

// NUM_CORES sample cores, each in a wrapper, in a line: core k's result and
// result valid drive core k + 1's mission data and valid
class ComplexModel {
 public:
  static constexpr unsigned kGroups = 4;

  // sample core terminals on its wrapper
  static constexpr unsigned kInMissionValid = 0;
  static constexpr unsigned kInMissionData = 1;
  static constexpr unsigned kInSecretLoad = 33;
  static constexpr unsigned kInSecretData = 34;
  static constexpr unsigned kInputs = 162;
  static constexpr unsigned kOutResultValid = 0;
  static constexpr unsigned kOutResult = 1;
  static constexpr unsigned kOutMissionReady = 33;
  static constexpr unsigned kOutputs = 34;
  // wires of one link: result valid and result
  static constexpr unsigned kLineWires = 33;

  // the block's outputs towards the complex and the testbench's core inputs
  struct Inputs {
    bool scan_enable = false;
    // group enables of every core, or with per_core set core k's own at bits 4k + 3 to 4k
    unsigned clock_enable = 0;
    bool per_core = false;
    uint32_t core_clock_enable = 0;
    Bits chain_in;
    bool quiesce_req = true;
    bool mission_valid = false;
    uint32_t mission_data = 0;
    bool secret_load = false;
    std::array<uint32_t, 4> secret_data{};
    bool wrstn = true;
    bool select_wir = false;
    bool shift = false;
    bool capture = false;
    bool update = false;
    bool si = false;
    bool flush = true;
  };

  // what the block and the testbench see, each with its unknown flag
  struct Outputs {
    Bits chain_out;
    Bits chain_out_unknown;
    bool wsp_so = false;
    bool wsp_so_unknown = false;
    bool quiesce_ack = false;
    bool quiesce_ack_unknown = false;
    bool mission_ready = false;
    bool mission_ready_unknown = false;
    bool result_valid = false;
    bool result_valid_unknown = false;
    uint32_t result = 0;
    bool result_unknown = false;
  };

  ComplexModel(unsigned num_chains, unsigned num_cores, unsigned core_chain_length);

  static WrapperConfig wrapper_config(unsigned chains);

  unsigned num_chains() const { return num_chains_; }
  unsigned num_cores() const { return num_cores_; }
  unsigned chains_per_core() const { return chains_per_core_; }
  unsigned core_chain_length() const { return core_chain_length_; }
  const CoreModel &core(unsigned k) const { return cores_[k]; }
  CoreModel &core(unsigned k) { return cores_[k]; }
  const WrapperModel &wrapper(unsigned k) const { return wrappers_[k]; }
  WrapperModel &wrapper(unsigned k) { return wrappers_[k]; }

  // core_rst_n
  void reset_cores();
  // start of simulation: the cores before their reset and every wrapper flop unknown
  void power_on();
  // stuck cell of each block chain, in the core that owns the chain
  void set_stuck(const Bits &mask, const Bits &value);
  void set_faults(const ComplexFaults &faults);
  const ComplexFaults &faults() const { return faults_; }

  // Every WIR as after a passed load of these codes (core k's code at index k), with the
  // complement left in the shift stage by the read-back.
  void set_instructions(const std::vector<unsigned> &codes);
  // the same code in every wrapper
  void set_instructions(unsigned code) { set_instructions(std::vector<unsigned>(num_cores_, code)); }
  std::vector<unsigned> instructions() const;

  // inputs the short-hand steps below use: the override, the wrapper port at rest and the
  // testbench's mission inputs
  Inputs &session() { return session_; }
  const Inputs &session() const { return session_; }
  void set_override(bool flush) { session_.flush = flush; }

  // one clk edge
  void outputs(const Inputs &in, Outputs &out) const;
  Outputs outputs(const Inputs &in) const;
  void clock(const Inputs &in);

  // session steps: every group shifts, or the enabled groups pulse with scan enable low
  // and quiesce_req high
  void shift(const Bits &chain_in, unsigned cores = ~0u);
  void pulse(unsigned clock_enable, unsigned cores = ~0u);
  // the four enables that core k takes in a cycle
  static unsigned core_enables(const Inputs &in, unsigned core) {
    return in.per_core ? (in.core_clock_enable >> (4 * core)) & 0xF : in.clock_enable & 0xF;
  }
  // enable word of the given cores, each with the same group enables
  static uint32_t spread(unsigned groups, unsigned cores, unsigned num_cores);
  Bits chain_out() const;

  // block chain j: the wrapper chain's cells in the current session instructions
  unsigned chain_length(unsigned chain) const;
  unsigned longest_chain() const;

  bool any() const;
  bool any_unknown() const;

 private:
  void evaluate(const Inputs &in) const;
  void apply_link_fault(unsigned link, Bits &values, Bits &unknown) const;

  unsigned num_chains_;
  unsigned num_cores_;
  unsigned chains_per_core_;
  unsigned core_chain_length_;
  std::vector<CoreModel> cores_;
  std::vector<WrapperModel> wrappers_;
  ComplexFaults faults_;
  Inputs session_;

  // evaluation of one cycle
  mutable std::vector<WrapperModel::Inputs> wrapper_in_;
  mutable std::vector<WrapperModel::Outputs> wrapper_out_;
  mutable std::vector<CoreModel::Inputs> core_in_;
  mutable bool block_so_ = false;
  mutable bool block_so_unknown_ = false;
};

}  // namespace bfs
