#pragma once

#include <array>
#include <cstdint>
#include <functional>
#include <memory>
#include <string>
#include <vector>

#include "apb_model.h"
#include "bench.h"
#include "complex_model.h"
#include "lbist_checker.h"
#include "lbist_model.h"
#include "wrapper_model.h"

namespace bfs {

constexpr unsigned kWirBits = 3;

// registers of the wrappers
constexpr uint32_t kFaultWrapperBit = 1u << 7;

using Codes = std::vector<unsigned>;

uint32_t codes_word(const Codes &codes);
Codes uniform_codes(unsigned cores, unsigned code);
// one core in its own instruction, the others in another
Codes one_core(unsigned cores, unsigned core, unsigned code, unsigned others);
std::string codes_text(const Codes &codes);

// STATUS bits 61 to 63
struct WrapperFlags {
  bool load_failed = false;
  bool check_failed = false;
  bool config_error = false;
};
WrapperFlags wrapper_flags(const Status &status);

// the WRAPPER_STATUS word
struct WrapperStatus {
  unsigned load_cores = 0;
  unsigned check_cores = 0;
  bool load_failed = false;
  bool check_failed = false;
  bool flush_override = false;
  uint32_t word() const;
  static WrapperStatus decode(uint32_t word);
};

// the WIR daisy chain under the port's pins, with the testbench faults, and a known flag
// for every bit, since a WIR whose reset is stuck starts from whatever power-up left
class WirChain {
 public:
  explicit WirChain(unsigned cores)
      : shift_(cores, 0), update_(cores, 0), shift_known_(cores, 0), update_known_(cores, 0) {}
  void set_faults(const ComplexFaults &faults) { faults_ = faults; }
  // wsp_wrstn low clears at once
  void reset();
  // the edge with the strobes of the cycle
  void clock(bool shift, bool capture, bool update, bool si);
  // wsp_so in the current cycle, and whether it is known
  bool so() const;
  bool so_known() const;
  // the code the update stage decodes, with a stuck bit
  unsigned code(unsigned core) const;
  bool known(unsigned core) const;
  unsigned cores() const { return unsigned(shift_.size()); }

 private:
  bool stuck(unsigned mask, unsigned core) const { return (mask >> core) & 1; }
  // serial input of wrapper k, and whether it is known
  bool input(unsigned core, bool si, bool &known) const;

  ComplexFaults faults_;
  std::vector<unsigned> shift_;
  std::vector<unsigned> update_;
  std::vector<unsigned> shift_known_;
  std::vector<unsigned> update_known_;
};

// one operation of the wrapper port as the pins show it
struct WspOperation {
  enum Kind { kCheck, kLoad };
  Kind kind = kCheck;
  uint64_t start = 0;
  // pin cycles seen, and whether they were all of the table
  unsigned cycles = 0;
  bool complete = false;
  uint64_t end = 0;
  Codes codes;
  // read-back bits as seen, and as the WIR chain gives them
  Bits readback;
  Bits predicted;
  bool predicted_known = true;
  // the block's compare: every read-back bit equals s(j), or zero for a check
  bool passed = false;
  bool predicted_pass = false;
  unsigned cores = 0;
  unsigned predicted_cores = 0;
  // a load cut short: the step of the last pin cycle
  std::string step() const;
};

// the wrapper serial port and the override in every cycle
class WspChecker {
 public:
  enum FallKind { kFallSession, kFallBypassSession, kFallMission };
  struct Fall {
    uint64_t cycle;
    FallKind kind;
    Codes codes;
  };

  explicit WspChecker(unsigned cores);
  void set_faults(const ComplexFaults &faults) { chain_.set_faults(faults); }
  void sample(Bench &bench);

  unsigned cores() const { return cores_; }
  bool override_high() const { return override_; }
  // instruction of each wrapper by the chain model, and whether every wrapper is known to hold it
  Codes instructions() const;
  bool all_bypass() const;
  bool busy() const { return phase_ != kIdle; }
  // the load in progress, or -1
  int load_cycle() const { return phase_ == kLoad ? int(position_) : -1; }

  std::vector<WspOperation> operations;
  std::vector<Fall> falls;
  std::vector<uint64_t> rises;
  uint64_t strobes = 0;
  uint64_t override_low_cycles = 0;
  // operations since a mark, and the last one
  size_t mark() const { return operations.size(); }
  std::vector<WspOperation> since(size_t mark) const;
  const WspOperation *last(WspOperation::Kind kind) const;
  // compare wsp_so with the chain model in every cycle
  bool compare_so = true;

