#include <algorithm>
#include <cstdio>
#include <functional>
#include <random>
#include <string>
#include <vector>

#include "apb_model.h"
#include "bench.h"
#include "lbist_model.h"
#include "tests.h"

namespace bfs {

namespace {

constexpr uint64_t seed_power_budget_refused_tap = 0x90E40001;
constexpr uint64_t seed_power_budget_refused_cpu = 0x90E40002;
constexpr uint64_t seed_power_abort_first_run = 0x90E40003;
constexpr uint64_t seed_power_abort_second_core = 0x90E40004;
constexpr uint64_t seed_power_bank_change = 0x90E40005;
constexpr uint64_t seed_power_rst_mid_session = 0x90E40006;
constexpr uint64_t seed_power_trst_mid_session = 0x90E40007;
constexpr uint64_t seed_power_grant_to_open = 0x90E40008;
constexpr uint64_t seed_power_pattern_time = 0x90E40009;
constexpr uint64_t seed_power_peak = 0x90E4000A;
constexpr uint64_t seed_power_tables = 0x7AB1E5EDull;

// equal weights of every core, W in the printed peaks
constexpr unsigned kWeight = 50;
// a budget above a peak, by less than one core's weight
constexpr unsigned kBudgetMargin = 10;
// Update-DR to delivery of a TAP command, as the other abort tests allow
constexpr uint64_t kCrossing = 16;
// setup cycle of an APB abort to its effect, as the other abort tests allow
constexpr uint64_t kApbLead = 4;
// picoseconds after a clk rising edge at which a timed TAP abort leaves
constexpr uint64_t kAbortClkOffset = 555;
// short patterns, so that a capture phase comes often
constexpr unsigned kShortLength = 4;

constexpr uint32_t kResultDone = 1u << 0;
constexpr uint32_t kResultPass = 1u << 1;
constexpr uint32_t kResultRunning = 1u << 2;
constexpr uint32_t kResultConfigError = 1u << 3;
constexpr uint32_t kResultBudgetError = 1u << 11;
constexpr uint32_t kIrqDoneBit = 1u << kIrqDone;
constexpr uint32_t kIrqErrorBit = 1u << kIrqError;
constexpr uint32_t kIrqAbortDoneBit = 1u << kIrqAbortDone;

enum class Source { kTap, kCpu };

const char *owner_name(Source owner) { return owner == Source::kTap ? "tap" : "cpu"; }

uint64_t staggered_flush(const Bench &b) {
  return uint64_t(b.config.flush_length()) * b.config.shift_div + b.config.shift_div - 1;
}

uint64_t staggered_abort_bound(const Bench &b) { return staggered_flush(b) + 32; }

// equal weights on every core of the point
PowerBank equal_bank(const Bench &b, unsigned budget, bool stagger) {
  PowerBank bank(b.config.num_cores, b.config.shift_div);
  for (unsigned k = 0; k < b.config.num_cores; k++) bank.weights[k] = kWeight;
  bank.budget = budget;
  bank.stagger = stagger;
  return bank;
}

// a staggered bank whose budget equals its peak, which the check lets pass
PowerBank tight_bank(const Bench &b) {
  PowerBank bank = equal_bank(b, 0, true);
  bank.budget = bank.staggered_peak(bank.all_cores());
  return bank;
}

// one access on the bench's APB port, waited for
uint32_t apb(Bench &b, bool write, unsigned addr, uint32_t data = 0, bool error_expected = false) {
  b.apb_start(write, addr, data, 0, 0xF);
  if (!b.run_until([&] { return !b.apb.busy(); }, 64)) {
    b.fail("apb access of " + std::to_string(addr) + " never completed");
    return 0;
  }
  if (b.apb.result.error != error_expected)
    b.fail("apb access of " + std::to_string(addr) + (error_expected ? " without" : " with") + " pslverr");
  return b.apb.result.data;
}

// IRQ_STATUS once one of the bits is set, read for a while after mission
uint32_t wait_irq(Bench &b, uint32_t bits) {
  uint32_t irq = 0;
  for (unsigned read = 0; read < 16 && !(irq & bits); read++) irq = apb(b, false, kApbIrqStatus);
  return irq;
}

void write_word(Bench &b, Source owner, unsigned word, uint32_t data) {
  if (owner == Source::kTap) {
    b.config_write(word, data);
    b.model.config_write(word, data);
  } else {
    apb(b, true, kApbBank + 4 * word, data);
  }
}

uint32_t read_word(Bench &b, Source owner, unsigned word) {
  if (owner == Source::kCpu) return apb(b, false, kApbBank + 4 * word);
  uint32_t data = 0;
  b.config_read(word, data);
  return data;
}

// random non-zero seeds, the given counts, every core in every seed
LbistPlan make_plan(const Bench &b, const std::vector<uint32_t> &counts, unsigned length) {
  std::mt19937_64 rng(seed_power_tables ^ (counts.size() << 8) ^ length);
  LbistPlan plan;
  plan.seeds_in_use = unsigned(counts.size());
  for (unsigned i = 0; i < counts.size(); i++) {
    plan.counts[i] = counts[i];
    do plan.seeds[i] = rng();
    while (plan.seeds[i] == 0);
  }
  plan.mask.assign(b.config.num_chains, 0);
  plan.length = length;
  return plan;
}

LbistOutcome predict(Bench &b, const LbistPlan &plan) {
  ComplexModel core(b.config.num_chains, b.config.num_cores, b.core_chain_length);
  core.set_instructions(b.model.tap_bank.wir_codes());
  core.set_override(false);
  return lbist_outcome(ScanConfig{b.config.num_chains, b.config.num_channels}, core, plan);
}

void sign(Bench &b, LbistPlan &plan) {
  const LbistOutcome clean = predict(b, plan);
  for (unsigned i = 0; i < clean.signatures.size(); i++) plan.signatures[i] = clean.signatures[i];
}

void write_power(Bench &b, Source owner, const PowerBank &bank) {
  write_word(b, owner, kCfgWeightBase, bank.read(kCfgWeightBase));
  if (b.config.num_cores > 4) write_word(b, owner, kCfgWeightBase + 1, bank.read(kCfgWeightBase + 1));
  write_word(b, owner, kCfgSlots, bank.read(kCfgSlots));
  write_word(b, owner, kCfgBudget, bank.budget);
}

// seed table, timing, power fields and MODE of an LBIST run in one bank
void load_run(Bench &b, Source owner, LbistPlan &plan, const PowerBank &bank) {
  plan.stagger = bank.stagger;
  plan.edges.clear();
  for (unsigned k = 0; k < b.config.num_cores; k++) plan.edges.push_back(bank.edge(k));
  for (auto [address, data] : plan.table_words(b.config.num_chains)) write_word(b, owner, address, data);
  write_word(b, owner, kCfgScan, plan.length | (b.config.min_fill() << 16));
  write_word(b, owner, kCfgTiming, plan.dead | (plan.gap << 8) | (64u << 16));
  write_power(b, owner, bank);
  write_word(b, owner, kCfgMode, kModeLbist | (bank.stagger ? kModeStaggerBit : 0));
}

uint64_t run_limit(const Bench &b, const LbistPlan &plan) {
  const uint64_t n = b.config.num_cores;
  const uint64_t capture = 2 * plan.dead + n * (8 + 3 * plan.gap) + n * plan.gap + 16;
  const uint64_t ticks = uint64_t(plan.length) * b.config.shift_div;
  return plan.total() * (ticks + capture) + plan.seeds_in_use * (ticks + 64) + 2 * staggered_flush(b) + 6000;
}

// the bank as the monitor took it from the test's writes, checked against the test's intent
const PowerBank &written_bank(Bench &b, Source owner, const PowerBank &intent) {
  const PowerBank &seen = owner == Source::kTap ? b.power.tap : b.power.cpu;
  for (unsigned word : {unsigned(kCfgWeightBase), kCfgWeightBase + 1, kCfgSlots, kCfgBudget, kCfgMode})
    if (seen.read(word) != intent.read(word))
      b.fail(std::string(owner_name(owner)) + " bank word " + std::to_string(word) + " written as " +
             std::to_string(seen.read(word)) + ", meant " + std::to_string(intent.read(word)));
  return seen;
}

// a TAP grant of level 1 or a CPU run, watched under the bank written
bool start_run(Bench &b, Source owner, const PowerBank &intent, const std::string &label) {
  const PowerBank &bank = written_bank(b, owner, intent);
  b.power.watch(bank, bank.budget_accepts(), label);
  if (owner == Source::kCpu) {
    apb(b, true, kApbCommand, kCommandRun);
    return true;
  }
  if (!b.authenticate(kLevelLbist)) return false;
  // LBIST keeps the pins closed
  b.pins.close();
  return true;
}

// the watched transition reaches its session, or mission when the commit is refused
bool wait_session(Bench &b) {
  const uint64_t limit = 2 * staggered_flush(b) + 6000;
  if (b.run_until([&] { return b.power.state() == PowerMonitor::kSession || b.power.window().ended; }, limit))
    return true;
  b.fail(std::string("the watched transition stayed in the ") + PowerMonitor::state_name(b.power.state()) + ": " +
         b.read_status().describe());
  return false;
}

void print_peaks(Bench &b, const PowerMonitor::Window &w) {
  for (const auto &[phase, peak] : w.peaks)
    std::printf("  [%s] %s, %s: peak load %u at cycle %llu, up to %u cores on one edge, %llu cycles\n",
                b.name.c_str(), w.label.c_str(), phase.c_str(), peak.load, (unsigned long long)peak.cycle, peak.cores,
                (unsigned long long)peak.edges);
}

// the entry flush of the watched window on the slots of its bank, with every shift
void check_staggered_entry(Bench &b, const std::string &where) {
  const PowerMonitor::Window &w = b.power.window();
  const std::string shape = PowerMonitor::staggered_shape(w.entry_flush, w.bank, b.config.flush_length());
  b.check(shape.empty(), where + ": entry flush not staggered: " + shape);
  const uint64_t span = w.entry_flush.last - w.entry_flush.first + 1;
  b.check(span <= staggered_flush(b), where + ": entry flush took " + std::to_string(span) + " cycles, bound " +
                                          std::to_string(staggered_flush(b)));
}

// a TAP session or CPU run to its end through the exit flush, against the model's signatures
bool finish_run(Bench &b, Source owner, const LbistPlan &plan, const std::string &where) {
  if (!b.run_until([&] { return b.power.window().ended && b.pins.mission(); }, run_limit(b, plan))) {
    b.fail(where + ": run did not reach mission, " + b.read_status().describe());
    return false;
  }
  const LbistOutcome expected = predict(b, plan);
  print_peaks(b, b.power.window());
  if (owner == Source::kCpu) {
    const uint32_t irq = wait_irq(b, kIrqDoneBit | kIrqErrorBit);
    b.check((irq & kIrqDoneBit) && !(irq & kIrqErrorBit), where + ": IRQ_STATUS " + std::to_string(irq));
    const uint32_t result = apb(b, false, kApbResult);
    b.check((result & kResultDone) && bool(result & kResultPass) == expected.pass,
            where + ": RESULT " + std::to_string(result) + ", model " + (expected.pass ? "pass" : "fail"));
    apb(b, true, kApbIrqStatus, kIrqAll);
    return true;
  }
  b.model.lbist_finished(expected.pass, expected.first_fail, expected.fail_cores);
  b.model.flush_passed();
  // tck was stopped in the run, so the first capture may hold an older snapshot
  b.read_status();
  return b.check_status(where);
}

// mission after an abort within the staggered flush plus 32 cycles, and the abort flush on its slots
bool abort_to_mission(Bench &b, uint64_t start, uint64_t allowance, const std::string &what) {
  const uint64_t bound = staggered_abort_bound(b) + allowance;
  if (!b.run_until([&] { return b.power.window().ended && b.pins.mission(); }, bound + 4000)) {
    b.fail(what + ": abort did not reach mission, " + b.read_status().describe());
    return false;
  }
  const PowerMonitor::Window &w = b.power.window();
  const uint64_t took = std::max(w.mission_cycle, b.pins.mission_since) - start;
  std::printf("power-abort-latency %s NUM_CORES %u MAX_CHAIN_LEN %u SHIFT_DIV %u cycles %llu bound %llu %s\n",
              what.c_str(), b.config.num_cores, b.config.max_chain_len, b.config.shift_div, (unsigned long long)took,
              (unsigned long long)bound, took <= bound ? "met" : "missed");
  b.check(took <= bound, what + ": mission " + std::to_string(took) + " cycles after the abort, bound " +
                             std::to_string(bound));
  if (w.abort_flush.shifts()) {
    // an abort in the entry flush may leave out the cores whose flush had ended
    const std::string shape = PowerMonitor::staggered_shape(w.abort_flush, w.bank, 0, false);
    b.check(shape.empty(), what + ": abort flush not staggered: " + shape);
  } else if (w.entry_start && !w.flushed_at_abort) {
    b.fail(what + ": no abort flush after the entry flush had started");
  }
  return true;
}

// abort over APB now, or the staged CONFIG abort's Update-DR now; returns the cycle it counts from
uint64_t abort_now(Bench &b, Source source) {
  if (source == Source::kCpu) {
    b.apb_start(true, kApbCommand, kCommandAbort, 0, 0xF);
    b.power.abort();
    b.model.abort();
    return b.cycle;
  }
  b.dr_update();
  b.power.abort();
  b.model.abort();
  return b.last_update;
}

uint64_t abort_allowance(Source source) { return source == Source::kTap ? kCrossing : kApbLead; }

// after an abort of a CPU run the abort-done interrupt, and no done or error
void check_cpu_abort(Bench &b, const std::string &where) {
  const uint32_t irq = wait_irq(b, kIrqAbortDoneBit);
  b.check((irq & kIrqAbortDoneBit) && !(irq & (kIrqDoneBit | kIrqErrorBit)),
          where + ": IRQ_STATUS " + std::to_string(irq) + " after the abort");
  apb(b, true, kApbIrqStatus, kIrqAll);
}

// core and group of the launch pulse without its capture in the last capture phase, or -1
int cut_launch(const PowerMonitor::Window &w, unsigned num_cores) {
  if (w.captures.empty()) return -1;
  std::vector<unsigned> pulses(4 * num_cores, 0);
  for (const PowerMonitor::Pulse &p : w.captures.back().pulses)
    for (unsigned k = 0; k < num_cores; k++)
      for (unsigned g = 0; g < 4; g++)
        if (((p.cores >> k) & 1) && ((p.groups >> g) & 1)) pulses[4 * k + g]++;
  for (unsigned bit = 0; bit < pulses.size(); bit++)
    if (pulses[bit] % 2 == 1) return int(bit);
  return -1;
}

// tests

// Review row 29: a budget below the total weight with the stagger bit clear flushes on the
// slots, and the commit is refused when a seed of every core exceeds the budget.
void power_budget_refused(Bench &b, Source owner) {
  if (!boot(b, kLcField)) return;
  const unsigned cores = b.config.num_cores;
  PowerBank bank = equal_bank(b, 0, false);
  const unsigned staggered = bank.staggered_peak(bank.all_cores());
  bank.budget = cores > 1 ? staggered + kBudgetMargin : kWeight - kBudgetMargin;
  b.check(bank.budget < bank.total() && bank.flush_staggered() && !bank.budget_accepts(),
          "bank of the refusal is not what the test means");
  LbistPlan plan = make_plan(b, {2, 1}, b.core_chain_length);
  sign(b, plan);
  load_run(b, owner, plan, bank);
  if (owner == Source::kTap && b.model.tap_bank.budget_ok() != bank.budget_accepts())
    b.fail("model and testbench disagree on the budget check");
  if (!start_run(b, owner, bank, "refused run")) return;
  const BfsModel::Entry entry = b.model.entry();
  if (!wait_session(b)) return;
  b.check(b.power.state() != PowerMonitor::kSession, "the refused bank opened an LBIST session");
  if (!b.run_until([&] { return b.power.window().ended && b.pins.mission(); }, 4000))
    return b.fail("refused run did not return to mission");
  check_staggered_entry(b, "refused run");
  print_peaks(b, b.power.window());
  const PowerMonitor::Peak flush = b.power.window().peaks["entry flush"];
  b.check(flush.load <= staggered, "entry flush load " + std::to_string(flush.load) + " above the staggered " +
                                       std::to_string(staggered));

  // refusal statuses
  if (owner == Source::kTap) {
    b.check(entry.lbist_budget_error && !entry.opens, "model does not refuse the budget");
    b.model.opened(entry);
    StatusMask mask;
    mask.refusal = true;
    b.read_status();
    b.check_status("refused budget", mask);
  } else {
    const uint32_t irq = wait_irq(b, kIrqErrorBit | kIrqDoneBit);
    b.check((irq & kIrqErrorBit) && !(irq & kIrqDoneBit), "IRQ_STATUS " + std::to_string(irq) + " after the refusal");
    const uint32_t result = apb(b, false, kApbResult);
    b.check((result & kResultConfigError) && (result & kResultBudgetError) && !(result & kResultDone),
            "RESULT " + std::to_string(result) + " after the refusal");
    apb(b, true, kApbIrqStatus, kIrqAll);
  }
  const uint32_t cores_word = read_word(b, owner, kCfgLbistCores);
  b.check(cores_word == kLbistCoresBudgetError, "LBIST_CORES " + std::to_string(cores_word) + " after the refusal");

  // one core per seed under the same budget passes, flushes and runs within it
  if (cores == 1) {
    std::printf("  [%s] one core: no seed fits a budget below its weight, so no accepted run\n", b.name.c_str());
    return;
  }
  std::vector<uint32_t> counts(std::min(cores, kLbistSeeds), 2);
  LbistPlan single = make_plan(b, counts, b.core_chain_length);
  for (unsigned i = 0; i < single.seeds_in_use; i++) single.skip[i] = bank.all_cores() & ~(1u << i);
  sign(b, single);
  for (unsigned i = 0; i < single.seeds_in_use; i++) bank.skip[i] = single.skip[i];
  bank.seeds_in_use = single.seeds_in_use;
  b.check(bank.budget_accepts(), "one core per seed does not fit the budget");
  load_run(b, owner, single, bank);
  if (!start_run(b, owner, bank, "one core per seed")) return;
  const BfsModel::Entry accepted = b.model.entry();
  if (!wait_session(b)) return;
  if (b.power.state() != PowerMonitor::kSession) return b.fail("one core per seed refused");
  if (owner == Source::kTap) b.model.opened(accepted);
  check_staggered_entry(b, "one core per seed");
  if (!finish_run(b, owner, single, "one core per seed")) return;
  const uint32_t after = read_word(b, owner, kCfgLbistCores);
  b.check(after == 0, "LBIST_CORES " + std::to_string(after) + " after the accepted run");
}

// Review row 30: the first staggered run after rst_n, aborted in its entry flush and around its
// commit while the active configuration holds reset values, flushes on the kept slots.
void power_abort_first_run(Bench &b) {
  const uint64_t flush_length = b.config.flush_length();
  unsigned hit_before = 0, hit_after = 0;
  for (Source owner : {Source::kTap, Source::kCpu}) {
    const Source source = owner;
    const std::string name = owner_name(owner);
    LbistPlan plan = make_plan(b, {2, 1}, b.core_chain_length);
    const PowerBank bank = tight_bank(b);
    auto fresh_start = [&](const std::string &label, bool stage) {
      if (!boot(b, kLcField)) return false;
      sign(b, plan);
      load_run(b, owner, plan, bank);
      if (!start_run(b, owner, bank, label)) return false;
      if (stage && source == Source::kTap) {
        // the OTP holds the pass write while the abort is shifted in, so the flush waits for it
        const double ready = b.otp.ready_probability;
        b.otp.ready_probability = 0;
        b.config_op(kCfgOpAbort, 0, 0, false);
        b.otp.ready_probability = ready;
      }
      return true;
    };

    // A run without abort gives the cycles from the first core's last flush shift to the commit,
    // seen as RESULT running, and to the first pattern.
    if (!fresh_start(name + " reference run", false)) return;
    const BfsModel::Entry entry = b.model.entry();
    if (!b.run_until([&] { return b.power.window().entry_flush.shifts() >= flush_length; }, 2 * staggered_flush(b)))
      return b.fail(name + ": end of the entry flush not reached");
    const uint64_t first_done = b.cycle;
    uint64_t commit = 0;
    for (unsigned read = 0; read < 200 && !commit; read++)
      if (apb(b, false, kApbResult) & kResultRunning) commit = b.apb.result.setup;
    if (!wait_session(b)) return;
    if (b.power.state() != PowerMonitor::kSession) return b.fail(name + ": staggered run refused");
    if (owner == Source::kTap) b.model.opened(entry);
    if (!commit) return b.fail(name + ": RESULT never showed the run");
    const int to_commit = int(commit - first_done);
    const uint64_t to_session = b.power.window().session_start - first_done;
    std::printf("  [%s] %s: RESULT running %d cycles and the first pattern %llu cycles after the first core's last "
                "flush shift\n",
                b.name.c_str(), name.c_str(), to_commit, (unsigned long long)to_session);
    finish_run(b, owner, plan, name + " reference run");

    // in the middle of the entry flush
    if (!fresh_start(name + " abort in the entry flush", true)) return;
    if (!b.run_until([&] { return b.power.window().entry_flush.shifts() > flush_length / 2; }, 2 * staggered_flush(b)))
      return b.fail(name + ": entry flush not reached");
    const uint64_t start = abort_now(b, source);
    abort_to_mission(b, start, abort_allowance(source), name + " abort in the entry flush of the first run");
    if (owner == Source::kCpu) check_cpu_abort(b, name + " entry flush");

    // Around the commit: the APB abort in every cycle near the commit, the TAP abort from a crossing
    // and a scan earlier, every third cycle.
    const int first = to_commit - (source == Source::kTap ? int(kCrossing) + 16 : 4);
    const int step = source == Source::kTap ? 3 : 1;
    for (int offset = first; offset <= to_commit + 3; offset += step) {
      if (!fresh_start(name + " abort at the commit", true)) return;
      if (!b.run_until([&] { return b.power.window().entry_flush.shifts() >= flush_length; }, 2 * staggered_flush(b)))
        return b.fail(name + ": end of the entry flush not reached");
      const uint64_t target = uint64_t(int64_t(b.cycle) + offset);
      b.run_until([&] { return b.cycle >= target; }, to_session + 64);
      const uint64_t at = abort_now(b, source);
      const std::string what = name + " abort " + std::to_string(offset) + " cycles after the first core's last flush shift";
      if (!abort_to_mission(b, at, abort_allowance(source), what)) return;
      if (b.power.window().session_start)
        hit_after++;
      else
        hit_before++;
      if (owner == Source::kCpu) check_cpu_abort(b, what);
    }
  }
  std::printf("  [%s] cover abort before the first pattern: %u, after it: %u\n", b.name.c_str(), hit_before, hit_after);
  b.check(hit_before > 0 && hit_after > 0, "the aborts did not land on both sides of the commit");
}

// APB and TAP aborts between the launch and the capture pulse of the second core of a staggered seed
void power_abort_second_core(Bench &b) {
  if (b.config.num_cores < 2) return b.fail("a second core is needed, the point has one");
  if (!boot(b, kLcManufacturing)) return;
  LbistPlan plan = make_plan(b, {40}, kShortLength);
  const PowerBank bank = tight_bank(b);
  const unsigned second = 1;
  for (Source source : {Source::kCpu, Source::kTap}) {
    const std::string name = source == Source::kCpu ? "apb" : "tap";
    bool landed = false;
    // update-to-stop latency of the TAP abort, calibrated from the last pulse of a cut capture phase
    int latency = 9 + int(kCrossing);
    const int spread[] = {0, -1, 1, -2, 2, -3, 3, -4, 4, -5, 5, -6, 6, -7, 7, -8, 8, -9, 9, -10, 10};
    for (unsigned attempt = 0; attempt < 21 && !landed; attempt++) {
      if (parse_log(b.otp.memory, b.config.attempt_slots).next_slot + 4 >= b.config.attempt_slots &&
          !boot(b, kLcManufacturing))
        return;
      sign(b, plan);
      load_run(b, Source::kTap, plan, bank);
      if (!start_run(b, Source::kTap, bank, name + " abort at the second core")) return;
      const BfsModel::Entry entry = b.model.entry();
      if (!wait_session(b) || b.power.state() != PowerMonitor::kSession) return b.fail("staggered session refused");
      b.model.opened(entry);
      // The cycle in which a tck edge is synchronized depends on its place in the clk period, so the
      // update leaves at one clk phase and without jitter, and the calibrated latency holds.
      if (source == Source::kTap) {
        b.config_op(kCfgOpAbort, 0, 0, false);
        b.align_to_clk(kAbortClkOffset);
      }
      const PowerMonitor::Window &w = b.power.window();
      if (!b.run_until([&] { return w.captures.size() >= 3 && w.captures.back().complete; }, run_limit(b, plan)))
        return b.fail("three capture phases not reached");
      const size_t n = w.captures.size();
      const uint64_t period = w.captures[n - 1].start - w.captures[n - 2].start;
      // launch of group 0 of the second core in the last complete phase
      int64_t offset = -1;
      for (const PowerMonitor::Pulse &p : w.captures[n - 1].pulses)
        if (offset < 0 && ((p.cores >> second) & 1)) offset = int64_t(p.cycle - w.captures[n - 1].start);
      if (offset < 0) return b.fail("no pulse of the second core in a capture phase");
      uint64_t launch = w.captures[n - 1].start + period + uint64_t(offset);
      const int lead = source == Source::kCpu ? int(attempt % 7) + 1 : latency + spread[attempt];
      while (int64_t(launch) - lead <= int64_t(b.cycle) + 1) launch += period;
      b.run_until([&] { return int64_t(b.cycle) + lead >= int64_t(launch); }, 2 * period);
      const uint64_t called = b.cycle;
      b.tck_jitter = false;
      const uint64_t start = abort_now(b, source);
      b.tck_jitter = true;
      if (!abort_to_mission(b, start, abort_allowance(source), name + " abort at the second core")) return;
      const int cut = cut_launch(w, b.config.num_cores);
      landed = cut >= 0 && unsigned(cut) / 4 == second;
      if (source == Source::kTap && !w.captures.empty() && !w.captures.back().complete &&
          !w.captures.back().pulses.empty())
        latency = int(w.captures.back().pulses.back().cycle - called);
      std::printf("  [%s] %s attempt %u: launch at %llu, abort from %llu, cut %s\n", b.name.c_str(), name.c_str(),
                  attempt, (unsigned long long)launch, (unsigned long long)start,
                  cut < 0 ? "no launch" : ("core " + std::to_string(cut / 4) + " group " + std::to_string(cut % 4)).c_str());
      b.model.flush_passed();
    }
    b.check(landed, "no " + name + " abort landed between a launch and a capture pulse of the second core");
  }
  b.read_status();
  b.check_status("after the aborts at the second core");
}

// a TAP session from a stagger-off bank, an apply of a stagger-on bank in it, and back
void power_bank_change(Bench &b) {
  if (!boot(b, kLcManufacturing)) return;
  const PowerBank off = equal_bank(b, 0x7FF, false);
  const PowerBank on = tight_bank(b);
  LbistPlan plan = make_plan(b, {60, 60}, b.core_chain_length);
  sign(b, plan);
  load_run(b, Source::kTap, plan, off);
  if (!start_run(b, Source::kTap, off, "stagger off")) return;
  BfsModel::Entry entry = b.model.entry();
  if (!wait_session(b) || b.power.state() != PowerMonitor::kSession) return b.fail("stagger-off session refused");
  b.model.opened(entry);

  auto change = [&](const PowerBank &bank, LbistPlan &next, const std::string &label) {
    const PowerMonitor::Window &before = b.power.window();
    if (!b.run_until([&] { return before.captures.size() >= 2; }, run_limit(b, plan))) {
      b.fail(label + ": session did not reach its second pattern");
      return false;
    }
    sign(b, next);
    load_run(b, Source::kTap, next, bank);
    b.power.watch(written_bank(b, Source::kTap, bank), bank.budget_accepts(), label);
    b.config_op(kCfgOpApply, 0, 0);
    const BfsModel::Entry applied = b.model.entry();
    if (!b.run_until([&] { return b.power.state() == PowerMonitor::kSession || b.power.window().ended; },
                     run_limit(b, plan)) ||
        b.power.state() != PowerMonitor::kSession) {
      b.fail(label + ": apply did not start the new session");
      return false;
    }
    b.model.opened(applied);
    return true;
  };

  LbistPlan staggered = make_plan(b, {60, 60}, b.core_chain_length);
  if (!change(on, staggered, "stagger on")) return;
  check_staggered_entry(b, "apply of the stagger-on bank");
  LbistPlan last = make_plan(b, {3, 2}, b.core_chain_length);
  if (!change(off, last, "stagger off again")) return;
  const PowerMonitor::Window &again = b.power.window();
  const std::string shape = PowerMonitor::full_rate_shape(again.entry_flush, b.config.num_cores, b.config.flush_length());
  b.check(shape.empty(), "apply of the stagger-off bank: entry flush not at the full rate: " + shape);
  if (!finish_run(b, Source::kTap, last, "after the change back")) return;

  // peaks by window: the staggered session on its slots, the others on every core
  for (const PowerMonitor::Window &w : b.power.windows) {
    if (w.label.rfind("stagger", 0) != 0) continue;
    const unsigned expected = w.bank.stagger ? w.bank.staggered_peak(w.bank.all_cores()) : w.bank.total();
    for (const char *phase : {"entry flush", "patterns"}) {
      const auto found = w.peaks.find(phase);
      if (found == w.peaks.end()) {
        b.fail(w.label + ": no " + phase);
        continue;
      }
      b.check(found->second.load == expected, w.label + ": " + phase + " peak " + std::to_string(found->second.load) +
                                                  ", expected " + std::to_string(expected));
    }
  }
}

// rst_n alone in a staggered session, then an access on each port in the first cycle after it
void power_rst_mid_session(Bench &b) {
  if (!boot(b, kLcManufacturing)) return;
  const PowerBank bank = tight_bank(b);
  LbistPlan plan = make_plan(b, {6, 6}, b.core_chain_length);
  sign(b, plan);
  load_run(b, Source::kTap, plan, bank);
  if (!start_run(b, Source::kTap, bank, "session cut by rst_n")) return;
  const BfsModel::Entry entry = b.model.entry();
  if (!wait_session(b) || b.power.state() != PowerMonitor::kSession) return b.fail("staggered session refused");
  b.model.opened(entry);
  const PowerMonitor::Window &w = b.power.window();
  if (!b.run_until([&] { return w.captures.size() >= 2; }, run_limit(b, plan))) return b.fail("no second pattern");
  b.run(3);
  b.assert_rst();
  b.run(4);
  b.check(b.top->quiesce_req && !b.top->core_scan_enable && b.top->core_clock_enable == 0, "core ports in reset");
  b.read_challenge(true, kLevelLbist, false);
  b.release_rst();
  b.apb_start(false, kApbId, 0, 0, 0xF);
  b.dr_update();
  if (!b.run_until([&] { return !b.apb.busy(); }, 64)) return b.fail("apb access after reset never completed");
  b.check(!b.apb.result.error && b.apb.result.data == kApbIdValue, "apb id read in the first cycle after rst_n");
  b.check(b.apb.result.setup <= b.cycle && b.apb.result.end - b.apb.result.setup <= 4,
          "apb access after rst_n took " + std::to_string(b.apb.result.end - b.apb.result.setup + 1) + " cycles");
  if (!b.wait_boot()) return;
  b.check(b.pins.mission(), "core not released after boot");

  // the boot flush runs on every core at the full rate, outside the budget
  const std::string shape = PowerMonitor::full_rate_shape(b.power.boot_flush, b.config.num_cores, b.config.flush_length());
  b.check(shape.empty(), "boot flush after rst_n: " + shape);
  std::printf("  [%s] boot flush: %u of %u cores on one edge, %llu shifts\n", b.name.c_str(), b.power.boot_peak.cores,
              b.config.num_cores, (unsigned long long)b.power.boot_flush.shifts());
  Status s = b.read_status();
  b.model.dropped = s.dropped;
  b.model.refusal = s.refusal;
  b.check_status("after rst_n in the staggered session", StatusMask{});
  b.check(!s.nonce_pending, "a challenge sent during boot was kept");

  // both banks at their reset values
  const PowerBank reset(b.config.num_cores, b.config.shift_div);
  for (Source owner : {Source::kTap, Source::kCpu})
    for (unsigned word : {unsigned(kCfgWeightBase), kCfgWeightBase + 1, kCfgSlots, kCfgBudget, kCfgLbistCores}) {
      const uint32_t seen = read_word(b, owner, word);
      const uint32_t expected = word == kCfgLbistCores ? 0 : reset.read(word);
      b.check(seen == expected, std::string(owner_name(owner)) + " word " + std::to_string(word) + " reads " +
                                    std::to_string(seen) + " after rst_n, reset value " + std::to_string(expected));
    }
  for (Source owner : {Source::kTap, Source::kCpu})
    b.check((read_word(b, owner, kCfgMode) & kModeStaggerBit) == 0,
            std::string(owner_name(owner)) + " stagger bit set after rst_n");

  // a new staggered session from a clean start
  load_run(b, Source::kTap, plan, bank);
  if (!start_run(b, Source::kTap, bank, "session after rst_n")) return;
  const BfsModel::Entry again = b.model.entry();
  if (!wait_session(b) || b.power.state() != PowerMonitor::kSession) return b.fail("session after rst_n refused");
  b.model.opened(again);
  check_staggered_entry(b, "session after rst_n");
  finish_run(b, Source::kTap, plan, "session after rst_n");
}

// trst_n alone in a staggered TAP session and in a staggered CPU run, then the TAP and APB at once
void power_trst_mid_session(Bench &b) {
  if (!boot(b, kLcField)) return;
  const PowerBank bank = tight_bank(b);
  LbistPlan plan = make_plan(b, {8, 8}, b.core_chain_length);
  sign(b, plan);
  load_run(b, Source::kTap, plan, bank);
  if (!start_run(b, Source::kTap, bank, "tap session cut by trst_n")) return;
  const BfsModel::Entry entry = b.model.entry();
  if (!wait_session(b) || b.power.state() != PowerMonitor::kSession) return b.fail("staggered session refused");
  b.model.opened(entry);
  if (!b.run_until([&] { return b.power.window().captures.size() >= 2; }, run_limit(b, plan)))
    return b.fail("no second pattern");
  const uint64_t start = b.cycle;
  b.power.abort();
  b.trst();
  b.apb_start(false, kApbStatusLo, 0, 0, 0xF);
  b.check(b.read_idcode() == kIdcode, "IDCODE after trst_n");
  b.check(b.apb.result.done && !b.apb.result.error, "apb access beside the first TAP access after trst_n");
  // trst_n reaches the system side through its synchronizer, as the other TAP reset tests allow
  if (!abort_to_mission(b, start, 2 * kCrossing + 40, "trst_n in the staggered session")) return;
  b.model.flush_passed();
  b.check_status("after trst_n in the staggered session");

  // a CPU run is not the TAP's, so trst_n leaves it running
  LbistPlan cpu_plan = make_plan(b, {4, 4}, b.core_chain_length);
  sign(b, cpu_plan);
  load_run(b, Source::kCpu, cpu_plan, bank);
  if (!start_run(b, Source::kCpu, bank, "cpu run beside trst_n")) return;
  if (!wait_session(b) || b.power.state() != PowerMonitor::kSession) return b.fail("staggered cpu run refused");
  check_staggered_entry(b, "cpu run beside trst_n");
  if (!b.run_until([&] { return b.power.window().captures.size() >= 2; }, run_limit(b, cpu_plan)))
    return b.fail("no second pattern in the cpu run");
  b.trst();
  b.check(b.read_idcode() == kIdcode, "IDCODE after trst_n in the cpu run");
  b.check(b.power.state() == PowerMonitor::kSession, "trst_n ended the cpu run");
  finish_run(b, Source::kCpu, cpu_plan, "cpu run beside trst_n");
}

// Grant to open with a staggered flush, the slow-flush exception of review row 33. The bound is
// the staggered flush plus the cycles that the full-rate budget leaves beside its own flush.
void power_grant_to_open(Bench &b) {
  if (!boot(b, kLcManufacturing)) return;
  b.configure_scan(kModeCompressed, std::min(b.config.max_chain_len, 40u));
  const PowerBank bank = equal_bank(b, 0x7FF, true);
  write_power(b, Source::kTap, bank);
  b.config_write(kCfgMode, kModeCompressed | kModeStaggerBit);
  b.model.config_write(kCfgMode, kModeCompressed | kModeStaggerBit);
  b.power.watch(written_bank(b, Source::kTap, bank), false, "compressed scan with the stagger bit");
  const uint64_t rest = b.config.grant_to_open_limit() - b.config.flush_length();
  const uint64_t bound = staggered_flush(b) + rest;
  b.authenticate(kLevelCompressed);
  b.wait_open(bound + 4000);
  const bool opened = b.pins.state() == PinChecker::kOpen;
  const uint64_t cycles = opened ? b.pins.first_strobe - b.pins.last_quiesce_rise : 0;
  std::printf("grant-to-open-staggered MAX_CHAIN_LEN %u SHIFT_DIV %u NUM_CORES %u cycles %llu bound %llu "
              "(flush %llu + %llu) full-rate limit %u %s\n",
              b.config.max_chain_len, b.config.shift_div, b.config.num_cores, (unsigned long long)cycles,
              (unsigned long long)bound, (unsigned long long)staggered_flush(b), (unsigned long long)rest,
              b.config.grant_to_open_limit(), opened && cycles <= bound ? "met" : "missed");
  if (!opened) return b.fail("pins did not open");
  b.check(cycles <= bound, "grant to open " + std::to_string(cycles) + " cycles, bound " + std::to_string(bound));
  check_staggered_entry(b, "compressed scan with the stagger bit");
  b.config_op(kCfgOpAbort, 0, 0, false);
  const uint64_t start = abort_now(b, Source::kTap);
  b.pins.closing(start + kCrossing);
  if (!abort_to_mission(b, start, kCrossing, "tap abort of the staggered compressed session")) return;
  b.pins.close();
  b.model.flush_passed();
  b.check_status("after the staggered compressed session");
}

// capture phases of a staggered run against 2D + n(8 + 3G) + (n - 1)G, and the pattern time
void power_pattern_time(Bench &b) {
  if (!boot(b, kLcManufacturing)) return;
  const unsigned cores = b.config.num_cores;
  unsigned checked = 0;
  struct Timing {
    unsigned dead, gap;
    bool stagger;
  };
  for (const Timing &t : {Timing{4, 2, true}, Timing{3, 1, true}, Timing{4, 2, false}}) {
    LbistPlan plan = make_plan(b, cores > 1 ? std::vector<uint32_t>{3, 3} : std::vector<uint32_t>{3}, kShortLength);
    plan.dead = t.dead;
    plan.gap = t.gap;
    // the second seed leaves core 0 out, so it runs n - 1 cores
    if (cores > 1) plan.skip[1] = 1;
    PowerBank bank = t.stagger ? tight_bank(b) : equal_bank(b, 0x7FF, false);
    bank.skip[1] = plan.skip[1];
    bank.seeds_in_use = plan.seeds_in_use;
    sign(b, plan);
    load_run(b, Source::kTap, plan, bank);
    if (!start_run(b, Source::kTap, bank, t.stagger ? "staggered pattern time" : "pattern time without stagger"))
      return;
    const BfsModel::Entry entry = b.model.entry();
    if (!wait_session(b) || b.power.state() != PowerMonitor::kSession) return b.fail("session refused");
    b.model.opened(entry);
    const PowerMonitor::Window &w = b.power.window();
    std::vector<PowerMonitor::CapturePhase> phases;
    size_t seen = 0;
    b.run_until(
        [&] {
          while (seen < w.captures.size() && w.captures[seen].complete) phases.push_back(w.captures[seen++]);
          return w.ended;
        },
        run_limit(b, plan));
    finish_run(b, Source::kTap, plan, "pattern time");
    uint64_t previous = 0, previous_length = 0;
    std::vector<std::string> printed;
    for (const PowerMonitor::CapturePhase &phase : phases) {
      if (phase.pulses.empty()) continue;
      unsigned running = 0;
      for (const PowerMonitor::Pulse &p : phase.pulses) running |= p.cores;
      const unsigned n = unsigned(__builtin_popcount(running));
      const uint64_t formula = t.stagger ? 2 * t.dead + n * (8 + 3 * t.gap) + (n - 1) * t.gap : 2 * t.dead + 8 + 3 * t.gap;
      const uint64_t length = phase.end - phase.start;
      // pulse order: core by core in rising order with stagger, each group a launch and a capture
      std::vector<std::pair<unsigned, unsigned>> expected;
      uint64_t at = phase.start + t.dead;
      std::string order_problem;
      size_t index = 0;
      bool first_core = true;
      for (unsigned k = 0; k < cores; k++) {
        if (t.stagger && !((running >> k) & 1)) continue;
        if (!t.stagger && k > 0) break;
        if (!first_core) at += t.gap;
        first_core = false;
        const unsigned core_set = t.stagger ? 1u << k : running;
        for (unsigned g = 0; g < 4; g++) {
          if (g) at += t.gap;
          for (unsigned pulse = 0; pulse < 2; pulse++, at++) {
            if (index >= phase.pulses.size()) {
              order_problem = "pulses missing";
              break;
            }
            const PowerMonitor::Pulse &p = phase.pulses[index++];
            if (p.cycle != at || p.cores != core_set || p.groups != (1u << g))
              order_problem = "pulse " + std::to_string(index - 1) + " at +" + std::to_string(p.cycle - phase.start) +
                              " cores " + std::to_string(p.cores) + " groups " + std::to_string(p.groups) +
                              ", expected +" + std::to_string(at - phase.start) + " cores " + std::to_string(core_set) +
                              " group " + std::to_string(g);
          }
        }
      }
      if (order_problem.empty() && index != phase.pulses.size()) order_problem = "extra pulses";
      const uint64_t period = previous ? phase.start - previous : 0;
      const uint64_t ticks = uint64_t(kShortLength) * b.config.shift_div;
      // one line for each setting and core count, and every phase that misses
      const bool same_seed = period && period < 2 * ticks + previous_length;
      const std::string key = std::to_string(t.stagger) + " " + std::to_string(t.dead) + " " +
                              std::to_string(t.gap) + " " + std::to_string(n);
      const bool first_of_kind = std::find(printed.begin(), printed.end(), key) == printed.end();
      if ((first_of_kind && (same_seed || !t.stagger)) || !order_problem.empty() || length != formula) {
        printed.push_back(key);
        std::printf("stagger-pattern-time %s SHIFT_DIV %u D %u G %u n %u capture %llu formula %llu", t.stagger ? "on" : "off",
                    b.config.shift_div, t.dead, t.gap, n, (unsigned long long)length, (unsigned long long)formula);
        if (t.stagger && same_seed)
          std::printf(" pattern %llu, L %u x SHIFT_DIV + capture %llu", (unsigned long long)period, kShortLength,
                      (unsigned long long)(ticks + previous_length));
        std::printf(" %s\n", length == formula && order_problem.empty() ? "met" : "missed");
      }
      b.check(length == formula, std::string("capture phase of ") + std::to_string(length) + " cycles with " +
                                     std::to_string(n) + " cores, formula " + std::to_string(formula));
      b.check(order_problem.empty(), "capture pulses: " + order_problem);
      // a seed ends with its unload, so only patterns of one seed follow each other this closely
      if (t.stagger && same_seed && period != ticks + previous_length)
        b.fail("pattern of " + std::to_string(period) + " cycles, " + std::to_string(ticks) + " of shift and " +
               std::to_string(length) + " of capture");
      previous = phase.start;
      previous_length = length;
      checked++;
    }
  }
  b.check(checked > 0, "no capture phase measured");
}

// peak load per edge of an LBIST run with stagger off and on at equal weights
void power_peak(Bench &b) {
  if (!boot(b, kLcManufacturing)) return;
  const unsigned cores = b.config.num_cores;
  for (bool stagger : {false, true}) {
    const PowerBank bank = equal_bank(b, 0x7FF, stagger);
    LbistPlan plan = make_plan(b, {3, 2}, b.core_chain_length);
    sign(b, plan);
    load_run(b, Source::kTap, plan, bank);
    if (!start_run(b, Source::kTap, bank, stagger ? "stagger on" : "stagger off")) return;
    const BfsModel::Entry entry = b.model.entry();
    if (!wait_session(b) || b.power.state() != PowerMonitor::kSession) return b.fail("session refused");
    b.model.opened(entry);
    if (!finish_run(b, Source::kTap, plan, "peak run")) return;
    const PowerMonitor::Window &w = b.power.window();
    const unsigned expected = stagger ? bank.staggered_peak(bank.all_cores()) : bank.total();
    std::string line;
    bool met = true;
    for (const char *phase : {"entry flush", "patterns", "exit flush"}) {
      const auto found = w.peaks.find(phase);
      const unsigned load = found == w.peaks.end() ? 0 : found->second.load;
      met = met && found != w.peaks.end() && load == expected;
      line += std::string(" ") + phase + " " + std::to_string(load) + " (" + std::to_string(load / kWeight) + "W)";
    }
    std::printf("power-peak NUM_CORES %u SHIFT_DIV %u stagger %s W %u:%s expected %u (%uW) %s\n", cores,
                b.config.shift_div, stagger ? "on" : "off", kWeight, line.c_str(), expected, expected / kWeight,
                met ? "met" : "missed");
    b.check(met, std::string("peaks with stagger ") + (stagger ? "on" : "off") + ":" + line);
  }
}

}  // namespace

void add_power_tests(std::vector<TestCase> &t) {
  t.push_back({"power_budget_refused_tap", seed_power_budget_refused_tap,
               [](Bench &b) { power_budget_refused(b, Source::kTap); }});
  t.push_back({"power_budget_refused_cpu", seed_power_budget_refused_cpu,
               [](Bench &b) { power_budget_refused(b, Source::kCpu); }});
  t.push_back({"power_abort_first_run", seed_power_abort_first_run, power_abort_first_run});
  t.push_back({"power_abort_second_core", seed_power_abort_second_core, power_abort_second_core});
  t.push_back({"power_bank_change", seed_power_bank_change, power_bank_change});
  t.push_back({"power_rst_mid_session", seed_power_rst_mid_session, power_rst_mid_session});
  t.push_back({"power_trst_mid_session", seed_power_trst_mid_session, power_trst_mid_session});
  t.push_back({"power_grant_to_open", seed_power_grant_to_open, power_grant_to_open});
  t.push_back({"power_pattern_time", seed_power_pattern_time, power_pattern_time});
  t.push_back({"power_peak", seed_power_peak, power_peak});
}

}  // namespace bfs
