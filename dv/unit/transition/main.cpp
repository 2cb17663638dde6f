// Unit testbench of the transition sequencer with the configuration banks.
// The scan path, the capture sequencer and the core are behavioural models
// here, written from the scan control contract of the interface specification.

#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <deque>
#include <functional>
#include <memory>
#include <random>
#include <stdexcept>
#include <string>
#include <vector>

#include "Vbfs_transition_tb.h"
#include "verilated.h"
#include "../common/unit_suite.h"

#ifndef MAX_CHAIN_LEN
#define MAX_CHAIN_LEN 1024
#endif

namespace {

constexpr int kChains = 256;
constexpr int kGroups = 4;
constexpr int kVerify = 64;
constexpr int kShiftDiv = 4;
constexpr int kMaxLen = MAX_CHAIN_LEN;
constexpr int kFlushTotal = kMaxLen + kVerify;
constexpr int kAbortBound = kFlushTotal + 32;
constexpr int kOpenBudget = kMaxLen + 200;
constexpr int kResetQuiesceLimit = 64;
constexpr int kCheckVectorDelay = 2;

// capture sequencer stand-in: 16 ticks of shift, then the capture phase
constexpr int kPatternShift = 16 * kShiftDiv;
constexpr int kCaptureDead = 2;
constexpr int kGroupStep = 3;
constexpr int kPatternCapture = 2 * kCaptureDead + kGroups * kGroupStep;
constexpr int kPatternLength = kPatternShift + kPatternCapture;

// memory BIST engine stand-in: march elements of a fixed length
constexpr int kElementCycles = 37;

// PUF controller stand-in: cycles from the start of an enrollment to its done pulse
constexpr int kEnrollCycles = 300;

// every test ends within this many cycles, so a stuck design fails instead of hanging
constexpr uint64_t kCycleBudget = 4 * kFlushTotal * kShiftDiv + 8000;

constexpr uint64_t seed_core_contents = 0x7a11'0c0e'5eed'0001ULL;

enum Kind { kEnter = 0, kExit = 1, kAbort = 2 };
enum Owner { kOwnerNone = 0, kOwnerTap = 1, kOwnerCpu = 2 };
enum Level { kLevelNone = 0, kLevelLbist = 1, kLevelCompressed = 2, kLevelFull = 3 };
enum Result {
  kOpened = 0,
  kMission = 1,
  kRefused = 2,
  kCheckFailed = 3,
  kQuiesceTimeout = 4,
  kTableRefused = 5,
  kWrapperRefused = 6,
  kWrapperFailed = 7
};
enum CommitRefusal { kNotRefused = 0, kModeRefused = 1, kTableRefusedCommit = 2, kCodesRefused = 3 };
enum Mode { kModeMission = 0, kModeLocked = 1, kModeLbist = 2, kModeCompressed = 3, kModeFull = 4, kModeMbist = 5, kModeEnroll = 6 };
enum State {
  kStBoot = 0,
  kStMission,
  kStQuiesce,
  kStBoundary,
  kStStop,
  kStDead,
  kStFlush,
  kStCheck,
  kStCommit,
  kStModeCheck,
  kStSession,
  kStHeld,
  kStLoad,
  kStRearm
};

const char* state_name(int s) {
  static const char* names[] = {"boot",  "mission", "quiesce", "boundary", "stop",       "dead",    "flush",
                                "check", "commit",  "mode check", "session", "held", "load", "rearm"};
  return (s >= 0 && s < 14) ? names[s] : "?";
}

constexpr uint8_t kAddrMode = 0x00;
constexpr uint8_t kAddrTiming = 0x02;
constexpr uint8_t kAddrLbist = 0x03;
constexpr uint8_t kAddrMbist = 0x04;
constexpr uint8_t kAddrWrapper = 0x05;
constexpr uint8_t kAddrWrapperStatus = 0xC5;
constexpr uint8_t kAddrElementBase = 0x08;
constexpr uint8_t kAddrSeedBase = 0x10;
constexpr uint8_t kAddrCountBase = 0x30;
constexpr uint32_t kPatternTotalLimit = 1u << 20;
constexpr uint32_t kCountFieldMax = (1u << 21) - 1;

// wrapper serial port: four cores of 3-bit instructions
constexpr int kCores = 4;
constexpr int kWirLength = 3 * kCores;
constexpr int kLoadCycles = 2 * kWirLength + 4;
constexpr int kWirCheckCycles = kWirLength + 4;
enum WirCode { kWsBypass = 0, kWpIntest = 1, kWpExtest = 2, kWsSafe = 3 };
constexpr uint32_t kWrapperReset = 0x249;  // WP_INTEST in every core
constexpr uint32_t kStatusOverride = 1u << 18;
constexpr uint32_t kStatusCheckFailed = 1u << 17;
constexpr uint32_t kStatusLoadFailed = 1u << 16;

uint32_t timing_word(uint32_t quiesce_limit) { return quiesce_limit << 16 | 2u << 8 | 4u; }

uint32_t wir_word(int core0, int core1, int core2, int core3) {
  return uint32_t(core0) | uint32_t(core1) << 3 | uint32_t(core2) << 6 | uint32_t(core3) << 9;
}

struct Chain {
  std::vector<uint8_t> cells;
  size_t head = 0;
  bool stuck = false;
  uint8_t out() const { return stuck ? 1 : cells[(head + cells.size() - 1) % cells.size()]; }
  void shift(uint8_t in) {
    head = (head + cells.size() - 1) % cells.size();
    cells[head] = in;
  }
  bool zero() const {
    for (uint8_t c : cells)
      if (c) return false;
    return true;
  }
};

struct Response {
  int result;
  int mode;
  uint64_t cycle;
  int refusal;
};

class Bench {
 public:
  explicit Bench(VerilatedContext* context)
      : top_(new Vbfs_transition_tb{context}), rng_(seed_core_contents) {
    chains_.resize(kChains);
    for (int j = 0; j < kChains; j++) {
      // lengths up to the specification's maximum, chain 0 at the maximum
      int length = kMaxLen - (j % 7) * (kMaxLen / 16);
      chains_[j].cells.assign(length, 0);
    }
    check_acc_.assign(kChains, 0);
    check_visible_.assign(kChains, 0);
  }

  Vbfs_transition_tb* top() { return top_.get(); }
  uint64_t cycle() const { return cycle_; }
  int errors() const { return errors_; }

  void error(const std::string& what) {
    if (errors_ < 20) std::printf("  error at cycle %llu: %s\n", (unsigned long long)cycle_, what.c_str());
    errors_++;
  }

  void fill_random() {
    for (auto& chain : chains_)
      for (auto& cell : chain.cells) cell = rng_() & 1;
  }
  void set_stuck(int chain, bool stuck) { chains_[chain].stuck = stuck; }
  void clear_faults() {
    for (auto& chain : chains_) chain.stuck = false;
  }
  bool core_zero() const {
    for (const auto& chain : chains_)
      if (!chain.zero()) return false;
    return true;
  }
  void set_ack(int delay, bool never) {
    ack_delay_ = delay;
    ack_never_ = never;
  }

  // one clk cycle: drive, evaluate, model edge, rising edge
  void step() {
    auto* t = top_.get();
    if (cycle_ >= kCycleBudget) throw CycleBudgetExceeded("cycle budget of " + std::to_string(kCycleBudget) + " exceeded");
    t->quiesce_ack = ack_;
    t->stat_idle = !pattern_running_;
    t->stat_boundary = boundary_pulse_;
    t->mbist_boundary = mbist_boundary_;
    t->mbist_done = mbist_done_;
    t->repair_boot_done = repair_boot_done_;
    t->puf_boot_done = puf_boot_done_;
    t->enroll_done = enroll_done_;
    t->wir_stuck_update = wir_stuck_;
    t->wir_skipped = wir_skipped_;
    t->wir_reset_broken = wir_reset_broken_;
    for (int w = 0; w < kChains / 32; w++) {
      uint32_t word = 0;
      for (int b = 0; b < 32; b++) word |= uint32_t(check_visible_[w * 32 + b]) << b;
      t->check_vector[w] = word;
    }
    t->clk = 0;
    t->eval();

    accepted_ = t->req_valid && t->req_ready;
    if (accepted_) accept_cycle_ = cycle_;
    if (t->rsp_valid) responses_.push_back({t->rsp_result, t->rsp_mode, cycle_, t->rsp_refusal});
    if (t->commit) commits_++;
    if (t->key_stage) key_stages_++;
    if (t->key_commit) key_commits_++;
    if (t->key_drop) key_drops_++;
    if (t->write_refused) refused_writes_++;
    if (t->ctrl_flush_shift) ctrl_shifts_++;
    if (t->rst_n) count_port();
    model_edge();

    t->clk = 1;
    t->eval();
    cycle_++;
    if (t->rst_n) check_invariants();
  }

  void steps(int n) {
    for (int i = 0; i < n; i++) step();
  }

  void reset(int cycles = 4) {
    auto* t = top_.get();
    bank_codes_[0] = bank_codes_[1] = kWrapperReset;
    t->rst_n = 0;
    t->lbist_done = 0;
    mbist_active_ = false;
    mbist_done_ = false;
    mbist_boundary_ = false;
    enroll_active_ = false;
    enroll_done_ = false;
    enroll_finished_ = false;
    t->req_valid = 0;
    t->tap_write_valid = 0;
    t->cpu_write_valid = 0;
    for (int i = 0; i < cycles; i++) {
      step();
      if (!t->quiesce_req) error("quiesce_req low in reset");
      if (!t->ctrl_hold || t->ctrl_scan_enable || t->ctrl_open || t->ctrl_run)
        error("scan control not closed in reset");
    }
    t->rst_n = 1;
    pattern_running_ = false;
    responses_.clear();
  }

  // request held until accepted
  bool request(int kind, int owner, int level, int max_wait = 1 << 20) {
    auto* t = top_.get();
    if (kind == kEnter) session_codes_ = bank_codes_[owner == kOwnerCpu];
    t->req_valid = 1;
    t->req_kind = kind;
    t->req_owner = owner;
    t->req_level = level;
    for (int i = 0; i < max_wait; i++) {
      step();
      if (accepted_) {
        t->req_valid = 0;
        return true;
      }
    }
    t->req_valid = 0;
    error("request not accepted");
    return false;
  }

  // request offered for one cycle only
  bool offer(int kind, int owner, int level) {
    auto* t = top_.get();
    t->req_valid = 1;
    t->req_kind = kind;
    t->req_owner = owner;
    t->req_level = level;
    step();
    t->req_valid = 0;
    return accepted_;
  }

  bool wait_response(Response* rsp, int timeout) {
    for (int i = 0; i < timeout && responses_.empty(); i++) step();
    if (responses_.empty()) {
      error("no response");
      return false;
    }
    *rsp = responses_.front();
    responses_.pop_front();
    return true;
  }

  bool wait_state(int state, int timeout) {
    for (int i = 0; i < timeout; i++) {
      if (top_->seq_state == state) return true;
      step();
    }
    error(std::string("state not reached: ") + state_name(state));
    return false;
  }

  void write_bank(int bank, uint8_t addr, uint32_t data) {
    auto* t = top_.get();
    t->tap_write_valid = bank == 0;
    t->cpu_write_valid = bank == 1;
    t->write_addr = addr;
    t->write_data = data;
    bool lands = !(((t->bank_locked | t->bank_lock) >> bank) & 1);
    step();
    t->tap_write_valid = 0;
    t->cpu_write_valid = 0;
    if (addr == kAddrWrapper && lands) bank_codes_[bank] = data & 0xFFF;
  }

  uint32_t read_bank(int bank, uint8_t addr) {
    auto* t = top_.get();
    t->read_bank = bank;
    t->read_addr = addr;
    step();
    return t->read_data;
  }

