#include "apb_bench.h"

#include <algorithm>
#include <cstdio>

namespace bfs {

namespace {

bool any(const Bits &bits) {
  for (auto b : bits)
    if (b) return true;
  return false;
}

std::string hex32(uint32_t value) {
  char text[16];
  std::snprintf(text, sizeof text, "0x%08x", value);
  return text;
}

std::string hex64(uint64_t value) {
  char text[24];
  std::snprintf(text, sizeof text, "0x%016llx", (unsigned long long)value);
  return text;
}

}  // namespace

// apb master

void ApbMaster::sample(Bench &b) {
  auto &top = *b.top;
  const bool rst = top.rst_n;
  if (!rst) {
    since_release_ = 0;
    if (phase_) current_.saw_reset = true;
  } else {
    if (!previous_rst_) release_sample = b.cycle;
    since_release_++;
    if (since_release_ <= 2 && top.pready && b.cycle >= 2) {
      reset_violations++;
      b.fail("pready high in cycle " + std::to_string(since_release_) + " after rst_n rose");
    }
  }
  previous_rst_ = rst;

  if (phase_ == 1) {
    phase_ = 2;
  } else if (phase_ == 2 && rst && top.pready) {
    current_.done = true;
    current_.error = top.pslverr;
    current_.rdata = top.prdata;
    current_.end = b.cycle;
    finished.push_back(current_);
    phase_ = 0;
  }
}

void ApbMaster::drive(Bench &b) {
  auto &top = *b.top;
  if (phase_ == 0 && !queue.empty()) {
    current_ = queue.front();
    queue.pop_front();
    current_.setup = b.cycle;
    current_.saw_reset = !top.rst_n;
    phase_ = 1;
  }
  if (phase_ == 0) return;
  top.psel = 1;
  top.penable = phase_ == 2;
  top.pwrite = current_.write;
  top.paddr = current_.addr;
  top.pwdata = current_.write ? current_.data : 0;
  top.pstrb = current_.write ? current_.strobe : 0;
  top.pprot = current_.prot;
}

// lbist monitor

const char *LbistMonitor::phase_name(Phase phase) {
  static const char *names[] = {"off",    "quiesce",    "entry flush", "shift",  "capture",
                                "unload", "exit flush", "done",        "aborted"};
  return names[phase];
}

void LbistMonitor::arm(const LbistPlan &plan, const TopConfig &config) {
  plan_ = plan;
  config_ = config;
  scan_ = std::make_unique<ScanModel>(ScanConfig{config.num_chains, config.num_channels});
  phase_ = kQuiesce;
  signatures.clear();
  entry_flush_shifts = 0;
  exit_flush_shifts = 0;
  patterns_seen = 0;
  captures_checked = 0;
  shifts_checked = 0;
  release_cycle = 0;
  errors = 0;
  seed_ = 0;
  pattern_ = 0;
  shifts_ = 0;
  pulses_ = 0;
  // a run starts from mission or from a held core, so only a later fall counts
  previous_quiesce_ = false;
  trace_.clear();
}

void LbistMonitor::error(Bench &b, const std::string &message) {
  if (errors++ < 6)
    b.fail("lbist " + std::string(phase_name(phase_)) + " seed " + std::to_string(seed_) + " pattern " +
           std::to_string(pattern_) + ": " + message);
}

void LbistMonitor::start_seed() {
  misr_ = 0;
  prpg_ = plan_.seeds[seed_];
  pattern_ = 0;
  shifts_ = 0;
  phase_ = plan_.counts[seed_] ? kShift : kUnload;
}

void LbistMonitor::sample(Bench &b) {
  if (phase_ == kOff || phase_ == kDone) return;
  auto &top = *b.top;
  if (!top.rst_n) {
    phase_ = kOff;
    return;
  }
  const bool cse = top.core_scan_enable;
  const unsigned cce = top.core_clock_enable & 0xF;
  const bool quiesce = top.quiesce_req;
  const bool falling = previous_quiesce_ && !quiesce;
  previous_quiesce_ = quiesce;

  if (phase_ == kAborted) return;
  if (falling) {
    if (phase_ == kExitFlush) {
      if (exit_flush_shifts != config_.flush_length())
        error(b, "exit flush of " + std::to_string(exit_flush_shifts) + " shifts");
      release_cycle = b.cycle;
      phase_ = kDone;
    } else {
      error(b, "quiesce_req fell before the exit flush");
      phase_ = kOff;
    }
    return;
  }

  if (cse && cce == 0xF) {
    if (phase_ == kCapture) end_capture(b);
    shift(b);
    last_shift_ = b.cycle;
    return;
  }
  // mission clocking (all enables with scan enable low) ends at the acknowledge
  if (!cse && cce == 0xF) {
    if (phase_ != kQuiesce) error(b, "functional clocking during the run");
    return;
  }
  if (!cse && cce != 0 && phase_ != kCapture) error(b, "capture pulse outside a capture phase");
  if (phase_ == kCapture && !cse) {
    trace_.push_back(cce);
    if (cce) pulses_++;
  }
}

void LbistMonitor::shift(Bench &b) {
  const Bits chain_in = b.chain_in();
  const Bits chain_out = b.chain_out();
  switch (phase_) {
    case kQuiesce:
      phase_ = kEntryFlush;
      [[fallthrough]];
    case kEntryFlush:
      if (any(chain_in)) error(b, "non-zero chain_in in the entry flush");
      if (++entry_flush_shifts == config_.flush_length()) {
        seed_ = 0;
        start_seed();
      }
      return;
    case kShift: {
      if (shifts_ > 0 && b.cycle - last_shift_ != config_.shift_div)
        error(b, "shift spacing " + std::to_string(b.cycle - last_shift_));
      const Bits expected = scan_->phase_shift(prpg_);
      if (expected != chain_in) error(b, "chain_in at shift " + std::to_string(shifts_) + " differs from the prpg");
      misr_ = misr_step(misr_, misr_fold(chain_out, plan_.mask));
      prpg_ = ScanModel::ring_step(prpg_, 0);
      shifts_checked++;
      if (++shifts_ == plan_.length) {
        phase_ = kCapture;
        trace_.clear();
        pulses_ = 0;
      }
      return;
    }
    case kUnload:
      if (shifts_ > 0 && b.cycle - last_shift_ != config_.shift_div)
        error(b, "unload shift spacing " + std::to_string(b.cycle - last_shift_));
      if (any(chain_in)) error(b, "non-zero chain_in in the unload");
      misr_ = misr_step(misr_, misr_fold(chain_out, plan_.mask));
      shifts_checked++;
      if (++shifts_ == plan_.length) {
        signatures.push_back(misr_);
        if (++seed_ < plan_.seeds_in_use) {
          start_seed();
        } else {
          phase_ = kExitFlush;
        }
      }
      return;
    case kExitFlush:
      if (any(chain_in)) error(b, "non-zero chain_in in the exit flush");
      exit_flush_shifts++;
      return;
    default:
      return;
  }
}

// ends the capture phase at the next shift, then moves to the next pattern or the unload
void LbistMonitor::end_capture(Bench &b) {
  std::vector<unsigned> expected(plan_.dead, 0);
  for (unsigned g = 0; g < 4; g++) {
    if (g) expected.insert(expected.end(), plan_.gap, 0);
    expected.push_back(1u << g);
    expected.push_back(1u << g);
  }
  bool ok = trace_.size() >= expected.size() + plan_.dead;
  for (size_t i = 0; ok && i < expected.size(); i++) ok = trace_[i] == expected[i];
  for (size_t i = expected.size(); ok && i < trace_.size(); i++) ok = trace_[i] == 0;
  if (!ok) {
    std::string text;
    for (unsigned v : trace_) text += std::to_string(v) + " ";
    error(b, "capture enables " + text);
  }
  captures_checked++;
  patterns_seen++;
  shifts_ = 0;
  phase_ = ++pattern_ < plan_.counts[seed_] ? kShift : kUnload;
}

// session phases

void SessionWatch::sample(Bench &b) {
  auto &top = *b.top;
  if (!top.rst_n) {
    previous_quiesce_ = true;
    in_flush_ = false;
    capturing = false;
    shifted_ = false;
    return;
  }
  const bool quiesce = top.quiesce_req;
  const bool cse = top.core_scan_enable;
  const unsigned cce = top.core_clock_enable & 0xF;
  const bool shift = cse && cce == 0xF;
  if (quiesce && !previous_quiesce_) {
    flush_shifts = 0;
    in_flush_ = true;
    shifted_ = false;
  }
  previous_quiesce_ = quiesce;
  if (!quiesce) {
    flush_shifts = 0;
    in_flush_ = false;
  }
  if (in_flush_) {
    if (top.scan_strobe || (shift && flush_shifts >= b.config.flush_length())) {
      in_flush_ = false;
    } else if (shift) {
      flush_shifts++;
      return;
    } else {
      return;
    }
  }
  if (shift) shifted_ = true;
  if (capturing && (cse || !quiesce)) {
    capturing = false;
    if (pulses % 2 == 1) {
      launch_cut = true;
      launch_cut_group = int(last_pulse_);
    }
  }
  if (!capturing && quiesce && !cse && shifted_) {
    capturing = true;
    capture_start = b.cycle;
    pulses = 0;
  }
  if (capturing && cce != 0 && cce != 0xF) {
    pulses++;
    for (unsigned g = 0; g < 4; g++)
      if ((cce >> g) & 1) last_pulse_ = g;
  }
}

std::string SessionWatch::entry_label(const Bench &b) const {
  if (!b.top->quiesce_req) return "mission";
  if (!in_flush_) return "";
  if (flush_shifts == 0) return b.top->quiesce_ack ? "dead cycles" : "acknowledge";
  return flush_shifts <= b.config.max_chain_len ? "flush" : "verify";
}

void PhaseLog::record(uint64_t cycle, const std::string &label) {
  history_.push_back({cycle, label});
  if (history_.size() > 16384) history_.pop_front();
}

std::string PhaseLog::at(uint64_t cycle) const {
  for (auto it = history_.rbegin(); it != history_.rend(); ++it)
    if (it->first == cycle) return it->second;
  return "unrecorded";
}

std::string PhaseLog::over(uint64_t first, uint64_t last) const {
  const std::string start = at(first);
  for (uint64_t c = first + 1; c <= last; c++)
    if (at(c) != start) return start + " to " + at(last);
  return start;
}

// environment

ApbEnv::ApbEnv(Bench &bench) : b(bench), model(bench.model) {
  b.pins.irq_quiet = false;
  b.monitors.push_back([this](Bench &) {
    master.sample(b);
    lbist.sample(b);
    if (commit_pending && lbist.committed()) {
      commit_pending = false;
      if (!model.commit()) b.fail("the model refuses the commit of an armed run");
    }
    const bool irq = b.top->irq_o;
    if (irq && !irq_seen) {
      irq_rises.push_back(b.cycle);
    }
    irq_seen = irq;
  });
  b.drivers.push_back([this] { master.drive(b); });
}

ApbEnv::~ApbEnv() {
  b.monitors.clear();
  b.drivers.clear();
}

bool ApbEnv::boot(unsigned lifecycle, const std::function<void(OtpImage &)> &edit) {
  Personality p = b.model.personality();
  p.base_lifecycle = lifecycle;
  b.model = BfsModel(b.config, p);
  model.system_reset();
  lbist.off();
  OtpImage image = build_otp(p, b.config.rs_t);
  if (edit) edit(image);
  b.power_on(image);
  if (!b.wait_boot()) return false;
  model.boot(b.otp.memory, b.otp.error_request >= 0 && b.otp.error_request < long(b.otp.accepted));
  return check_status("after boot");
}

void ApbEnv::assert_rst() {
  b.assert_rst();
  model.system_reset();
  lbist.off();
}

ApbMaster::Transfer ApbEnv::access(bool write, unsigned addr, uint32_t data, unsigned strobe, unsigned prot) {
  ApbMaster::Transfer t;
  t.write = write;
  t.addr = addr;
  t.data = data;
  t.strobe = strobe;
  t.prot = prot;
  const size_t before = master.finished.size();
  master.queue.push_back(t);
  if (!b.run_until([&] { return master.finished.size() > before; }, 400)) {
    b.fail("apb access to " + hex32(addr) + " never completed");
    master.queue.clear();
    return t;
  }
  const ApbMaster::Transfer &done = master.finished.back();
  if (!done.saw_reset && done.end - done.setup != 1)
    b.fail("apb access to " + hex32(addr) + " took " + std::to_string(done.end - done.setup + 1) + " cycles");
  return done;
}

uint32_t ApbEnv::read(unsigned addr, const std::string &where, unsigned prot) {
  const ApbMaster::Transfer t = access(false, addr, 0, 0, prot);
  const ApbModel::Expect e = model.read(addr, prot);
  const std::string what = where + ": read " + hex32(addr) + (prot ? " prot " + std::to_string(prot) : "");
  if (t.error != e.error) b.fail(what + (t.error ? " raised pslverr" : " without pslverr"));
  if ((t.rdata ^ e.data) & e.mask) {
    if (addr == kApbStatusLo || addr == kApbStatusHi) {
      const unsigned shift = addr == kApbStatusHi ? 32 : 0;
      b.fail(what + " status " +
             status_word_diff(uint64_t(e.data) << shift, uint64_t(t.rdata) << shift, uint64_t(e.mask) << shift));
    } else {
      b.fail(what + " " + hex32(t.rdata) + " expected " + hex32(e.data) + " under " + hex32(e.mask));
    }
  }
  return t.rdata;
}

void ApbEnv::write(unsigned addr, uint32_t data, const std::string &where, unsigned strobe, unsigned prot) {
  const ApbModel::Expect e = model.write(addr, data, strobe, prot);
  const ApbMaster::Transfer t = access(true, addr, data, strobe, prot);
  if (t.error != e.error)
    b.fail(where + ": write " + hex32(data) + " to " + hex32(addr) + " strobe " + std::to_string(strobe) +
           (prot ? " prot " + std::to_string(prot) : "") + (t.error ? " raised pslverr" : " without pslverr"));
}

bool ApbEnv::check_status(const std::string &where, bool refusal) {
  ApbMaster::Transfer lo, hi;
  lo.addr = kApbStatusLo;
  hi.addr = kApbStatusHi;
  const size_t before = master.finished.size();
  master.queue.push_back(lo);
  master.queue.push_back(hi);
  if (!b.run_until([&] { return master.finished.size() >= before + 2; }, 400)) {
    b.fail(where + ": status read never completed");
    return false;
  }
  const auto &l = master.finished[before], &h = master.finished[before + 1];
  if (l.error || h.error) {
    b.fail(where + ": status read raised pslverr");
    return false;
  }
  const uint64_t seen = l.rdata | uint64_t(h.rdata) << 32;
  const std::string diff = status_word_diff(model.status_word(), seen, ApbModel::status_compare_mask(refusal));
  if (!diff.empty()) b.fail(where + ": apb status " + diff);
  if (bool(b.top->alarm_o) != model.block.alarm) b.fail(where + ": alarm_o " + std::to_string(b.top->alarm_o));
  return diff.empty();
}

void ApbEnv::check_registers(const std::string &where) {
  for (unsigned addr : {kApbId, kApbStatusLo, kApbStatusHi, kApbCommand, kApbIrqStatus, kApbIrqEnable, kApbResult,
                        kApbLcAdvance, kApbFault})
    read(addr, where);
}

void ApbEnv::check_irq(const std::string &where) {
  read(kApbIrqStatus, where);
  b.run(3);
  if (bool(b.top->irq_o) != model.irq_line())
    b.fail(where + ": irq_o " + std::to_string(b.top->irq_o) + " with status " + std::to_string(model.irq_status) +
           " and enable " + std::to_string(model.irq_enable));
}

void ApbEnv::clear_irq() { write(kApbIrqStatus, kIrqAll, "clear interrupts"); }

void ApbEnv::setup_lbist(const std::vector<uint64_t> &seeds, const std::vector<uint32_t> &counts,
                         const std::vector<uint64_t> &signatures, unsigned length, uint32_t mask_word) {
  bank_write(kCfgMode, kModeLbist, "lbist mode");
  bank_write(kCfgScan, length | model.cpu_bank.fill() << 16, "lbist length");
  bank_write(kCfgLbist, unsigned(seeds.size()), "lbist seeds in use");
  for (unsigned i = 0; i < seeds.size(); i++) {
    bank_write(kCfgSeedBase + 2 * i, uint32_t(seeds[i]), "seed");
    bank_write(kCfgSeedBase + 2 * i + 1, uint32_t(seeds[i] >> 32), "seed");
    bank_write(kCfgCountBase + i, i < counts.size() ? counts[i] : 0, "count");
    const uint64_t signature = i < signatures.size() ? signatures[i] : 0;
    bank_write(kCfgSignatureBase + 2 * i, uint32_t(signature), "signature");
    bank_write(kCfgSignatureBase + 2 * i + 1, uint32_t(signature >> 32), "signature");
  }
  bank_write(kCfgMaskBase, mask_word, "lbist mask");
}

bool ApbEnv::start_run(bool transition_running, const std::vector<ApbMaster::Transfer> &follow) {
  const LbistPlan plan = LbistPlan::from_bank(model.cpu_bank, b.config.num_chains);
  rises_at_run = irq_rises.size();
  const size_t before = master.finished.size();
  master.queue.push_back(ApbMaster::Transfer{true, kApbCommand, kCommandRun});
  for (const auto &t : follow) master.queue.push_back(t);
  if (!b.run_until([&] { return master.finished.size() >= before + 1 + follow.size(); }, 400))
    b.fail("COMMAND run never completed");
  else if (master.finished[before].error)
    b.fail("COMMAND run raised pslverr");
  else
    run_access = master.finished[before].end;
  refusal_before_run = model.run_refusal_code;
  const bool accepted = model.run(transition_running);
  if (accepted && seed_table_valid(model.cpu_bank) && model.cpu_bank.budget_ok() && model.cpu_bank.mode() == kModeLbist) {
    lbist.arm(plan, b.config);
    commit_pending = true;
  }
  return accepted;
}

std::vector<ApbMaster::Transfer> ApbEnv::refusal_reads(unsigned addr) {
  return {ApbMaster::Transfer{false, addr}, ApbMaster::Transfer{false, addr}};
}

void ApbEnv::check_refused_run_bound(const std::string &where, bool reads_follow) {
  const uint64_t due = run_access + kRefusedRunErrorCycles;
  if (b.cycle <= due) b.run(due + 1 - b.cycle);
  const bool risen = irq_rises.size() > rises_at_run;
  if (!risen || irq_rises[rises_at_run] != due)
    b.fail(where + ": error interrupt " +
           (risen ? std::to_string(long(irq_rises[rises_at_run]) - long(run_access)) + " cycles" : "not seen") +
           " after the access phase of the COMMAND write, expected " + std::to_string(kRefusedRunErrorCycles));
  if (!reads_follow) return;

  // the first read is decoded before the bit is set, the second in the cycle it is set
  const ApbMaster::Transfer &early = master.finished[master.finished.size() - 2];
  const ApbMaster::Transfer &late = master.finished.back();
  if (early.setup != run_access + 1 || late.setup != due)
    return b.fail(where + ": reads not back to back behind the COMMAND write");
  if (late.addr == kApbResult) {
    const unsigned before = (early.rdata & kResultRefusalMask) >> kResultRefusalShift;
    const unsigned after = (late.rdata & kResultRefusalMask) >> kResultRefusalShift;
    if (before != refusal_before_run)
      b.fail(where + ": refusal " + std::to_string(before) + " in the access after the COMMAND write, expected " +
             std::to_string(refusal_before_run));
    if (after != model.run_refusal_code)
      b.fail(where + ": refusal " + std::to_string(after) + " in the second access after the COMMAND write, expected " +
             std::to_string(model.run_refusal_code));
    return;
  }
  if (early.rdata & (1u << kIrqError)) b.fail(where + ": error bit already set in the access after the COMMAND write");
  if (!(late.rdata & (1u << kIrqError))) b.fail(where + ": error bit clear in the second access after the COMMAND write");
}

void ApbEnv::check_run_refusal(const std::string &where) {
  const ApbMaster::Transfer t = access(false, kApbResult);
  const unsigned seen = (t.rdata & kResultRefusalMask) >> kResultRefusalShift;
  if (t.error || seen != model.run_refusal_code)
    b.fail(where + ": RESULT refusal " + std::to_string(seen) + ", model " + std::to_string(model.run_refusal_code));
}

uint64_t ApbEnv::run_budget() const {
  const LbistPlan plan = LbistPlan::from_bank(model.cpu_bank, b.config.num_chains);
  const uint64_t div = b.config.shift_div;
  const uint64_t capture = 2 * plan.dead + 8 + 3 * plan.gap + 16;
  uint64_t cycles = 2 * uint64_t(b.config.flush_length()) * (model.cpu_bank.slow_flush() ? div : 1) + 2000;
  for (unsigned i = 0; i < plan.seeds_in_use && i < kLbistSeeds; i++)
    cycles += (plan.counts[i] + 1) * (plan.length * div + 8) + plan.counts[i] * capture + 64;
  return cycles;
}

bool ApbEnv::finish_run(const std::string &where) {
  const bool irq_done = model.irq_enable & (1u << kIrqDone);
  if (!b.run_until([&] { return lbist.phase() == LbistMonitor::kDone; }, run_budget())) {
    b.fail(where + ": run did not end, monitor in " + LbistMonitor::phase_name(lbist.phase()) + " seed " +
           std::to_string(lbist.seed()));
    return false;
  }
  if (irq_done && (model.irq_status & model.irq_enable) == 0) {
    if (!b.run_until([&] { return irq_rises.size() > rises_at_run && irq_seen; }, 400))
      b.fail(where + ": no done interrupt");
    else if (irq_rises.back() < lbist.release_cycle)
      b.fail(where + ": done interrupt " + std::to_string(lbist.release_cycle - irq_rises.back()) +
             " cycles before quiesce_req fell");
  } else {
    // irq_o is already high or masked, so the status bit tells
    bool done = false;
    for (int poll = 0; poll < 40 && !done; poll++) {
      done = access(false, kApbIrqStatus).rdata & (1u << kIrqDone);
      if (!done) b.run(10);
    }
    if (!done) b.fail(where + ": done bit not set");
  }
  if (lbist.patterns_seen != lbist.planned_patterns())
    b.fail(where + ": " + std::to_string(lbist.patterns_seen) + " patterns, planned " +
           std::to_string(lbist.planned_patterns()));
  if (lbist.entry_flush_shifts != b.config.flush_length())
    b.fail(where + ": entry flush of " + std::to_string(lbist.entry_flush_shifts) + " shifts");
  model.finished(lbist.signatures);
  model.reached_mission();
  if (!b.pins.mission()) b.fail(where + ": core not in mission after the run");
  std::printf("  [%s] %s: %llu patterns, %llu shifts and %llu captures checked, result %s, first fail %u\n",
              b.name.c_str(), where.c_str(), (unsigned long long)lbist.patterns_seen,
              (unsigned long long)lbist.shifts_checked, (unsigned long long)lbist.captures_checked,
              model.block.lbist_pass ? "pass" : "fail", model.block.lbist_first_fail);
  return true;
}

bool ApbEnv::abort_run(const std::string &where) {
  // between the last flush shift and the first run shift the commit may or may
  // not have happened, so the abort waits for the first run shift
  if (lbist.phase() == LbistMonitor::kShift && !lbist.committed()) b.run_until([&] { return lbist.committed(); }, 400);
  const ApbMaster::Transfer t = access(true, kApbCommand, kCommandAbort);
  if (t.error) b.fail(where + ": COMMAND abort raised pslverr");
  const uint64_t start = t.end;
  abort_end = t.end;
  // the compare of a failing seed before the abort has already named its cores
  if (lbist.phase() != LbistMonitor::kExitFlush && lbist.phase() != LbistMonitor::kDone)
    for (unsigned i = 0; i < lbist.signatures.size() && i < kLbistSeeds; i++)
      if (lbist.signatures[i] != model.active.signatures[i])
        model.block.lbist_fail_cores |= model.active.cores(i, b.config.num_cores);
  lbist.aborted();
  commit_pending = false;
  const bool had = model.abort();
  const size_t rises = irq_rises.size();
  if (had) {
    b.pins.closing(start + 4);
    if (!b.run_until([&] { return b.pins.mission() && b.pins.mission_since > start; }, abort_bound() + 4000)) {
      b.fail(where + ": abort did not reach mission");
      return false;
    }
    const uint64_t took = b.pins.mission_since - start;
    if (took > abort_bound())
      b.fail(where + ": abort to mission took " + std::to_string(took) + " cycles, bound " +
             std::to_string(abort_bound()));
    b.pins.close();
    model.block.flush_passed();
  }
  model.raise(kIrqAbortDone);
  if (model.irq_enable & (1u << kIrqAbortDone)) {
    if (!b.run_until([&] { return irq_rises.size() > rises || (b.top->irq_o && model.irq_line()); }, 200))
      b.fail(where + ": no abort-done interrupt");
  } else {
    b.run(20);
  }
  return true;
}

}  // namespace bfs