 private:
  enum Phase { kIdle, kResetLow, kCheck, kLoad };
  void report(Bench &bench, const std::string &message);
  void start(Bench &bench, WspOperation::Kind kind);
  void finish(Bench &bench, bool complete);
  void load_cycle(Bench &bench, bool shift, bool capture, bool update, bool si, bool so);
  void check_cycle(Bench &bench, bool shift, bool capture, bool update, bool si, bool so);

  unsigned cores_;
  WirChain chain_;
  Phase phase_ = kIdle;
  unsigned position_ = 0;
  WspOperation current_;
  bool override_ = true;
  bool previous_quiesce_ = true;
  bool booting_ = true;
  bool in_reset_ = true;
  bool bypass_session_ = false;
  // a rise of the override waits for the WIR check of its flush
  uint64_t rise_pending_ = 0;
  unsigned reported_ = 0;
};

// the wrapper port checker of a bench, attached on first use, so that every test can run it
std::shared_ptr<WspChecker> wrapper_port_checker(Bench &bench);

// the secret input cells of every core in a test instruction, at each unload after a capture
class SecretMonitor {
 public:
  SecretMonitor(unsigned cores, unsigned chains_per_core, unsigned core_chain_length);
  void set_codes(const Codes &codes) { codes_ = codes; }
  void sample(Bench &bench);
  uint64_t secret_bits_checked = 0;
  uint64_t plain_bits_checked = 0;
  // core 0's secret_load cell, driven high by the test, must read one
  bool expect_secret_load = false;

 private:
  unsigned length(unsigned code, unsigned chain) const;
  unsigned cores_;
  unsigned chains_;
  unsigned core_length_;
  Codes codes_;
  bool captured_ = false;
  unsigned shifts_ = 0;
  unsigned reported_ = 0;
};

// wrapper tests: the port checker, the faults, and the steps of a session
class WrapperEnv {
 public:
  explicit WrapperEnv(Bench &bench);

  Bench &b;
  unsigned cores = 0;
  std::shared_ptr<WspChecker> port;
  // the complex model in lockstep with the core complex: chain_out, wsp_so and mission results
  std::shared_ptr<CoreChecker> complex;
  ComplexFaults faults;
  void apply_faults();
  void clear_faults();

  // banks
  void set_tap_codes(const Codes &codes);
  uint32_t read_tap_word(unsigned address);
  WrapperStatus read_status_tap();
  WrapperStatus read_status_apb();
  ApbAgent::Result apb(bool write, unsigned address, uint32_t data = 0);

  // STATUS against the model, and the wrapper bits also against the test's own expectation
  bool check_status(const std::string &where, const WrapperFlags &expected, const StatusMask &mask = {});
  void check_wrapper_status(const std::string &where, const WrapperStatus &expected);

  // sessions of the TAP
  uint64_t last_grant_to_open = 0;
  bool open_scan(unsigned mode, const Codes &codes, unsigned length = 0);
  bool run_patterns(uint64_t count);
  bool abort_tap(const std::string &where);
  // the longest wrapper chain under the codes, and a chain length that holds it
  unsigned longest_chain(const Codes &codes) const;
  unsigned session_length(const Codes &codes) const;

  // the last load passed and the override fell into a session with these codes
  void expect_session(const std::string &where, const Codes &codes);
  // a return to mission: every WIR reads WS_BYPASS, the override low
  void expect_mission(const std::string &where);

  // LBIST of the TAP, expected signatures from the model with the codes
  LbistPlan lbist_plan(const std::vector<uint32_t> &counts, unsigned length, uint64_t seed);
  LbistOutcome predict_lbist(const LbistPlan &plan, const Codes &codes, const ComplexFaults &with,
                             const Bits &stuck_mask = {});
  bool lbist_tap(LbistPlan plan, const Codes &codes, const LbistOutcome &expected, const std::string &where);

  // mission traffic through the line of cores, against the model
  std::vector<uint32_t> mission_stimulus(unsigned count, uint64_t seed);
  bool mission_traffic(const std::string &where, unsigned count, uint64_t seed);
};

}  // namespace bfs