  // boot to mission, with the reset configuration
  bool boot(int ack_delay = 5) {
    set_ack(ack_delay, false);
    reset();
    for (int i = 0; i < kFlushTotal * kShiftDiv + 1000; i++) {
      if (top_->boot_done) return true;
      step();
    }
    error("boot did not finish");
    return false;
  }

  // counters the tests read
  bool accepted_ = false;
  uint64_t accept_cycle_ = 0;
  std::deque<Response> responses_;
  int commits_ = 0;
  int key_stages_ = 0;
  int key_commits_ = 0;
  int key_drops_ = 0;
  int refused_writes_ = 0;
  int ctrl_shifts_ = 0;
  int core_flush_shifts_ = 0;
  int core_check_shifts_ = 0;
  int last_flush_length_ = -1;
  int last_check_shifts_ = -1;
  int stops_seen_ = 0;
  int stops_in_capture_ = 0;
  int patterns_done_ = 0;
  int64_t first_strobe_ = -1;
  int64_t quiesce_rise_ = -1;
  int64_t mission_cycle_ = -1;
  int strobes_ = 0;
  std::vector<uint8_t> check_acc_;
  bool verified_ = false;
  // the core runs again right after the release, so its state is kept from that moment
  bool zero_at_release_ = false;
  // memory BIST engine stand-in and the repair chain's boot load
  bool repair_boot_done_ = true;
  bool puf_boot_done_ = true;
  bool enroll_done_ = false;
  bool mbist_active_ = false;
  bool mbist_done_ = false;
  bool mbist_boundary_ = false;
  int mbist_pos_ = 0;
  int mbist_elements_ = 0;
  int mbist_run_elements_ = 1 << 30;
  int mbist_cuts_ = 0;
  // PUF controller stand-in
  bool enroll_active_ = false;
  bool enroll_finished_ = false;
  int enroll_pos_ = 0;
  int enroll_cycles_ = kEnrollCycles;
  int enroll_starts_ = 0;
  int enroll_ends_ = 0;
  int enroll_stops_ = 0;
  int enroll_cuts_ = 0;
  uint64_t enroll_done_cycle_ = 0;

  // wrapper serial port activity and faults
  uint16_t wir_stuck_ = 0;
  uint8_t wir_skipped_ = 0;
  uint8_t wir_reset_broken_ = 0;
  uint32_t bank_codes_[2] = {kWrapperReset, kWrapperReset};
  uint32_t session_codes_ = kWrapperReset;
  int wsp_shifts_ = 0;
  int wsp_updates_ = 0;
  int wsp_captures_ = 0;
  int wrstn_pulses_ = 0;
  int64_t last_strobe_ = -1;
  int64_t override_fall_ = -1;
  int64_t override_rise_ = -1;
  int64_t quiesce_fall_ = -1;

  void clear_port_counts() {
    wsp_shifts_ = wsp_updates_ = wsp_captures_ = wrstn_pulses_ = 0;
    override_fall_ = override_rise_ = quiesce_fall_ = -1;
  }

  void arm_open_measure() {
    first_strobe_ = -1;
    quiesce_rise_ = -1;
  }

 private:
  void model_edge() {
    auto* t = top_.get();
    if (!t->rst_n) {
      // the scan port and the capture sequencer are reset with the block
      pin_se_ = false;
      pin_ce_ = 0;
      pin_flush_ = false;
      pin_check_ = false;
      pattern_running_ = false;
      boundary_pulse_ = false;
      ack_ = ack_ && t->quiesce_req;
      return;
    }

    // core acts on the boundary flops
    bool pattern_capture = pattern_running_ && pattern_pos_ >= kPatternShift;
    if (pin_ce_) {
      for (int j = 0; j < kChains; j++) {
        if (!((pin_ce_ >> (j % kGroups)) & 1)) continue;
        Chain& chain = chains_[j];
        if (pin_se_) {
          uint8_t out = chain.out();
          if (pin_check_) check_acc_[j] |= out;
          chain.shift(pin_flush_ ? 0 : (rng_() & 1));
        } else {
          chain.cells[rng_() % chain.cells.size()] = rng_() & 1;
        }
      }
      if (pin_flush_) {
        if (pin_ce_ != (1 << kGroups) - 1 || !pin_se_) error("flush shift without every chain shifting");
        core_flush_shifts_++;
        if (pin_check_) core_check_shifts_++;
      }
      if (!pin_se_ && ack_ && t->quiesce_req && !pattern_capture && !core_running_)
        error("core clocked functionally while quiesced");
    }
    core_running_ = pin_ce_ && !pin_se_ && !pattern_running_;

    // check vector reaches the sequencer kCheckVectorDelay cycles after the shift
    check_queue_.push_back(check_acc_);
    while ((int)check_queue_.size() > kCheckVectorDelay) {
      check_visible_ = check_queue_.front();
      check_queue_.pop_front();
    }

    // capture sequencer stand-in
    boundary_pulse_ = false;
    bool tick = false;
    bool pattern_se = true;
    uint8_t pattern_ce = 0;
    if (t->ctrl_stop) {
      if (pattern_running_) {
        stops_seen_++;
        if (pattern_pos_ >= kPatternShift) stops_in_capture_++;
      }
      pattern_running_ = false;
    } else if (pattern_running_) {
      pattern_pos_++;
      if (pattern_pos_ == kPatternLength) {
        patterns_done_++;
        boundary_pulse_ = true;
        pattern_pos_ = 0;
        pattern_running_ = t->ctrl_run;
      }
    } else if (t->ctrl_run && t->ctrl_scan_enable && t->ctrl_mode != kModeMbist && t->ctrl_mode != kModeEnroll) {
      // memory BIST and enrollment run no scan pattern
      pattern_running_ = true;
      pattern_pos_ = 0;
    }
    if (pattern_running_) {
      if (pattern_pos_ < kPatternShift) {
        tick = (pattern_pos_ % kShiftDiv) == kShiftDiv - 1;
        pattern_ce = tick ? 0xF : 0;
      } else {
        int c = pattern_pos_ - kPatternShift;
        pattern_se = false;
        if (c >= kCaptureDead && c < kCaptureDead + kGroups * kGroupStep) {
          int g = (c - kCaptureDead) / kGroupStep;
          int k = (c - kCaptureDead) % kGroupStep;
          if (k < 2) pattern_ce = 1 << g;
        }
        if (c >= kPatternCapture - kCaptureDead) pattern_se = false;
      }
    }

    // scan port boundary flops
    if (t->ctrl_flush_clear) std::fill(check_acc_.begin(), check_acc_.end(), 0);
    if (pattern_running_) {
      if (pattern_ce && t->core_wrap_flush && (t->ctrl_mode == kModeLbist || t->ctrl_mode == kModeCompressed ||
                                               t->ctrl_mode == kModeFull))
        error("pattern clock under the override");
      pin_se_ = pattern_se;
      pin_ce_ = pattern_ce;
      pin_flush_ = false;
      pin_check_ = false;
      if (tick && t->ctrl_open) {
        strobes_++;
        if (first_strobe_ < 0) first_strobe_ = cycle_ + 1;
      }
    } else {
      bool runs = (t->ctrl_mode == kModeMission || t->ctrl_mode == kModeLocked) &&
                  !t->ctrl_scan_enable && !t->ctrl_hold;
      pin_se_ = t->ctrl_scan_enable;
      pin_flush_ = t->ctrl_flush_shift;
      pin_check_ = t->ctrl_flush_check;
      pin_ce_ = (t->ctrl_flush_shift || runs) ? 0xF : 0;
    }

    // memory BIST engine stand-in: a fall of run or a stop ends the session at once, and the
    // boundary and done flags are flops, so they show one cycle after the element's end
    mbist_boundary_ = false;
    if (mbist_active_ && (t->ctrl_stop || !t->ctrl_run)) {
      mbist_active_ = false;
      // the first command of the next element may still leave before run falls
      if (!t->ctrl_stop && mbist_pos_ > 1) mbist_cuts_++;
    } else if (mbist_active_) {
      if (++mbist_pos_ == kElementCycles) {
        mbist_pos_ = 0;
        mbist_boundary_ = true;
        mbist_elements_++;
        if (mbist_elements_ == mbist_run_elements_) {
          mbist_active_ = false;
          mbist_done_ = true;
        }
      }
    } else if (t->ctrl_run && t->ctrl_mode == kModeMbist && !mbist_done_) {
      mbist_active_ = true;
      mbist_pos_ = 0;
      mbist_elements_ = 0;
    }
    if (!t->ctrl_run) mbist_done_ = false;

    // PUF controller stand-in: a stop or a fall of run ends the enrollment at once, and its end
    // is a one-cycle done pulse from a flop
    enroll_done_ = false;
    if (enroll_active_ && t->ctrl_stop) {
      enroll_active_ = false;
      enroll_stops_++;
    } else if (enroll_active_ && !t->ctrl_run) {
      enroll_active_ = false;
      enroll_cuts_++;
    } else if (enroll_active_) {
      if (++enroll_pos_ == enroll_cycles_) {
        enroll_active_ = false;
        enroll_finished_ = true;
        enroll_done_ = true;
        enroll_ends_++;
        enroll_done_cycle_ = cycle_ + 1;
      }
    } else if (t->ctrl_run && t->ctrl_mode == kModeEnroll && !enroll_finished_) {
      enroll_active_ = true;
      enroll_pos_ = 0;
      enroll_starts_++;
    }
    if (!t->ctrl_run) enroll_finished_ = false;

    // quiesce handshake of the core
    if (t->quiesce_req) {
      quiesce_high_++;
      if (!ack_never_ && quiesce_high_ >= ack_delay_) ack_ = true;
    } else {
      quiesce_high_ = 0;
      ack_ = false;
    }
  }

  // invariants seen at every cycle after the edge
  void check_invariants() {
    auto* t = top_.get();
    if ((t->ctrl_scan_enable || t->ctrl_flush_shift) && !t->quiesce_req)
      error("scan enable or flush without quiesce_req");
    if (t->ctrl_flush_check && !t->ctrl_flush_shift) error("flush_check without flush_shift");
    if (t->ctrl_stop && t->ctrl_run) error("stop with run");
    if (t->core_held && (!t->ctrl_hold || t->ctrl_open || !t->quiesce_req)) error("held core not closed");
    if (mbist_active_ && t->ctrl_flush_shift) error("flush while the memory BIST engine runs");
    if (t->ctrl_mode == kModeMbist && t->ctrl_run && (t->ctrl_open || !t->ctrl_hold || !t->ctrl_scan_enable))
      error("memory BIST run without closed pins, held clocks and scan enable");
    if (enroll_active_ && t->ctrl_flush_shift) error("flush while the enrollment runs");
    if (t->ctrl_mode == kModeEnroll && t->ctrl_open) error("enrollment with open pins");
    if (t->ctrl_mode == kModeEnroll && t->ctrl_run && (!t->ctrl_hold || !t->ctrl_scan_enable || !t->quiesce_req))
      error("enrollment without held clocks, scan enable and quiesce_req");

    // flush bookkeeping from the model's own count
    if (t->ctrl_flush_clear) {
      core_flush_shifts_ = 0;
      core_check_shifts_ = 0;
      verified_ = false;
    }
    if (prev_flush_active_ && t->seq_state != kStFlush && !t->ctrl_flush_shift) {
      // flush just ended in the sequencer; the core count settles one cycle later
      pending_flush_close_ = 2;
    }
    if (pending_flush_close_ > 0 && --pending_flush_close_ == 0) {
      last_flush_length_ = core_flush_shifts_;
      last_check_shifts_ = core_check_shifts_;
      bool zero = true;
      for (int j = 0; j < kChains; j++)
        if (check_acc_[j]) zero = false;
      verified_ = zero && core_flush_shifts_ == kFlushTotal && core_check_shifts_ == kVerify;
    }
    prev_flush_active_ = t->seq_state == kStFlush;

    if (t->ctrl_open && !prev_open_) {
      if (!verified_) error("pins open without a verified flush");
    }
    prev_open_ = t->ctrl_open;

    if (t->quiesce_req && !prev_quiesce_ && quiesce_rise_ < 0) quiesce_rise_ = cycle_;
    if (!t->quiesce_req && prev_quiesce_) {
      mission_cycle_ = cycle_;
      quiesce_fall_ = cycle_;
      zero_at_release_ = core_zero();
    }
    prev_quiesce_ = t->quiesce_req;

    // wrappers: isolated through every flush, no test instruction in mission, and a session
    // runs on exactly the codes of its bank
    if (t->ctrl_flush_shift && !t->core_wrap_flush) error("flush shift without the override");
    if (!t->core_wrap_flush && t->ctrl_mode == kModeMission && t->wir_codes != 0)
      error("mission with a wrapper instruction in force");
    bool pattern_mode = t->ctrl_mode == kModeLbist || t->ctrl_mode == kModeCompressed || t->ctrl_mode == kModeFull;
    if (!t->core_wrap_flush && pattern_mode && (t->ctrl_open || t->ctrl_run) && t->wir_codes != session_codes_)
      error("session runs on instructions other than its bank's");
    if (!t->core_wrap_flush && prev_override_) override_fall_ = cycle_;
    if (t->core_wrap_flush && !prev_override_) override_rise_ = cycle_;
    prev_override_ = t->core_wrap_flush;
  }

