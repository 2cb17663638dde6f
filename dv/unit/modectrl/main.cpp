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
enum Mode { kMission = 0, kLocked_ = 1, kLbist = 2, kCompressed = 3, kFull = 4, kMbist = 5 };

// memory BIST engine stand-in: march elements of a fixed length
constexpr int kElementCycles = 45;
constexpr uint32_t kMbistWord = 0x0000'0111;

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
};

struct CpuEvent {
  enum Kind { kAccepted, kRefused, kTransition, kReleased, kAbortDone } kind;
  int value;
  uint64_t cycle;
};

struct AuthRequest {
  int op;
  int level;
  int scan_mode;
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
    t->auth_req_ready = 1;
    t->mbist_boundary = mbist_boundary_;
    t->mbist_done = mbist_done_;
    t->clk = 0;
    t->eval();

    if (t->snapshot_valid && t->snapshot_ready) {
      status_.word = t->status;
      read_valid_ = t->read_valid;
      read_addr_ = t->read_addr;
      read_data_ = t->read_data;
      snapshot_busy_ = kSnapshotBusy;
    } else if (snapshot_busy_ > 0) {
      snapshot_busy_--;
    }
    if (t->auth_req_valid && t->auth_req_ready)
      auth_log_.push_back({t->auth_req_op, t->auth_req_level, t->scan_mode, cycle_});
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

  std::vector<AuthRequest> auth_log_;
  size_t auth_seen_ = 0;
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

// a TAP session ends while a chain is broken, then a new grant opens with the chain repaired
bool failed_exit_holds_core(Bench& b, ExitCause cause) {
  if (!b.boot()) return false;
  auto* t = b.top();
  bool ok = b.grant(2, kCompressed);
  ok &= b.wait_open(kFlushBudget + 100);
  b.steps(kPatternCycles);

  t->check_vector[2] = 0x40;
  int flushes = b.flushes_;
  int shifts = b.flush_shifts_;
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

  // the repaired chain passes the flush of a new grant
  t->check_vector[2] = 0;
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
    b.steps(100);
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

  suite.run("failed flush of a TAP abort holds the core once",
            [](Bench& b) { return failed_exit_holds_core(b, kCauseAbort); });
  suite.run("failed flush of a TAP reset exit holds the core",
            [](Bench& b) { return failed_exit_holds_core(b, kCauseTapReset); });
  suite.run("failed flush of a challenge exit holds the core",
            [](Bench& b) { return failed_exit_holds_core(b, kCauseChallenge); });

  std::printf("%d passed, %d failed\n", suite.passed, suite.failed);
  return suite.failed ? 1 : 0;
}
