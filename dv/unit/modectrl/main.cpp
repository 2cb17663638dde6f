// Unit testbench of the mode controller on the real transition sequencer and
// configuration banks. The TAP crossing, the authenticator, the key store,
// the scan path and the core are stand-ins driven from here.

#include <cstdint>
#include <cstdio>
#include <functional>
#include <memory>
#include <stdexcept>
#include <string>
#include <vector>

#include "Vbfs_mode_ctrl_tb.h"
#include "verilated.h"
#include "../common/unit_suite.h"
#include "../../../sw/include/bfs_regs.h"

namespace {

constexpr int kIdleLimit = 1 << 8;
constexpr int kFlushBudget = 64 + 64 + 64;
constexpr int kPatternCycles = 40;
constexpr int kSnapshotBusy = 6;
constexpr int kAbortBound = 64 + 64 + 32;
constexpr int kCoreAckDelay = 3;
constexpr int kFlushShifts = 64 + 64;
constexpr int kHeldWatch = 2500;

// every test ends within this many cycles, so a stuck design fails instead of hanging
constexpr uint64_t kCycleBudget = 10000;

enum Op { kChallenge = 0, kResponse = 1, kCfgRead = 2, kCfgWrite = 3, kAbort = 4, kApply = 5 };
enum AuthOp { kAuthChallenge = 0, kAuthResponse = 1, kAuthKill = 2 };
enum AuthResult { kFail = 0, kGrant = 1, kAdvanced = 2, kAuthRefused = 3 };
enum Refusal { kNone = 0, kLocked = 1, kNotAllowed = 2, kOwned = 3, kLogFull = 4, kNoGrant = 5, kBusy = 6, kBankLocked = 7 };
enum Lifecycle { kManufacturing = 0, kPersonalized = 1, kField = 2, kReturned = 3 };
enum Mode { kMission = 0, kLocked_ = 1, kLbist = 2, kCompressed = 3, kFull = 4, kMbist = 5, kEnroll = 6 };
enum Result {
  kOpened = 0,
  kToMission = 1,
  kRefused = 2,
  kCheckFailed = 3,
  kQuiesceTimeout = 4,
  kTableRefused = 5,
  kWrapperRefused = 6,
  kWrapperFailed = 7
};

// memory BIST engine stand-in: march elements of a fixed length
constexpr int kElementCycles = 45;
constexpr uint32_t kMbistWord = 0x0000'0111;

// PUF controller stand-in: cycles from the start of an enrollment to its done pulse
constexpr int kEnrollCycles = 250;

// the bench's 4 wrapped cores: the WRAPPER word from the codes of core 0 to core 3, and the
// cycles of an instruction load
constexpr int kCores = 4;
constexpr int kWrapperLoadCycles = 6 * kCores + 4;

uint32_t wrapper_word(uint32_t core0, uint32_t core1, uint32_t core2, uint32_t core3) {
  const uint32_t codes[kCores] = {core0, core1, core2, core3};
  uint32_t word = 0;
  for (int k = 0; k < kCores; k++) word |= codes[k] << BFS_CFG_WRAPPER_CODE_SHIFT(k);
  return word;
}

// status word fields
struct Status {
  uint64_t word;
  int bit(int b) const { return (word >> b) & 1; }
  int field(int lo, int width) const { return (word >> lo) & ((1u << width) - 1); }
  int sys_ready() const { return bit(0); }
  int boot_busy() const { return bit(1); }
  int alarm() const { return bit(2); }
  int nonce_pending() const { return bit(8); }
  int granted() const { return bit(9); }
  int transition_busy() const { return bit(10); }
  int transition_failed() const { return bit(11); }
  int core_held() const { return bit(12); }
  int tap_bank_locked() const { return bit(13); }
  int mode() const { return field(16, 3); }
  int owner() const { return field(19, 2); }
  int level() const { return field(21, 3); }
  int lifecycle() const { return field(24, 2); }
  int refusal() const { return field(35, 3); }
  int dropped() const { return bit(38); }
  int cfg_write_refused() const { return bit(40); }
  int check_failed_chains() const { return bit(41); }
  int lbist_fields() const { return field(43, 8); }
  int mbist_fields() const { return field(51, 7); }
  int puf_fields() const { return field(58, 3); }
  int wrapper_load_failed() const { return bit(BFS_STATUS_WRAPPER_LOAD_FAILED); }
  int wrapper_check_failed() const { return bit(BFS_STATUS_WRAPPER_CHECK_FAILED); }
  int wrapper_config_error() const { return bit(BFS_STATUS_WRAPPER_CONFIG_ERROR); }
  int wrapper_fields() const { return field(BFS_STATUS_WRAPPER_LOAD_FAILED, 3); }
};

// a transition result, as the sequencer gave it and as the mode controller saw it
struct TransitionResult {
  int sequencer;
  int seen;
  uint64_t cycle;
};

struct CpuEvent {
  enum Kind { kAccepted, kRefused, kTransition, kReleased, kAbortDone } kind;
  int value;
  uint64_t cycle;
};

// nonce_live: the stand-in's nonce was live when the authenticator took the request
struct AuthRequest {
  int op;
  int level;
  int scan_mode;
  uint64_t cycle;
  bool nonce_live;
};

struct Snapshot {
  Status status;
  bool nonce_valid;
  uint64_t cycle;
};

class Bench {
 public:
  explicit Bench(VerilatedContext* context) : top_(new Vbfs_mode_ctrl_tb{context}) {
    top_->repair_boot_done = 1;
    top_->puf_boot_done = 1;
  }
  Vbfs_mode_ctrl_tb* top() { return top_.get(); }
  uint64_t cycle() const { return cycle_; }
  int errors() const { return errors_; }
  void error(const std::string& what) {
    if (errors_ < 20) std::printf("  error at cycle %llu: %s\n", (unsigned long long)cycle_, what.c_str());
    errors_++;
  }

  void step() {
    auto* t = top_.get();
    if (cycle_ >= kCycleBudget) throw CycleBudgetExceeded("cycle budget of " + std::to_string(kCycleBudget) + " exceeded");
    t->quiesce_ack = ack_;
    t->stat_idle = !pattern_;
    t->snapshot_ready = snapshot_busy_ == 0;
    t->auth_req_ready = auth_ready_;
    t->auth_nonce_valid = nonce_live_;
    t->mbist_boundary = mbist_boundary_;
    t->mbist_done = mbist_done_;
    t->enroll_done = enroll_done_;
    t->result_replace = replace_with_ >= 0;
    t->result_replacement = replace_with_ >= 0 ? replace_with_ : 0;
    t->clk = 0;
    t->eval();

    bool replaced = false;
    if (t->trans_done) {
      replaced = replace_with_ >= 0;
      results_.push_back({t->trans_result, replaced ? replace_with_ : t->trans_result, cycle_});
    }

    if (t->snapshot_valid && t->snapshot_ready) {
      status_.word = t->status;
      read_valid_ = t->read_valid;
      read_addr_ = t->read_addr;
      read_data_ = t->read_data;
      snapshot_nonce_valid_ = t->snapshot_nonce_valid;
      snapshots_.push_back({status_, bool(t->snapshot_nonce_valid), cycle_});
      snapshot_busy_ = kSnapshotBusy;
    } else if (snapshot_busy_ > 0) {
      snapshot_busy_--;
    }
    // authenticator stand-in: every request it takes kills the nonce
    if (t->auth_req_valid && t->auth_req_ready) {
      auth_log_.push_back({t->auth_req_op, t->auth_req_level, t->scan_mode, cycle_, nonce_live_});
      nonce_live_ = false;
    }
    if (t->cpu_accepted) cpu_log_.push_back({CpuEvent::kAccepted, 0, cycle_});
    if (t->cpu_refused) cpu_log_.push_back({CpuEvent::kRefused, t->cpu_refusal, cycle_});
    if (t->cpu_transition) cpu_log_.push_back({CpuEvent::kTransition, t->cpu_result, cycle_});
    if (t->cpu_released) cpu_log_.push_back({CpuEvent::kReleased, 0, cycle_});
    if (t->cpu_abort_done) cpu_log_.push_back({CpuEvent::kAbortDone, 0, cycle_});
    if (t->scan_stop && pattern_) stops_++;
    if (t->quiesce_req && !quiesce_prev_) quiesce_rise_ = cycle_;
    quiesce_prev_ = t->quiesce_req;
    if (t->scan_enable && !scan_enable_prev_) scan_enable_rises_++;
    scan_enable_prev_ = t->scan_enable;
    if (t->scan_flush_clear) flushes_++;
    if (t->scan_flush_shift) flush_shifts_++;

    // scan path stand-in: patterns start on a rising run and end at their boundary
    if (t->scan_stop) {
      pattern_ = false;
    } else if (pattern_) {
      if (++pattern_pos_ == kPatternCycles) {
        pattern_pos_ = 0;
        pattern_ = t->scan_run;
      }
    } else if (t->scan_run && !run_prev_) {
      pattern_ = true;
      pattern_pos_ = 0;
    }
    run_prev_ = t->scan_run;

    // memory BIST engine stand-in: a fall of run or a stop ends the session at once, and the
    // boundary and done flags are flops
    mbist_boundary_ = false;
    if (mbist_active_ && (t->scan_stop || !t->scan_run)) {
      if (t->scan_stop) mbist_stops_++;
      else if (mbist_pos_ > 1) mbist_cuts_++;
      mbist_active_ = false;
    } else if (mbist_active_) {
      if (t->scan_flush_shift) mbist_overlaps_++;
      if (++mbist_pos_ == kElementCycles) {
        mbist_pos_ = 0;
        mbist_boundary_ = true;
        mbist_elements_++;
        if (mbist_elements_ == mbist_run_elements_) {
          mbist_active_ = false;
          mbist_done_ = true;
        }
      }
    } else if (t->scan_run && t->scan_mode == kMbist && !mbist_done_) {
      mbist_active_ = true;
      mbist_pos_ = 0;
      mbist_elements_ = 0;
    }
    if (!t->scan_run) mbist_done_ = false;

    // PUF controller stand-in: a stop or a fall of run ends the enrollment at once, and its end
    // is a one-cycle done pulse from a flop
    enroll_done_ = false;
    if (enroll_active_ && (t->scan_stop || !t->scan_run)) {
      if (t->scan_stop) enroll_stops_++;
      else enroll_cuts_++;
      enroll_active_ = false;
    } else if (enroll_active_) {
      if (t->scan_flush_shift) enroll_overlaps_++;
      if (++enroll_pos_ == kEnrollCycles) {
        enroll_active_ = false;
        enroll_finished_ = true;
        enroll_done_ = true;
        enroll_ends_++;
      }
    } else if (t->scan_run && t->scan_mode == kEnroll && !enroll_finished_) {
      enroll_active_ = true;
      enroll_pos_ = 0;
    }
    if (!t->scan_run) enroll_finished_ = false;

    // core stand-in
    if (t->quiesce_req) {
      if (++quiesce_high_ >= ack_delay_) ack_ = true;
    } else {
      quiesce_high_ = 0;
      ack_ = false;
    }

    t->clk = 1;
    t->eval();
    cycle_++;
    if (replaced) replace_with_ = -1;

    // key port condition: STATUS mode mission or locked, transition_busy and quiesce_req low
    if (t->rst_n) {
      const bool allowed = (t->status_mode == kMission || t->status_mode == kLocked_) && !t->transition_busy &&
                           !t->quiesce_req;
      if (t->key_allowed != allowed) error("key_allowed differs from its condition");
      if (t->key_allowed && !key_prev_) key_rise_ = cycle_;
      if (!t->key_allowed && key_prev_) key_fall_ = cycle_;
      key_prev_ = t->key_allowed;
    }
    t->cmd_valid = 0;
    t->auth_rsp_valid = 0;
    t->cpu_req_valid = 0;
    t->tap_dropped = 0;
  }
  void steps(int n) {
    for (int i = 0; i < n; i++) step();
  }