  // port strobes seen in this cycle
  void count_port() {
    auto* t = top_.get();
    bool strobe = t->wsp_shift || t->wsp_capture || t->wsp_update;
    if (strobe && !t->wsp_select_wir) error("wrapper strobe without select");
    if (int(t->wsp_shift) + int(t->wsp_capture) + int(t->wsp_update) > 1) error("two wrapper strobes at once");
    if (strobe && (t->ctrl_open || t->ctrl_run)) error("wrapper strobe while the scan path runs");
    if (strobe && !t->core_wrap_flush) error("wrapper strobe without the override");
    if (t->wsp_select_wir) {
      wsp_shifts_ += t->wsp_shift;
      wsp_updates_ += t->wsp_update;
      wsp_captures_ += t->wsp_capture;
    }
    if (strobe) last_strobe_ = cycle_;
    if (!t->wsp_wrstn && prev_wrstn_) wrstn_pulses_++;
    prev_wrstn_ = t->wsp_wrstn;
  }

  std::unique_ptr<Vbfs_transition_tb> top_;
  std::mt19937_64 rng_;
  std::vector<Chain> chains_;
  std::vector<uint8_t> check_visible_;
  std::deque<std::vector<uint8_t>> check_queue_;
  uint64_t cycle_ = 0;
  int errors_ = 0;
  bool pin_se_ = false;
  uint8_t pin_ce_ = 0;
  bool pin_flush_ = false;
  bool pin_check_ = false;
  bool pattern_running_ = false;
  int pattern_pos_ = 0;
  bool boundary_pulse_ = false;
  bool ack_ = false;
  int ack_delay_ = 4;
  bool ack_never_ = false;
  int quiesce_high_ = 0;
  bool core_running_ = false;
  bool prev_flush_active_ = false;
  int pending_flush_close_ = 0;
  bool prev_open_ = false;
  bool prev_quiesce_ = true;
  bool prev_override_ = true;
  bool prev_wrstn_ = false;
};


// mission to an open compressed-scan session under a TAP grant
bool open_session(Bench& b, int mode = kModeCompressed, int level = kLevelCompressed) {
  b.write_bank(0, kAddrMode, mode);
  b.arm_open_measure();
  if (!b.request(kEnter, kOwnerTap, level)) return false;
  Response rsp{};
  if (!b.wait_response(&rsp, kFlushTotal * kShiftDiv + 500)) return false;
  return expect(b, rsp.result == kOpened && rsp.mode == (mode & 7), "session opened") &&
         expect(b, b.top()->ctrl_open && b.top()->ctrl_run, "pins open and patterns running");
}

bool at_mission(Bench& b) {
  auto* t = b.top();
  return t->seq_state == kStMission && !t->quiesce_req && !t->ctrl_scan_enable && !t->ctrl_hold &&
         t->ctrl_mode == kModeMission && !t->ctrl_open && !t->ctrl_run;
}

// abort placed in one sequencer state; checks the bound and what was left behind
bool abort_in(Bench& b, int state, int extra, bool from_session) {
  if (!b.boot()) return false;
  b.fill_random();
  if (from_session) {
    if (!open_session(b)) return false;
    b.steps(3 * kPatternLength / 2);
    if (state == kStBoundary) {
      if (!b.request(kExit, kOwnerTap, kLevelCompressed)) return false;
    }
  } else {
    b.write_bank(0, kAddrMode, kModeCompressed);
    if (state == kStQuiesce) b.set_ack(1 << 30, true);
    if (!b.request(kEnter, kOwnerTap, kLevelCompressed)) return false;
  }
  int commits_before = b.commits_;
  int stages_before = b.key_stages_;
  if (!b.wait_state(state, kFlushTotal * kShiftDiv + 500)) return false;
  b.steps(extra);
  int state_at_abort = b.top()->seq_state;
  int shifts_before = b.ctrl_shifts_;
  if (!b.request(kAbort, kOwnerTap, kLevelNone, 1)) return false;
  uint64_t abort_cycle = b.accept_cycle_;
  Response rsp{};
  if (!b.wait_response(&rsp, kAbortBound + 100)) return false;
  b.steps(2);
  bool ok = true;
  ok &= expect(b, rsp.result == kMission, "abort ends in mission");
  ok &= expect(b, at_mission(b), "mission outputs after the abort");
  int64_t took = b.mission_cycle_ - (int64_t)abort_cycle;
  if (state != kStSession && state != kStBoundary && state != kStModeCheck) ok &= expect(b, b.top()->bank_locked == 0, "bank unlocked");
  ok &= expect(b, took >= 0 && took <= kAbortBound, "mission within the abort bound (took " + std::to_string(took) + ")");
  ok &= expect(b, b.key_commits_ == 0 || from_session || state == kStModeCheck, "no key commit");
  if ((state_at_abort <= kStCommit || state_at_abort == kStLoad) && !from_session) {
    ok &= expect(b, b.commits_ == commits_before, "nothing committed");
    ok &= expect(b, b.top()->active_mode == kModeMission, "active mode unchanged");
  }
  if (b.key_stages_ > stages_before && state_at_abort != kStModeCheck)
    ok &= expect(b, b.key_drops_ > 0, "staged key dropped");
  if (state == kStQuiesce) {
    ok &= expect(b, b.ctrl_shifts_ == shifts_before, "no flush after an abort before the acknowledge");
    ok &= expect(b, took <= 2, "quiesce released at once");
  } else {
    ok &= expect(b, b.last_flush_length_ == kFlushTotal, "flush of the full length");
    ok &= expect(b, b.zero_at_release_, "core flushed to zero");
  }
  return ok;
}

// commits of one group of memory BIST words, each case entering from mission
bool mbist_word_cases(Bench& b, size_t first, size_t count) {
  if (!b.boot()) return false;
  auto mbist = [](int algorithm, int backgrounds, int memories, int count) {
    return uint32_t(algorithm | backgrounds << 4 | memories << 8 | count << 24);
  };
  auto element = [](int count, std::vector<int> ops) {
    uint32_t word = count;
    for (size_t k = 0; k < ops.size(); k++) word |= uint32_t(ops[k]) << (4 + 2 * k);
    return word;
  };
  enum { kW0 = 0, kW1 = 1, kR0 = 2, kR1 = 3 };
  struct Case {
    const char* name;
    uint32_t word;
    std::vector<uint32_t> elements;
    int result;
  };
  const std::vector<Case> cases = {
      {"reset word", 0, {}, kTableRefused},
      {"no memory", mbist(1, 1, 0, 0), {}, kTableRefused},
      {"no background", mbist(1, 0, 1, 0), {}, kTableRefused},
      {"only a memory that is not there", mbist(1, 1, 1 << 5, 0), {}, kTableRefused},
      {"March C- on one memory", mbist(1, 1, 1, 0), {}, kOpened},
      {"MATS+ on all memories, all backgrounds", mbist(0, 0xF, 0xF, 0), {}, kOpened},
      {"programmed without elements", mbist(3, 1, 1, 0), {element(1, {kW0})}, kTableRefused},
      {"programmed, nine elements", mbist(3, 1, 1, 9), std::vector<uint32_t>(8, element(1, {kW0})), kTableRefused},
      {"programmed, two elements", mbist(3, 1, 1, 2), {element(1, {kW0}), element(2, {kR0, kW1})}, kOpened},
      {"programmed, eight elements", mbist(3, 2, 3, 8), std::vector<uint32_t>(8, element(6, {kW0, kW1, kW0, kW1, kW0, kW1})), kOpened},
      {"first element reads", mbist(3, 1, 1, 2), {element(2, {kW0, kR0}), element(1, {kR0})}, kTableRefused},
      {"first element reads past its count", mbist(3, 1, 1, 2), {element(1, {kW0, kR1}), element(1, {kR0})}, kOpened},
      {"used element without operations", mbist(3, 1, 1, 2), {element(1, {kW0}), element(0, {})}, kTableRefused},
      {"used element with seven operations", mbist(3, 1, 1, 2), {element(1, {kW0}), element(7, {kR0})}, kTableRefused},
      {"unused element without operations", mbist(3, 1, 1, 1), {element(1, {kW1}), element(0, {})}, kOpened},
  };
  bool ok = true;
  b.write_bank(0, kAddrMode, kModeMbist);
  for (size_t i = first; i < cases.size() && i < first + count; i++) {
    const Case& c = cases[i];
    for (int e = 0; e < 8; e++) b.write_bank(0, kAddrElementBase + e, e < (int)c.elements.size() ? c.elements[e] : 0);
    b.write_bank(0, kAddrMbist, c.word);
    ok &= b.request(kEnter, kOwnerTap, kLevelLbist);
    Response rsp{};
    ok &= b.wait_response(&rsp, kFlushTotal + 200);
    b.steps(3);
    ok &= expect(b, rsp.result == c.result, c.name);
    if (c.result == kOpened) {
      ok &= b.request(kExit, kOwnerTap, kLevelLbist);
      ok &= b.wait_response(&rsp, kFlushTotal + 2 * kElementCycles + 200);
      b.steps(3);
      ok &= expect(b, rsp.result == kMission && at_mission(b), std::string(c.name) + ": exit");
    } else {
      ok &= expect(b, at_mission(b), std::string(c.name) + ": mission after refusal");
    }
  }
  return ok;
}

}  // namespace

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  context->fatalOnError(false);
  Suite<Bench> suite{context.get()};
  std::printf("transition sequencer, MAX_CHAIN_LEN %d\n", kMaxLen);

  suite.run("boot flush releases a verified core", [](Bench& b) {
    b.fill_random();
    b.set_ack(6, false);
    b.reset();
    bool ok = expect(b, b.top()->quiesce_req == 1, "quiesce_req high after reset");
    for (int i = 0; i < kFlushTotal + 200 && !b.top()->boot_done; i++) {
      if (!b.top()->quiesce_req && !b.verified_) b.error("quiesce released before the boot check");
      b.step();
    }
    b.steps(2);
    ok &= expect(b, b.top()->boot_done, "boot done");
    ok &= expect(b, at_mission(b), "mission after boot");
    ok &= expect(b, b.last_flush_length_ == kFlushTotal, "boot flush of MAX_CHAIN_LEN + V shifts");
    ok &= expect(b, b.last_check_shifts_ == kVerify, "check window of V shifts");
    ok &= expect(b, b.zero_at_release_, "core zero after the boot flush");
    ok &= expect(b, !b.top()->check_failed && !b.top()->core_held, "no failure");
    ok &= expect(b, b.responses_.empty(), "no response for the boot");
    return ok;
  });

  suite.run("boot without acknowledge still flushes", [](Bench& b) {
    b.fill_random();
    b.set_ack(0, true);
    b.reset();
    for (int i = 0; i < kFlushTotal + 400 && !b.top()->boot_done; i++) b.step();
    b.steps(2);
    return expect(b, b.top()->boot_done && at_mission(b), "mission after boot") &&
           expect(b, b.last_flush_length_ == kFlushTotal && b.zero_at_release_, "flushed core");
  });

  suite.run("enter, patterns and exit at the boundary", [](Bench& b) {
    if (!b.boot()) return false;
    b.fill_random();
    bool ok = open_session(b);
    ok &= expect(b, b.key_stages_ == 1 && b.key_commits_ == 1, "key staged and committed once");
    ok &= expect(b, b.top()->active_mode == kModeCompressed, "active mode committed");
    ok &= expect(b, b.top()->bank_locked == 0, "bank unlocked after commit");
    b.steps(5 * kPatternLength + 7);
    int done_before = b.patterns_done_;
    ok &= expect(b, b.request(kExit, kOwnerTap, kLevelCompressed), "exit accepted");
    Response rsp{};
    ok &= b.wait_response(&rsp, kFlushTotal + kPatternLength + 200);
    b.steps(2);
    ok &= expect(b, rsp.result == kMission && rsp.mode == kModeMission, "exit to mission");
    ok &= expect(b, b.stops_seen_ == 0, "exit waits for the pattern boundary");
    ok &= expect(b, b.patterns_done_ == done_before + 1, "current pattern finished");
    ok &= expect(b, at_mission(b) && b.zero_at_release_, "flushed core in mission");
    ok &= expect(b, b.last_flush_length_ == kFlushTotal, "exit flush length");
    return ok;
  });

  suite.run("apply from a session changes the mode", [](Bench& b) {
    if (!b.boot()) return false;
    bool ok = open_session(b);
    b.steps(kPatternLength);
    b.write_bank(0, kAddrMode, kModeFull);
    ok &= expect(b, b.request(kEnter, kOwnerTap, kLevelFull), "apply accepted");
    Response rsp{};
    ok &= b.wait_response(&rsp, kFlushTotal + kPatternLength + 200);
    ok &= expect(b, rsp.result == kOpened && rsp.mode == kModeFull, "full scan opened");
    ok &= expect(b, b.stops_seen_ == 0, "no stop for apply");
    ok &= expect(b, b.key_stages_ == 2 && b.key_commits_ == 2, "second key staged and committed");
    return ok;
  });

  const std::vector<std::pair<int, int>> entry_points = {
      {kStQuiesce, 0}, {kStDead, 0},  {kStDead, 2},   {kStFlush, 0},     {kStFlush, kMaxLen / 2},
      {kStFlush, kFlushTotal - 1}, {kStCheck, 0}, {kStCheck, 3}, {kStCheck, 4}, {kStCommit, 0},
      {kStModeCheck, 0}, {kStModeCheck, 2}, {kStLoad, 0}, {kStLoad, 5}, {kStLoad, kWirLength + 1},
      {kStLoad, kLoadCycles - 3}};
  for (auto [state, extra] : entry_points) {
    suite.run(std::string("abort in ") + state_name(state) + " +" + std::to_string(extra),
              [state = state, extra = extra](Bench& b) { return abort_in(b, state, extra, false); });
  }
  suite.run("abort while waiting for the boundary", [](Bench& b) { return abort_in(b, kStBoundary, 3, true); });
  for (int offset : {0, 1, 17, 2 * kPatternLength / 3}) {
    suite.run("abort in an open session +" + std::to_string(offset),
              [offset](Bench& b) { return abort_in(b, kStSession, offset, true); });
  }

  suite.run("abort between launch and capture", [](Bench& b) {
    if (!b.boot()) return false;
    bool ok = open_session(b);
    // walk to the capture pulse of group 1, one cycle after its launch
    for (int i = 0; i < 2 * kPatternLength && b.patterns_done_ < 1; i++) b.step();
    ok &= expect(b, b.patterns_done_ == 1, "first pattern done");
    b.steps(kPatternShift + kCaptureDead + kGroupStep - 1);
    ok &= expect(b, b.request(kAbort, kOwnerTap, kLevelNone, 1), "abort accepted");
    uint64_t abort_cycle = b.accept_cycle_;
    Response rsp{};
    ok &= b.wait_response(&rsp, kAbortBound + 100);
    b.steps(2);
    ok &= expect(b, b.stops_in_capture_ == 1, "stopped inside the capture phase");
    ok &= expect(b, b.mission_cycle_ - (int64_t)abort_cycle <= kAbortBound, "abort bound");
    ok &= expect(b, at_mission(b) && b.zero_at_release_, "flushed core in mission");
    return ok;
  });

  suite.run("abort in mission and twice in a row", [](Bench& b) {
    if (!b.boot()) return false;
    Response rsp{};
    bool ok = expect(b, b.request(kAbort, kOwnerTap, kLevelNone, 1), "abort accepted in mission");
    ok &= b.wait_response(&rsp, 4) && expect(b, rsp.result == kMission, "mission response");
    ok &= open_session(b);
    ok &= expect(b, b.request(kAbort, kOwnerTap, kLevelNone, 1), "first abort");
    b.steps(5);
    ok &= expect(b, b.request(kAbort, kOwnerTap, kLevelNone, 1), "second abort accepted");
    ok &= b.wait_response(&rsp, kAbortBound + 100);
    b.steps(4);
    ok &= expect(b, b.responses_.empty(), "one response for both aborts");
    ok &= expect(b, at_mission(b), "mission");
    return ok;
  });

  suite.run("quiesce timeout refuses the transition", [](Bench& b) {
    if (!b.boot()) return false;
    b.set_ack(0, true);
    b.write_bank(0, kAddrMode, kModeCompressed);
    int shifts = b.ctrl_shifts_;
    bool ok = b.request(kEnter, kOwnerTap, kLevelCompressed);
    uint64_t start = b.accept_cycle_;
    Response rsp{};
    ok &= b.wait_response(&rsp, 200);
    b.steps(2);
    int64_t took = (int64_t)rsp.cycle - (int64_t)start;
    ok &= expect(b, rsp.result == kQuiesceTimeout, "quiesce timeout");
    ok &= expect(b, took >= kResetQuiesceLimit && took <= kResetQuiesceLimit + 4, "timeout after the limit");
    ok &= expect(b, at_mission(b) && b.top()->bank_locked == 0, "released and unlocked");
    ok &= expect(b, b.ctrl_shifts_ == shifts && b.commits_ == 0, "no flush and no commit");
    // a shorter limit from a committed bank
    b.set_ack(4, false);
    b.write_bank(0, kAddrTiming, (20u << 16) | (2u << 8) | 4u);
    ok &= open_session(b);
    b.set_ack(0, true);
    ok &= b.request(kExit, kOwnerTap, kLevelCompressed);
    ok &= b.wait_response(&rsp, kFlushTotal + kPatternLength + 200);
    ok &= b.request(kEnter, kOwnerTap, kLevelCompressed);
    start = b.accept_cycle_;
    ok &= b.wait_response(&rsp, 200);
    ok &= expect(b, rsp.result == kQuiesceTimeout && (int64_t)rsp.cycle - (int64_t)start <= 24,
                 "timeout at the bank's limit");
    return ok;
  });

  suite.run("quiesce limit of the requesting bank", [](Bench& b) {
    if (!b.boot(1)) return false;
    auto run = [&b](int owner, int level, int want, const std::string& name) {
      bool ok = b.request(kEnter, owner, level);
      Response rsp{};
      ok &= b.wait_response(&rsp, kFlushTotal + 300);
      ok &= expect(b, rsp.result == want, name + " (result " + std::to_string(rsp.result) + ")");
      if (rsp.result == kOpened) {
        ok &= b.request(kExit, owner, level);
        ok &= b.wait_response(&rsp, kFlushTotal + 2 * kPatternLength + 300);
        b.steps(3);
        ok &= expect(b, rsp.result == kMission && at_mission(b), name + ": exit");
      }
      return ok;
    };
    for (int bank : {0, 1}) {
      b.write_bank(bank, kAddrLbist, 1);
      b.write_bank(bank, kAddrSeedBase, 0x5eed);
      b.write_bank(bank, kAddrCountBase, 3);
      b.write_bank(bank, kAddrMode, kModeLbist);
    }

    // a limit that only a core answering at once meets is committed by a passing run
    b.write_bank(1, kAddrTiming, timing_word(1));
    bool ok = run(kOwnerCpu, kLevelNone, kOpened, "CPU run at limit 1 with a fast core");

    // the slower core then needs a longer limit, which the next transition of each bank takes
    b.set_ack(6, false);
    b.write_bank(1, kAddrTiming, timing_word(64));
    ok &= run(kOwnerCpu, kLevelNone, kOpened, "CPU run at limit 64 after limit 1 was committed");
    b.write_bank(0, kAddrTiming, timing_word(64));
    ok &= run(kOwnerTap, kLevelLbist, kOpened, "TAP grant at limit 64");

    // a short limit fails the transitions of its own bank only
    b.write_bank(1, kAddrTiming, timing_word(1));
    ok &= run(kOwnerCpu, kLevelNone, kQuiesceTimeout, "CPU run at limit 1 with a slow core");
    ok &= expect(b, at_mission(b) && b.top()->bank_locked == 0, "released and unlocked");
    ok &= run(kOwnerTap, kLevelLbist, kOpened, "TAP grant after the CPU run timed out");
    return ok;
  });

  auto check_failure = [](Bench& b, const std::vector<int>& stuck) {
    if (!b.boot()) return false;
    for (int j : stuck) b.set_stuck(j, true);
    b.write_bank(0, kAddrMode, kModeCompressed);
    bool ok = b.request(kEnter, kOwnerTap, kLevelCompressed);
    Response rsp{};
    ok &= b.wait_response(&rsp, kFlushTotal + 200);
    b.steps(2);
    ok &= expect(b, rsp.result == kCheckFailed, "check failure");
    for (int j = 0; j < kChains; j++) {
      bool want = std::find(stuck.begin(), stuck.end(), j) != stuck.end();
      if ((b.check_acc_[j] != 0) != want) ok &= expect(b, false, "check bit of chain " + std::to_string(j));
    }
    ok &= expect(b, b.top()->check_failed && b.top()->core_held, "failure and held core reported");
    ok &= expect(b, !b.top()->ctrl_open && b.top()->ctrl_hold && b.top()->quiesce_req, "pins closed, core held");
    ok &= expect(b, b.commits_ == 0 && b.top()->bank_locked == 0, "nothing committed, bank unlocked");
    ok &= expect(b, b.key_drops_ == 0, "staged key kept across the failed flush");
    b.steps(2000);
    ok &= expect(b, b.top()->core_held && b.strobes_ == 0, "still held, no strobe");
    return ok;
  };
  suite.run("check failure with one chain", [&](Bench& b) { return check_failure(b, {5}); });
  suite.run("check failure with two chains of one fold", [&](Bench& b) { return check_failure(b, {3, 67}); });

  suite.run("core held after a failed exit flush", [](Bench& b) {
    if (!b.boot()) return false;
    bool ok = open_session(b);
    b.steps(kPatternLength);
    b.set_stuck(100, true);
    ok &= b.request(kExit, kOwnerTap, kLevelCompressed);
    Response rsp{};
    ok &= b.wait_response(&rsp, kFlushTotal + kPatternLength + 200);
    ok &= expect(b, rsp.result == kCheckFailed, "exit check failure");
    for (int i = 0; i < 3000; i++) {
      b.step();
      if (!b.top()->core_held || !b.top()->ctrl_hold || !b.top()->quiesce_req) {
        ok &= expect(b, false, "core stays held");
        break;
      }
    }
    b.clear_faults();
    ok &= b.request(kExit, kOwnerTap, kLevelNone);
    ok &= b.wait_response(&rsp, kFlushTotal + 200);
    b.steps(2);
    ok &= expect(b, rsp.result == kMission && at_mission(b), "a passing flush releases the core");
    ok &= expect(b, !b.top()->check_failed && !b.top()->core_held, "failure cleared");
    return ok;
  });

  suite.run("failed boot flush keeps the core held", [](Bench& b) {
    b.set_stuck(255, true);
    b.set_ack(3, false);
    b.reset();
    for (int i = 0; i < kFlushTotal + 200 && !b.top()->boot_done; i++) b.step();
    b.steps(500);
    bool ok = expect(b, b.top()->boot_done && b.top()->core_held && b.top()->check_failed, "boot done with core held");
    ok &= expect(b, b.top()->quiesce_req && b.top()->ctrl_hold, "quiesce kept");
    b.clear_faults();
    ok &= b.request(kAbort, kOwnerNone, kLevelNone);
    Response rsp{};
    ok &= b.wait_response(&rsp, kAbortBound + 100);
    b.steps(2);
    ok &= expect(b, rsp.result == kMission && at_mission(b), "released by a later flush");
    return ok;
  });

  suite.run("bank lock refuses writes until commit", [](Bench& b) {
    if (!b.boot(8)) return false;
    b.write_bank(0, kAddrMode, kModeCompressed);
    b.write_bank(0, kAddrTiming, (64u << 16) | (2u << 8) | 4u);
    int refused = b.refused_writes_;
    bool ok = b.request(kEnter, kOwnerTap, kLevelCompressed);

    // the lock flop follows acceptance by a cycle, so the first write meets only the lock pulse
    b.write_bank(0, kAddrMode, kModeFull);
    int writes = 1;
    ok &= expect(b, b.top()->bank_locked == 1, "TAP bank locked at acceptance");

    // one write to the owner's bank in every cycle up to the commit
    std::vector<int> writes_in_state(kStRearm + 1, 0);
    for (int i = 0; i < kFlushTotal + 200 && b.top()->seq_state != kStModeCheck; i++) {
      int state = b.top()->seq_state;
      if (b.top()->bank_locked != 1) ok &= expect(b, false, std::string("bank locked in ") + state_name(state));
      writes_in_state[state]++;
      writes++;
      b.write_bank(0, kAddrMode, kModeFull);
      if (writes == 2) ok &= expect(b, b.refused_writes_ == refused + 1, "write in the first cycle after acceptance refused");
    }
    b.step();
    for (int state : {kStQuiesce, kStDead, kStFlush, kStCheck, kStCommit})
      ok &= expect(b, writes_in_state[state] > 0, std::string("write tried in ") + state_name(state));
    ok &= expect(b, b.refused_writes_ == refused + writes,
                 "every write refused (" + std::to_string(b.refused_writes_ - refused) + " of " + std::to_string(writes) + ")");
    ok &= expect(b, b.read_bank(0, kAddrMode) == kModeCompressed, "locked bank unchanged");

    b.write_bank(1, kAddrMode, kModeLbist);
    ok &= expect(b, b.read_bank(1, kAddrMode) == kModeLbist, "other bank writable");
    Response rsp{};
    ok &= b.wait_response(&rsp, kFlushTotal + 200);
    ok &= expect(b, rsp.result == kOpened && b.top()->active_mode == kModeCompressed, "TAP bank committed");
    ok &= expect(b, b.top()->bank_locked == 0, "unlocked at commit");
    refused = b.refused_writes_;
    b.write_bank(0, kAddrMode, kModeFull);
    ok &= expect(b, b.read_bank(0, kAddrMode) == kModeFull, "write lands after commit");
    ok &= expect(b, b.refused_writes_ == refused, "no refusal after commit");
    ok &= expect(b, b.top()->active_mode == kModeCompressed, "active copy untouched by bank writes");
    return ok;
  });

  suite.run("bank lock ends with an abort", [](Bench& b) {
    if (!b.boot(8)) return false;
    b.write_bank(1, kAddrMode, kModeLbist);
    bool ok = b.request(kEnter, kOwnerCpu, kLevelNone);
    b.step();
    int refused = b.refused_writes_;
    int writes = 0;
    for (int state : {kStQuiesce, kStDead, kStFlush}) {
      ok &= b.wait_state(state, kFlushTotal);
      b.write_bank(1, kAddrMode, kModeMission);
      writes++;
    }
    b.steps(kMaxLen / 2);
    b.write_bank(1, kAddrMode, kModeMission);
    writes++;
    b.step();
    ok &= expect(b, b.refused_writes_ == refused + writes, "writes refused before the abort");
    ok &= expect(b, b.top()->bank_locked == 2, "CPU bank locked");
    ok &= expect(b, b.request(kAbort, kOwnerCpu, kLevelNone, 1), "abort accepted in the flush");
    b.steps(2);
    ok &= expect(b, b.top()->bank_locked == 0, "unlocked by the abort");
    b.write_bank(1, kAddrMode, kModeCompressed);
    ok &= expect(b, b.read_bank(1, kAddrMode) == kModeCompressed, "write lands after the abort");
    Response rsp{};
    ok &= b.wait_response(&rsp, kAbortBound + 100);
    b.steps(2);
    ok &= expect(b, rsp.result == kMission && at_mission(b) && b.commits_ == 0, "nothing committed");
    ok &= expect(b, b.top()->active_mode == kModeMission, "active copy unchanged");
    return ok;
  });

  suite.run("cpu owner locks and commits the cpu bank", [](Bench& b) {
    if (!b.boot()) return false;
    b.write_bank(0, kAddrMode, kModeCompressed);
    b.write_bank(1, kAddrMode, kModeLbist);
    int refused = b.refused_writes_;
    bool ok = b.request(kEnter, kOwnerCpu, kLevelNone);
    b.write_bank(1, kAddrMode, kModeCompressed);
    ok &= expect(b, b.top()->bank_locked == 2, "CPU bank locked");
    b.step();
    ok &= expect(b, b.refused_writes_ == refused + 1, "write in the first cycle after acceptance refused");
    ok &= expect(b, b.read_bank(1, kAddrMode) == kModeLbist, "CPU bank unchanged");
    Response rsp{};
    ok &= b.wait_response(&rsp, kFlushTotal + 200);
    b.steps(2);
    ok &= expect(b, b.commits_ == 1 && b.top()->active_mode == kModeLbist, "CPU bank committed");
    ok &= expect(b, b.key_stages_ == 0 && b.key_commits_ == 0, "a CPU-owned entry takes no key");
    ok &= expect(b, rsp.result == kTableRefused && at_mission(b), "reset seed table refused");
    return ok;
  });

  suite.run("mode check against owner and level", [](Bench& b) {
    if (!b.boot()) return false;
    struct Case {
      int mode, owner, level, result;
    };
    const Case cases[] = {
        {kModeCompressed, kOwnerTap, kLevelLbist, kRefused}, {kModeFull, kOwnerTap, kLevelCompressed, kRefused},
        {kModeLbist, kOwnerTap, kLevelFull, kTableRefused},   {kModeLocked, kOwnerTap, kLevelFull, kRefused},
        {kModeLbist, kOwnerTap, kLevelNone, kRefused},
        {kModeMission, kOwnerTap, kLevelFull, kMission},      {kModeCompressed, kOwnerCpu, kLevelFull, kRefused},
        {7, kOwnerTap, kLevelFull, kRefused},                 {kModeFull, kOwnerTap, kLevelFull, kOpened}};
    bool ok = true;
    for (const Case& c : cases) {
      b.write_bank(c.owner == kOwnerCpu ? 1 : 0, kAddrMode, c.mode);
      ok &= b.request(kEnter, c.owner, c.level);
      Response rsp{};
      ok &= b.wait_response(&rsp, kFlushTotal + 200);
      b.steps(3);
      ok &= expect(b, rsp.result == c.result, "mode " + std::to_string(c.mode) + " level " + std::to_string(c.level));
      if (c.result != kOpened) ok &= expect(b, at_mission(b), "mission after refusal");
    }
    return ok;
  });

  suite.run("seed table checked at commit", [](Bench& b) {
    if (!b.boot()) return false;
    struct Table {
      const char* name;
      uint32_t seeds;
      std::vector<uint32_t> counts;
      std::vector<uint64_t> seed_values;
      int result;
    };
    const uint64_t seed_a = 0x0123'4567'89ab'cdefULL;
    const std::vector<Table> tables = {
        {"no seed in use", 0, {5}, {seed_a}, kTableRefused},
        {"seventeen seeds", 17, {5}, {seed_a}, kTableRefused},
        {"total zero", 2, {0, 0}, {seed_a, seed_a}, kTableRefused},
        {"total above 2^20", 2, {kPatternTotalLimit, 1}, {seed_a, seed_a}, kTableRefused},
        {"total exactly 2^20", 2, {kPatternTotalLimit - 1, 1}, {seed_a, seed_a}, kOpened},
        {"zero seed in use", 3, {1, 1, 1}, {seed_a, seed_a, 0}, kTableRefused},
        {"zero seed past S", 3, {1, 1, 1, 1}, {seed_a, seed_a, seed_a, 0}, kOpened},
        {"count past S ignored", 1, {7, kCountFieldMax}, {seed_a, seed_a}, kOpened},
        {"one count of zero", 3, {4, 0, 4}, {seed_a, 1, 1ULL << 63}, kOpened},
        {"sixteen counts at 2^16", 16, std::vector<uint32_t>(16, 1u << 16), std::vector<uint64_t>(16, seed_a), kOpened},
        {"sixteen full counts", 16, std::vector<uint32_t>(16, kCountFieldMax), std::vector<uint64_t>(16, seed_a),
         kTableRefused},
    };
    bool ok = true;
    for (const Table& table : tables) {
      // clear the previous table first
      for (int i = 0; i < 16; i++) {
        b.write_bank(0, kAddrSeedBase + 2 * i, 0);
        b.write_bank(0, kAddrSeedBase + 2 * i + 1, 0);
        b.write_bank(0, kAddrCountBase + i, 0);
      }
      b.write_bank(0, kAddrLbist, table.seeds);
      for (size_t i = 0; i < table.counts.size(); i++) b.write_bank(0, kAddrCountBase + i, table.counts[i]);
      for (size_t i = 0; i < table.seed_values.size(); i++) {
        b.write_bank(0, kAddrSeedBase + 2 * i, uint32_t(table.seed_values[i]));
        b.write_bank(0, kAddrSeedBase + 2 * i + 1, uint32_t(table.seed_values[i] >> 32));
      }
      b.write_bank(0, kAddrMode, kModeLbist);
      ok &= b.request(kEnter, kOwnerTap, kLevelLbist);
      Response rsp{};
      ok &= b.wait_response(&rsp, kFlushTotal + 200);
      b.steps(3);
      ok &= expect(b, rsp.result == table.result, table.name);
      if (table.result == kOpened) {
        ok &= expect(b, !b.top()->ctrl_open && b.top()->ctrl_run && b.top()->ctrl_mode == kModeLbist,
                     std::string(table.name) + ": LBIST runs with the pins closed");
        ok &= b.request(kExit, kOwnerTap, kLevelLbist);
        ok &= b.wait_response(&rsp, kFlushTotal + 2 * kPatternLength + 200);
        b.steps(3);
        ok &= expect(b, rsp.result == kMission && at_mission(b), std::string(table.name) + ": exit");
      } else {
        ok &= expect(b, at_mission(b), std::string(table.name) + ": mission after refusal");
      }
    }
    return ok;
  });

  suite.run("finished run leaves through the exit flush", [](Bench& b) {
    if (!b.boot()) return false;
    b.write_bank(1, kAddrLbist, 1);
    b.write_bank(1, kAddrSeedBase, 0x5eed);
    b.write_bank(1, kAddrCountBase, 3);
    b.write_bank(1, kAddrMode, kModeLbist);
    bool ok = b.request(kEnter, kOwnerCpu, kLevelNone);
    Response rsp{};
    ok &= b.wait_response(&rsp, kFlushTotal + 200);
    ok &= expect(b, rsp.result == kOpened && !b.top()->ctrl_open && b.top()->ctrl_run, "CPU LBIST opened");
    b.steps(2 * kPatternLength);
    ok &= expect(b, b.top()->seq_state == kStSession, "session holds until the run is done");
    b.top()->lbist_done = 1;
    ok &= b.wait_state(kStBoundary, 4);
    ok &= expect(b, !b.top()->ctrl_run, "patterns stop at the run's end");
    ok &= b.wait_response(&rsp, kFlushTotal + kPatternLength + 200);
    b.top()->lbist_done = 0;
    b.steps(3);
    ok &= expect(b, rsp.result == kMission && at_mission(b), "mission after the exit flush");
    ok &= expect(b, b.last_flush_length_ == kFlushTotal, "exit flush length");
    return ok;
  });

  // a group of cases per test keeps each within its cycle budget at the longest flush
  for (size_t first = 0; first < 15; first += 5) {
    suite.run("memory BIST word checked at commit, cases " + std::to_string(first) + " to " + std::to_string(first + 4),
              [first](Bench& b) { return mbist_word_cases(b, first, 5); });
  }

  suite.run("memory BIST run ends at the engine's element boundary", [](Bench& b) {
    if (!b.boot()) return false;
    b.fill_random();
    b.write_bank(0, kAddrMbist, 0x0000'0111);
    b.write_bank(0, kAddrMode, kModeMbist);
    bool ok = b.request(kEnter, kOwnerTap, kLevelLbist);
    Response rsp{};
    ok &= b.wait_response(&rsp, kFlushTotal + 200);
    ok &= expect(b, rsp.result == kOpened && rsp.mode == kModeMbist, "memory BIST opened at level 1");
    ok &= expect(b, b.top()->ctrl_run && !b.top()->ctrl_open && b.top()->ctrl_hold, "pins closed and clocks held");
    b.steps(3 * kElementCycles + kElementCycles / 2);
    int elements = b.mbist_elements_;
    ok &= b.request(kExit, kOwnerTap, kLevelLbist, 1);
    ok &= b.wait_response(&rsp, kFlushTotal + 2 * kElementCycles + 200);
    b.steps(3);
    ok &= expect(b, b.mbist_elements_ == elements + 1, "the element in progress finished");
    ok &= expect(b, b.mbist_cuts_ == 0, "run held until the element's end");
    ok &= expect(b, b.stops_seen_ == 0 && !b.mbist_active_, "engine stopped at its boundary");
    ok &= expect(b, rsp.result == kMission && at_mission(b) && b.zero_at_release_, "flushed core in mission");
    ok &= expect(b, b.last_flush_length_ == kFlushTotal, "exit flush length");
    return ok;
  });

  suite.run("memory BIST exit at an element's end and before the engine starts", [](Bench& b) {
    if (!b.boot()) return false;
    b.write_bank(0, kAddrMbist, 0x0000'0111);
    b.write_bank(0, kAddrMode, kModeMbist);
    bool ok = true;
    for (int pass = 0; pass < 2; pass++) {
      ok &= b.request(kEnter, kOwnerTap, kLevelLbist);
      Response rsp{};
      ok &= b.wait_response(&rsp, kFlushTotal + 200);
      ok &= expect(b, rsp.result == kOpened, "memory BIST opened");
      int elements = b.mbist_elements_;
      if (pass == 0) {
        // the exit is taken in the cycle that ends an element
        b.steps(kElementCycles);
        for (int i = 0; i < kElementCycles && b.mbist_pos_ != kElementCycles - 1; i++) b.step();
        elements = b.mbist_elements_;
      }
      ok &= b.request(kExit, kOwnerTap, kLevelLbist, 1);
      ok &= b.wait_response(&rsp, kFlushTotal + 2 * kElementCycles + 200);
      b.steps(3);
      ok &= expect(b, b.mbist_elements_ == elements + 1, "one element ends the session");
      ok &= expect(b, b.mbist_cuts_ == 0 && !b.mbist_active_, "engine stopped at its boundary");
      ok &= expect(b, rsp.result == kMission && at_mission(b), "mission after the exit flush");
    }
    return ok;
  });

  suite.run("finished memory BIST run leaves through the exit flush", [](Bench& b) {
    if (!b.boot()) return false;
    b.write_bank(1, kAddrMbist, 0x0000'0F11);
    b.write_bank(1, kAddrMode, kModeMbist);
    b.mbist_run_elements_ = 4;
    bool ok = b.request(kEnter, kOwnerCpu, kLevelNone);
    Response rsp{};
    ok &= b.wait_response(&rsp, kFlushTotal + 200);
    ok &= expect(b, rsp.result == kOpened && rsp.mode == kModeMbist, "CPU memory BIST opened");
    ok &= b.wait_response(&rsp, kFlushTotal + 5 * kElementCycles + 200);
    b.steps(3);
    ok &= expect(b, b.mbist_elements_ == 4, "every element ran");
    ok &= expect(b, rsp.result == kMission && at_mission(b), "mission after the exit flush");
    ok &= expect(b, b.last_flush_length_ == kFlushTotal, "exit flush length");
    b.mbist_run_elements_ = 1 << 30;
    return ok;
  });

  suite.run("abort in a memory BIST run", [](Bench& b) {
    if (!b.boot()) return false;
    b.fill_random();
    b.write_bank(1, kAddrMbist, 0x0000'0111);
    b.write_bank(1, kAddrMode, kModeMbist);
    bool ok = b.request(kEnter, kOwnerCpu, kLevelNone);
    Response rsp{};
    ok &= b.wait_response(&rsp, kFlushTotal + 200);
    b.steps(kElementCycles + 11);
    ok &= expect(b, b.mbist_active_, "engine running");
    ok &= b.request(kAbort, kOwnerCpu, kLevelNone, 1);
    uint64_t abort_cycle = b.accept_cycle_;
    ok &= b.wait_response(&rsp, kAbortBound + 100);
    b.steps(2);
    int64_t took = b.mission_cycle_ - (int64_t)abort_cycle;
    ok &= expect(b, !b.mbist_active_, "engine stopped at once");
    ok &= expect(b, rsp.result == kMission && at_mission(b) && b.zero_at_release_, "flushed core in mission");
    ok &= expect(b, took >= 0 && took <= kAbortBound, "mission within the abort bound (took " + std::to_string(took) + ")");
    return ok;
  });

  // each owner and level opens or refuses enrollment exactly as it does memory BIST
  struct Access {
    const char* name;
    int owner, level, result;
  };
  const Access accesses[] = {{"TAP without a level", kOwnerTap, kLevelNone, kRefused},
                             {"TAP level 1", kOwnerTap, kLevelLbist, kOpened},
                             {"TAP level 2", kOwnerTap, kLevelCompressed, kOpened},
                             {"TAP level 3", kOwnerTap, kLevelFull, kOpened},
                             {"CPU", kOwnerCpu, kLevelNone, kOpened}};
  for (const Access& access : accesses) {
    suite.run(std::string("enrollment and memory BIST commit, ") + access.name, [access](Bench& b) {
      if (!b.boot()) return false;
      const int bank = access.owner == kOwnerCpu ? 1 : 0;
      b.write_bank(bank, kAddrMbist, 0x0000'0111);
      bool ok = true;
      int results[2] = {-1, -1};
      const int modes[2] = {kModeMbist, kModeEnroll};
      for (int k = 0; k < 2; k++) {
        b.write_bank(bank, kAddrMode, modes[k]);
        ok &= b.request(kEnter, access.owner, access.level);
        Response rsp{};
        ok &= b.wait_response(&rsp, kFlushTotal + 200);
        results[k] = rsp.result;
        b.steps(3);
        if (rsp.result == kOpened) {
          ok &= expect(b, rsp.mode == modes[k] && b.top()->ctrl_run && !b.top()->ctrl_open && b.top()->ctrl_hold,
                       "session runs with the pins closed and the clocks held");
          ok &= b.request(kExit, access.owner, access.level);
          ok &= b.wait_response(&rsp, kFlushTotal + kEnrollCycles + 2 * kElementCycles + 200);
          b.steps(3);
          ok &= expect(b, rsp.result == kMission && at_mission(b), "exit to mission");
        } else {
          ok &= expect(b, at_mission(b), "mission after refusal");
        }
      }
      ok &= expect(b, results[0] == access.result, "memory BIST commit result " + std::to_string(results[0]));
      ok &= expect(b, results[1] == results[0], "enrollment commit result " + std::to_string(results[1]));
      return ok;
    });
  }

  suite.run("enrollment ends at the controller's done", [](Bench& b) {
    if (!b.boot()) return false;
    b.fill_random();
    b.write_bank(1, kAddrMode, kModeEnroll);
    bool ok = b.request(kEnter, kOwnerCpu, kLevelNone);
    Response rsp{};
    ok &= b.wait_response(&rsp, kFlushTotal + 200);
    ok &= expect(b, rsp.result == kOpened && rsp.mode == kModeEnroll, "CPU enrollment opened");
    ok &= expect(b, b.top()->quiesce_req && b.top()->ctrl_scan_enable, "core quiesced in scan mode");
    b.steps(kEnrollCycles / 2);
    ok &= expect(b, b.enroll_active_ && b.top()->seq_state == kStSession, "session holds while the enrollment runs");
    ok &= b.wait_response(&rsp, kFlushTotal + kEnrollCycles + 200);
    b.steps(3);
    ok &= expect(b, b.enroll_starts_ == 1 && b.enroll_ends_ == 1, "one enrollment ran to its end");
    ok &= expect(b, b.enroll_stops_ == 0 && b.enroll_cuts_ == 0, "run held until the done pulse");
    ok &= expect(b, rsp.result == kMission && at_mission(b) && b.zero_at_release_, "flushed core in mission");
    ok &= expect(b, b.last_flush_length_ == kFlushTotal, "exit flush length");
    ok &= expect(b, rsp.cycle > b.enroll_done_cycle_ + kFlushTotal, "mission only after the exit flush");
    return ok;
  });

  suite.run("exit from an enrollment waits for its end", [](Bench& b) {
    if (!b.boot()) return false;
    b.write_bank(0, kAddrMode, kModeEnroll);
    bool ok = b.request(kEnter, kOwnerTap, kLevelLbist);
    Response rsp{};
    ok &= b.wait_response(&rsp, kFlushTotal + 200);
    ok &= expect(b, rsp.result == kOpened && rsp.mode == kModeEnroll, "TAP enrollment opened at level 1");
    b.steps(kEnrollCycles / 3);
    ok &= b.request(kExit, kOwnerTap, kLevelLbist, 1);
    b.steps(kEnrollCycles / 3);
    ok &= expect(b, b.top()->seq_state == kStBoundary && b.top()->ctrl_run && b.enroll_active_,
                 "run held through the boundary wait");
    ok &= b.wait_response(&rsp, kFlushTotal + kEnrollCycles + 200);
    b.steps(3);
    ok &= expect(b, b.enroll_ends_ == 1 && b.enroll_stops_ == 0 && b.enroll_cuts_ == 0, "enrollment ran to its end");
    ok &= expect(b, rsp.result == kMission && at_mission(b), "mission after the exit flush");
    ok &= expect(b, b.last_flush_length_ == kFlushTotal, "exit flush length");
    return ok;
  });

  suite.run("exit taken in the cycle of the enrollment's done", [](Bench& b) {
    if (!b.boot()) return false;
    b.write_bank(0, kAddrMode, kModeEnroll);
    bool ok = b.request(kEnter, kOwnerTap, kLevelLbist);
    Response rsp{};
    ok &= b.wait_response(&rsp, kFlushTotal + 200);
    for (int i = 0; i < kEnrollCycles + 10 && !b.enroll_done_; i++) b.step();
    ok &= expect(b, b.enroll_done_, "done pulse due in the next cycle");
    ok &= expect(b, b.offer(kExit, kOwnerTap, kLevelLbist), "exit taken with the done pulse");
    ok &= b.wait_response(&rsp, kFlushTotal + 200);
    b.steps(3);
    ok &= expect(b, b.enroll_ends_ == 1 && b.enroll_stops_ == 0 && b.enroll_cuts_ == 0, "enrollment ran to its end");
    ok &= expect(b, rsp.result == kMission && at_mission(b), "mission after the exit flush");
    ok &= expect(b, b.last_flush_length_ == kFlushTotal, "exit flush length");
    return ok;
  });

  suite.run("abort stops an enrollment at once", [](Bench& b) {
    if (!b.boot()) return false;
    b.fill_random();
    b.write_bank(1, kAddrMode, kModeEnroll);
    bool ok = b.request(kEnter, kOwnerCpu, kLevelNone);
    Response rsp{};
    ok &= b.wait_response(&rsp, kFlushTotal + 200);
    b.steps(kEnrollCycles / 2);
    ok &= expect(b, b.enroll_active_, "enrollment running");
    ok &= b.request(kAbort, kOwnerCpu, kLevelNone, 1);
    uint64_t abort_cycle = b.accept_cycle_;
    ok &= expect(b, b.top()->ctrl_stop, "stop in the cycle after the abort");
    ok &= b.wait_response(&rsp, kAbortBound + 100);
    b.steps(2);
    int64_t took = b.mission_cycle_ - (int64_t)abort_cycle;
    ok &= expect(b, b.enroll_stops_ == 1 && b.enroll_ends_ == 0, "enrollment stopped at once");
    ok &= expect(b, rsp.result == kMission && at_mission(b) && b.zero_at_release_, "flushed core in mission");
    ok &= expect(b, took >= 0 && took <= kAbortBound, "mission within the abort bound (took " + std::to_string(took) + ")");
    return ok;
  });

  suite.run("boot waits for the PUF reconstruction", [](Bench& b) {
    b.fill_random();
    b.puf_boot_done_ = false;
    b.set_ack(5, false);
    b.reset();
    b.steps(kFlushTotal + 300);
    bool ok = expect(b, b.top()->quiesce_req && !b.top()->boot_done, "core kept quiesced during the reconstruction");
    ok &= expect(b, b.last_flush_length_ == kFlushTotal, "boot flush already done");
    ok &= expect(b, !b.offer(kEnter, kOwnerCpu, kLevelNone), "no request taken while booting");
    b.puf_boot_done_ = true;
    b.steps(4);
    ok &= expect(b, b.top()->boot_done && at_mission(b) && b.zero_at_release_, "released once the reconstruction ended");
    return ok;
  });

  suite.run("PUF status word in the configuration read", [](Bench& b) {
    if (!b.boot()) return false;
    const uint32_t word = 0x001A'2F5Au;
    b.top()->puf_status = word;
    bool ok = expect(b, b.read_bank(0, 0xC4) == word, "word 0xC4 of the TAP read path");
    ok &= expect(b, b.read_bank(1, 0xC4) == word, "word 0xC4 of the CPU bank");
    ok &= expect(b, b.read_bank(0, 0xC5) == 0, "word 0xC5 reads zero");
    b.write_bank(0, 0xC4, 0xFFFF'FFFFu);
    ok &= expect(b, b.read_bank(0, 0xC4) == word, "a write leaves it unchanged");
    return ok;
  });

  suite.run("boot waits for the repair chain load", [](Bench& b) {
    b.fill_random();
    b.repair_boot_done_ = false;
    b.set_ack(5, false);
    b.reset();
    b.steps(kFlushTotal + 300);
    bool ok = expect(b, b.top()->quiesce_req && !b.top()->boot_done, "core kept quiesced while the chain loads");
    ok &= expect(b, b.last_flush_length_ == kFlushTotal, "boot flush already done");
    ok &= expect(b, !b.offer(kEnter, kOwnerCpu, kLevelNone), "no request taken while booting");
    b.repair_boot_done_ = true;
    b.steps(4);
    ok &= expect(b, b.top()->boot_done && at_mission(b) && b.zero_at_release_, "released once the chain is loaded");
    return ok;
  });

  suite.run("grant to open within MAX_CHAIN_LEN + 200", [](Bench& b) {
    if (!b.boot(8)) return false;
    bool ok = open_session(b);
    for (int i = 0; i < 50 && b.first_strobe_ < 0; i++) b.step();
    int64_t took = b.first_strobe_ - b.quiesce_rise_;
    std::printf("  grant to first strobe: %lld cycles, budget %d\n", (long long)took, kOpenBudget);
    ok &= expect(b, b.first_strobe_ > 0 && took <= kOpenBudget, "open budget");
    return ok;
  });

  suite.run("slow flush at one shift per SHIFT_DIV", [](Bench& b) {
    if (!b.boot()) return false;
    b.write_bank(0, kAddrMode, kModeCompressed | 8);
    bool ok = open_session(b, kModeCompressed | 8);
    ok &= expect(b, b.top()->active_slow, "slow flush committed");
    ok &= b.request(kExit, kOwnerTap, kLevelCompressed);
    ok &= b.wait_state(kStFlush, kPatternLength + 100);
    uint64_t start = b.cycle();
    ok &= b.wait_state(kStCheck, kFlushTotal * kShiftDiv + 100);
    int64_t took = (int64_t)(b.cycle() - start);
    Response rsp{};
    ok &= b.wait_response(&rsp, 100);
    ok &= expect(b, took >= (kFlushTotal - 1) * kShiftDiv && took <= kFlushTotal * kShiftDiv + 2, "slow flush duration");
    ok &= expect(b, b.last_flush_length_ == kFlushTotal && rsp.result == kMission, "slow flush length");
    return ok;
  });

  suite.run("reset in the middle of a flush", [](Bench& b) {
    if (!b.boot()) return false;
    bool ok = open_session(b);
    ok &= b.request(kAbort, kOwnerTap, kLevelNone, 1);
    ok &= b.wait_state(kStFlush, 100);
    b.steps(kMaxLen / 3);
    b.fill_random();
    b.set_ack(5, false);
    b.reset(3);
    ok &= expect(b, b.top()->quiesce_req && !b.top()->boot_done, "boot again with quiesce held");
    // an abort in the first cycle after reset is not taken during boot
    ok &= expect(b, !b.offer(kAbort, kOwnerTap, kLevelNone), "no request taken while booting");
    for (int i = 0; i < kFlushTotal + 200 && !b.top()->boot_done; i++) b.step();
    b.steps(2);
    ok &= expect(b, at_mission(b) && b.zero_at_release_, "boot flush after the reset");
    ok &= expect(b, b.last_flush_length_ == kFlushTotal, "full boot flush");
    return ok;
  });

  // core wrappers

  suite.run("WRAPPER word fields and lock", [](Bench& b) {
    if (!b.boot()) return false;
    bool ok = expect(b, b.read_bank(0, kAddrWrapper) == kWrapperReset, "TAP bank WP_INTEST at reset");
    ok &= expect(b, b.read_bank(1, kAddrWrapper) == kWrapperReset, "CPU bank WP_INTEST at reset");
    ok &= expect(b, b.read_bank(0, kAddrWrapperStatus) == 0, "status clear after a passed boot");
    b.write_bank(0, kAddrWrapper, 0xFFFF'FFFFu);
    ok &= expect(b, b.read_bank(0, kAddrWrapper) == 0xFFF, "codes beyond the last core read zero");
    const uint32_t cpu_codes = wir_word(kWpExtest, kWsSafe, kWpIntest, kWsBypass);
    b.write_bank(1, kAddrWrapper, cpu_codes);
    ok &= expect(b, b.read_bank(1, kAddrWrapper) == cpu_codes, "CPU bank word");
    ok &= expect(b, b.read_bank(0, kAddrWrapper) == 0xFFF, "TAP bank untouched");

    const uint32_t codes = wir_word(kWpIntest, kWpExtest, kWsSafe, kWpIntest);
    b.write_bank(0, kAddrWrapper, codes);
    b.write_bank(0, kAddrMode, kModeCompressed);
    ok &= b.request(kEnter, kOwnerTap, kLevelCompressed);
    int refused = b.refused_writes_;
    ok &= b.wait_state(kStLoad, kFlushTotal + 300);
    b.write_bank(0, kAddrWrapper, wir_word(kWsSafe, kWsSafe, kWsSafe, kWsSafe));
    b.step();
    ok &= expect(b, b.refused_writes_ == refused + 1, "write during the load refused");
    Response rsp{};
    ok &= b.wait_response(&rsp, 200);
    ok &= expect(b, rsp.result == kOpened, "session opened");
    ok &= expect(b, b.top()->wir_codes == codes, "the locked codes are in force");
    ok &= expect(b, b.read_bank(0, kAddrWrapper) == codes, "locked word unchanged");
    return ok;
  });

  suite.run("instruction load opens the session", [](Bench& b) {
    if (!b.boot()) return false;
    const uint32_t codes = wir_word(kWpExtest, kWsSafe, kWpIntest, kWpExtest);
    b.write_bank(0, kAddrWrapper, codes);
    b.clear_port_counts();
    bool ok = open_session(b);
    for (int i = 0; i < 50 && b.first_strobe_ < 0; i++) b.step();
    ok &= expect(b, b.top()->wir_codes == codes, "every wrapper holds its code");
    ok &= expect(b, !b.top()->core_wrap_flush, "override low in the session");
    ok &= expect(b, b.wsp_shifts_ == 3 * kWirLength && b.wsp_updates_ == 1 && b.wsp_captures_ == 2,
                 "one WIR check and one load (" + std::to_string(b.wsp_shifts_) + " shifts)");
    ok &= expect(b, b.wrstn_pulses_ == 1, "one WIR reset in the entry flush");
    ok &= expect(b, b.top()->wrapper_status == 0, "status clear");
    ok &= expect(b, b.override_fall_ >= 0 && b.override_fall_ < b.first_strobe_, "override down before the first strobe");

    b.clear_port_counts();
    ok &= b.request(kExit, kOwnerTap, kLevelCompressed);
    Response rsp{};
    ok &= b.wait_response(&rsp, kPatternLength + kFlushTotal + 200);
    ok &= expect(b, b.override_fall_ > (int64_t)rsp.cycle, "override high at the response");
    b.steps(3);
    ok &= expect(b, rsp.result == kMission && at_mission(b), "back in mission");
    ok &= expect(b, b.top()->wir_codes == 0 && !b.top()->core_wrap_flush, "WS_BYPASS everywhere, override low");
    ok &= expect(b, b.override_rise_ >= 0 && b.override_fall_ == b.quiesce_fall_, "override falls with quiesce_req");
    ok &= expect(b, b.wrstn_pulses_ == 1 && b.wsp_updates_ == 0, "exit flush resets and checks only");
    return ok;
  });

  suite.run("memory BIST session loads nothing", [](Bench& b) {
    if (!b.boot()) return false;
    b.write_bank(0, kAddrWrapper, 0);
    b.write_bank(0, kAddrMbist, 1u | 1u << 4 | 1u << 8);
    b.write_bank(0, kAddrMode, kModeMbist);
    b.clear_port_counts();
    bool ok = b.request(kEnter, kOwnerTap, kLevelLbist);
    Response rsp{};
    ok &= b.wait_response(&rsp, kFlushTotal + 300);
    b.steps(2);
    ok &= expect(b, rsp.result == kOpened, "opened with WS_BYPASS codes");
    ok &= expect(b, b.wsp_updates_ == 0 && b.wsp_shifts_ == kWirLength, "no load, only the WIR check");
    ok &= expect(b, !b.top()->core_wrap_flush && b.top()->wir_codes == 0, "override low, wrappers in WS_BYPASS");
    return ok;
  });

  suite.run("load mismatch holds the core", [](Bench& b) {
    if (!b.boot()) return false;
    b.write_bank(0, kAddrWrapper, wir_word(kWpIntest, kWpIntest, kWpIntest, kWpExtest));
    b.write_bank(0, kAddrMode, kModeCompressed);
    bool ok = b.request(kEnter, kOwnerTap, kLevelCompressed);
    // bit 2 of core 2 sticks once the flush has checked the WIRs
    ok &= b.wait_state(kStCheck, kFlushTotal + 300);
    b.wir_stuck_ = 1u << 8;
    Response rsp{};
    ok &= b.wait_response(&rsp, 200);
    ok &= expect(b, rsp.result == kWrapperFailed, "load failed");
    ok &= expect(b, b.top()->core_held && b.top()->core_wrap_flush && !b.top()->ctrl_open, "core held under the override");
    ok &= expect(b, b.top()->bank_locked == 0 && b.commits_ == 0, "bank unlocked, nothing committed");
    uint32_t status = b.top()->wrapper_status;
    ok &= expect(b, (status & kStatusLoadFailed) && (status & 0xFF) == 1u << 2, "core 2 reported by the load");

    // the retry's WIR check reads the stuck bit, then passes once it is gone
    ok &= b.request(kExit, kOwnerTap, kLevelCompressed);
    ok &= b.wait_response(&rsp, kFlushTotal + 300);
    status = b.top()->wrapper_status;
    ok &= expect(b, rsp.result == kWrapperFailed && b.top()->core_held, "retry fails its WIR check");
    ok &= expect(b, (status & kStatusCheckFailed) && ((status >> 8) & 0xFF) == 1u << 2, "core 2 reported by the check");
    b.wir_stuck_ = 0;
    ok &= b.request(kExit, kOwnerTap, kLevelCompressed);
    ok &= b.wait_response(&rsp, kFlushTotal + 300);
    b.steps(3);
    status = b.top()->wrapper_status;
    ok &= expect(b, rsp.result == kMission && at_mission(b), "mission after a clean retry");
    ok &= expect(b, !(status & kStatusCheckFailed) && (status & kStatusLoadFailed), "status follows the last load and check");
    return ok;
  });

  suite.run("short WIR chain fails the load", [](Bench& b) {
    if (!b.boot()) return false;
    b.wir_skipped_ = 1u << 1;
    b.write_bank(0, kAddrMode, kModeCompressed);
    bool ok = b.request(kEnter, kOwnerTap, kLevelCompressed);
    Response rsp{};
    ok &= b.wait_response(&rsp, kFlushTotal + 300);
    ok &= expect(b, rsp.result == kWrapperFailed && b.top()->core_held, "a chain short by one wrapper fails");
    ok &= expect(b, (b.top()->wrapper_status & 0xFF) != 0, "mismatching cores reported");
    return ok;
  });

  for (int code : {int(kWsBypass), 5}) {
    suite.run("code " + std::to_string(code) + " refused before the load", [code](Bench& b) {
      if (!b.boot()) return false;
      b.write_bank(0, kAddrWrapper, wir_word(kWpIntest, code, kWpIntest, kWpIntest));
      b.write_bank(0, kAddrMode, kModeCompressed);
      b.clear_port_counts();
      int drops = b.key_drops_;
      bool ok = b.request(kEnter, kOwnerTap, kLevelCompressed);
      Response rsp{};
      ok &= b.wait_response(&rsp, kFlushTotal + 300);
      ok &= expect(b, rsp.result == kWrapperRefused && rsp.mode == kModeMission, "refused with its own result");
      ok &= expect(b, b.override_fall_ < 0 || b.override_fall_ > (int64_t)rsp.cycle,
                   "override never fell before the response");
      b.steps(3);
      ok &= expect(b, at_mission(b) && !b.top()->core_wrap_flush, "mission, override low");
      ok &= expect(b, b.override_fall_ == b.quiesce_fall_, "override falls with quiesce_req");
      ok &= expect(b, b.wsp_updates_ == 0 && b.wrstn_pulses_ == 2, "nothing loaded, WIRs reset and checked twice");
      ok &= expect(b, b.commits_ == 0 && b.top()->bank_locked == 0, "nothing committed, bank unlocked");
      ok &= expect(b, b.key_drops_ > drops, "staged key dropped");
      return ok;
    });
  }

  suite.run("refused mode after a load rearms the wrappers", [](Bench& b) {
    if (!b.boot()) return false;
    b.write_bank(0, kAddrMode, kModeFull);
    b.clear_port_counts();
    bool ok = b.request(kEnter, kOwnerTap, kLevelCompressed);
    Response rsp{};
    ok &= b.wait_response(&rsp, kFlushTotal + 300);
    ok &= expect(b, rsp.result == kRefused, "full scan refused at level 2");
    ok &= expect(b, b.wsp_updates_ == 1 && b.wrstn_pulses_ == 2, "loaded, then reset and checked");
    b.steps(3);
    ok &= expect(b, at_mission(b) && b.top()->wir_codes == 0 && !b.top()->core_wrap_flush, "mission in WS_BYPASS");

    // a WIR whose reset net is broken keeps its loaded code and holds the core
    b.wir_reset_broken_ = 1u << 3;
    ok &= b.request(kEnter, kOwnerTap, kLevelCompressed);
    ok &= b.wait_response(&rsp, kFlushTotal + 300);
    ok &= expect(b, rsp.result == kWrapperFailed && b.top()->core_held, "rearm check fails");
    ok &= expect(b, ((b.top()->wrapper_status >> 8) & 0xFF) == 1u << 3, "core 3 reported");
    ok &= expect(b, b.top()->core_wrap_flush, "override stays high");
    return ok;
  });

  suite.run("abort in the rearm check restarts nothing", [](Bench& b) {
    if (!b.boot()) return false;
    b.write_bank(0, kAddrWrapper, wir_word(kWpIntest, kWsBypass, kWpIntest, kWpIntest));
    b.write_bank(0, kAddrMode, kModeCompressed);
    b.clear_port_counts();
    bool ok = b.request(kEnter, kOwnerTap, kLevelCompressed);
    ok &= b.wait_state(kStRearm, kFlushTotal + 300);
    b.steps(3);
    ok &= b.request(kAbort, kOwnerTap, kLevelNone, 1);
    Response rsp{};
    ok &= b.wait_response(&rsp, kWirCheckCycles + 10);
    b.steps(3);
    ok &= expect(b, rsp.result == kWrapperRefused && at_mission(b), "the refusal completes in mission");
    ok &= expect(b, b.wrstn_pulses_ == 2 && b.responses_.empty(), "one rearm check, one response");
    return ok;
  });

  // a WIR stage sticks at one after the flush's WIR check, so the check on the way back fails
  struct Refusal {
    const char* name;
    int owner, level, mode;
    uint32_t codes;
    int result, refusal;
  };
  const Refusal refusals[] = {
      {"seed table", kOwnerCpu, kLevelNone, kModeLbist, kWrapperReset, kTableRefused, kTableRefusedCommit},
      {"mode", kOwnerTap, kLevelCompressed, kModeFull, kWrapperReset, kRefused, kModeRefused},
      {"codes", kOwnerTap, kLevelCompressed, kModeCompressed, wir_word(kWpIntest, 5, kWpIntest, kWpIntest),
       kWrapperRefused, kCodesRefused},
  };
  for (const Refusal& c : refusals) {
    suite.run(std::string("refused ") + c.name + " kept when the WIR check fails", [c](Bench& b) {
      if (!b.boot()) return false;
      const int bank = c.owner == kOwnerCpu;
      b.write_bank(bank, kAddrLbist, 1);
      b.write_bank(bank, kAddrCountBase, 3);
      b.write_bank(bank, kAddrWrapper, c.codes);
      b.write_bank(bank, kAddrMode, c.mode);
      bool ok = b.request(kEnter, c.owner, c.level);
      ok &= b.wait_state(kStCheck, kFlushTotal + 300);
      b.wir_stuck_ = 1u << 0;
      Response rsp{};
      ok &= b.wait_response(&rsp, 300);
      b.steps(3);
      ok &= expect(b, rsp.result == kWrapperFailed && b.top()->core_held, "held after the failed WIR check");
      ok &= expect(b, rsp.refusal == c.refusal, "refusal reported (saw " + std::to_string(rsp.refusal) + ")");
      ok &= expect(b, ((b.top()->wrapper_status >> 8) & 0xFF) == 1, "core 0 reported");

      // the retry passes once the stage is sound, and is no refusal of its own
      b.wir_stuck_ = 0;
      ok &= b.request(kExit, c.owner, c.level);
      ok &= b.wait_response(&rsp, kFlushTotal + 300);
      b.steps(3);
      ok &= expect(b, rsp.result == kMission && rsp.refusal == kNotRefused && at_mission(b), "released by a retry");

      // without the fault the same commit answers with its refusal
      ok &= b.request(kEnter, c.owner, c.level);
      ok &= b.wait_response(&rsp, kFlushTotal + 300);
      b.steps(3);
      ok &= expect(b, rsp.result == c.result && rsp.refusal == c.refusal && at_mission(b), "refused in mission");
      return ok;
    });
  }

  for (int offset : {0, 1, kWirLength - 1, kWirLength, kWirLength + 1, kWirLength + 2, kLoadCycles - 3}) {
    suite.run("strobes stop on an abort in the load +" + std::to_string(offset), [offset](Bench& b) {
      if (!b.boot()) return false;
      b.fill_random();
      b.write_bank(0, kAddrMode, kModeCompressed);
      bool ok = b.request(kEnter, kOwnerTap, kLevelCompressed);
      ok &= b.wait_state(kStLoad, kFlushTotal + 300);
      b.steps(offset);
      b.clear_port_counts();
      ok &= b.request(kAbort, kOwnerTap, kLevelNone, 1);
      uint64_t abort_cycle = b.accept_cycle_;
      b.steps(3);
      ok &= expect(b, b.last_strobe_ <= (int64_t)abort_cycle + 1, "strobes down two cycles after the abort");
      Response rsp{};
      ok &= b.wait_response(&rsp, kAbortBound);
      b.steps(3);
      ok &= expect(b, rsp.result == kMission && at_mission(b), "mission after the abort");
      ok &= expect(b, b.wrstn_pulses_ == 1 && b.top()->wir_codes == 0 && !b.top()->core_wrap_flush,
                   "WIRs reset and checked, override low");
      ok &= expect(b, b.mission_cycle_ - (int64_t)abort_cycle <= kAbortBound, "within the abort bound");
      ok &= expect(b, b.commits_ == 0 && b.top()->bank_locked == 0, "nothing committed, bank unlocked");
      return ok;
    });
  }

  suite.run("boot holds the core on a stuck WIR stage", [](Bench& b) {
    b.wir_stuck_ = 1u << 0;
    bool ok = b.boot();
    b.steps(2);
    ok &= expect(b, b.top()->core_held && b.top()->core_wrap_flush && b.responses_.empty(), "held, no response at boot");
    ok &= expect(b, (b.top()->wrapper_status & kStatusCheckFailed) && ((b.top()->wrapper_status >> 8) & 0xFF) == 1,
                 "core 0 reported");
    b.wir_stuck_ = 0;
    ok &= b.request(kExit, kOwnerCpu, kLevelNone);
    Response rsp{};
    ok &= b.wait_response(&rsp, kFlushTotal + 300);
    b.steps(3);
    ok &= expect(b, rsp.result == kMission && at_mission(b) && !b.top()->core_wrap_flush, "released by a retry");
    return ok;
  });

  std::printf("%d passed, %d failed\n", suite.passed, suite.failed);
  return suite.failed ? 1 : 0;
}
