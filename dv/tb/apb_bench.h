#pragma once

#include <cstdint>
#include <deque>
#include <functional>
#include <memory>
#include <string>
#include <vector>

#include "apb_model.h"
#include "bench.h"

namespace bfs {

// apb master with a queue, so that transfers can follow back to back
class ApbMaster {
 public:
  struct Transfer {
    bool write = false;
    unsigned addr = 0;
    uint32_t data = 0;
    unsigned strobe = 0xF;
    unsigned prot = 0;
    // results
    bool done = false;
    bool error = false;
    uint32_t rdata = 0;
    uint64_t setup = 0;
    uint64_t end = 0;
    bool saw_reset = false;
  };

  std::deque<Transfer> queue;
  std::vector<Transfer> finished;
  bool idle() const { return phase_ == 0 && queue.empty(); }
  bool in_access() const { return phase_ == 2; }

  void sample(Bench &bench);
  void drive(Bench &bench);

  // reset rule of the port: pready low in reset and in the two synchronizer cycles
  uint64_t release_sample = 0;
  unsigned reset_violations = 0;

 private:
  int phase_ = 0;
  Transfer current_;
  bool previous_rst_ = false;
  unsigned since_release_ = 0;
};

// follows a cpu lbist run at the core ports: entry flush, seeds, patterns,
// captures, unloads and exit flush, with chain_in against the prpg and the
// misr folded from chain_out
class LbistMonitor {
 public:
  enum Phase { kOff, kQuiesce, kEntryFlush, kShift, kCapture, kUnload, kExitFlush, kDone, kAborted };

  void arm(const LbistPlan &plan, const TopConfig &config);
  void aborted() {
    if (phase_ != kOff) phase_ = kAborted;
  }
  void off() { phase_ = kOff; }
  void sample(Bench &bench);

  Phase phase() const { return phase_; }
  static const char *phase_name(Phase phase);
  // a launch pulse has been seen without its capture pulse
  bool launch_pending() const { return phase_ == kCapture && pulses_ % 2 == 1; }
  unsigned seed() const { return seed_; }
  unsigned pattern() const { return pattern_; }
  unsigned shift_in_pattern() const { return shifts_; }
  uint64_t planned_patterns() const { return plan_.total(); }
  // the first shift of a seed has been seen, so the commit lies behind
  bool committed() const { return phase_ != kOff && phase_ != kAborted && shifts_checked > 0; }

  std::vector<uint64_t> signatures;
  uint64_t entry_flush_shifts = 0;
  uint64_t exit_flush_shifts = 0;
  uint64_t patterns_seen = 0;
  uint64_t captures_checked = 0;
  uint64_t shifts_checked = 0;
  uint64_t release_cycle = 0;
  unsigned errors = 0;

 private:
  void shift(Bench &bench);
  void end_capture(Bench &bench);
  void start_seed();
  void error(Bench &bench, const std::string &message);

  Phase phase_ = kOff;
  LbistPlan plan_;
  TopConfig config_;
  std::unique_ptr<ScanModel> scan_;
  unsigned seed_ = 0;
  unsigned pattern_ = 0;
  unsigned shifts_ = 0;
  unsigned pulses_ = 0;
  uint64_t prpg_ = 0;
  uint64_t misr_ = 0;
  uint64_t last_shift_ = 0;
  bool previous_quiesce_ = true;
  std::vector<unsigned> trace_;
};

// flush and capture phases of a tap or cpu transition at the core ports: the
// zero shifts since quiesce_req rose, and the pulses of the capture phase in progress
class SessionWatch {
 public:
  void sample(Bench &bench);
  // acknowledge, dead cycles, flush or verify up to the first shift after the
  // flush, mission with quiesce_req low, otherwise empty
  std::string entry_label(const Bench &bench) const;
  uint64_t flush_shifts = 0;
  bool capturing = false;
  uint64_t capture_start = 0;
  unsigned pulses = 0;
  // a capture phase ended with an odd number of pulses, so a launch lost its capture
  bool launch_cut = false;
  int launch_cut_group = -1;

 private:
  bool previous_quiesce_ = true;
  bool in_flush_ = false;
  bool shifted_ = false;
  unsigned last_pulse_ = 0;
};

// the phase of every recent cycle, named by the test, to tell where an abort landed
class PhaseLog {
 public:
  void record(uint64_t cycle, const std::string &label);
  std::string at(uint64_t cycle) const;
  // the one phase of every cycle in the window, or both ends joined when it changes
  std::string over(uint64_t first, uint64_t last) const;

 private:
  std::deque<std::pair<uint64_t, std::string>> history_;
};

// apb side of a test: master, register model, lbist monitor and interrupt line
class ApbEnv {
 public:
  explicit ApbEnv(Bench &bench);
  ~ApbEnv();

  Bench &b;
  ApbModel model;
  ApbMaster master;
  LbistMonitor lbist;
  // cycles in which irq_o was seen rising
  std::vector<uint64_t> irq_rises;
  bool irq_seen = false;
  // an armed run whose commit the model takes at the first shift of its first seed
  bool commit_pending = false;
  // interrupt rises before the last run command, and the access phase of that command
  size_t rises_at_run = 0;
  uint64_t run_access = 0;
  // RESULT refusal field of the model before the last run command
  unsigned refusal_before_run = 0;
  // cycle in which the access of the last COMMAND abort ended
  uint64_t abort_end = 0;

  // resets and boot of both models
  bool boot(unsigned lifecycle, const std::function<void(OtpImage &)> &edit = nullptr);
  void assert_rst();

  // one access, waited for; checks the two-cycle completion outside reset
  ApbMaster::Transfer access(bool write, unsigned addr, uint32_t data = 0, unsigned strobe = 0xF, unsigned prot = 0);
  // read or write compared with the register model
  uint32_t read(unsigned addr, const std::string &where, unsigned prot = 0);
  void write(unsigned addr, uint32_t data, const std::string &where, unsigned strobe = 0xF, unsigned prot = 0);
  void bank_write(unsigned word, uint32_t data, const std::string &where) { write(kApbBank + 4 * word, data, where); }
  bool check_status(const std::string &where, bool refusal = false);
  void check_registers(const std::string &where);
  // irq_o against the model after the line has settled
  void check_irq(const std::string &where);
  void clear_irq();

  // lbist settings of the cpu bank: seeds, counts, signatures and mask
  void setup_lbist(const std::vector<uint64_t> &seeds, const std::vector<uint32_t> &counts,
                   const std::vector<uint64_t> &signatures, unsigned length, uint32_t mask_word = 0);
  // COMMAND run, with transfers queued back to back after it; true when the
  // model accepts the run
  bool start_run(bool transition_running = false, const std::vector<ApbMaster::Transfer> &follow = {});
  // error interrupt of the last COMMAND run, refused at its request, against its bound; the two
  // reads of refusal_reads() queued behind the write must see the error bit clear, then set,
  // or, as reads of RESULT, the earlier refusal code, then the model's new one
  static std::vector<ApbMaster::Transfer> refusal_reads(unsigned addr = kApbIrqStatus);
  void check_refused_run_bound(const std::string &where, bool reads_follow);
  // RESULT refusal field against the model
  void check_run_refusal(const std::string &where);
  // waits for the done interrupt of an accepted run and checks the result
  bool finish_run(const std::string &where);
  uint64_t run_budget() const;
  // COMMAND abort, then mission within the bound and the abort-done interrupt
  bool abort_run(const std::string &where);
  uint64_t abort_bound() const { return b.config.abort_to_mission_limit(); }
};

}  // namespace bfs
