#pragma once

#include <array>
#include <cstdint>
#include <vector>

#include "scan_model.h"

namespace bfs {

// the sample core of the testbench: scan cells, mission capture, filler capture
// and the stuck cell of each chain
class CoreModel {
 public:
  static constexpr unsigned kGroups = 4;

  // mission flops, lowest cell first, as the packed struct of the core
  static constexpr unsigned kState = 0;
  static constexpr unsigned kOperand = 3;
  static constexpr unsigned kProduct = 35;
  static constexpr unsigned kAccum = 67;
  static constexpr unsigned kCrc = 99;
  static constexpr unsigned kSecret = 131;
  static constexpr unsigned kCount = 259;
  static constexpr unsigned kMatch = 267;
  static constexpr unsigned kAbove = 268;
  static constexpr unsigned kResult = 269;
  static constexpr unsigned kResultValid = 301;
  static constexpr unsigned kQuiesceAck = 302;
  static constexpr unsigned kMissionBits = 303;

  struct Inputs {
    bool scan_enable = false;
    unsigned clock_enable = 0;
    Bits chain_in;
    bool quiesce_req = true;
    bool mission_valid = false;
    uint32_t mission_data = 0;
    bool secret_load = false;
    std::array<uint32_t, 4> secret_data{};
    // optional unknown flags: chain inputs, the mission and secret inputs, the clock enables
    Bits chain_in_unknown;
    bool inputs_unknown = false;
    bool clock_unknown = false;
  };

  CoreModel(unsigned num_chains, unsigned chain_length);

  unsigned num_chains() const { return num_chains_; }
  unsigned chain_length() const { return chain_length_; }
  unsigned cells() const { return cells_; }

  void reset();
  // stuck cell of chain j, forced in the shift path only
  void set_stuck(const Bits &mask, const Bits &value);

  // one clk edge
  void clock(const Inputs &inputs);
  // every group shifts once
  void shift(const Bits &chain_in);
  // one pulse of the enabled groups with scan enable low and the core quiesced
  void pulse(unsigned clock_enable);

  Bits chain_out() const;
  bool quiesce_ack() const { return cell(kQuiesceAck); }
  bool mission_ready(bool quiesce_req) const;
  bool result_valid() const { return cell(kResultValid); }
  uint32_t result() const { return uint32_t(field(kResult, 32)); }
  bool cell(unsigned index) const { return (cells_q_[index >> 6] >> (index & 63)) & 1; }
  bool cell(unsigned chain, unsigned position) const { return cell(position * num_chains_ + chain); }
  bool any() const;

  // Unknown cells, for a core fed from cells without a reset. A capture while any cell or
  // a used input is unknown makes every cell of the pulsed groups unknown.
  void set_unknown();
  bool any_unknown() const { return any_unknown_; }
  bool cell_unknown(unsigned index) const { return (unknown_[index >> 6] >> (index & 63)) & 1; }
  bool field_unknown(unsigned low, unsigned width) const;
  Bits chain_out_unknown() const;
  bool mission_ready_unknown() const { return field_unknown(kState, 3) || cell_unknown(kQuiesceAck); }

 private:
  using Words = std::vector<uint64_t>;

  uint64_t field(unsigned low, unsigned width) const;
  void shift_next(const Bits &chain_in, Words &next) const;
  void capture_next(const Inputs &inputs, Words &next) const;
  void merge(const Words &next, unsigned clock_enable);
  void merge_unknown(const Words &next, unsigned clock_enable);
  void shift_unknown_next(const Bits &chain_in_unknown, Words &next) const;
  void update_any_unknown();

  unsigned num_chains_;
  unsigned chain_length_;
  unsigned cells_;
  unsigned words_;
  Words cells_q_;
  Words stuck_mask_;
  Words stuck_value_;
  Words unknown_;
  bool any_unknown_ = false;
  std::array<Words, kGroups> group_mask_;
  mutable Words scratch_;
  mutable Words replica_;
};

}  // namespace bfs
