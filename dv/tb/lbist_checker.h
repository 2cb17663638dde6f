#pragma once

#include <cstdint>
#include <memory>
#include <string>
#include <vector>

#include "complex_model.h"
#include "lbist_model.h"

namespace bfs {

class Bench;

// The core complex model clocked with the block's core ports, the testbench's mission
// inputs and the fault knobs, against the complex. Outputs that the model does not know
// yet, such as boundary cells before their first flush, are not compared.
class CoreChecker {
 public:
  explicit CoreChecker(const Bench &bench);
  void sample(Bench &bench);
  uint64_t cycles_checked = 0;
  uint64_t chain_bits_checked = 0;
  const ComplexModel &model() const { return model_; }

 private:
  ComplexModel model_;
  unsigned reported_ = 0;
};

// the core ports of one LBIST session against the run order of the model:
// entry flush, chain_in and chain_out of every shift, the capture phases, the
// unload, and the exit flush into mission. Each core is checked on its own edge
// of the tick, and the cores left out of a seed must stay still.
class LbistChecker {
 public:
  enum State { kIdle, kEntry, kRun, kExit, kFinished };
  // phases for the cover points of the abort tests
  enum Phase { kPhaseNone, kPhaseEntry, kPhaseShift, kPhaseCapture, kPhaseUnload, kPhaseExit };

  // flushed: zero shifts already seen when the core is quiesced from a stopped run;
  // codes: the session's WIR codes, core 0 first, those of the TAP bank when empty
  void arm(const Bench &bench, const LbistPlan &plan, unsigned flushed = 0,
           const std::vector<unsigned> &codes = {});
  // a stop is expected from now on; a challenge stops at a pattern boundary
  void expect_stop() {
    stop_expected_ = true;
    if (state_ == kExit && !stopped) stopped_in = kPhaseExit;
  }
  void disarm() { state_ = kIdle; }
  void sample(Bench &bench);

  State state() const { return state_; }
  unsigned entry_shifts() const { return entry_shifts_; }
  Phase phase() const;
  static const char *phase_name(Phase phase);
  const LbistRun *run() const { return run_.get(); }

  // results
  bool completed = false;
  bool stopped = false;
  bool stopped_at_boundary = false;
  Phase stopped_in = kPhaseNone;
  // group whose launch pulse came without its capture pulse in the cut capture phase, or -1
  int launch_without_capture = -1;
  // clock enables of the capture phase that the stop cut, one value per cycle
  std::string cut_capture;
  // cycles of a capture phase that a stop ended before its first pulse, or 0
  unsigned cut_lead = 0;
  uint64_t run_start = 0;
  // first cycle of the latest capture phase and the distance to the one before
  uint64_t capture_start = 0;
  uint64_t capture_period = 0;
  uint64_t run_end = 0;
  uint64_t mission_cycle = 0;
  unsigned exit_shifts = 0;
  uint64_t shifts_checked = 0;
  uint64_t captures_checked = 0;

 private:
  void on_shift(Bench &bench, unsigned shifting);
  void close_tick(Bench &bench);
  void end_capture(Bench &bench);
  unsigned edge(unsigned core) const { return plan_.stagger ? plan_.edge(core, shift_div_) : 0; }
  bool core_bits_differ(const Bits &seen, const Bits &expected, unsigned core) const;
  void stop(Bench &bench, bool at_boundary, Phase phase);
  void report(Bench &bench, const std::string &message);

  State state_ = kIdle;
  std::unique_ptr<LbistRun> run_;
  LbistPlan plan_;
  unsigned flush_length_ = 0;
  unsigned shift_div_ = 4;
  unsigned num_cores_ = 1;
  unsigned chains_per_core_ = 4;
  uint32_t all_enables_ = 0xF;
  unsigned entry_shifts_ = 0;
  std::vector<unsigned> entry_core_shifts_;
  // the tick in progress: its first edge, the cores still to shift and the bits they must see
  bool tick_open_ = false;
  uint64_t tick_start_ = 0;
  unsigned tick_pending_ = 0;
  Bits tick_in_;
  Bits tick_out_;
  bool quiesced_ = false;
  bool stop_expected_ = false;
  bool in_capture_ = false;
  std::vector<uint32_t> capture_trace_;
  uint64_t last_shift_cycle_ = 0;
  bool last_event_shift_ = false;
  bool boundary_before_last_shift_ = false;
  bool boundary_ = false;
  Phase last_phase_ = kPhaseNone;
  unsigned reported_ = 0;
};

}  // namespace bfs