  bool boot() {
    auto* t = top_.get();
    t->rst_n = 0;
    t->keystore_done = 1;
    t->repair_boot_done = 1;
    t->puf_boot_done = 1;
    t->lifecycle = kManufacturing;
    steps(3);
    t->rst_n = 1;
    for (int i = 0; i < 2000 && !(status_.sys_ready() && t->cmd_accept); i++) step();
    steps(10);
    if (!status_.sys_ready()) {
      error("not ready after boot");
      return false;
    }
    return true;
  }

  void command(int op, int level = 0, int addr = 0, uint32_t data = 0) {
    auto* t = top_.get();
    if (!t->cmd_accept) error("command offered while not accepted");
    t->cmd_valid = 1;
    t->cmd_op = op;
    t->cmd_level = level;
    t->cmd_addr = addr;
    t->cmd_data = data;
    step();
  }

  void auth_response(int result, int level, int refusal = 0) {
    auto* t = top_.get();
    t->auth_rsp_valid = 1;
    t->auth_rsp_result = result;
    t->auth_rsp_level = level;
    t->auth_rsp_refusal = refusal;
    step();
  }

  void cpu_request(int kind) {
    top_->cpu_req_valid = 1;
    top_->cpu_req_kind = kind;
    step();
  }

  // status as the TAP would see it, after the snapshot had time to cross
  Status status(int settle = 30) {
    steps(settle);
    return status_;
  }

  bool wait_auth(int op, int timeout, AuthRequest* seen = nullptr) {
    for (int i = 0; i < timeout; i++) {
      for (size_t k = auth_seen_; k < auth_log_.size(); k++) {
        if (auth_log_[k].op == op) {
          auth_seen_ = k + 1;
          if (seen) *seen = auth_log_[k];
          return true;
        }
      }
      step();
    }
    error("authenticator request " + std::to_string(op) + " not seen");
    return false;
  }

  bool wait_open(int timeout) {
    for (int i = 0; i < timeout; i++) {
      if (top_->scan_open) return true;
      step();
    }
    error("session did not open");
    return false;
  }

  bool wait_mission(int timeout) {
    for (int i = 0; i < timeout; i++) {
      auto* t = top_.get();
      if (!t->quiesce_req && t->scan_mode == kMission && !t->scan_enable) return true;
      step();
    }
    error("mission not reached");
    return false;
  }

  // a challenge and its nonce, issued by the authenticator stand-in
  bool issue_nonce(int level) {
    command(kChallenge, level);
    if (!wait_auth(kAuthChallenge, 200)) return false;
    steps(5);
    nonce_live_ = true;
    steps(20);
    if (!snapshot_nonce_valid_) error("issued nonce not shown valid");
    return snapshot_nonce_valid_;
  }

  // challenge, nonce and a passing response
  bool challenge_and_grant(int level, int mode) {
    command(kCfgWrite, 0, 0x00, mode);
    command(kChallenge, level);
    if (!wait_auth(kAuthChallenge, 2000)) return false;
    steps(20);
    command(kResponse, 0, 0, 0x1234);
    if (!wait_auth(kAuthResponse, 100)) return false;
    steps(5);
    auth_response(kGrant, level);
    return true;
  }

  bool grant(int level, int mode) {
    if (!challenge_and_grant(level, mode)) return false;
    uint64_t granted = cycle_ - 1;
    steps(2);
    if (quiesce_rise_ < granted || quiesce_rise_ > granted + 2) error("quiesce_req not within 2 cycles of the grant");
    return true;
  }

  int pattern_position() const { return pattern_ ? pattern_pos_ : -1; }

  // waits for the next cpu event of a kind, events before it are skipped
  bool wait_cpu(CpuEvent::Kind kind, int timeout, CpuEvent* seen = nullptr) {
    for (int i = 0; i <= timeout; i++) {
      for (size_t k = cpu_seen_; k < cpu_log_.size(); k++) {
        if (cpu_log_[k].kind == kind) {
          cpu_seen_ = k + 1;
          if (seen) *seen = cpu_log_[k];
          return true;
        }
      }
      if (i < timeout) step();
    }
    error("cpu event " + std::to_string(kind) + " not seen");
    return false;
  }

  std::vector<CpuEvent> cpu_log_;
  size_t cpu_seen_ = 0;

  // the next transition result reaches the mode controller as this one, once
  int replace_with_ = -1;
  std::vector<TransitionResult> results_;

  std::vector<AuthRequest> auth_log_;
  size_t auth_seen_ = 0;
  bool auth_ready_ = true;
  bool nonce_live_ = false;
  std::vector<Snapshot> snapshots_;
  bool snapshot_nonce_valid_ = false;
  int stops_ = 0;
  int ack_delay_ = kCoreAckDelay;
  int scan_enable_rises_ = 0;
  int flushes_ = 0;
  int flush_shifts_ = 0;
  int read_valid_ = 0;
  int read_addr_ = 0;
  uint32_t read_data_ = 0;
  bool mbist_active_ = false;
  bool mbist_done_ = false;
  bool mbist_boundary_ = false;
  int mbist_pos_ = 0;
  int mbist_elements_ = 0;
  int mbist_run_elements_ = 1 << 30;
  int mbist_stops_ = 0;
  int mbist_cuts_ = 0;
  int mbist_overlaps_ = 0;
  bool enroll_active_ = false;
  bool enroll_done_ = false;
  bool enroll_finished_ = false;
  int enroll_pos_ = 0;
  int enroll_ends_ = 0;
  int enroll_stops_ = 0;
  int enroll_cuts_ = 0;
  int enroll_overlaps_ = 0;
  bool key_prev_ = false;
  uint64_t key_rise_ = 0;
  uint64_t key_fall_ = 0;

  void cpu_bank_write(int addr, uint32_t data) {
    top_->cpu_write_valid = 1;
    top_->cpu_write_addr = addr;
    top_->cpu_write_data = data;
    step();
    top_->cpu_write_valid = 0;
  }

