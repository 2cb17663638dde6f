#include "apb_model.h"

#include <algorithm>
#include <sstream>

namespace bfs {

namespace {

uint64_t low_mask(unsigned width) { return width >= 64 ? ~uint64_t{0} : (uint64_t{1} << width) - 1; }

struct StatusField {
  const char *name;
  unsigned low;
  unsigned width;
};

const StatusField kStatusFields[] = {
    {"sys_ready", 0, 1},          {"boot_busy", 1, 1},          {"alarm", 2, 1},
    {"keystore_error", 3, 1},     {"lock_power", 4, 1},         {"lock_permanent", 5, 1},
    {"log_full", 6, 1},           {"entropy_alarm", 7, 1},      {"nonce_pending", 8, 1},
    {"granted", 9, 1},            {"transition_busy", 10, 1},   {"transition_failed", 11, 1},
    {"core_held", 12, 1},         {"tap_bank_locked", 13, 1},   {"cpu_bank_locked", 14, 1},
    {"quiesce_timeout", 15, 1},   {"mode", 16, 3},              {"owner", 19, 2},
    {"level", 21, 3},             {"lifecycle", 24, 2},         {"power_fails", 26, 4},
    {"lifetime_fails", 30, 5},    {"refusal", 35, 3},           {"dropped", 38, 1},
    {"overrun", 39, 1},           {"cfg_write_refused", 40, 1}, {"check_failed_chains", 41, 1},
    {"lc_advanced", 42, 1},       {"lbist_running", 43, 1},     {"lbist_done", 44, 1},
    {"lbist_pass", 45, 1},        {"lbist_first_fail", 46, 4},  {"lbist_config_error", 50, 1},
    {"mbist_running", 51, 1},     {"mbist_done", 52, 1},        {"mbist_pass", 53, 1},
    {"mbist_config_error", 54, 1}, {"repair_dirty", 55, 1},     {"repair_programming", 56, 1},
    {"repair_fault", 57, 1},      {"puf_fault", 58, 1},         {"puf_key_loaded", 59, 1},
    {"puf_enrolling", 60, 1},     {"wrapper_load_failed", 61, 1}, {"wrapper_check_failed", 62, 1},
    {"wrapper_config_error", 63, 1}};

}  // namespace

uint64_t misr_step(uint64_t misr, uint64_t fold) {
  const uint64_t feedback = (misr >> 63) ? ScanModel::kRingPoly : 0;
  return (misr << 1) ^ feedback ^ fold;
}

uint64_t misr_fold(const Bits &chain_out, const Bits &mask) {
  uint64_t fold = 0;
  for (size_t j = 0; j < chain_out.size(); j++)
    if (chain_out[j] && !(j < mask.size() && mask[j])) fold ^= uint64_t{1} << (j % 64);
  return fold;
}

// register map

ApbModel::ApbModel(BfsModel &model) : block(model), cpu_bank(model.config()) { system_reset(); }

bool ApbModel::mapped(unsigned a) const {
  if (a & 3) return false;
  if (a <= kApbWrapperStatus) return true;
  if (!bank_word(a)) return false;
  const unsigned w = (a - kApbBank) / 4;
  const TopConfig &c = block.config();
  if (w <= kCfgWeightBase + 1) return true;
  if (w == kCfgSlots || w == kCfgBudget) return true;
  if (w >= kCfgElementBase && w < kCfgElementBase + kMbistElements) return true;
  if (w >= kCfgMbistResult && w <= kCfgLbistCores) return true;
  if (w >= kCfgFailLogBase && w < kCfgFailLogBase + 2 * kMbistLogEntries) return true;
  if (w >= kCfgSeedBase && w < kCfgSeedBase + 2 * c.lbist_seeds) return true;
  if (w >= kCfgCountBase && w < kCfgCountBase + c.lbist_seeds) return true;
  if (w >= kCfgSignatureBase && w < kCfgSignatureBase + 2 * c.lbist_seeds) return true;
  if (w >= kCfgMaskBase && w < kCfgMaskBase + c.mask_words()) return true;
  return w >= kCfgCheckBase && w < kCfgCheckBase + c.mask_words();
}

bool ApbModel::read_only(unsigned a) const {
  if (a == kApbId || a == kApbStatusLo || a == kApbStatusHi || a == kApbResult || a == kApbFault ||
      a == kApbPufStatus || a == kApbWrapperStatus)
    return true;
  return bank_word(a) && (a - kApbBank) / 4 >= kCfgMbistResult;
}

uint64_t ApbModel::status_word() const {
  Status s = block.expected_status();
  s.overrun = false;
  s.quiesce_timeout = quiesce_timeout;
  s.cpu_bank_locked = cpu_bank_locked;
  return s.encode();
}

uint32_t ApbModel::result_word() const {
  return uint32_t(block.lbist_done) | uint32_t(block.lbist_pass) << 1 | uint32_t(block.lbist_running) << 2 |
         uint32_t(block.lbist_config_error) << 3 | (block.lbist_first_fail & 0xF) << 4 |
         run_refusal_code << kResultRefusalShift | (block.lbist_budget_error ? kResultBudgetError : 0) |
         (block.lbist_fail_cores & 0xFF) << kResultFailCoresShift;
}

uint64_t ApbModel::status_compare_mask(bool refusal) {
  uint64_t mask = ~uint64_t{0};
  // transient: boot_busy, transition_busy and the bank locks
  for (unsigned bit : {1u, 10u, 13u, 14u}) mask &= ~(uint64_t{1} << bit);
  if (!refusal) mask &= ~(uint64_t{7} << 35);
  return mask;
}

uint32_t ApbModel::fault_word() const {
  return uint32_t(load_error) << kFaultKeystore | uint32_t(otp_error) << kFaultOtp |
         uint32_t(block.entropy_alarm) << kFaultEntropy | uint32_t(block.check_failed_chains) << kFaultFlushCheck |
         uint32_t(quiesce_timeout) << kFaultQuiesce | uint32_t(block.mbist.repair_fault) << kFaultRepair |
         uint32_t(block.puf.fault) << kFaultPuf |
         uint32_t(block.wrapper_load_failed || block.wrapper_check_failed) << kFaultWrapper;
}

ApbModel::Expect ApbModel::read(unsigned a, unsigned prot) const {
  Expect e;
  if ((prot & 2) || !mapped(a)) {
    e.error = true;
    return e;
  }
  const uint64_t status_mask = status_compare_mask(false);
  switch (a) {
    case kApbId:
      e.data = kApbIdValue;
      break;
    case kApbStatusLo:
      e.data = uint32_t(status_word());
      e.mask = uint32_t(status_mask);
      break;
    case kApbStatusHi:
      e.data = uint32_t(status_word() >> 32);
      e.mask = uint32_t(status_mask >> 32);
      break;
    case kApbIrqStatus:
      e.data = irq_status;
      break;
    case kApbIrqEnable:
      e.data = irq_enable;
      break;
    case kApbResult:
      e.data = result_word();
      break;
    case kApbFault:
      e.data = fault_word();
      break;
    case kApbPufStatus:
      // the key valid bit follows the port
      e.data = block.puf_status_word(false);
      e.mask = ~(uint32_t{1} << 20);
      break;
    case kApbWrapperStatus:
      e.data = block.wrapper_status_word();
      e.mask = ~kWrapperStatusOverride;
      break;
    case kApbCommand:
    case kApbLcAdvance:
      e.data = 0;
      break;
    default: {
      const unsigned w = (a - kApbBank) / 4;
      e.data = w >= kCfgCheckBase      ? block.check_word(w - kCfgCheckBase)
               : w == kCfgPufStatus     ? block.puf_status_word(false)
               : w == kCfgWrapperStatus ? block.wrapper_status_word()
               : w == kCfgLbistCores    ? block.lbist_cores_word()
               : w >= kCfgMbistResult   ? block.mbist_word(w)
                                        : cpu_bank.read(w);
      if (w == kCfgPufStatus) e.mask = ~(uint32_t{1} << 20);
      if (w == kCfgWrapperStatus) e.mask = ~kWrapperStatusOverride;
    }
  }
  return e;
}

ApbModel::Expect ApbModel::write(unsigned a, uint32_t data, unsigned strobe, unsigned prot) {
  Expect e;
  e.mask = 0;
  if ((prot & 2) || !mapped(a) || read_only(a) || (bank_word(a) && cpu_bank_locked)) {
    e.error = true;
    return e;
  }
  uint32_t bytes = 0;
  for (unsigned i = 0; i < 4; i++)
    if (strobe & (1u << i)) bytes |= 0xFFu << (8 * i);
  if (bytes == 0) return e;
  switch (a) {
    case kApbIrqStatus:
      irq_status &= ~(data & bytes & kIrqAll);
      break;
    case kApbIrqEnable:
      irq_enable = ((irq_enable & ~bytes) | (data & bytes)) & kIrqAll;
      break;
    case kApbLcAdvance:
      if (!(strobe & 1)) break;
      if (lc_advance_refused(data & 3)) {
        e.error = true;
        break;
      }
      lc_advance(data & 3);
      break;
    case kApbCommand:
      break;
    default: {
      const unsigned w = (a - kApbBank) / 4;
      cpu_bank.write(w, (cpu_bank.read(w) & ~bytes) | (data & bytes));
    }
  }
  return e;
}

// resets

void ApbModel::system_reset() {
  cpu_bank.reset();
  irq_status = 0;
  irq_enable = 0;
  cpu_bank_locked = false;
  cpu_running = false;
  quiesce_timeout = false;
  run_refusal_code = kRefuseNone;
  record_error = false;
  otp_error = false;
  load_error = false;
  advance_busy = false;
  advance_code = 0;
}

void ApbModel::boot(const OtpImage &image, bool error) {
  const unsigned bases[3] = {kOtpTestKey, kOtpScanKey, kOtpDevice};
  const unsigned t = block.config().rs_t;
  record_error = false;
  for (unsigned base : bases)
    if (!rs_decode(get_record(image, base, t), t).correctable) record_error = true;
  otp_error = error;
  load_error = record_error || error;
  if (block.alarm) raise(kIrqAlarm);
}

// scheduler

ApbModel::Refuse ApbModel::run_refusal(bool transition_running) const {
  if (block.owner == kOwnerCpu) return Refuse::kInProgress;
  if (!block.sys_ready) return Refuse::kNotReady;
  if (block.owner != kOwnerNone) return Refuse::kOwned;
  if (block.nonce_pending) return Refuse::kChallenge;
  if (transition_running) return Refuse::kBusy;
  return Refuse::kNone;
}

// a pending challenge, a running transition and a run or abort of the cpu in progress
// all read as busy
unsigned ApbModel::refusal_code(Refuse refuse) {
  switch (refuse) {
    case Refuse::kNone:
      return kRefuseNone;
    case Refuse::kNotReady:
      return kRefuseLocked;
    case Refuse::kOwned:
      return kRefuseOwned;
    default:
      return kRefuseBusy;
  }
}

bool ApbModel::run(bool transition_running) {
  const Refuse refuse = run_refusal(transition_running);
  run_refusal_code = refusal_code(refuse);
  if (refuse != Refuse::kNone) {
    raise(kIrqError);
    return false;
  }
  block.owner = kOwnerCpu;
  cpu_bank_locked = true;
  cpu_running = true;
  return true;
}

bool ApbModel::run_at(uint64_t access, bool transition_running) {
  if (refused_run_pending && access <= refused_run_due) {
    run_refusal_code = kRefuseBusy;
    raise(kIrqError);
    return false;
  }
  const Refuse refuse = run_refusal(transition_running);
  refused_run_pending = refuse != Refuse::kNone && refuse != Refuse::kInProgress;
  refused_run_due = access + kRefusedRunErrorCycles;
  return run(transition_running);
}

namespace {

unsigned idle_mode(const BfsModel &block) {
  return (block.lock_power || block.lock_permanent || block.keystore_error) ? kModeLocked : kModeMission;
}

}  // namespace

// quiesce_timeout describes the last transition, so a transition that got its acknowledge or was
// aborted in the wait clears it, also when its commit is then refused
bool ApbModel::commit() {
  cpu_bank_locked = false;
  quiesce_timeout = false;
  auto refuse = [&] {
    run_refusal_code = kRefuseNone;
    raise(kIrqError);
    block.owner = kOwnerNone;
    block.mode = idle_mode(block);
    cpu_running = false;
    return false;
  };
  if (cpu_bank.mode() == kModeMbist) {
    if (!BfsModel::mbist_settings(cpu_bank).valid(block.config().mbist)) {
      block.mbist.refused();
      return refuse();
    }
    block.wrapper_config_error = false;
    block.mode = kModeMbist;
    return true;
  }
  // enrollment commits on owner alone, its checks come in the session
  if (cpu_bank.mode() == kModeEnroll) {
    block.wrapper_config_error = false;
    block.mode = kModeEnroll;
    return true;
  }
  const bool mode_ok = cpu_bank.mode() == kModeLbist;
  if (mode_ok && !BfsModel::wrapper_codes_allowed(kModeLbist, cpu_bank.wir_codes())) {
    block.wrapper_config_error = true;
    return refuse();
  }
  if (!mode_ok || !seed_table_valid(cpu_bank) || !cpu_bank.budget_ok()) {
    if (mode_ok) block.lbist_config_error = true;
    if (mode_ok && !cpu_bank.budget_ok()) block.lbist_budget_error = true;
    return refuse();
  }
  active = LbistPlan::from_bank(cpu_bank, block.config().num_chains);
  block.wrapper_config_error = false;
  block.lbist_config_error = false;
  block.lbist_budget_error = false;
  block.lbist_fail_cores = 0;
  block.lbist_running = true;
  block.lbist_done = false;
  block.lbist_pass = false;
  block.lbist_first_fail = 0;
  block.mode = kModeLbist;
  return true;
}

void ApbModel::finished(const std::vector<uint64_t> &signatures) {
  bool pass = true;
  unsigned first_fail = 0;
  unsigned fail_cores = 0;
  for (unsigned i = 0; i < active.seeds_in_use; i++) {
    const bool match = i < signatures.size() && signatures[i] == active.signatures[i];
    if (!match) fail_cores |= active.cores(i, block.config().num_cores);
    if (!match && pass) {
      pass = false;
      first_fail = i;
    }
  }
  block.lbist_finished(pass, first_fail, fail_cores);
}

void ApbModel::reached_mission() {
  block.owner = kOwnerNone;
  block.mode = idle_mode(block);
  block.flush_passed();
  cpu_running = false;
  raise(kIrqDone);
}

bool ApbModel::abort() {
  if (block.owner != kOwnerNone) quiesce_timeout = false;
  if (block.owner == kOwnerCpu) {
    block.lbist_running = false;
    cpu_bank_locked = false;
    cpu_running = false;
    block.owner = kOwnerNone;
    block.mode = idle_mode(block);
    return true;
  }
  if (block.owner == kOwnerTap) {
    block.abort();
    return true;
  }
  return false;
}

void ApbModel::quiesce_timed_out() {
  quiesce_timeout = true;
  cpu_bank_locked = false;
  cpu_running = false;
  block.owner = kOwnerNone;
  run_refusal_code = kRefuseNone;
  raise(kIrqError);
}

void ApbModel::flush_failed(const std::vector<uint8_t> &vector) {
  quiesce_timeout = false;
  const bool alarm_before = block.alarm;
  block.flush_failed(vector);
  if (!alarm_before) raise(kIrqAlarm);
  run_refusal_code = kRefuseNone;
  raise(kIrqError);
  block.lbist_running = false;
  cpu_bank_locked = false;
  cpu_running = false;
  block.owner = kOwnerNone;
}

// The refusal or result that led to the check stays, lbist_config_error included, because the
// check only decides whether the core is released.
void ApbModel::wir_check_failed(unsigned cores) {
  quiesce_timeout = false;
  block.wrapper_check_failed = true;
  block.wrapper_check_cores = cores;
  if (!block.alarm) raise(kIrqAlarm);
  block.alarm = true;
  block.core_held = true;
  block.lbist_running = false;
  raise(kIrqError);
  cpu_bank_locked = false;
  cpu_running = false;
  block.owner = kOwnerNone;
}

// lifecycle advance

bool ApbModel::lc_advance_refused(unsigned code) const {
  return !block.sys_ready || code == 0 || code > kLcReturned || code <= block.lifecycle || advance_busy;
}

void ApbModel::lc_advance(unsigned code) {
  advance_busy = true;
  advance_code = code;
}

void ApbModel::lc_failed() {
  advance_busy = false;
  otp_failed();
}

void ApbModel::otp_failed() {
  otp_error = true;
  block.keystore_error = true;
  if (!block.alarm) raise(kIrqAlarm);
  block.alarm = true;
  if (block.owner != kOwnerCpu && !block.granted) block.mode = kModeLocked;
}

void ApbModel::lc_programmed() {
  if (!advance_busy) return;
  advance_busy = false;
  block.otp[kOtpAdvance] |= 1u << (advance_code - 1);
  const unsigned lifecycle = effective_lifecycle(block.loaded().base_lifecycle, block.otp[kOtpAdvance]);
  if (lifecycle == block.lifecycle) return;
  block.lifecycle = lifecycle;
  if (lifecycle == kLcReturned) block.puf.returned();
  block.lifecycle_changed();
}

std::string status_word_diff(uint64_t expected, uint64_t seen, uint64_t mask) {
  std::ostringstream out;
  for (const StatusField &f : kStatusFields) {
    const uint64_t field_mask = low_mask(f.width) << f.low;
    if (!(mask & field_mask)) continue;
    const uint64_t e = (expected & field_mask) >> f.low, s = (seen & field_mask) >> f.low;
    if (e != s) out << f.name << " expected " << e << " seen " << s << "; ";
  }
  return out.str();
}

}  // namespace bfs
