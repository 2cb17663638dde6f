#pragma once

#include <cstdint>
#include <string>
#include <vector>

#include "bfs_model.h"
#include "lbist_model.h"

namespace bfs {

// register offsets
constexpr unsigned kApbId = 0x000;
constexpr unsigned kApbStatusLo = 0x004;
constexpr unsigned kApbStatusHi = 0x008;
constexpr unsigned kApbCommand = 0x00C;
constexpr unsigned kApbIrqStatus = 0x010;
constexpr unsigned kApbIrqEnable = 0x014;
constexpr unsigned kApbResult = 0x018;
constexpr unsigned kApbLcAdvance = 0x01C;
constexpr unsigned kApbFault = 0x020;
constexpr unsigned kApbPufStatus = 0x024;
constexpr unsigned kApbWrapperStatus = 0x028;
constexpr unsigned kApbBank = 0x400;
constexpr unsigned kApbBankEnd = 0x7BC;
constexpr uint32_t kApbIdValue = 0x42465314;

constexpr uint32_t kCommandRun = 1u << 0;
constexpr uint32_t kCommandAbort = 1u << 1;

enum IrqBit : unsigned { kIrqDone = 0, kIrqError = 1, kIrqAlarm = 2, kIrqAbortDone = 3 };
constexpr uint32_t kIrqAll = 0xF;
// a run refused when it asks for the resource sets the error bit this many cycles after the
// access phase of its COMMAND write
constexpr uint64_t kRefusedRunErrorCycles = 3;

// RESULT: lbist fields in bits 7:0, the refusal code of the last refused run in 10:8,
// lbist_budget_error in 11 and lbist_fail_cores in 23:16
constexpr unsigned kResultRefusalShift = 8;
constexpr uint32_t kResultRefusalMask = 7u << kResultRefusalShift;
constexpr uint32_t kResultBudgetError = 1u << 11;
constexpr unsigned kResultFailCoresShift = 16;

constexpr unsigned kFaultKeystore = 0;
constexpr unsigned kFaultOtp = 1;
constexpr unsigned kFaultEntropy = 2;
constexpr unsigned kFaultFlushCheck = 3;
constexpr unsigned kFaultQuiesce = 4;
constexpr unsigned kFaultRepair = 5;
constexpr unsigned kFaultPuf = 6;
constexpr unsigned kFaultWrapper = 7;

// 64-bit misr step of the lbist unload: shift, feedback of p(x), fold
uint64_t misr_step(uint64_t misr, uint64_t fold);
// chain j folds into bit j mod 64 unless its mask bit is set
uint64_t misr_fold(const Bits &chain_out, const Bits &mask);

// the apb register block and the in-field scheduler, on top of the block model
class ApbModel {
 public:
  explicit ApbModel(BfsModel &block);

  // expected outcome of one access; data is compared under the mask
  struct Expect {
    bool error = false;
    uint32_t data = 0;
    uint32_t mask = 0xFFFFFFFF;
  };

  bool mapped(unsigned address) const;
  bool read_only(unsigned address) const;
  bool bank_word(unsigned address) const { return address >= kApbBank && address <= kApbBankEnd; }
  Expect read(unsigned address, unsigned prot = 0) const;
  // applies the effect of a write with no command or lifecycle side effect;
  // COMMAND and LC_ADVANCE writes are decided by the calls below
  Expect write(unsigned address, uint32_t data, unsigned strobe, unsigned prot = 0);

  // status word as the apb reads it, and the bits compared
  uint64_t status_word() const;
  uint32_t result_word() const;
  static uint64_t status_compare_mask(bool refusal);
  uint32_t fault_word() const;

  // rst_n and boot
  void system_reset();
  void boot(const OtpImage &image, bool otp_error);

  // interrupt
  void raise(unsigned bit) { irq_status |= 1u << bit; }
  bool irq_line() const { return (irq_status & irq_enable) != 0; }

  // scheduler; run() returns false for a refused run
  enum class Refuse { kNone, kNotReady, kOwned, kChallenge, kBusy, kInProgress };
  Refuse run_refusal(bool transition_running) const;
  static unsigned refusal_code(Refuse refuse);
  bool run(bool transition_running = false);
  // A run command with the cycle of its access phase. A run refused at its request stays in
  // progress until its error bit is set, so a command that finds it there is refused as busy.
  bool run_at(uint64_t access, bool transition_running = false);
  // a run waits with the limit of the CPU bank
  QuiesceWait run_quiesce(unsigned ack_cycles) const { return quiesce_wait(cpu_bank.quiesce_limit(), ack_cycles); }
  // the commit of a cpu run after its entry flush; false when refused
  bool commit();
  void finished(const std::vector<uint64_t> &signatures);
  void reached_mission();
  // true when there was a session to abort
  bool abort();
  void quiesce_timed_out();
  void flush_failed(const std::vector<uint8_t> &vector);
  // the WIR check before mission read non-zero bits on these cores; the core stays held
  void wir_check_failed(unsigned cores);

  // lifecycle advance: true when accepted
  bool lc_advance_refused(unsigned code) const;
  void lc_advance(unsigned code);
  void lc_programmed();
  // the program returned an otp error
  void lc_failed();
  // the otp error rule of any request after boot: keystore_error, alarm and, with no session, locked
  void otp_failed();

  BfsModel &block;
  ConfigBank cpu_bank;
  LbistPlan active;
  uint32_t irq_status = 0;
  uint32_t irq_enable = 0;
  bool cpu_bank_locked = false;
  bool cpu_running = false;
  bool quiesce_timeout = false;
  // the last run refused at its request, and the cycle of its error bit
  bool refused_run_pending = false;
  uint64_t refused_run_due = 0;
  // RESULT refusal field
  unsigned run_refusal_code = kRefuseNone;
  bool record_error = false;
  bool otp_error = false;
  // FAULT bit 0: the boot load ended with keystore_error, from a record or an otp error
  bool load_error = false;
  bool advance_busy = false;
  unsigned advance_code = 0;
};

std::string status_word_diff(uint64_t expected, uint64_t seen, uint64_t mask);

}  // namespace bfs