 private:
  std::unique_ptr<Vbfs_mode_ctrl_tb> top_;
  uint64_t cycle_ = 0;
  int errors_ = 0;
  Status status_{0};
  int snapshot_busy_ = 0;
  bool ack_ = false;
  int quiesce_high_ = 0;
  bool pattern_ = false;
  int pattern_pos_ = 0;
  bool run_prev_ = false;
  bool quiesce_prev_ = true;
  bool scan_enable_prev_ = false;
  uint64_t quiesce_rise_ = 0;
};


enum ExitCause { kCauseAbort, kCauseTapReset, kCauseChallenge };

// a TAP session ends while a chain is broken, then a new grant opens with the chain repaired.
// With wrapper_check the failed flush reaches the mode controller as a failed WIR check.
bool failed_exit_holds_core(Bench& b, ExitCause cause, bool wrapper_check = false) {
  if (!b.boot()) return false;
  auto* t = b.top();
  bool ok = b.grant(2, kCompressed);
  ok &= b.wait_open(kFlushBudget + 100);
  b.steps(kPatternCycles);

  t->check_vector[2] = 0x40;
  int flushes = b.flushes_;
  int shifts = b.flush_shifts_;
  const size_t results = b.results_.size();
  if (wrapper_check) b.replace_with_ = kWrapperFailed;
  switch (cause) {
    case kCauseAbort:
      b.command(kAbort);
      break;
    case kCauseTapReset:
      t->tap_reset = 1;
      b.steps(3);
      t->tap_reset = 0;
      break;
    case kCauseChallenge:
      b.command(kChallenge, 1);
      break;
  }

  // watch long enough for several retries, had there been any
  bool held_seen = false;
  bool released = false;
  bool enables_open = false;
  for (int i = 0; i < kHeldWatch; i++) {
    b.step();
    if (!t->core_held) {
      released |= held_seen;
      continue;
    }
    held_seen = true;
    enables_open |= !t->quiesce_req || !t->scan_hold || t->scan_enable || t->scan_flush_shift || t->scan_open || t->scan_run;
  }
  ok &= expect(b, held_seen && !released, "core held after the failed flush and kept held");
  ok &= expect(b, !enables_open, "quiesce kept and clock enables zero while held");
  ok &= expect(b, b.flushes_ == flushes + 1,
               "exactly one flush in " + std::to_string(kHeldWatch) + " cycles (saw " + std::to_string(b.flushes_ - flushes) + ")");
  ok &= expect(b, b.flush_shifts_ == shifts + kFlushShifts, "shifts of one flush");
  Status s = b.status();
  ok &= expect(b, s.mode() == kMission && s.core_held(), "mission with core_held in STATUS (mode " + std::to_string(s.mode()) + ")");
  ok &= expect(b, s.owner() == 0 && !s.granted() && !s.transition_busy(),
               "owner released, nothing running (owner " + std::to_string(s.owner()) + ")");
  ok &= expect(b, s.transition_failed() && s.alarm(), "failure and alarm reported");
  if (wrapper_check) {
    ok &= expect(b, b.results_.size() == results + 1 && b.results_[results].sequencer == kCheckFailed &&
                        b.results_[results].seen == kWrapperFailed,
                 "one result, seen as a failed WIR check");
    t->wrapper_status = BFS_WRAPPER_CHECK_FAILED | 0x0200u | BFS_WRAPPER_FLUSH_OVERRIDE;
    s = b.status();
    ok &= expect(b, s.wrapper_fields() == 2 && s.refusal() == kNone, "STATUS bit 62 alone, nothing refused");
  }

  // the repaired chain passes the flush of a new grant
  t->check_vector[2] = 0;
  t->wrapper_status = 0;
  flushes = b.flushes_;
  ok &= b.challenge_and_grant(2, kCompressed);
  ok &= b.wait_open(kFlushBudget + 100);
  b.command(kCfgRead, 0, 0x01);
  s = b.status();
  ok &= expect(b, b.flushes_ == flushes + 1, "one flush for the new grant");
  ok &= expect(b, s.granted() && s.owner() == 1 && s.mode() == kCompressed, "session under the new grant");
  ok &= expect(b, !s.core_held() && !s.transition_failed() && !t->core_held, "core released");

  // an apply runs one more passing flush
  flushes = b.flushes_;
  b.command(kApply);
  for (int i = 0; i < kFlushBudget + 2 * kPatternCycles && b.flushes_ == flushes; i++) b.step();
  ok &= b.wait_open(kFlushBudget + 100);
  b.command(kCfgRead, 0, 0x01);
  s = b.status();
  ok &= expect(b, b.flushes_ == flushes + 1, "one flush for the apply");
  ok &= expect(b, t->scan_open && s.granted() && s.mode() == kCompressed && !s.core_held(), "session reopened");
  return ok;
}

// A challenge refused for each reason kills the live nonce. No snapshot from the take on shows
// the nonce valid, that of the refusal included, and a response after it finds the nonce dead.
bool refused_challenge_kills(Bench& b, int reason) {
  if (!b.boot()) return false;
  auto* t = b.top();
  bool ok = b.issue_nonce(1);
  int level = 1;
  switch (reason) {
    case kLocked:
      t->auth_lock_power = 1;
      break;
    case kNotAllowed:
      level = 4;
      break;
    case kOwned:
      b.cpu_request(0);
      ok &= b.wait_cpu(CpuEvent::kAccepted, 2);
      break;
    case kLogFull:
      t->auth_log_full = 1;
      break;
  }
  b.steps(20);
  ok &= expect(b, b.nonce_live_ && b.snapshot_nonce_valid_, "nonce live and shown valid before the challenge");

  const size_t requests = b.auth_log_.size();
  const size_t snapshots = b.snapshots_.size();
  b.command(kChallenge, level);
  b.steps(60);
  ok &= expect(b, b.auth_log_.size() == requests + 1 && b.auth_log_[requests].op == kAuthKill &&
                      b.auth_log_[requests].nonce_live,
               "one request, the kill of the live nonce");
  bool refusal_seen = false;
  for (size_t k = snapshots; k < b.snapshots_.size(); k++) {
    const Snapshot& snapshot = b.snapshots_[k];
    if (snapshot.status.refusal() == reason && !refusal_seen) {
      refusal_seen = true;
      ok &= expect(b, !snapshot.nonce_valid, "nonce shown invalid in the snapshot of the refusal");
    }
    ok &= expect(b, !snapshot.nonce_valid, "nonce shown invalid after the take");
  }
  ok &= expect(b, refusal_seen, "refusal " + std::to_string(reason) + " pushed");
  ok &= expect(b, !t->quiesce_req || reason == kOwned, "nothing started");

  // the response after a cpu run finds the nonce dead
  if (reason == kOwned) {
    b.cpu_request(1);
    ok &= b.wait_cpu(CpuEvent::kReleased, kFlushBudget + 100);
  }
  t->auth_lock_power = 0;
  t->auth_log_full = 0;
  b.steps(5);
  b.command(kResponse, 0, 0, 0x1234);
  AuthRequest response{};
  ok &= b.wait_auth(kAuthResponse, 100, &response);
  ok &= expect(b, !response.nonce_live, "response checked against no nonce");
  return ok;
}

enum KeyCause { kKeyQuiesceTimeout, kKeyAbortBeforeAck, kKeyRefusedCommit };

// a cpu run that ends in mission without a session: the key port condition drops in the cycle
// that transition_busy rises and returns once quiesce_req falls
bool key_returns(Bench& b, KeyCause cause) {
  if (!b.boot()) return false;
  auto* t = b.top();
  b.steps(5);
  bool ok = expect(b, t->key_allowed, "key allowed in mission after boot");
  if (cause == kKeyRefusedCommit) {
    b.cpu_bank_write(0x00, kCompressed);
  } else {
    b.ack_delay_ = 1 << 30;
  }
  int flushes = b.flushes_;
  b.cpu_request(0);
  ok &= expect(b, t->transition_busy && !t->quiesce_req && !t->key_allowed,
               "key dropped in the first cycle of the transition, before quiesce_req");
  b.step();
  ok &= expect(b, t->quiesce_req && !t->key_allowed, "quiesce_req follows");
  CpuEvent e;
  switch (cause) {
    case kKeyQuiesceTimeout:
      ok &= b.wait_cpu(CpuEvent::kTransition, 64 + 20, &e);
      ok &= expect(b, e.value == 4, "quiesce timeout (saw " + std::to_string(e.value) + ")");
      break;
    case kKeyAbortBeforeAck:
      b.steps(10);
      b.cpu_request(2);
      ok &= b.wait_cpu(CpuEvent::kAbortDone, 20, &e);
      break;
    case kKeyRefusedCommit:
      ok &= b.wait_cpu(CpuEvent::kTransition, kFlushBudget + 100, &e);
      ok &= expect(b, e.value == 2, "commit refused (saw " + std::to_string(e.value) + ")");
      break;
  }
  for (int i = 0; i < 4 && !t->key_allowed; i++) b.step();
  ok &= expect(b, t->key_allowed && !t->quiesce_req && t->scan_mode == kMission, "key allowed again in mission");
  ok &= expect(b, b.key_rise_ <= e.cycle + 3, "key back within three cycles of the result");
  if (cause != kKeyRefusedCommit) ok &= expect(b, b.flushes_ == flushes, "no flush");
  b.ack_delay_ = kCoreAckDelay;
  if (cause != kKeyAbortBeforeAck) {
    b.cpu_request(1);
    ok &= b.wait_cpu(CpuEvent::kReleased, 10);
  }
  b.steps(5);
  ok &= expect(b, t->key_allowed && b.status().owner() == 0, "key stays allowed with the resource released");
  return ok;
}

}  // namespace

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  context->fatalOnError(false);
  Suite<Bench> suite{context.get()};

  suite.run("ready after boot, commands refused before", [](Bench& b) {
    auto* t = b.top();
    t->rst_n = 0;
    t->keystore_done = 0;
    t->repair_boot_done = 1;
    b.steps(3);
    t->rst_n = 1;
    b.steps(400);
    bool ok = expect(b, !t->cmd_accept && b.status().boot_busy(), "not ready while the key store loads");
    t->keystore_done = 1;
    Status s = b.status();
    ok &= expect(b, t->cmd_accept && s.sys_ready() && !s.boot_busy(), "ready once both finished");
    ok &= expect(b, s.mode() == kMission && s.owner() == 0 && !s.granted(), "mission, no owner");
    return ok;
  });

  suite.run("challenge refusals", [](Bench& b) {
    if (!b.boot()) return false;
    auto* t = b.top();
    t->auth_lock_power = 1;
    b.command(kChallenge, 1);
    bool ok = expect(b, b.status().refusal() == kLocked, "locked refusal");
    ok &= expect(b, b.status().mode() == kLocked_, "locked mode shown");
    t->auth_lock_power = 0;
    b.command(kChallenge, 3);
    ok &= expect(b, b.status().refusal() == kNotAllowed, "level 3 refused in manufacturing");
    b.command(kChallenge, 7);
    ok &= expect(b, b.status().refusal() == kNotAllowed, "advance refused outside the field state");
    b.command(kChallenge, 0);
    ok &= expect(b, b.status().refusal() == kNotAllowed, "level 0 refused");
    t->auth_log_full = 1;
    b.command(kChallenge, 1);
    ok &= expect(b, b.status().refusal() == kLogFull, "log full refusal");
    t->auth_log_full = 0;
    t->lifecycle = kField;
    b.command(kChallenge, 2);
    ok &= expect(b, b.status().refusal() == kNotAllowed, "level 2 refused in the field state");
    ok &= expect(b, b.auth_log_.size() == 1 && b.auth_log_[0].op == kAuthKill,
                 "only the nonce kill of the lifecycle change sent to the authenticator");
    b.command(kChallenge, 7);
    ok &= b.wait_auth(kAuthChallenge, 100);
    b.command(kApply);
    ok &= expect(b, b.status().refusal() == kNoGrant, "apply without a grant");
    t->auth_lock_permanent = 1;
    b.command(kResponse, 0, 0, 5);
    ok &= expect(b, b.status().refusal() == kLocked, "response dropped while locked");
    ok &= expect(b, b.status().alarm(), "permanent lock raises the alarm");
    return ok;
  });

  suite.run("challenge refused as locked kills the live nonce", [](Bench& b) { return refused_challenge_kills(b, kLocked); });
  suite.run("challenge refused for its level kills the live nonce",
            [](Bench& b) { return refused_challenge_kills(b, kNotAllowed); });
  suite.run("challenge refused as owned kills the live nonce", [](Bench& b) { return refused_challenge_kills(b, kOwned); });
  suite.run("challenge refused for a full log kills the live nonce",
            [](Bench& b) { return refused_challenge_kills(b, kLogFull); });

  suite.run("refused challenge while the authenticator is busy", [](Bench& b) {
    if (!b.boot()) return false;
    auto* t = b.top();

    // the kill waits for the authenticator, ahead of a response taken after it
    bool ok = b.issue_nonce(1);
    b.auth_ready_ = false;
    t->auth_busy = 1;
    size_t requests = b.auth_log_.size();
    const size_t snapshots = b.snapshots_.size();
    b.command(kChallenge, 4);
    b.steps(20);
    ok &= expect(b, t->auth_req_valid && t->auth_req_op == kAuthKill, "kill held for the busy authenticator");
    b.command(kResponse, 0, 0, 0x1234);
    b.steps(20);
    ok &= expect(b, b.status(0).refusal() == kNotAllowed, "refused for the level");
    for (size_t k = snapshots; k < b.snapshots_.size(); k++)
      ok &= expect(b, !b.snapshots_[k].nonce_valid, "nonce shown invalid while its kill waits");
    b.auth_ready_ = true;
    t->auth_busy = 0;
    ok &= b.wait_auth(kAuthResponse, 50);
    ok &= expect(b, b.auth_log_.size() == requests + 2 && b.auth_log_[requests].op == kAuthKill &&
                        b.auth_log_[requests].nonce_live && !b.auth_log_[requests + 1].nonce_live,
                 "kill taken first, the response finds no nonce");

    // a challenge refused while the nonce of an earlier one is drawn kills nothing
    b.steps(20);
    b.command(kChallenge, 1);
    ok &= b.wait_auth(kAuthChallenge, 200);
    b.auth_ready_ = false;
    t->auth_busy = 1;
    t->auth_nonce_pending = 1;
    requests = b.auth_log_.size();
    b.command(kChallenge, 4);
    b.steps(20);
    ok &= expect(b, b.status(0).refusal() == kNotAllowed, "second challenge refused for the level");
    b.nonce_live_ = true;
    t->auth_nonce_pending = 0;
    b.steps(5);
    b.auth_ready_ = true;
    t->auth_busy = 0;
    b.steps(60);
    ok &= expect(b, b.auth_log_.size() == requests, "no kill sent");
    ok &= expect(b, b.nonce_live_ && b.snapshot_nonce_valid_, "earlier challenge's nonce issued and shown valid");
    return ok;
  });

  suite.run("grant opens the session from the TAP bank", [](Bench& b) {
    if (!b.boot()) return false;
    bool ok = b.grant(2, kCompressed);
    ok &= b.wait_open(kFlushBudget + 100);
    Status s = b.status();
    ok &= expect(b, s.granted() && s.owner() == 1 && s.level() == 2, "grant recorded");
    ok &= expect(b, s.mode() == kCompressed, "compressed scan");
    ok &= expect(b, b.auth_log_.size() >= 3 && b.auth_log_[0].op == kAuthKill, "nonce killed before the challenge");
    return ok;
  });

  suite.run("LBIST results in the status word", [](Bench& b) {
    if (!b.boot()) return false;
    auto* t = b.top();
    bool ok = true;
    // running, done, pass, first fail and config error, LSB first from bit 43
    for (uint32_t pattern : {0x01u, 0x02u, 0x04u, 0x08u, 0x40u, 0x78u, 0x80u, 0xA6u}) {
      const uint32_t fields = ((pattern & 0x80) ? 1 : 0) | ((pattern & 0x40) ? 2 : 0) |
                              ((pattern & 0x20) ? 4 : 0) | (((pattern >> 1) & 0xF) << 3) |
                              ((pattern & 1) ? 0x80 : 0);
      t->lbist_status = pattern;
      b.command(kCfgRead, 0, 0x01);
      b.steps(40);
      ok &= expect(b, b.status().lbist_fields() == int(fields), "LBIST fields for struct value " + std::to_string(pattern));
    }
    return ok;
  });

  suite.run("memory BIST at level 1 in the field state, its status bits", [](Bench& b) {
    if (!b.boot()) return false;
    auto* t = b.top();
    t->lifecycle = kField;
    b.steps(5);
    b.command(kCfgWrite, 0, 0x04, kMbistWord);
    b.mbist_run_elements_ = 3;
    bool ok = b.grant(1, kMbist);
    for (int i = 0; i < kFlushBudget + 100 && !(t->scan_run && t->scan_mode == kMbist); i++) b.step();
    ok &= expect(b, t->scan_run && t->scan_mode == kMbist && !t->scan_open && t->scan_hold, "memory BIST runs with the pins closed");
    ok &= expect(b, b.status(20).mode() == kMbist, "mode 5 in STATUS");
    // reads keep the grant alive through the run
    for (int i = 0; i < 4 && !(!t->quiesce_req && t->scan_mode == kMission); i++) {
      b.command(kCfgRead, 0, 0x01);
      b.steps(100);
    }
    ok &= b.wait_mission(10);
    Status s = b.status();
    ok &= expect(b, b.mbist_elements_ == 3 && s.granted() && s.owner() == 1, "finished run leaves, the grant stays");
    // running, done, pass, config error, dirty, programming, fault from bit 51
    const int cases[][3] = {{0x1, 0, 0x01}, {0x2, 0, 0x02}, {0x4, 0, 0x04}, {0x8, 0, 0x08},
                            {0, 0x1, 0x10}, {0, 0x2, 0x20}, {0, 0x4, 0x40}};
    for (const auto& c : cases) {
      t->mbist_flags = c[0];
      t->repair_flags = c[1];
      b.command(kCfgRead, 0, 0x01);
      ok &= expect(b, b.status(40).mbist_fields() == c[2], "status bits " + std::to_string(c[2]));
    }
    ok &= expect(b, b.status().alarm() && t->alarm, "repair fault raises the alarm");
    t->repair_flags = 0;
    ok &= expect(b, b.status(40).alarm(), "alarm stays");
    return ok;
  });

  suite.run("challenge during a memory BIST session waits for its element", [](Bench& b) {
    if (!b.boot()) return false;
    auto* t = b.top();
    b.command(kCfgWrite, 0, 0x04, kMbistWord);
    bool ok = b.grant(1, kMbist);
    for (int i = 0; i < kFlushBudget + 100 && !b.mbist_active_; i++) b.step();
    b.command(kCfgRead, 0, 0x01);
    b.steps(2 * kElementCycles + 10);
    int elements = b.mbist_elements_;
    b.command(kChallenge, 1);
    AuthRequest seen{};
    ok &= b.wait_auth(kAuthChallenge, kFlushBudget + 2 * kElementCycles + 200, &seen);
    ok &= expect(b, seen.scan_mode == kMission, "nonce requested from mission");
    ok &= expect(b, b.mbist_elements_ == elements + 1 && b.mbist_stops_ == 0 && b.mbist_cuts_ == 0,
                 "run ended at its element boundary (elements " + std::to_string(b.mbist_elements_ - elements) +
                     ", stops " + std::to_string(b.mbist_stops_) + ")");
    ok &= expect(b, b.mbist_overlaps_ == 0, "no flush while the engine ran");
    ok &= expect(b, !t->scan_run && b.status().owner() == 0, "owner released");
    return ok;
  });

  suite.run("cpu memory BIST run while the TAP is locked", [](Bench& b) {
    if (!b.boot()) return false;
    auto* t = b.top();
    t->auth_lock_power = 1;
    b.cpu_bank_write(0x04, kMbistWord);
    b.cpu_bank_write(0x00, kMbist);
    b.mbist_run_elements_ = 2;
    b.cpu_request(0);
    CpuEvent e;
    bool ok = b.wait_cpu(CpuEvent::kAccepted, 2, &e);
    ok &= b.wait_cpu(CpuEvent::kTransition, kFlushBudget + 100, &e);
    ok &= expect(b, e.value == 0, "memory BIST opened (saw " + std::to_string(e.value) + ")");
    ok &= expect(b, b.status(20).mode() == kMbist && b.status().owner() == 2, "mode 5 shown under the lock");
    ok &= b.wait_cpu(CpuEvent::kTransition, 2 * kElementCycles + kFlushBudget + 100, &e);
    ok &= expect(b, e.value == 1, "finished run back in mission");
    b.cpu_request(1);
    ok &= b.wait_cpu(CpuEvent::kReleased, 10);
    ok &= expect(b, b.mbist_elements_ == 2 && b.status().mode() == kLocked_, "locked again after the run");
    return ok;
  });

  suite.run("memory BIST word refused at commit for the TAP", [](Bench& b) {
    if (!b.boot()) return false;
    bool ok = b.grant(1, kMbist);
    ok &= b.wait_mission(kFlushBudget + 200);
    Status s = b.status();
    ok &= expect(b, s.refusal() == kNotAllowed && s.mode() == kMission, "refused as not allowed");
    ok &= expect(b, b.mbist_elements_ == 0, "engine never ran");
    return ok;
  });

  suite.run("LBIST grant with a refused seed table", [](Bench& b) {
    if (!b.boot()) return false;
    auto* t = b.top();
    bool ok = b.grant(1, kLbist);
    ok &= b.wait_mission(kFlushBudget + 200);
    b.steps(20);
    b.command(kCfgRead, 0, 0x01);
    b.steps(40);
    Status s = b.status();
    ok &= expect(b, s.refusal() == kNotAllowed, "seed table refusal shown as not allowed");
    ok &= expect(b, s.granted() && s.owner() == 1 && s.mode() == kMission && !t->scan_open, "grant kept, pins closed");
    return ok;
  });

  suite.run("configuration read-back and check vector window", [](Bench& b) {
    if (!b.boot()) return false;
    auto* t = b.top();
    b.command(kCfgWrite, 0, 0x02, 0x00400204);
    b.command(kCfgRead, 0, 0x02);
    b.status();
    bool ok = expect(b, b.read_valid_ && b.read_addr_ == 0x02 && b.read_data_ == 0x00400204, "TIMING read back");
    t->check_vector[1] = 0xA5A5F00Du;
    b.command(kCfgRead, 0, 0xE1);
    b.status();
    ok &= expect(b, b.read_addr_ == 0xE1 && b.read_data_ == 0xA5A5F00Du, "check vector word 1");
    ok &= expect(b, b.status().check_failed_chains(), "non-zero check vector flagged");
    t->check_vector[1] = 0;
    b.command(kCfgRead, 0, 0xE8);
    b.status();
    ok &= expect(b, b.read_addr_ == 0xE8 && b.read_data_ == 0, "beyond the vector reads zero");
    return ok;
  });

  suite.run("write to the locked TAP bank is refused", [](Bench& b) {
    if (!b.boot()) return false;
    bool ok = b.grant(2, kCompressed);
    ok &= b.wait_open(kFlushBudget + 100);
    b.command(kCfgWrite, 0, 0x00, kCompressed);
    b.command(kApply);
    b.steps(3);
    ok &= expect(b, b.status(10).tap_bank_locked(), "bank locked by apply");
    b.command(kCfgWrite, 0, 0x00, kFull);
    Status s = b.status(20);
    ok &= expect(b, s.cfg_write_refused() && s.refusal() == kBankLocked, "refused write reported");
    b.command(kApply);
    ok &= expect(b, b.status(20).refusal() == kBusy, "apply while a transition runs");
    b.steps(400);
    b.command(kCfgRead, 0, 0x00);
    b.status();
    ok &= expect(b, b.read_data_ == kCompressed, "bank unchanged by the refused write");
    return ok;
  });

  suite.run("idle grant expires and the session ends", [](Bench& b) {
    if (!b.boot()) return false;
    bool ok = b.grant(2, kCompressed);
    ok &= b.wait_open(kFlushBudget + 100);
    b.command(kCfgRead, 0, 0x01);
    ok &= expect(b, b.status(kIdleLimit / 2).granted(), "grant alive before the limit");
    b.steps(kIdleLimit);
    ok &= b.wait_mission(kFlushBudget + 100);
    Status s = b.status();
    ok &= expect(b, !s.granted() && s.owner() == 0 && s.mode() == kMission, "grant expired");
    ok &= expect(b, b.stops_ == 1, "session aborted at once");
    return ok;
  });

  suite.run("commands keep the grant alive", [](Bench& b) {
    if (!b.boot()) return false;
    bool ok = b.grant(2, kCompressed);
    ok &= b.wait_open(kFlushBudget + 100);
    b.command(kCfgRead, 0, 0x01);
    for (int i = 0; i < 6; i++) {
      b.steps(kIdleLimit - 40);
      b.command(kCfgRead, 0, 0x01);
    }
    ok &= expect(b, b.status(10).granted() && b.top()->scan_open, "grant kept by TAP traffic");
    return ok;
  });

  suite.run("challenge during a session ends it first", [](Bench& b) {
    if (!b.boot()) return false;
    bool ok = b.grant(2, kCompressed);
    ok &= b.wait_open(kFlushBudget + 100);

    // the challenge lands inside the second pattern, well before the idle grant lapses
    b.steps(kPatternCycles + 10);
    b.command(kChallenge, 1);
    ok &= expect(b, !b.status(20).granted(), "grant ended by the challenge");
    AuthRequest seen{};
    ok &= b.wait_auth(kAuthChallenge, kFlushBudget + 2 * kPatternCycles + 200, &seen);
    ok &= expect(b, seen.scan_mode == kMission && seen.level == 1, "nonce requested from mission");
    ok &= expect(b, b.stops_ == 0, "session ended at the pattern boundary");
    ok &= expect(b, b.status().owner() == 0, "owner released");
    return ok;
  });

  suite.run("TAP reset expires the grant and kills the nonce", [](Bench& b) {
    if (!b.boot()) return false;
    bool ok = b.grant(3 - 1, kCompressed);
    ok &= b.wait_open(kFlushBudget + 100);
    b.top()->tap_dropped = 1;
    b.step();
    ok &= expect(b, b.status().dropped(), "dropped flag set");
    size_t kills = 0;
    for (auto& r : b.auth_log_) kills += r.op == kAuthKill;
    b.top()->tap_reset = 1;
    b.steps(3);
    b.top()->tap_reset = 0;
    ok &= b.wait_mission(kFlushBudget + 100);
    Status s = b.status();
    size_t kills_after = 0;
    for (auto& r : b.auth_log_) kills_after += r.op == kAuthKill;
    ok &= expect(b, !s.granted() && s.owner() == 0 && !s.dropped(), "grant gone, sticky flags cleared");
    ok &= expect(b, kills_after == kills + 1, "one nonce kill");
    ok &= expect(b, b.stops_ == 1, "session aborted");
    return ok;
  });

  suite.run("lifecycle change and TAP abort end the session", [](Bench& b) {
    if (!b.boot()) return false;
    bool ok = b.grant(2, kCompressed);
    ok &= b.wait_open(kFlushBudget + 100);
    b.top()->lifecycle = kPersonalized;
    ok &= b.wait_mission(kFlushBudget + 100);
    ok &= expect(b, !b.status().granted(), "lifecycle change expired the grant");
    ok &= b.grant(2, kCompressed);
    ok &= b.wait_open(kFlushBudget + 100);
    b.command(kAbort);
    ok &= b.wait_mission(kFlushBudget + 100);
    Status s = b.status();
    ok &= expect(b, !s.granted() && s.owner() == 0, "TAP abort ended the grant");
    ok &= expect(b, b.stops_ == 2, "both sessions stopped at once");
    return ok;
  });

  suite.run("grant level capped by the lifecycle", [](Bench& b) {
    if (!b.boot()) return false;
    b.top()->lifecycle = kReturned;
    b.steps(2);
    bool ok = b.grant(3, kFull);
    ok &= b.wait_open(kFlushBudget + 100);
    ok &= expect(b, b.status().mode() == kFull, "full scan when returned");
    b.command(kAbort);
    ok &= b.wait_mission(kFlushBudget + 100);
    b.top()->lifecycle = kManufacturing;
    b.steps(2);
    // full scan needs level 3, which manufacturing never grants
    ok &= b.grant(2, kFull);
    for (int i = 0; i < kFlushBudget + 100; i++) {
      b.step();
      if (b.top()->scan_open) ok &= expect(b, false, "full scan refused");
    }
    ok &= expect(b, b.status().refusal() == kNotAllowed, "refusal reported");
    return ok;
  });

  suite.run("cpu owner refuses the TAP, alarm is sticky", [](Bench& b) {
    if (!b.boot()) return false;
    b.cpu_request(0);
    bool ok = expect(b, b.status().owner() == 2, "CPU owns the resource");
    b.command(kChallenge, 1);
    ok &= expect(b, b.status().refusal() == kOwned, "challenge refused while the CPU owns");
    b.cpu_request(2);
    ok &= b.wait_mission(kFlushBudget + 100);
    ok &= expect(b, b.status().owner() == 0, "CPU abort releases");
    b.top()->auth_entropy_alarm = 1;
    b.step();
    b.top()->auth_entropy_alarm = 0;
    ok &= expect(b, b.top()->alarm && b.status().alarm(), "alarm raised and kept");
    return ok;
  });

  suite.run("response while the cpu owns is refused and uses no attempt", [](Bench& b) {
    if (!b.boot()) return false;
    b.command(kChallenge, 2);
    bool ok = b.wait_auth(kAuthChallenge, 200);
    b.steps(20);
    b.cpu_request(0);
    ok &= b.wait_cpu(CpuEvent::kAccepted, 2);
    b.command(kResponse, 0, 0, 0x1234);
    Status s = b.status();
    ok &= expect(b, s.refusal() == kOwned && s.owner() == 2, "response refused as owned");
    for (size_t k = b.auth_seen_; k < b.auth_log_.size(); k++) {
      ok &= expect(b, b.auth_log_[k].op != kAuthResponse && b.auth_log_[k].op != kAuthKill,
                   "no attempt and the nonce kept");
    }
    b.cpu_request(1);
    ok &= b.wait_cpu(CpuEvent::kReleased, kFlushBudget + 100);
    b.command(kResponse, 0, 0, 0x1234);
    ok &= b.wait_auth(kAuthResponse, 100);
    return ok;
  });

  suite.run("TAP reset aborts a TAP session on its way out", [](Bench& b) {
    if (!b.boot()) return false;
    auto* t = b.top();
    bool ok = b.grant(2, kCompressed);
    ok &= b.wait_open(kFlushBudget + 100);
    // start the exit early in a pattern, so its boundary is far away
    for (int i = 0; i < 2 * kPatternCycles && b.pattern_position() != 2; i++) b.step();
    b.command(kChallenge, 1);
    b.steps(4);
    ok &= expect(b, !t->scan_run && b.pattern_position() > 0, "exit waiting for the pattern boundary");
    uint64_t reset_cycle = b.cycle();
    t->tap_reset = 1;
    b.steps(3);
    t->tap_reset = 0;
    ok &= b.wait_mission(kAbortBound + 20);
    int64_t took = (int64_t)b.cycle() - (int64_t)reset_cycle;
    ok &= expect(b, b.stops_ == 1, "pattern stopped at once");
    ok &= expect(b, took > 0 && took <= kAbortBound, "mission within the abort bound (took " + std::to_string(took) + ")");
    Status s = b.status();
    ok &= expect(b, !s.granted() && s.owner() == 0 && s.mode() == kMission, "session ended");
    return ok;
  });

  suite.run("TAP reset and abort leave a CPU transition alone", [](Bench& b) {
    if (!b.boot()) return false;
    auto* t = b.top();
    int rises = b.scan_enable_rises_;
    b.command(kAbort);
    t->tap_reset = 1;
    b.steps(3);
    t->tap_reset = 0;
    bool ok = true;
    for (int i = 0; i < 200; i++) {
      b.step();
      if (t->quiesce_req || t->scan_enable) {
        ok &= expect(b, false, "no transition without a session");
        break;
      }
    }
    Status s = b.status();
    ok &= expect(b, s.owner() == 0 && s.refusal() == kNone, "nothing to abort, nothing refused");
    ok &= expect(b, b.scan_enable_rises_ == rises, "no flush");

    // a slow acknowledge keeps the CPU transition in its quiesce wait
    b.ack_delay_ = 40;
    b.cpu_request(0);
    b.steps(2);
    ok &= expect(b, t->quiesce_req && !t->scan_enable, "CPU transition waiting for the acknowledge");
    t->tap_reset = 1;
    b.steps(3);
    t->tap_reset = 0;
    b.steps(2);
    b.command(kAbort);
    s = b.status(20);
    ok &= expect(b, s.refusal() == kOwned && s.owner() == 2, "TAP abort refused while the CPU owns");
    ok &= b.wait_mission(kFlushBudget + 100);
    ok &= expect(b, b.scan_enable_rises_ == rises + 1, "the CPU transition ran its flush");
    s = b.status();
    ok &= expect(b, s.owner() == 2 && !s.core_held(), "CPU still owns the resource");
    return ok;
  });

  suite.run("TAP reset leaves a core held since boot alone", [](Bench& b) {
    auto* t = b.top();
    t->check_vector[3] = 0x100;
    if (!b.boot()) return false;
    Status s = b.status();
    bool ok = expect(b, s.core_held() && t->quiesce_req && s.owner() == 0, "boot flush failed, core held");
    int rises = b.scan_enable_rises_;
    t->tap_reset = 1;
    b.steps(3);
    t->tap_reset = 0;
    for (int i = 0; i < 2 * kFlushBudget; i++) {
      b.step();
      if (!t->quiesce_req || t->scan_enable) {
        ok &= expect(b, false, "core stays held");
        break;
      }
    }
    ok &= expect(b, b.scan_enable_rises_ == rises, "no flush started by the TAP reset");
    s = b.status();
    ok &= expect(b, s.core_held() && s.owner() == 0, "still held, no owner");
    return ok;
  });

  suite.run("CPU abort of a held core flushes once", [](Bench& b) {
    if (!b.boot()) return false;
    auto* t = b.top();
    t->check_vector[5] = 0x10;
    b.cpu_request(0);
    bool ok = true;
    for (int i = 0; i < kFlushBudget + 200 && !b.status(0).core_held(); i++) b.step();
    Status s = b.status();
    ok &= expect(b, s.core_held() && s.owner() == 2, "CPU transition failed its check");

    int rises = b.scan_enable_rises_;
    b.cpu_request(2);
    b.steps(4 * kFlushBudget);
    s = b.status();
    ok &= expect(b, b.scan_enable_rises_ == rises + 1, "one flush for the abort (saw " +
                                                            std::to_string(b.scan_enable_rises_ - rises) + ")");
    ok &= expect(b, s.core_held() && t->quiesce_req && !t->scan_enable, "core still held");
    ok &= expect(b, s.owner() == 0 && !s.bit(10), "resource released, nothing running");

    // with the chain repaired, a new grant opens a session that stays open
    t->check_vector[5] = 0;
    b.command(kCfgWrite, 0, 0x00, kCompressed);
    b.command(kChallenge, 2);
    ok &= b.wait_auth(kAuthChallenge, 200);
    b.steps(20);
    b.command(kResponse, 0, 0, 0x1234);
    ok &= b.wait_auth(kAuthResponse, 100);
    b.steps(5);
    b.auth_response(kGrant, 2);
    ok &= b.wait_open(kFlushBudget + 100);
    // TAP traffic keeps the grant inside its idle limit
    b.command(kCfgRead, 0, 0x01);
    for (int i = 0; i < 5 * kPatternCycles; i++) {
      b.step();
      if (!t->scan_open || t->scan_stop) {
        ok &= expect(b, false, "session stays open");
        break;
      }
    }
    s = b.status();
    ok &= expect(b, s.granted() && s.owner() == 1 && s.mode() == kCompressed && !s.core_held(), "session under the new grant");
    ok &= expect(b, b.stops_ == 0, "no abort of the new session");
    return ok;
  });

  suite.run("cpu run accepted, refused while owned, released", [](Bench& b) {
    if (!b.boot()) return false;
    b.cpu_request(0);
    CpuEvent e;
    bool ok = b.wait_cpu(CpuEvent::kAccepted, 2, &e);
    b.cpu_request(0);
    ok &= b.wait_cpu(CpuEvent::kRefused, 2, &e);
    ok &= expect(b, e.value == kOwned, "second run refused as owned");
    // the cpu bank selects mission, so the commit ends the run in mission
    ok &= b.wait_cpu(CpuEvent::kTransition, kFlushBudget + 100, &e);
    ok &= expect(b, e.value == 1, "transition result mission (saw " + std::to_string(e.value) + ")");
    Status s = b.status(20);
    ok &= expect(b, s.owner() == 2, "cpu keeps the resource until it exits");
    b.cpu_request(1);
    ok &= b.wait_cpu(CpuEvent::kReleased, 10);
    ok &= expect(b, b.status().owner() == 0, "owner none after the exit");
    return ok;
  });

  suite.run("cpu run refused before ready and while the authenticator works", [](Bench& b) {
    auto* t = b.top();
    t->rst_n = 0;
    t->keystore_done = 0;
    b.steps(3);
    t->rst_n = 1;
    b.steps(20);
    b.cpu_request(0);
    CpuEvent e;
    bool ok = b.wait_cpu(CpuEvent::kRefused, 2, &e);
    ok &= expect(b, e.value == kLocked, "refused as not ready");
    t->keystore_done = 1;
    b.steps(400);
    t->auth_busy = 1;
    b.cpu_request(0);
    ok &= b.wait_cpu(CpuEvent::kRefused, 2, &e);
    ok &= expect(b, e.value == kBusy, "refused while a response is checked");
    t->auth_busy = 0;
    ok &= expect(b, b.status().owner() == 0 && !t->quiesce_req, "nothing started");
    return ok;
  });

  suite.run("TAP grant and cpu run in one cycle, the TAP wins", [](Bench& b) {
    if (!b.boot()) return false;
    auto* t = b.top();
    b.command(kCfgWrite, 0, 0x00, kCompressed);
    b.command(kChallenge, 2);
    bool ok = b.wait_auth(kAuthChallenge, 200);
    b.steps(20);
    b.command(kResponse, 0, 0, 0x1234);
    ok &= b.wait_auth(kAuthResponse, 100);
    b.steps(5);
    t->cpu_req_valid = 1;
    t->cpu_req_kind = 0;
    b.auth_response(kGrant, 2);
    CpuEvent e;
    ok &= b.wait_cpu(CpuEvent::kRefused, 2, &e);
    ok &= expect(b, e.value == kOwned, "run refused as owned");
    ok &= b.wait_open(kFlushBudget + 100);
    Status s = b.status();
    ok &= expect(b, s.granted() && s.owner() == 1 && s.mode() == kCompressed, "TAP session opened");
    return ok;
  });

  suite.run("cpu run in a TAP session is refused as owned in the next cycle", [](Bench& b) {
    if (!b.boot()) return false;
    auto* t = b.top();
    bool ok = b.grant(2, kCompressed);
    ok &= b.wait_open(kFlushBudget + 100);
    const uint64_t asked = b.cycle();
    b.cpu_request(0);
    CpuEvent e;
    ok &= b.wait_cpu(CpuEvent::kRefused, 2, &e);
    ok &= expect(b, e.cycle == asked + 1, "answer " + std::to_string(e.cycle - asked) + " cycles after the request");
    ok &= expect(b, e.value == kOwned, "refused as owned");
    Status s = b.status();
    ok &= expect(b, s.granted() && s.owner() == 1 && t->scan_open, "TAP session goes on");
    return ok;
  });

  suite.run("cpu abort with nothing to abort, and of a TAP session", [](Bench& b) {
    if (!b.boot()) return false;
    auto* t = b.top();
    b.cpu_request(2);
    bool ok = b.wait_cpu(CpuEvent::kAbortDone, 4);
    ok &= expect(b, !t->quiesce_req && !t->scan_enable, "no transition");
    ok &= b.grant(2, kCompressed);
    ok &= b.wait_open(kFlushBudget + 100);
    b.steps(kPatternCycles / 2);
    uint64_t start = b.cycle();
    b.cpu_request(2);
    ok &= b.wait_cpu(CpuEvent::kAbortDone, kAbortBound + 10);
    int64_t took = (int64_t)b.cycle() - (int64_t)start;
    ok &= expect(b, took <= kAbortBound + 4, "abort done within the bound (took " + std::to_string(took) + ")");
    ok &= expect(b, !t->quiesce_req && t->scan_mode == kMission && !t->scan_enable, "mission at abort done");
    Status s = b.status();
    ok &= expect(b, !s.granted() && s.owner() == 0, "grant ended");
    return ok;
  });

  // the expiry ends only a live grant, so a verdict in the cycle of the change must make none
  suite.run("pass in the cycle of a lifecycle change makes no grant", [](Bench& b) {
    if (!b.boot()) return false;
    auto* t = b.top();
    b.command(kCfgWrite, 0, 0x00, kCompressed);
    b.command(kChallenge, 2);
    bool ok = b.wait_auth(kAuthChallenge, 200);
    b.steps(20);
    b.command(kResponse, 0, 0, 0x1234);
    ok &= b.wait_auth(kAuthResponse, 100);
    b.steps(5);
    size_t kills = 0;
    for (auto& r : b.auth_log_) kills += r.op == kAuthKill;
    t->lifecycle = kPersonalized;
    b.auth_response(kGrant, 2);
    for (int i = 0; i < kFlushBudget + 100; i++) {
      b.step();
      if (t->quiesce_req || t->scan_open) ok &= expect(b, false, "no session after the lost grant");
    }
    Status s = b.status();
    size_t kills_after = 0;
    for (auto& r : b.auth_log_) kills_after += r.op == kAuthKill;
    ok &= expect(b, !s.granted() && s.owner() == 0, "no grant and no owner");
    ok &= expect(b, kills_after == kills + 1, "nonce killed, so the session key is dropped");
    return ok;
  });

  suite.run("key port condition drops at a TAP grant", [](Bench& b) {
    if (!b.boot()) return false;
    auto* t = b.top();
    bool ok = b.challenge_and_grant(1, kLbist);
    ok &= expect(b, t->transition_busy && !t->key_allowed, "key dropped in the cycle of the grant");
    b.steps(5);
    ok &= expect(b, t->quiesce_req && !t->key_allowed, "key held off through the entry");
    ok &= b.wait_mission(kFlushBudget + 200);
    b.steps(2);
    ok &= expect(b, t->key_allowed, "key back after the refused seed table");
    return ok;
  });

  suite.run("key port condition returns after a quiesce timeout", [](Bench& b) { return key_returns(b, kKeyQuiesceTimeout); });
  suite.run("key port condition returns after an abort before the acknowledge",
            [](Bench& b) { return key_returns(b, kKeyAbortBeforeAck); });
  suite.run("key port condition returns after a refused commit", [](Bench& b) { return key_returns(b, kKeyRefusedCommit); });

  suite.run("enrollment under a level 1 grant, a challenge waits for its end", [](Bench& b) {
    if (!b.boot()) return false;
    auto* t = b.top();
    bool ok = b.grant(1, kEnroll);
    for (int i = 0; i < kFlushBudget + 100 && !b.enroll_active_; i++) b.step();
    ok &= expect(b, t->scan_run && t->scan_mode == kEnroll && !t->scan_open && t->scan_hold && t->scan_enable,
                 "enrollment runs with the pins closed and the clocks held");
    ok &= expect(b, b.status(20).mode() == kEnroll && !t->key_allowed, "mode 6 in STATUS, key not allowed");
    b.command(kCfgRead, 0, 0x01);
    b.steps(kEnrollCycles / 3);
    b.command(kChallenge, 1);
    b.steps(kEnrollCycles / 3);
    ok &= expect(b, b.enroll_active_ && t->scan_run, "enrollment still runs after the challenge");
    AuthRequest seen{};
    ok &= b.wait_auth(kAuthChallenge, kFlushBudget + kEnrollCycles + 200, &seen);
    ok &= expect(b, seen.scan_mode == kMission, "nonce requested from mission");
    ok &= expect(b, b.enroll_ends_ == 1 && b.enroll_stops_ == 0 && b.enroll_cuts_ == 0, "enrollment ran to its end");
    ok &= expect(b, b.enroll_overlaps_ == 0, "no flush while the enrollment ran");
    ok &= expect(b, !t->scan_run && b.status().owner() == 0, "owner released");
    return ok;
  });

  suite.run("TAP abort stops an enrollment at once", [](Bench& b) {
    if (!b.boot()) return false;
    auto* t = b.top();
    bool ok = b.grant(1, kEnroll);
    for (int i = 0; i < kFlushBudget + 100 && !b.enroll_active_; i++) b.step();
    b.steps(20);
    b.command(kAbort);
    b.steps(8);
    ok &= expect(b, b.enroll_stops_ == 1 && b.enroll_ends_ == 0 && !b.enroll_active_, "enrollment stopped");
    ok &= b.wait_mission(kAbortBound);
    b.steps(2);
    ok &= expect(b, t->key_allowed && b.status().owner() == 0, "mission, key allowed, owner released");
    return ok;
  });

  suite.run("cpu enrollment while the TAP is locked", [](Bench& b) {
    if (!b.boot()) return false;
    auto* t = b.top();
    t->auth_lock_power = 1;
    b.cpu_bank_write(0x00, kEnroll);
    b.cpu_request(0);
    CpuEvent e;
    bool ok = b.wait_cpu(CpuEvent::kAccepted, 2, &e);
    ok &= b.wait_cpu(CpuEvent::kTransition, kFlushBudget + 100, &e);
    ok &= expect(b, e.value == 0, "enrollment opened (saw " + std::to_string(e.value) + ")");
    ok &= expect(b, b.status(20).mode() == kEnroll && b.status().owner() == 2, "mode 6 shown under the lock");
    ok &= b.wait_cpu(CpuEvent::kTransition, kEnrollCycles + kFlushBudget + 100, &e);
    ok &= expect(b, e.value == 1, "finished enrollment back in mission");
    b.cpu_request(1);
    ok &= b.wait_cpu(CpuEvent::kReleased, 10);
    ok &= expect(b, b.enroll_ends_ == 1 && b.status().mode() == kLocked_, "locked again after the run");
    ok &= expect(b, t->key_allowed, "key allowed in the locked mode");
    return ok;
  });

  suite.run("PUF status bits, alarm and configuration word 0xC4", [](Bench& b) {
    if (!b.boot()) return false;
    auto* t = b.top();
    bool ok = expect(b, b.status().puf_fields() == 0 && !b.status().alarm(), "no PUF bits, no alarm");
    t->puf_key_loaded = 1;
    ok &= expect(b, b.status().puf_fields() == 2, "bit 59 key loaded");
    t->puf_key_loaded = 0;
    t->puf_enrolling = 1;
    ok &= expect(b, b.status().puf_fields() == 4, "bit 60 enrolling");
    t->puf_enrolling = 0;
    ok &= expect(b, !t->alarm, "no alarm before the fault");
    t->puf_fault = 1;
    ok &= expect(b, b.status().puf_fields() == 1 && t->alarm && b.status().alarm(), "bit 58 fault raises the alarm");
    t->puf_fault = 0;
    ok &= expect(b, b.status().alarm(), "alarm stays");
    t->puf_status = 0x0013'2A5Bu;
    b.command(kCfgRead, 0, 0xC4);
    b.status();
    ok &= expect(b, b.read_valid_ && b.read_addr_ == 0xC4 && b.read_data_ == 0x0013'2A5Bu, "word 0xC4 over CONFIG");
    return ok;
  });

  suite.run("wrapper status bits 61 and 62 raise the alarm, word 0xC5 over CONFIG", [](Bench& b) {
    bool ok = true;
    for (const uint32_t flag : {BFS_WRAPPER_LOAD_FAILED, BFS_WRAPPER_CHECK_FAILED}) {
      auto* t = b.top();
      const std::string name = flag == BFS_WRAPPER_LOAD_FAILED ? "load failed: " : "check failed: ";
      t->wrapper_status = 0;
      if (!b.boot()) return false;
      ok &= expect(b, !t->alarm && b.status().wrapper_fields() == 0, name + "no bits and no alarm after boot");

      // core masks and the override alone are no failure
      t->wrapper_status = 0x0004'FFFFu;
      Status s = b.status();
      ok &= expect(b, s.wrapper_fields() == 0 && !s.alarm() && !t->alarm, name + "masks and override set nothing");

      t->wrapper_status = 0x0004'0101u | flag;
      b.step();
      ok &= expect(b, t->alarm, name + "alarm in the cycle after the flag");
      s = b.status();
      const int expected = flag == BFS_WRAPPER_LOAD_FAILED ? 1 : 2;
      ok &= expect(b, s.wrapper_fields() == expected && s.alarm(), name + "STATUS bit and alarm");
      ok &= expect(b, s.mode() == kMission && !s.core_held() && s.owner() == 0, name + "no other state changed");

      // the bit follows its flag, the alarm stays
      t->wrapper_status = 0x0004'0000u;
      s = b.status();
      ok &= expect(b, s.wrapper_fields() == 0 && s.alarm() && t->alarm, name + "bit clear, alarm kept");
    }

    // the bank shows the word the mode controller sees, the port controller's own is zero here
    b.command(kCfgRead, 0, 0xC5);
    b.status();
    ok &= expect(b, b.read_valid_ && b.read_addr_ == 0xC5 && b.read_data_ == 0x0004'0000u,
                 "word 0xC5 read over CONFIG");
    b.top()->wrapper_status = 0;
    return ok;
  });

  suite.run("wrapper codes refused at commit for the TAP, bit 63 until a session opens", [](Bench& b) {
    if (!b.boot()) return false;
    auto* t = b.top();
    b.replace_with_ = kWrapperRefused;
    const size_t results = b.results_.size();
    bool ok = b.grant(1, kLbist);
    ok &= b.wait_mission(kFlushBudget + 200);
    b.steps(20);
    b.command(kCfgRead, 0, 0x01);
    Status s = b.status(40);
    ok &= expect(b, b.results_.size() == results + 1 && b.results_[results].sequencer == kTableRefused &&
                        b.results_[results].seen == kWrapperRefused,
                 "the refused commit seen as refused codes");
    ok &= expect(b, s.refusal() == kNotAllowed, "refused as not allowed (" + std::to_string(s.refusal()) + ")");
    ok &= expect(b, s.wrapper_fields() == 4, "STATUS bit 63 alone");
    ok &= expect(b, s.granted() && s.owner() == 1 && s.mode() == kMission && !t->scan_open && !s.core_held(),
                 "grant kept, pins closed, core free");
    ok &= expect(b, !s.alarm() && !t->alarm, "no alarm");

    // a transition that ends in mission leaves the bit
    b.command(kAbort);
    b.steps(20);
    ok &= expect(b, b.status().owner() == 0, "TAP session given up");
    b.cpu_request(0);
    CpuEvent e;
    ok &= b.wait_cpu(CpuEvent::kAccepted, 2, &e);
    ok &= b.wait_cpu(CpuEvent::kTransition, kFlushBudget + 100, &e);
    ok &= expect(b, e.value == kToMission, "cpu run to mission (saw " + std::to_string(e.value) + ")");
    b.cpu_request(1);
    ok &= b.wait_cpu(CpuEvent::kReleased, 10);
    ok &= expect(b, b.status().wrapper_config_error(), "bit 63 kept through a transition to mission");

    // a session that opens clears it
    ok &= b.grant(2, kCompressed);
    ok &= b.wait_open(kFlushBudget + 100);
    b.command(kCfgRead, 0, 0x01);
    s = b.status();
    ok &= expect(b, s.mode() == kCompressed && s.owner() == 1, "session open");
    ok &= expect(b, !s.wrapper_config_error(), "bit 63 cleared by the opened session");
    return ok;
  });

  suite.run("wrapper codes refused at commit for a cpu run", [](Bench& b) {
    if (!b.boot()) return false;
    auto* t = b.top();
    b.cpu_bank_write(0x00, kLbist);
    b.replace_with_ = kWrapperRefused;
    const size_t results = b.results_.size();
    b.cpu_request(0);
    CpuEvent e;
    bool ok = b.wait_cpu(CpuEvent::kAccepted, 2, &e);
    ok &= b.wait_cpu(CpuEvent::kTransition, kFlushBudget + 100, &e);
    ok &= expect(b, e.value == kWrapperRefused, "run answered with result 6 (saw " + std::to_string(e.value) + ")");
    ok &= expect(b, b.results_.size() == results + 1 && b.results_[results].sequencer == kTableRefused,
                 "one refused commit");
    Status s = b.status();
    ok &= expect(b, s.wrapper_fields() == 4 && s.refusal() == kNone, "STATUS bit 63, no TAP refusal");
    ok &= expect(b, s.owner() == 2 && s.mode() == kMission && !s.core_held() && !t->quiesce_req,
                 "mission, the cpu keeps the resource until it exits");
    b.cpu_request(1);
    ok &= b.wait_cpu(CpuEvent::kReleased, 10);
    ok &= expect(b, b.status().owner() == 0 && b.status().wrapper_config_error(), "released, bit 63 kept");

    // an enrollment that opens clears it
    b.cpu_bank_write(0x00, kEnroll);
    b.cpu_request(0);
    ok &= b.wait_cpu(CpuEvent::kAccepted, 2, &e);
    ok &= b.wait_cpu(CpuEvent::kTransition, kFlushBudget + 100, &e);
    ok &= expect(b, e.value == kOpened, "enrollment opened");
    ok &= expect(b, !b.status(20).wrapper_config_error(), "bit 63 cleared by the opened session");
    ok &= b.wait_cpu(CpuEvent::kTransition, kEnrollCycles + kFlushBudget + 100, &e);
    b.cpu_request(1);
    ok &= b.wait_cpu(CpuEvent::kReleased, 10);
    return ok;
  });

  // a failed flush leaves the sequencer where a failed load leaves it, so the mode controller's
  // answer to result 7 is compared with its answer to result 3
  suite.run("failed wrapper load of a TAP entry holds the core as a failed flush does", [](Bench& b) {
    bool ok = true;
    Status held[2];
    for (int wrapper = 0; wrapper < 2; wrapper++) {
      auto* t = b.top();
      const std::string name = wrapper ? "result 7: " : "result 3: ";
      t->check_vector[4] = 0;
      t->wrapper_status = 0;
      if (!b.boot()) return false;
      t->check_vector[4] = 0x2;
      const size_t results = b.results_.size();
      if (wrapper) b.replace_with_ = kWrapperFailed;
      ok &= b.grant(2, kCompressed);
      for (int i = 0; i < kFlushBudget + 200 && !t->core_held; i++) b.step();
      if (wrapper) t->wrapper_status = BFS_WRAPPER_LOAD_FAILED | 0x04u | BFS_WRAPPER_FLUSH_OVERRIDE;
      b.command(kCfgRead, 0, 0x01);
      held[wrapper] = b.status();
      ok &= expect(b, b.results_.size() == results + 1 && b.results_[results].sequencer == kCheckFailed,
                   name + "one failed flush");
      ok &= expect(b, held[wrapper].core_held() && held[wrapper].mode() == kMission && t->quiesce_req && !t->scan_open,
                   name + "core held in mission, pins closed");
      ok &= expect(b, held[wrapper].refusal() == kNone && held[wrapper].alarm(), name + "alarm, nothing refused");
      ok &= expect(b, held[wrapper].wrapper_fields() == (wrapper ? 1 : 0), name + "STATUS bit 61");

      // the TAP ends its grant, the owner returns to none and the repaired core is released
      t->check_vector[4] = 0;
      t->wrapper_status = 0;
      b.command(kAbort);
      ok &= b.wait_mission(kAbortBound + 20);
      Status s = b.status();
      ok &= expect(b, s.owner() == 0 && !s.granted() && !s.core_held() && !t->core_held, name + "abort releases");
    }
    const uint64_t compared = ~(uint64_t(7) << BFS_STATUS_WRAPPER_LOAD_FAILED);
    ok &= expect(b, (held[0].word & compared) == (held[1].word & compared),
                 "same status for result 3 and result 7 but for the wrapper bits");
    return ok;
  });

  suite.run("failed WIR check of a cpu run holds the core and ends the run", [](Bench& b) {
    if (!b.boot()) return false;
    auto* t = b.top();
    t->check_vector[5] = 0x10;
    b.replace_with_ = kWrapperFailed;
    b.cpu_request(0);
    CpuEvent e;
    bool ok = b.wait_cpu(CpuEvent::kAccepted, 2, &e);
    ok &= b.wait_cpu(CpuEvent::kTransition, kFlushBudget + 100, &e);
    ok &= expect(b, e.value == kWrapperFailed, "run answered with result 7 (saw " + std::to_string(e.value) + ")");
    t->wrapper_status = BFS_WRAPPER_CHECK_FAILED | 0x0800u | BFS_WRAPPER_FLUSH_OVERRIDE;
    Status s = b.status();
    ok &= expect(b, s.core_held() && s.mode() == kMission && t->quiesce_req, "core held in mission");
    ok &= expect(b, s.wrapper_fields() == 2 && s.alarm() && t->alarm, "STATUS bit 62 and alarm");
    ok &= expect(b, s.refusal() == kNone && !s.granted(), "nothing refused, no grant");

    // the scheduler's exit gives the resource back without a flush
    const int rises = b.scan_enable_rises_;
    b.cpu_request(1);
    ok &= b.wait_cpu(CpuEvent::kReleased, 10);
    b.steps(2 * kFlushBudget);
    s = b.status();
    ok &= expect(b, s.owner() == 0 && s.core_held() && !s.transition_busy(), "owner none, core still held");
    ok &= expect(b, b.scan_enable_rises_ == rises, "no flush for the exit");
    t->check_vector[5] = 0;
    t->wrapper_status = 0;
    return ok;
  });

  // the tests below take their wrapper results from the port controller and the WIR chain

  suite.run("stuck WIR bit found by the boot check holds the core", [](Bench& b) {
    auto* t = b.top();
    t->wir_stuck_update = BFS_WIR_WP_EXTEST << BFS_CFG_WRAPPER_CODE_SHIFT(2);
    if (!b.boot()) return false;
    const size_t results = b.results_.size();
    b.steps(kHeldWatch);
    b.command(kCfgRead, 0, 0xC5);
    Status s = b.status();
    bool ok = expect(b, s.core_held() && t->quiesce_req && t->core_wrap_flush && !t->scan_enable,
                     "core held under the override");
    ok &= expect(b, s.wrapper_fields() == 2 && s.alarm() && t->alarm, "STATUS bit 62 and alarm");
    ok &= expect(b, s.mode() == kMission && s.owner() == 0, "mission, no owner");
    ok &= expect(b, b.results_.size() == results, "boot answers nothing");
    const uint32_t expected = BFS_WRAPPER_CHECK_FAILED | BFS_WRAPPER_FLUSH_OVERRIDE | 1u << (8 + 2);
    ok &= expect(b, b.read_valid_ && b.read_data_ == expected,
                 "word 0xC5 names core 2 (read " + std::to_string(b.read_data_) + ")");
    return ok;
  });

  suite.run("WS_BYPASS in the TAP bank refused before the load, then loaded codes", [](Bench& b) {
    if (!b.boot()) return false;
    auto* t = b.top();
    b.command(kCfgRead, 0, 0x05);
    b.status();
    const uint32_t reset = wrapper_word(BFS_WIR_WP_INTEST, BFS_WIR_WP_INTEST, BFS_WIR_WP_INTEST, BFS_WIR_WP_INTEST);
    bool ok = expect(b, b.read_valid_ && b.read_data_ == reset,
                     "WRAPPER word resets to WP_INTEST in every core (read " + std::to_string(b.read_data_) + ")");

    b.command(kCfgWrite, 0, 0x05, wrapper_word(BFS_WIR_WP_INTEST, BFS_WIR_WS_BYPASS, BFS_WIR_WP_INTEST, BFS_WIR_WP_INTEST));
    const size_t results = b.results_.size();
    ok &= b.grant(2, kCompressed);

    // the override rises with the first dead cycle and must stay high up to the answer
    bool override_seen = false;
    bool override_low = false;
    bool loaded = false;
    for (int i = 0; i < kFlushBudget + 200 && b.results_.size() == results; i++) {
      override_low |= override_seen && !t->core_wrap_flush;
      override_seen |= t->core_wrap_flush;
      loaded |= t->wir_codes != 0;
      b.step();
    }
    ok &= expect(b, b.results_.size() == results + 1 && b.results_[results].sequencer == kWrapperRefused,
                 "the sequencer answers result 6");
    ok &= expect(b, override_seen && !override_low && !loaded && !t->scan_open,
                 "override high, nothing loaded, pins closed");
    Status s = b.status();
    ok &= expect(b, s.wrapper_fields() == 4 && s.refusal() == kNotAllowed, "STATUS bit 63, refused as not allowed");
    ok &= expect(b, s.granted() && s.mode() == kMission && !s.core_held() && !t->quiesce_req && !t->core_wrap_flush,
                 "grant kept, mission, override released");

    // a valid word is loaded, read back and committed, and the override falls as the pins open
    const uint32_t codes = wrapper_word(BFS_WIR_WP_INTEST, BFS_WIR_WS_SAFE, BFS_WIR_WP_EXTEST, BFS_WIR_WP_INTEST);
    b.command(kCfgWrite, 0, 0x05, codes);
    b.command(kApply);
    ok &= b.wait_open(kFlushBudget + kWrapperLoadCycles + 100);

    // the override falls two cycles after the commit check passes, one after the sequencer's open
    b.step();
    ok &= expect(b, !t->core_wrap_flush && t->wir_codes == codes,
                 "override low, the bank's codes in force (saw " + std::to_string(t->wir_codes) + ")");
    b.command(kCfgRead, 0, 0x01);
    s = b.status();
    ok &= expect(b, s.mode() == kCompressed && s.wrapper_fields() == 0 && !s.alarm(),
                 "session open, bit 63 cleared, no alarm");

    // the exit resets the WIRs and checks them before mission
    b.command(kAbort);
    ok &= b.wait_mission(kAbortBound + 20);
    ok &= expect(b, t->wir_codes == 0 && !t->core_wrap_flush, "WS_BYPASS in every core after the exit");
    return ok;
  });

  // With all codes WP_INTEST the shift pattern repeats every 3 bits, so a chain that is short by
  // one wrapper mismatches only in the complement bits, which belong to core 0.
  suite.run("wrapper missing from the WIR chain fails the load of a TAP entry", [](Bench& b) {
    if (!b.boot()) return false;
    auto* t = b.top();
    t->wir_skipped = 0x2;
    const size_t results = b.results_.size();
    bool ok = b.grant(2, kCompressed);
    for (int i = 0; i < kFlushBudget + kWrapperLoadCycles + 100 && b.results_.size() == results; i++) b.step();
    ok &= expect(b, b.results_.size() == results + 1 && b.results_[results].sequencer == kWrapperFailed,
                 "the sequencer answers result 7");
    b.command(kCfgRead, 0, 0xC5);
    Status s = b.status();
    ok &= expect(b, s.core_held() && t->quiesce_req && t->core_wrap_flush && !t->scan_open,
                 "core held under the override, pins closed");
    ok &= expect(b, s.wrapper_fields() == 1 && s.alarm() && t->alarm && s.refusal() == kNone,
                 "STATUS bit 61 and alarm, nothing refused");
    const uint32_t expected = BFS_WRAPPER_LOAD_FAILED | BFS_WRAPPER_FLUSH_OVERRIDE | 0x01u;
    ok &= expect(b, b.read_data_ == expected, "word 0xC5 names core 0 (read " + std::to_string(b.read_data_) + ")");

    // the mended chain passes the WIR check of the abort's flush
    t->wir_skipped = 0;
    b.command(kAbort);
    ok &= b.wait_mission(kAbortBound + 20);
    s = b.status();
    ok &= expect(b, s.owner() == 0 && !s.core_held() && !t->core_wrap_flush, "released to mission");
    ok &= expect(b, s.wrapper_fields() == 1, "bit 61 kept until the next load");
    return ok;
  });

  suite.run("failed flush of a TAP abort holds the core once",
            [](Bench& b) { return failed_exit_holds_core(b, kCauseAbort); });
  suite.run("failed flush of a TAP reset exit holds the core",
            [](Bench& b) { return failed_exit_holds_core(b, kCauseTapReset); });
  suite.run("failed flush of a challenge exit holds the core",
            [](Bench& b) { return failed_exit_holds_core(b, kCauseChallenge); });
  suite.run("failed WIR check of a TAP abort holds the core once",
            [](Bench& b) { return failed_exit_holds_core(b, kCauseAbort, true); });

  std::printf("%d passed, %d failed\n", suite.passed, suite.failed);
  return suite.failed ? 1 : 0;
}
