#include <algorithm>
#include <cstdio>
#include <functional>
#include <memory>
#include <string>
#include <vector>

#include "apb_bench.h"
#include "bench.h"
#include "tests.h"
#include "wrapper_env.h"

namespace bfs {

namespace {

constexpr uint64_t seed_quiesce_limit_zero_committed = 0x9E7A0001;
constexpr uint64_t seed_quiesce_limit_short_committed = 0x9E7A0002;
constexpr uint64_t seed_quiesce_limit_own_bank = 0x9E7A0003;
constexpr uint64_t seed_refused_table_wir_check = 0x9E7A0004;
constexpr uint64_t seed_refused_budget_wir_check = 0x9E7A0005;
constexpr uint64_t seed_refused_mbist_wir_check = 0x9E7A0006;
constexpr uint64_t seed_run_pair_tap_session = 0x9E7A0007;
constexpr uint64_t seed_run_pair_tap_grant = 0x9E7A0008;
constexpr uint64_t seed_run_pair_cpu_run = 0x9E7A0009;
constexpr uint64_t seed_run_triple_tap_session = 0x9E7A000A;

// seed tables of the runs
constexpr uint64_t seed_limit_table = 0x0A1C7AB1;

// the slowest acknowledge of the sample core, a limit short of it, and the reset limit
constexpr unsigned kSlowAck = 6;
constexpr unsigned kShortLimit = 4;
constexpr unsigned kTooShortLimit = 1;
constexpr unsigned kResetLimit = 64;
constexpr uint32_t kDead = 4;
constexpr uint32_t kGap = 2;
constexpr uint64_t kCrossing = 16;
constexpr unsigned kMissionWords = 24;
constexpr uint64_t seed_mission_after = 0x3155AF7F;

uint32_t timing_word(unsigned limit) { return kDead | kGap << 8 | limit << 16; }

unsigned run_length(const Bench &b) { return std::min(b.config.max_chain_len, b.core_chain_length + 8); }

std::vector<uint64_t> table_seeds(unsigned count, uint64_t seed) {
  std::mt19937_64 rng(seed);
  std::vector<uint64_t> seeds;
  while (seeds.size() < count) {
    const uint64_t value = rng();
    if (value) seeds.push_back(value);
  }
  return seeds;
}

// signatures of a flushed complex without faults under the bank's codes
LbistPlan signed_plan(const Bench &b, const ConfigBank &bank) {
  LbistPlan plan = LbistPlan::from_bank(bank, b.config.num_chains);
  ComplexModel flushed(b.config.num_chains, b.config.num_cores, b.core_chain_length);
  flushed.set_instructions(bank.wir_codes());
  flushed.set_override(false);
  const LbistOutcome outcome = lbist_outcome(ScanConfig{b.config.num_chains, b.config.num_channels}, flushed, plan);
  for (unsigned i = 0; i < outcome.signatures.size(); i++) plan.signatures[i] = outcome.signatures[i];
  return plan;
}

// a two-seed table in the CPU bank with the model's signatures
void load_cpu_table(ApbEnv &env, unsigned limit) {
  Bench &b = env.b;
  env.setup_lbist(table_seeds(2, seed_limit_table), {2, 1}, {}, run_length(b));
  const LbistPlan plan = signed_plan(b, env.model.cpu_bank);
  for (unsigned i = 0; i < plan.seeds_in_use; i++) {
    env.bank_write(kCfgSignatureBase + 2 * i, uint32_t(plan.signatures[i]), "signature");
    env.bank_write(kCfgSignatureBase + 2 * i + 1, uint32_t(plan.signatures[i] >> 32), "signature");
  }
  env.bank_write(kCfgTiming, timing_word(limit), "quiesce limit " + std::to_string(limit));
}

void write_tap_word(Bench &b, unsigned address, uint32_t data) {
  b.config_write(address, data);
  b.model.config_write(address, data);
}

// the same kind of table in the TAP bank
void load_tap_table(Bench &b, unsigned limit) {
  const std::vector<uint64_t> seeds = table_seeds(1, seed_limit_table + 1);
  write_tap_word(b, kCfgScan, run_length(b) | b.config.min_fill() << 16);
  write_tap_word(b, kCfgLbist, 1);
  write_tap_word(b, kCfgSeedBase, uint32_t(seeds[0]));
  write_tap_word(b, kCfgSeedBase + 1, uint32_t(seeds[0] >> 32));
  write_tap_word(b, kCfgCountBase, 3);
  const LbistPlan plan = signed_plan(b, b.model.tap_bank);
  write_tap_word(b, kCfgSignatureBase, uint32_t(plan.signatures[0]));
  write_tap_word(b, kCfgSignatureBase + 1, uint32_t(plan.signatures[0] >> 32));
  write_tap_word(b, kCfgTiming, timing_word(limit));
  write_tap_word(b, kCfgMode, kModeLbist);
}

// the acknowledge wait as the core ports show it: a flush shift, or quiesce_req falling first
enum class Seen { kFlushed, kTimedOut, kStuck };

const char *seen_name(Seen seen) {
  return seen == Seen::kFlushed ? "acknowledged" : seen == Seen::kTimedOut ? "timed out" : "no outcome";
}

Seen acknowledge_seen(Bench &b, uint64_t shifts, uint64_t rise_limit) {
  if (!b.run_until([&] { return bool(b.top->quiesce_req); }, rise_limit)) return Seen::kStuck;
  if (!b.run_until([&] { return b.pins.shift_edges > shifts || !b.top->quiesce_req; }, 4000)) return Seen::kStuck;
  return b.pins.shift_edges > shifts ? Seen::kFlushed : Seen::kTimedOut;
}

unsigned expected_ack(const Bench &b) { return std::max(1u, b.quiesce_ack_delay()); }

bool agrees(QuiesceWait expected, Seen seen) {
  if (seen == Seen::kStuck) return false;
  if (expected == QuiesceWait::kEither) return true;
  return (expected == QuiesceWait::kAcknowledged) == (seen == Seen::kFlushed);
}

void report_wait(Bench &b, const std::string &where, unsigned limit, QuiesceWait expected, Seen seen) {
  const std::string ack =
      b.last_ack_cycles ? "acknowledge after " + std::to_string(b.last_ack_cycles) + " cycles" : "no acknowledge";
  std::printf("  [%s] %s: limit %u, %s, model %s, seen %s\n", b.name.c_str(), where.c_str(), limit, ack.c_str(),
              quiesce_wait_name(expected), seen_name(seen));
  if (!agrees(expected, seen))
    b.fail(where + ": the transition " + seen_name(seen) + ", the model expects it " + quiesce_wait_name(expected) +
           " with the requesting bank's limit " + std::to_string(limit));
}

// A CPU run with the CPU bank as it stands. When the design and the model disagree, the test
// follows the design, so that the later steps show what they would show in the field.
Seen cpu_transition(ApbEnv &env, const std::string &where) {
  Bench &b = env.b;
  const unsigned limit = env.model.cpu_bank.quiesce_limit();
  const QuiesceWait expected = env.model.run_quiesce(expected_ack(b));
  env.clear_irq();
  const uint64_t shifts = b.pins.shift_edges;
  if (!env.start_run()) {
    b.fail(where + ": the model refuses the run");
    return Seen::kStuck;
  }
  const Seen seen = acknowledge_seen(b, shifts, 400);
  report_wait(b, where, limit, expected, seen);
  if (seen == Seen::kStuck) return seen;
  if (seen == Seen::kFlushed) {
    env.finish_run(where);
    env.check_irq(where);
    env.check_status(where);
    env.read(kApbResult, where);
    return seen;
  }
  env.lbist.off();
  env.commit_pending = false;
  b.run(40);
  b.check(b.pins.mission(), where + ": core not in mission after the quiesce timeout");
  b.check(b.pins.shift_edges == shifts, where + ": flush after the quiesce timeout");
  env.model.quiesce_timed_out();
  env.check_irq(where);
  env.check_status(where);
  env.read(kApbFault, where);
  env.read(kApbResult, where);
  return seen;
}

// A TAP grant of level 1 into LBIST with the TAP bank as it stands, then a TAP abort, since the
// grant outlives the run
Seen tap_transition(ApbEnv &env, const std::string &where) {
  Bench &b = env.b;
  const unsigned limit = b.model.tap_bank.quiesce_limit();
  const QuiesceWait expected = b.model.grant_quiesce(expected_ack(b));
  const LbistPlan plan = LbistPlan::from_bank(b.model.tap_bank, b.config.num_chains);
  env.lbist.arm(plan, b.config);
  const uint64_t shifts = b.pins.shift_edges;
  if (!b.authenticate(kLevelLbist)) return Seen::kStuck;
  b.pins.close();
  const BfsModel::Entry entry = b.model.entry();
  if (!entry.opens) {
    b.fail(where + ": the model refuses the LBIST entry");
    return Seen::kStuck;
  }
  const Seen seen = acknowledge_seen(b, shifts, 40000);
  report_wait(b, where, limit, expected, seen);
  if (seen == Seen::kStuck) return seen;
  if (seen == Seen::kFlushed) {
    if (!b.run_until([&] { return env.lbist.phase() == LbistMonitor::kDone; }, 40000)) {
      b.fail(where + ": the TAP run did not end, monitor in " + LbistMonitor::phase_name(env.lbist.phase()));
      return Seen::kStuck;
    }
    b.run(40);
    b.model.opened(entry);
    b.model.lbist_finished(env.lbist.signatures.size() == 1 && env.lbist.signatures[0] == plan.signatures[0], 0,
                           plan.cores(0, b.config.num_cores));
    b.check(b.model.lbist_pass, where + ": signatures at the core ports differ from the model's");
    b.model.flush_passed();
    // quiesce_timeout describes the last transition
    env.model.quiesce_timeout = false;
    env.check_status(where);
    env.read(kApbResult, where);
  } else {
    env.lbist.off();
    b.run(40);
    b.check(b.pins.mission(), where + ": core not in mission after the quiesce timeout");
    b.check(b.pins.shift_edges == shifts, where + ": flush after the quiesce timeout");
    env.model.quiesce_timeout = true;
    const ApbMaster::Transfer status = env.access(false, kApbStatusLo);
    b.check(status.rdata & (1u << 15), where + ": quiesce_timeout clear after the timeout");
  }

  b.config_op(kCfgOpAbort, 0, 0);
  b.model.abort();
  b.run(b.config.abort_to_mission_limit() + 400);
  b.check(b.pins.mission(), where + ": no mission after the TAP abort");
  b.read_status();
  return seen;
}

// A committed limit below the acknowledge time blocks no later transition: each waits with
// the limit of the bank that asks for it.
void committed_short_limit(Bench &b, unsigned short_limit) {
  ApbEnv env(b);
  if (!env.boot(kLcManufacturing)) return;
  env.write(kApbIrqEnable, kIrqAll, "enable all");
  const std::string limit = std::to_string(short_limit);

  // the core's own acknowledge within one cycle
  load_cpu_table(env, short_limit);
  const Seen first = cpu_transition(env, "CPU run with limit " + limit + " and a one-cycle acknowledge");
  if (first == Seen::kTimedOut)
    std::printf("  [%s] the run with limit %s timed out, so it committed no limit\n", b.name.c_str(), limit.c_str());

  // the sample core's slow acknowledge, with the banks written back to the reset limit
  b.set_quiesce_ack_delay(kSlowAck);
  env.bank_write(kCfgTiming, timing_word(kResetLimit), "quiesce limit 64");
  cpu_transition(env, "CPU run with limit 64 after limit " + limit);
  load_tap_table(b, kResetLimit);
  tap_transition(env, "TAP grant with limit 64 after limit " + limit);
  cpu_transition(env, "second CPU run with limit 64");
  b.set_quiesce_ack_delay(0);
  env.check_registers("end");
}

// a bank with a limit below the acknowledge time fails its own transitions, not the other bank's
void limit_of_own_bank(Bench &b) {
  ApbEnv env(b);
  if (!env.boot(kLcManufacturing)) return;
  env.write(kApbIrqEnable, kIrqAll, "enable all");
  b.set_quiesce_ack_delay(kSlowAck);
  load_cpu_table(env, kTooShortLimit);
  load_tap_table(b, kResetLimit);

  cpu_transition(env, "CPU run with limit 1");
  tap_transition(env, "TAP grant with limit 64 after the CPU timeout");
  cpu_transition(env, "CPU run with limit 1 again");

  write_tap_word(b, kCfgTiming, timing_word(kTooShortLimit));
  env.bank_write(kCfgTiming, timing_word(kResetLimit), "quiesce limit 64");
  tap_transition(env, "TAP grant with limit 1");
  cpu_transition(env, "CPU run with limit 64 after the TAP timeout");
  b.set_quiesce_ack_delay(0);
  env.check_registers("end");
}

// A refused commit followed by a failed WIR check before mission: the refusal's error bits stay
// set beside the wrapper_check_failed of the check.
enum class CommitRefusal { kSeedTable, kBudget, kMbist };

void refusal_meets_wir_check(Bench &b, CommitRefusal refusal) {
  WrapperEnv w(b);
  if (!boot(b, kLcField)) return;
  ApbModel model(b.model);
  auto write = [&](unsigned address, uint32_t data) {
    model.write(address, data, 0xF);
    const ApbAgent::Result r = w.apb(true, address, data);
    b.check(!r.error, "pslverr on the write of " + std::to_string(data) + " to " + std::to_string(address));
  };
  auto bank = [&](unsigned word, uint32_t data) { write(kApbBank + 4 * word, data); };
  const Codes codes = uniform_codes(w.cores, kWpIntest);
  const unsigned core = w.cores > 2 ? 1 : w.cores - 1;
  const std::vector<uint64_t> seeds = table_seeds(1, seed_limit_table + 2);

  bank(kCfgScan, w.session_length(codes) | b.config.min_fill() << 16);
  bank(kCfgWrapper, codes_word(codes));
  bank(kCfgLbist, 1);
  bank(kCfgCountBase, 4);
  bank(kCfgSeedBase, uint32_t(seeds[0]));
  bank(kCfgSeedBase + 1, uint32_t(seeds[0] >> 32));
  bank(kCfgMode, kModeLbist);
  std::string what;
  switch (refusal) {
    case CommitRefusal::kSeedTable:
      bank(kCfgSeedBase, 0);
      bank(kCfgSeedBase + 1, 0);
      what = "all-zero seed 0";
      break;
    case CommitRefusal::kBudget:
      bank(kCfgCountBase, 4u | model.cpu_bank.all_cores() << kSkipShift);
      what = "seed 0 without cores";
      break;
    case CommitRefusal::kMbist:
      bank(kCfgMode, kModeMbist);
      what = "memory BIST word 0";
      break;
  }
  write(kApbIrqEnable, kIrqAll);
  write(kApbIrqStatus, kIrqAll);

  const size_t mark = w.port->mark();
  write(kApbCommand, kCommandRun);
  b.check(model.run(), what + ": the model refuses the run at its request");
  if (!b.run_until([&] { return w.port->operations.size() > mark; }, 4 * uint64_t(b.config.flush_length()) + 4000))
    return b.fail(what + ": no WIR check in the entry flush");
  const WspOperation entry_check = w.port->operations[mark];
  b.check(entry_check.kind == WspOperation::kCheck && entry_check.passed, what + ": the entry WIR check did not pass");

  // The testbench forces the update stage, which the wrapper's own assertion on the update
  // strobe reports, so assertions are off in the cycles the force takes hold.
  b.context->assertOn(false);
  w.faults.update_stuck = 1u << core;
  w.apply_faults();
  b.run(2);
  b.context->assertOn(true);

  uint32_t irq = 0;
  for (int poll = 0; poll < 200 && !(irq & (1u << kIrqError)); poll++) {
    b.run(64);
    irq = w.apb(false, kApbIrqStatus).data;
  }
  if (!(irq & (1u << kIrqError))) return b.fail(what + ": no error interrupt");
  b.run(200);

  b.check(!model.commit(), what + ": the model commits the bank");
  const std::vector<WspOperation> ops = w.port->since(mark);
  const WspOperation *last_check = w.port->last(WspOperation::kCheck);
  const WspOperation *load = w.port->last(WspOperation::kLoad);
  if (refusal != CommitRefusal::kMbist)
    b.check(load && load->start > entry_check.start && load->complete && load->passed,
            what + ": no passing load of " + codes_text(codes) + " after the entry check");
  b.check(last_check && last_check->start > entry_check.start && last_check->complete && !last_check->passed &&
              last_check->cores == (1u << core),
          what + ": the WIR check before mission did not fail on core " + std::to_string(core));
  model.wir_check_failed(1u << core);
  b.check(w.port->override_high(), what + ": override low after the failed WIR check");
  b.check(b.top->quiesce_req && (b.top->core_clock_enable & 0xF) == 0, what + ": core not held");

  // STATUS over APB
  const uint32_t low = w.apb(false, kApbStatusLo).data;
  const uint32_t high = w.apb(false, kApbStatusHi).data;
  const uint64_t seen = low | uint64_t(high) << 32;
  const uint64_t expected = model.status_word();
  const std::string diff = status_word_diff(expected, seen, ApbModel::status_compare_mask(false));
  std::printf("  [%s] %s: STATUS 0x%016llx, model 0x%016llx\n", b.name.c_str(), what.c_str(), (unsigned long long)seen,
              (unsigned long long)expected);
  if (!diff.empty()) b.fail(what + ": apb status " + diff);

  auto compare = [&](unsigned address, const std::string &name) {
    const ApbModel::Expect e = model.read(address);
    const uint32_t data = w.apb(false, address).data;
    if ((data ^ e.data) & e.mask)
      b.fail(what + ": " + name + " " + std::to_string(data) + ", model " + std::to_string(e.data));
  };
  compare(kApbResult, "RESULT");
  compare(kApbIrqStatus, "IRQ_STATUS");
  compare(kApbFault, "FAULT");
  compare(kApbBank + 4 * kCfgLbistCores, "LBIST_CORES");
  compare(kApbWrapperStatus, "WRAPPER_STATUS");
  b.check(bool(b.top->alarm_o) == b.model.alarm, what + ": alarm_o differs from the model");

  // the fault removed, the next run of a good table releases the core
  w.clear_faults();
  const Codes good = uniform_codes(w.cores, kWpIntest);
  bank(kCfgSeedBase, uint32_t(seeds[0]));
  bank(kCfgSeedBase + 1, uint32_t(seeds[0] >> 32));
  bank(kCfgCountBase, 4);
  bank(kCfgMode, kModeLbist);
  write(kApbIrqStatus, kIrqAll);
  const LbistPlan plan = signed_plan(b, model.cpu_bank);
  bank(kCfgSignatureBase, uint32_t(plan.signatures[0]));
  bank(kCfgSignatureBase + 1, uint32_t(plan.signatures[0] >> 32));
  write(kApbCommand, kCommandRun);
  irq = 0;
  for (int poll = 0; poll < 400 && !(irq & 3); poll++) {
    b.run(128);
    irq = w.apb(false, kApbIrqStatus).data;
  }
  b.check((irq & 3) == 1, what + ": the run after the repair ended with interrupts " + std::to_string(irq & 3));
  w.expect_mission("after the run that followed " + what);
  w.mission_traffic("mission after " + what, kMissionWords, seed_mission_after);
}

// Run commands in back-to-back APB accesses. A command that finds the earlier one in progress
// is refused as busy, also when the earlier one's refusal lands in the same cycle.
enum class Holder { kTapSession, kTapGrant, kCpuRun };

bool run_commands(ApbEnv &env, unsigned count, const std::string &where) {
  Bench &b = env.b;
  const size_t before = env.master.finished.size();
  const size_t rises = env.irq_rises.size();
  for (unsigned i = 0; i < count; i++) env.master.queue.push_back(ApbMaster::Transfer{true, kApbCommand, kCommandRun});
  env.master.queue.push_back(ApbMaster::Transfer{false, kApbResult});
  env.master.queue.push_back(ApbMaster::Transfer{false, kApbIrqStatus});
  env.master.queue.push_back(ApbMaster::Transfer{false, kApbResult});
  if (!b.run_until([&] { return env.master.finished.size() >= before + count + 3; }, 400)) {
    b.fail(where + ": accesses never completed");
    return false;
  }
  const uint64_t first_access = env.master.finished[before].end;
  std::vector<unsigned> codes;
  for (unsigned i = 0; i < count; i++) {
    const ApbMaster::Transfer &t = env.master.finished[before + i];
    b.check(!t.error, where + ": COMMAND run raised pslverr");
    if (t.end != first_access + 2 * i) b.fail(where + ": COMMAND writes not back to back");
    env.model.run_at(t.end);
    codes.push_back(env.model.run_refusal_code);
  }
  const ApbMaster::Transfer &result_early = env.master.finished[before + count];
  const ApbMaster::Transfer &irq = env.master.finished[before + count + 1];
  const ApbMaster::Transfer &result_late = env.master.finished[before + count + 2];

  // The first read follows the last write. It reads the code of the last command when that was
  // refused as busy, and that of the command before otherwise, whose refusal lands by then.
  const uint64_t last_access = first_access + 2 * (count - 1);
  const unsigned early_expected =
      codes.back() == kRefuseBusy || count == 1 ? codes.back() : codes[codes.size() - 2];
  const unsigned early = (result_early.rdata & kResultRefusalMask) >> kResultRefusalShift;
  const unsigned late = (result_late.rdata & kResultRefusalMask) >> kResultRefusalShift;
  std::printf("  [%s] %s: %u commands from cycle %llu, model codes", b.name.c_str(), where.c_str(), count,
              (unsigned long long)first_access);
  for (unsigned code : codes) std::printf(" %u", code);
  std::printf(", RESULT refusal %u then %u, IRQ_STATUS 0x%x\n", early, late, irq.rdata);
  if (result_early.setup != last_access + 1) b.fail(where + ": RESULT read not behind the last write");
  if (early != early_expected)
    b.fail(where + ": refusal " + std::to_string(early) + " in the access after the last COMMAND write, expected " +
           std::to_string(early_expected));
  if (!(irq.rdata & (1u << kIrqError)))
    b.fail(where + ": error bit clear in the second access after the last COMMAND write");
  if (late != env.model.run_refusal_code)
    b.fail(where + ": refusal " + std::to_string(late) + ", expected " + std::to_string(env.model.run_refusal_code));

  // irq_o rises with the first error bit, in the cycle of the first refusal's bound
  const uint64_t due = first_access + kRefusedRunErrorCycles;
  const bool risen = env.irq_rises.size() > rises;
  if (!risen || env.irq_rises[rises] > due)
    b.fail(where + ": irq_o " +
           (risen ? "rose " + std::to_string(long(env.irq_rises[rises]) - long(first_access)) + " cycles" : "never rose") +
           " after the first COMMAND write, bound " + std::to_string(kRefusedRunErrorCycles));
  env.check_irq(where);
  env.check_run_refusal(where);
  return true;
}

void run_command_pairs(Bench &b, Holder owner, unsigned count) {
  ApbEnv env(b);
  if (!env.boot(kLcManufacturing)) return;
  env.write(kApbIrqEnable, 1u << kIrqError, "enable error");
  const std::string commands = std::to_string(count) + " run commands";

  switch (owner) {
    case Holder::kTapSession: {
      b.configure_scan(kModeCompressed, run_length(b));
      if (!b.authenticate(kLevelCompressed)) return;
      if (!b.wait_open(b.config.grant_to_open_limit() + 4000)) return b.fail("TAP session did not open");
      b.model.opened(b.model.entry());
      env.clear_irq();
      run_commands(env, count, commands + " in a TAP session");
      env.check_status("after the commands", true);
      b.check(b.pins.state() == PinChecker::kOpen, "TAP session ended by the run commands");
      b.config_op(kCfgOpAbort, 0, 0);
      b.pins.closing(b.last_update + kCrossing);
      b.model.abort();
      if (!b.run_until([&] { return b.pins.mission(); }, b.config.abort_to_mission_limit() + 4000))
        return b.fail("TAP abort did not reach mission");
      b.pins.close();
      b.model.flush_passed();
      break;
    }
    case Holder::kTapGrant: {
      load_tap_table(b, kResetLimit);
      if (tap_transition(env, "TAP run before the commands") != Seen::kFlushed) return;
      // tap_transition ends with the abort, so a second grant is left standing after its run
      load_tap_table(b, kResetLimit);
      const LbistPlan plan = LbistPlan::from_bank(b.model.tap_bank, b.config.num_chains);
      env.lbist.arm(plan, b.config);
      if (!b.authenticate(kLevelLbist)) return;
      b.pins.close();
      if (!b.run_until([&] { return env.lbist.phase() == LbistMonitor::kDone; }, 40000))
        return b.fail("TAP run did not end");
      b.run(40);
      b.model.opened(b.model.entry());
      b.model.lbist_finished(env.lbist.signatures.size() == 1 && env.lbist.signatures[0] == plan.signatures[0], 0,
                             plan.cores(0, b.config.num_cores));
      b.model.flush_passed();
      env.check_status("grant after the TAP run");
      env.clear_irq();
      run_commands(env, count, commands + " with the TAP grant between sessions");
      env.check_status("after the commands", true);
      b.config_op(kCfgOpAbort, 0, 0);
      b.model.abort();
      b.run(400);
      break;
    }
    case Holder::kCpuRun: {
      env.setup_lbist(table_seeds(1, seed_limit_table + 3), {40}, {}, run_length(b));
      env.write(kApbIrqEnable, kIrqAll, "enable all");
      env.clear_irq();
      if (!env.start_run()) return b.fail("the model refuses the run");
      if (!b.run_until([&] { return env.lbist.committed(); }, b.config.flush_length() + 2000))
        return b.fail("run did not start");
      run_commands(env, count, commands + " in a CPU run");
      b.check(env.lbist.phase() >= LbistMonitor::kShift && env.lbist.phase() <= LbistMonitor::kExitFlush,
              "the run commands disturbed the run");
      env.clear_irq();
      env.finish_run("run after the commands");
      break;
    }
  }
  env.check_registers("end");
}

}  // namespace

void add_transition_repair_tests(std::vector<TestCase> &tests) {
  tests.push_back({"quiesce_limit_zero_committed", seed_quiesce_limit_zero_committed,
                   [](Bench &b) { committed_short_limit(b, 0); }});
  tests.push_back({"quiesce_limit_short_committed", seed_quiesce_limit_short_committed,
                   [](Bench &b) { committed_short_limit(b, kShortLimit); }});
  tests.push_back({"quiesce_limit_own_bank", seed_quiesce_limit_own_bank, limit_of_own_bank});
  tests.push_back({"refused_table_wir_check", seed_refused_table_wir_check,
                   [](Bench &b) { refusal_meets_wir_check(b, CommitRefusal::kSeedTable); }});
  tests.push_back({"refused_budget_wir_check", seed_refused_budget_wir_check,
                   [](Bench &b) { refusal_meets_wir_check(b, CommitRefusal::kBudget); }});
  tests.push_back({"refused_mbist_wir_check", seed_refused_mbist_wir_check,
                   [](Bench &b) { refusal_meets_wir_check(b, CommitRefusal::kMbist); }});
  tests.push_back({"run_pair_tap_session", seed_run_pair_tap_session,
                   [](Bench &b) { run_command_pairs(b, Holder::kTapSession, 2); }});
  tests.push_back({"run_pair_tap_grant", seed_run_pair_tap_grant,
                   [](Bench &b) { run_command_pairs(b, Holder::kTapGrant, 2); }});
  tests.push_back({"run_pair_cpu_run", seed_run_pair_cpu_run,
                   [](Bench &b) { run_command_pairs(b, Holder::kCpuRun, 2); }});
  tests.push_back({"run_triple_tap_session", seed_run_triple_tap_session,
                   [](Bench &b) { run_command_pairs(b, Holder::kTapSession, 3); }});
}

}  // namespace bfs
