#include <algorithm>
#include <cstdio>
#include <memory>
#include <random>

#include "apb_model.h"
#include "bench.h"
#include "lbist_checker.h"
#include "tests.h"
#include "wrapper_env.h"

namespace bfs {

namespace {

// seed tables, stimulus and register patterns
constexpr uint64_t seed_stagger_table = 0x57A60001;
constexpr uint64_t seed_diagnosis_table = 0x57A60002;
constexpr uint64_t seed_budget_table = 0x57A60003;
constexpr uint64_t seed_refusal_table = 0x57A60004;
constexpr uint64_t seed_infield_table = 0x57A60005;
constexpr uint64_t seed_live_terminals = 0x57A60006;
constexpr uint64_t seed_mission_before = 0x57A60007;
constexpr uint64_t seed_mission_after = 0x57A60008;
constexpr uint64_t seed_register_patterns = 0x57A60009;
constexpr uint64_t seed_lock_table = 0x57A6000A;

constexpr unsigned kMissionWords = 24;
constexpr uint32_t kIrqDoneBit = 1u << kIrqDone;
constexpr uint32_t kIrqErrorBit = 1u << kIrqError;
// the core whose chain the diagnosis test breaks, where the point has it
constexpr unsigned kDiagnosedCore = 2;
// weights of the budget tests, core k gets the base plus k steps
constexpr unsigned kWeightBase = 20;
constexpr unsigned kWeightStep = 7;

unsigned bank_address(unsigned word) { return kApbBank + 4 * word; }

std::string hex_value(uint32_t value) {
  char text[16];
  std::snprintf(text, sizeof text, "0x%08x", value);
  return text;
}

// power-aware words of one bank
struct PowerWords {
  bool stagger = false;
  std::vector<unsigned> slots;
  std::vector<unsigned> weights;
  unsigned budget = kCfgBudgetMask;

  uint32_t slots_word() const {
    uint32_t word = 0;
    for (unsigned k = 0; k < slots.size(); k++) word |= (slots[k] & 7) << (kSlotBits * k);
    return word;
  }
  uint32_t weight_word(unsigned index) const {
    uint32_t word = 0;
    for (unsigned k = 4 * index; k < weights.size() && k < 4 * index + 4; k++)
      word |= (weights[k] & 0xFF) << (kWeightBits * (k % 4));
    return word;
  }
};

PowerWords reset_words(const Bench &b) {
  PowerWords words;
  for (unsigned k = 0; k < b.config.num_cores; k++) {
    words.slots.push_back(k % b.config.shift_div);
    words.weights.push_back(0);
  }
  return words;
}

struct StaggerEnv {
  Bench &b;
  WrapperEnv w;
  std::shared_ptr<LbistChecker> checker = std::make_shared<LbistChecker>();
  ConfigBank cpu_bank;
  uint32_t irq_status = 0;

  explicit StaggerEnv(Bench &bench) : b(bench), w(bench), cpu_bank(bench.config) {
    auto lbist = checker;
    b.monitors.push_back([lbist](Bench &bb) { lbist->sample(bb); });
  }

  unsigned cores() const { return b.config.num_cores; }
  unsigned all() const { return (1u << cores()) - 1; }
  Codes intest() const { return uniform_codes(cores(), kWpIntest); }

  // seeds and counts of a table, an L that holds the longest WP_INTEST chain, and one chain masked
  LbistPlan plan(const std::vector<uint32_t> &counts, uint64_t seed) {
    LbistPlan p = w.lbist_plan(counts, w.session_length(intest()), seed);
    p.mask[b.config.num_chains / 2 + 1] = 1;
    return p;
  }

  LbistOutcome predict(const LbistPlan &p, const Bits &stuck = {}) {
    return w.predict_lbist(p, intest(), ComplexFaults{}, stuck);
  }

  void sign(LbistPlan &p) {
    const LbistOutcome clean = predict(p);
    for (unsigned i = 0; i < clean.signatures.size(); i++) p.signatures[i] = clean.signatures[i];
  }

  // TAP bank

  void write_tap(unsigned address, uint32_t data) {
    b.config_write(address, data);
    b.model.config_write(address, data);
  }

  uint32_t read_tap(unsigned address) {
    uint32_t data = 0;
    b.config_read(address, data);
    return data;
  }

  void load_tap(const LbistPlan &p, const PowerWords &power) {
    w.set_tap_codes(intest());
    for (auto [address, data] : p.table_words(b.config.num_chains)) write_tap(address, data);
    write_tap(kCfgScan, p.length | (b.config.min_fill() << 16));
    write_tap(kCfgTiming, p.dead | (p.gap << 8) | (64u << 16));
    write_tap(kCfgWeightBase, power.weight_word(0));
    write_tap(kCfgWeightBase + 1, power.weight_word(1));
    write_tap(kCfgSlots, power.slots_word());
    write_tap(kCfgBudget, power.budget);
    write_tap(kCfgMode, kModeLbist | (power.stagger ? kModeStaggerBit : 0));
  }

  // CPU bank over APB

  ApbAgent::Result apb(bool write, unsigned address, uint32_t data = 0, unsigned strobe = 0xF) {
    b.run_until([&] { return !b.apb.busy(); }, 64);
    b.apb_start(write, address, data, 0, strobe);
    b.run_until([&] { return !b.apb.busy(); }, 64);
    if (!b.apb.result.done) b.fail("APB access to " + hex_value(address) + " never completed");
    return b.apb.result;
  }

  void write_cpu(unsigned word, uint32_t data) {
    const ApbAgent::Result r = apb(true, bank_address(word), data);
    b.check(!r.error, "APB write of CPU bank word " + hex_value(word) + " raised pslverr");
    cpu_bank.write(word, data);
  }

  void load_cpu(const LbistPlan &p, const PowerWords &power, const Codes &codes) {
    for (auto [address, data] : p.table_words(b.config.num_chains)) write_cpu(address, data);
    write_cpu(kCfgScan, p.length | (b.config.min_fill() << 16));
    write_cpu(kCfgTiming, p.dead | (p.gap << 8) | (64u << 16));
    write_cpu(kCfgWrapper, codes_word(codes));
    write_cpu(kCfgWeightBase, power.weight_word(0));
    write_cpu(kCfgWeightBase + 1, power.weight_word(1));
    write_cpu(kCfgSlots, power.slots_word());
    write_cpu(kCfgBudget, power.budget);
    write_cpu(kCfgMode, kModeLbist | (power.stagger ? kModeStaggerBit : 0));
  }

  uint64_t run_limit(const LbistPlan &p) const {
    const uint64_t div = b.config.shift_div;
    const uint64_t capture = 2 * p.dead + cores() * (8 + 4 * p.gap) + 16;
    const uint64_t pattern = p.length * div + capture;
    return p.total() * pattern + p.seeds_in_use * (p.length * div + 32) + 3 * b.config.flush_length() * div +
           b.config.grant_to_open_limit() + 8000;
  }

  // TAP runs

  // a grant of level 1, or an apply under the live grant, into the TAP bank's LBIST run, up to mission
  bool tap_run(const LbistOutcome &expected, const std::string &where, bool apply) {
    const LbistPlan p = LbistPlan::from_bank(b.model.tap_bank, b.config.num_chains);
    const BfsModel::Entry entry = apply ? b.model.entry() : BfsModel::Entry{};
    if (apply) {
      b.config_op(kCfgOpApply, 0, 0);
    } else if (!b.authenticate(kLevelLbist)) {
      return false;
    }
    b.pins.close();
    checker->arm(b, p, 0, intest());
    const BfsModel::Entry opened = apply ? entry : b.model.entry();
    if (!opened.opens) {
      b.fail(where + ": model refuses the entry");
      return false;
    }
    if (!b.run_until([&] { return checker->state() == LbistChecker::kFinished; }, run_limit(p))) {
      b.fail(where + ": run did not reach mission, " + b.read_status().describe());
      return false;
    }
    b.check(checker->completed, where + ": run stopped before its last seed");
    b.model.opened(opened);
    b.model.lbist_finished(expected.pass, expected.first_fail, expected.fail_cores);
    b.model.flush_passed();
    w.expect_mission(where);
    std::printf("  [%s] %s: %u seeds, %llu shifts and %llu captures checked, run %llu cycles, %s\n", b.name.c_str(),
                where.c_str(), p.seeds_in_use, (unsigned long long)checker->shifts_checked,
                (unsigned long long)checker->captures_checked,
                (unsigned long long)(checker->run_end - checker->run_start), expected.pass ? "pass" : "fail");
    return w.check_status(where, WrapperFlags{});
  }

  // A TAP entry that the commit refuses: mission through the WIR check, no run. The codes are
  // refused before any load, the seed table and the budget at the commit after the load.
  bool tap_refused(const std::string &where, bool apply, const WrapperFlags &flags, unsigned loads) {
    const BfsModel::Entry before = b.model.entry();
    const size_t mark = w.port->mark();
    const size_t falls = w.port->falls.size();
    const uint64_t start = b.cycle;
    if (apply) {
      b.config_op(kCfgOpApply, 0, 0);
    } else if (!b.authenticate(kLevelLbist)) {
      return false;
    }
    b.pins.close();
    const BfsModel::Entry entry = apply ? before : b.model.entry();
    const uint64_t limit = 3 * uint64_t(b.config.flush_length()) * b.config.shift_div + 8000;
    if (!b.run_until([&] { return b.pins.mission() && b.pins.mission_since > start && b.pins.last_quiesce_rise > start; },
                     limit)) {
      b.fail(where + ": refused commit did not return to mission");
      return false;
    }
    b.check(!entry.opens, where + ": the model opens the session");
    b.model.opened(entry);
    expect_refusal_path(where, mark, falls, loads);
    StatusMask mask;
    mask.refusal = true;
    return w.check_status(where, flags, mask);
  }

  void expect_refusal_path(const std::string &where, size_t mark, size_t falls, unsigned loads) {
    unsigned checks = 0, seen = 0;
    for (const WspOperation &op : w.port->since(mark)) {
      if (op.kind == WspOperation::kLoad) {
        seen++;
        b.check(op.complete && op.passed, where + ": the load before the commit failed");
      }
      if (op.kind == WspOperation::kCheck) {
        checks++;
        b.check(op.complete && op.passed, where + ": a WIR check failed");
      }
    }
    b.check(checks >= 2, where + ": " + std::to_string(checks) + " WIR checks, expected the entry flush's and the refusal's");
    b.check(seen == loads, where + ": " + std::to_string(seen) + " instruction loads, expected " + std::to_string(loads));
    b.check(w.port->falls.size() == falls + 1,
            where + ": the override fell " + std::to_string(w.port->falls.size() - falls) + " times");
    w.expect_mission(where);
  }

  // the LBIST results over CONFIG and APB against the model, with the CPU's refusal code
  void check_results(const std::string &where, unsigned run_refusal = 0) {
    const uint32_t cores_word = read_tap(kCfgLbistCores);
    b.check(cores_word == b.model.lbist_cores_word(), where + ": LBIST_CORES over CONFIG " + hex_value(cores_word) +
                                                          ", expected " + hex_value(b.model.lbist_cores_word()));
    const ApbAgent::Result window = apb(false, bank_address(kCfgLbistCores));
    b.check(!window.error && window.data == b.model.lbist_cores_word(),
            where + ": LBIST_CORES in the CPU bank window " + hex_value(window.data));
    ApbModel registers(b.model);
    registers.run_refusal_code = run_refusal;
    const ApbAgent::Result result = apb(false, kApbResult);
    b.check(!result.error && result.data == registers.result_word(),
            where + ": RESULT " + hex_value(result.data) + ", expected " + hex_value(registers.result_word()));
  }

  // CONFIG abort of a grant that has no session
  bool end_grant(const std::string &where) {
    b.config_op(kCfgOpAbort, 0, 0);
    b.model.abort();
    Status released;
    if (!b.wait_status([](const Status &st) { return !st.granted && st.owner == kOwnerNone && !st.transition_busy; },
                       released)) {
      b.fail(where + ": the TAP grant did not end, " + released.describe());
      return false;
    }
    return b.run_until([&] { return b.pins.mission(); }, uint64_t(b.config.flush_length()) * b.config.shift_div + 4000);
  }

  // CPU runs

  struct CpuOutcome {
    bool done = false;
    bool error = false;
    uint32_t irq = 0;
  };

  // COMMAND run of the CPU bank, up to its done or error interrupt
  CpuOutcome cpu_run(const std::string &where, bool commit_expected) {
    CpuOutcome outcome;
    apb(true, kApbIrqStatus, kIrqAll);
    apb(true, kApbIrqEnable, kIrqDoneBit | kIrqErrorBit);
    const LbistPlan p = LbistPlan::from_bank(cpu_bank, b.config.num_chains);
    const ApbAgent::Result command = apb(true, kApbCommand, kCommandRun);
    b.check(!command.error, where + ": COMMAND run raised pslverr");
    if (commit_expected) checker->arm(b, p, 0, cpu_bank.wir_codes());
    const uint64_t deadline = b.cycle + run_limit(p);
    while (b.cycle < deadline) {
      b.run(128);
      const uint32_t irq = apb(false, kApbIrqStatus).data;
      if (irq & (kIrqDoneBit | kIrqErrorBit)) {
        outcome.irq = irq;
        outcome.done = irq & kIrqDoneBit;
        outcome.error = irq & kIrqErrorBit;
        b.check(b.top->irq_o, where + ": irq_o low with IRQ_STATUS " + hex_value(irq));
        break;
      }
    }
    if (!outcome.done && !outcome.error) b.fail(where + ": CPU run did not end");
    if (commit_expected) {
      b.run_until([&] { return checker->state() == LbistChecker::kFinished; }, 400);
      b.check(checker->completed, where + ": the run did not finish every seed at the core ports");
    }
    apb(true, kApbIrqStatus, kIrqAll);
    apb(true, kApbIrqEnable, 0);
    return outcome;
  }
};

LbistPlan one_core_per_seed(StaggerEnv &s, unsigned seeds, uint64_t table_seed, unsigned left_out = 0) {
  std::vector<uint32_t> counts(seeds);
  for (unsigned i = 0; i < seeds; i++) counts[i] = 1 + i % 2;
  LbistPlan p = s.plan(counts, table_seed);
  unsigned core = 0;
  for (unsigned i = 0; i < seeds; i++) {
    // a core left out of every seed is skipped in the rotation, unless it is the only one
    while (s.cores() > 1 && ((left_out >> core) & 1)) core = (core + 1) % s.cores();
    p.skip[i] = s.all() & ~(1u << core);
    core = (core + 1) % s.cores();
  }
  return p;
}

// tests

// Seeds run on every core with stagger off, then with stagger on at the reset slots and at slots
// that pair cores on one edge, one slot past the last edge. Every run passes with the model's
// signatures, which are the same with and without stagger.
void stagger_signatures(Bench &b) {
  StaggerEnv s(b);
  if (!boot(b, kLcField)) return;
  LbistPlan p = s.plan({2, 1, 3}, seed_stagger_table);
  p.skip[1] = s.cores() > 1 ? 1u << (s.cores() - 1) : 0;
  s.sign(p);
  LbistPlan staggered = p;
  staggered.stagger = true;
  const LbistOutcome off = s.predict(p), on = s.predict(staggered);
  b.check(off.signatures == on.signatures, "model signatures differ with stagger on and off");
  b.check(off.pass && on.pass, "model fails its own signatures");

  PowerWords power = reset_words(b);
  s.load_tap(p, power);
  if (!s.tap_run(off, "stagger off", false)) return;

  power.stagger = true;
  s.write_tap(kCfgMode, kModeLbist | kModeStaggerBit);
  if (!s.tap_run(on, "stagger on, reset slots", true)) return;

  // reversed slots, with the last core's slot at 7 to stand for the last edge
  for (unsigned k = 0; k < s.cores(); k++) power.slots[k] = (s.cores() - 1 - k) % b.config.shift_div;
  power.slots[s.cores() - 1] = 7;
  s.write_tap(kCfgSlots, power.slots_word());
  b.check(s.read_tap(kCfgSlots) == b.model.config_read(kCfgSlots), "SLOTS read-back differs from the model");
  if (!s.tap_run(on, "stagger on, reversed slots", true)) return;
  s.check_results("after the staggered runs");
}

// One core per seed with a stuck-at-0 cell in a chain of one core: exactly the seeds of that core
// fail and lbist_fail_cores names it. With that core left out of every seed, no signature changes.
void stagger_diagnosis(Bench &b) {
  StaggerEnv s(b);
  if (!boot(b, kLcField)) return;
  const unsigned core = std::min(kDiagnosedCore, s.cores() - 1);
  const unsigned per = b.config.num_chains / s.cores();
  const unsigned chain = core * per + per / 2 + 1;
  Bits stuck(b.config.num_chains, 0);
  stuck[chain] = 1;

  LbistPlan p = one_core_per_seed(s, std::min(s.cores(), 8u), seed_diagnosis_table);
  s.sign(p);
  p.stagger = true;
  const LbistOutcome faulty = s.predict(p, stuck);
  std::vector<unsigned> expected_failed;
  for (unsigned i = 0; i < p.seeds_in_use; i++)
    if (!((p.skip[i] >> core) & 1)) expected_failed.push_back(i);
  b.check(faulty.failed == expected_failed, "model fails other seeds than those of core " + std::to_string(core));
  b.check(faulty.fail_cores == 1u << core, "model names cores " + std::to_string(faulty.fail_cores));

  for (unsigned w = 0; w < 16; w++) b.top->stuck_mask[w] = b.top->stuck_value[w] = 0;
  b.top->stuck_mask[chain / 32] = 1u << (chain % 32);
  PowerWords power = reset_words(b);
  power.stagger = true;
  s.load_tap(p, power);
  std::printf("  [%s] stuck-at-0 in chain %u of core %u: model fails %zu of %u seeds, first %u\n", b.name.c_str(),
              chain, core, faulty.failed.size(), p.seeds_in_use, faulty.first_fail);
  if (!s.tap_run(faulty, "one core per seed with the stuck cell", false)) return;
  s.check_results("after the failing run");

  if (s.cores() < 2) return;
  LbistPlan without = one_core_per_seed(s, std::min(s.cores() - 1, 8u), seed_diagnosis_table + 1, 1u << core);
  s.sign(without);
  without.stagger = true;
  const LbistOutcome hidden = s.predict(without, stuck);
  b.check(hidden.pass, "the model sees the stuck cell of a core left out of every seed");
  s.load_tap(without, power);
  if (!s.tap_run(hidden, "core " + std::to_string(core) + " left out of every seed", true)) return;
  s.check_results("after the run without the faulty core");
  for (unsigned w = 0; w < 16; w++) b.top->stuck_mask[w] = 0;
}

// weights, and a table of S seeds: S = 1 runs every core with stagger on; S = 16 runs two cores a
// seed with stagger off, where the seeds set the peak and the budget below the total weight
// staggers the flush
struct BudgetCase {
  LbistPlan plan;
  PowerWords power;
  unsigned peak = 0;
};

BudgetCase budget_case(StaggerEnv &s, unsigned seeds) {
  Bench &b = s.b;
  BudgetCase c;
  c.power = reset_words(b);
  for (unsigned k = 0; k < s.cores(); k++) c.power.weights[k] = kWeightBase + kWeightStep * k;
  c.power.stagger = seeds == 1;
  std::vector<uint32_t> counts(seeds, 1);
  c.plan = s.plan(counts, seed_budget_table + seeds);
  if (seeds > 1)
    for (unsigned i = 0; i < seeds; i++) {
      const unsigned a = i % s.cores(), second = (i + 1) % s.cores();
      c.plan.skip[i] = s.all() & ~((1u << a) | (1u << second));
    }
  s.sign(c.plan);
  // the peak from the model's bank, with the budget that staggers the flush where it is below the total
  ConfigBank bank(b.config);
  for (auto [address, data] : c.plan.table_words(b.config.num_chains)) bank.write(address, data);
  bank.write(kCfgWeightBase, c.power.weight_word(0));
  bank.write(kCfgWeightBase + 1, c.power.weight_word(1));
  bank.write(kCfgMode, kModeLbist | (c.power.stagger ? kModeStaggerBit : 0));
  unsigned peak = 0;
  for (unsigned budget = 1; budget <= kCfgBudgetMask && !peak; budget++) {
    bank.write(kCfgBudget, budget);
    if (bank.budget_ok()) peak = budget;
  }
  c.peak = peak;
  return c;
}

void budget_tap(Bench &b, unsigned seeds) {
  StaggerEnv s(b);
  if (!boot(b, kLcField)) return;
  BudgetCase c = budget_case(s, seeds);
  if (!c.peak) return b.fail("no budget passes the model's check");
  std::printf("  [%s] %u seeds, stagger %s: peak %u of a total weight %u\n", b.name.c_str(), seeds,
              c.power.stagger ? "on" : "off", c.peak, s.cores() * kWeightBase + kWeightStep * s.cores() * (s.cores() - 1) / 2);

  // one below the peak is refused
  c.power.budget = c.peak - 1;
  s.load_tap(c.plan, c.power);
  b.check(!b.model.tap_bank.budget_ok(), "model accepts a budget below the peak");
  WrapperFlags none;
  if (!s.tap_refused("budget one below the peak", false, none, 1)) return;
  b.check(b.model.lbist_config_error && b.model.lbist_budget_error, "model does not flag the refusal");
  b.check(b.model.refusal == kRefuseNotAllowed, "model refusal " + std::to_string(b.model.refusal));
  s.check_results("after the budget refusal");

  // the peak itself is accepted under the same grant
  s.write_tap(kCfgBudget, c.peak);
  const LbistOutcome expected = s.predict(c.plan);
  if (!s.tap_run(expected, "budget equal to the peak", true)) return;
  s.check_results("after the accepted run");
}

void budget_cpu(Bench &b, unsigned seeds) {
  StaggerEnv s(b);
  if (!boot(b, kLcField)) return;
  BudgetCase c = budget_case(s, seeds);
  if (!c.peak) return b.fail("no budget passes the model's check");

  c.power.budget = c.peak - 1;
  s.load_cpu(c.plan, c.power, s.intest());
  b.check(!s.cpu_bank.budget_ok(), "model accepts a budget below the peak");
  size_t mark = s.w.port->mark();
  size_t falls = s.w.port->falls.size();
  StaggerEnv::CpuOutcome run = s.cpu_run("budget one below the peak", false);
  b.check(run.error && !run.done, "refused run: IRQ_STATUS " + hex_value(run.irq) + ", expected the error alone");
  s.expect_refusal_path("budget one below the peak", mark, falls, 1);
  b.model.lbist_config_error = true;
  b.model.lbist_budget_error = true;
  s.check_results("after the budget refusal");
  b.check_status("after the budget refusal");

  s.write_cpu(kCfgBudget, c.peak);
  mark = s.w.port->mark();
  run = s.cpu_run("budget equal to the peak", true);
  b.check(run.done && !run.error, "accepted run: IRQ_STATUS " + hex_value(run.irq) + ", expected done alone");
  const LbistOutcome expected = s.predict(c.plan);
  b.model.lbist_config_error = false;
  b.model.lbist_budget_error = false;
  b.model.lbist_finished(expected.pass, expected.first_fail, expected.fail_cores);
  s.w.expect_mission("after the accepted run");
  s.check_results("after the accepted run");
  b.check_status("after the accepted run");
}

// a seed that leaves every core out is refused whatever the budget
void budget_all_left_out(Bench &b) {
  StaggerEnv s(b);
  if (!boot(b, kLcField)) return;
  LbistPlan p = s.plan({1, 2}, seed_refusal_table);
  p.skip[1] = s.all();
  s.sign(p);
  PowerWords power = reset_words(b);
  s.load_tap(p, power);
  b.check(!b.model.tap_bank.budget_ok(), "model accepts a seed with every core left out");
  if (!s.tap_refused("seed 1 leaves every core out", false, WrapperFlags{}, 1)) return;
  s.check_results("after the refusal");

  // a seed beyond S may leave every core out
  p.seeds_in_use = 1;
  s.load_tap(p, power);
  if (!s.tap_run(s.predict(p), "the same seed beyond S", true)) return;
  s.check_results("after the run");
}

// WP_EXTEST in an LBIST session is refused for the TAP and the CPU, and still opens compressed scan
void extest_in_lbist(Bench &b) {
  StaggerEnv s(b);
  if (!boot(b, kLcManufacturing)) return;
  const Codes codes = one_core(s.cores(), s.cores() - 1, kWpExtest, kWpIntest);
  LbistPlan p = s.plan({1}, seed_refusal_table + 1);
  s.sign(p);
  PowerWords power = reset_words(b);
  s.load_tap(p, power);
  s.w.set_tap_codes(codes);
  b.check(!BfsModel::wrapper_codes_allowed(kModeLbist, codes), "model allows WP_EXTEST in LBIST");
  b.check(BfsModel::wrapper_codes_allowed(kModeCompressed, codes), "model refuses WP_EXTEST in compressed scan");
  WrapperFlags refused;
  refused.config_error = true;
  if (!s.tap_refused("TAP LBIST with " + codes_text(codes), false, refused, 0)) return;
  b.check(!b.model.lbist_config_error, "model sets lbist_config_error for refused codes");

  // the grant outlives the refusal, so the TAP gives it up before the CPU asks
  if (!s.end_grant("after the TAP refusal")) return;

  // the CPU run
  s.load_cpu(p, power, codes);
  const size_t mark = s.w.port->mark();
  const size_t falls = s.w.port->falls.size();
  const StaggerEnv::CpuOutcome run = s.cpu_run("CPU LBIST with " + codes_text(codes), false);
  b.check(run.error && !run.done, "refused CPU run: IRQ_STATUS " + hex_value(run.irq));
  s.expect_refusal_path("CPU LBIST with " + codes_text(codes), mark, falls, 0);
  b.model.wrapper_config_error = true;
  s.w.check_status("after the refused CPU run", refused);

  // compressed scan still opens with the same codes, and clears the error
  if (!s.w.open_scan(kModeCompressed, codes)) return;
  s.w.run_patterns(1);
  s.w.check_status("compressed scan with " + codes_text(codes), WrapperFlags{});
  s.w.abort_tap("end of the compressed session");
}

// An in-field run of four seeds, one core each with stagger on, while the logic around core 0
// drives new values on its terminals in every cycle. The signatures written before the run come
// from the model, which never reads a terminal, and the run passes. Mission traffic follows.
void infield_live_terminals(Bench &b) {
  StaggerEnv s(b);
  if (!boot(b, kLcField)) return;
  s.w.mission_traffic("mission before the run", kMissionWords, seed_mission_before);
  LbistPlan p = one_core_per_seed(s, 4, seed_infield_table);
  p.stagger = true;
  s.sign(p);
  PowerWords power = reset_words(b);
  power.stagger = true;
  s.load_cpu(p, power, s.intest());

  auto live = std::make_shared<bool>(true);
  auto changes = std::make_shared<uint64_t>(0);
  auto rng = std::make_shared<std::mt19937_64>(seed_live_terminals);
  Bench *bench = &b;
  // the logic around core 0 drives it only while the core is quiesced, so that mission after the
  // run starts from the flushed state the model predicts
  b.drivers.push_back([live, changes, rng, bench] {
    if (!*live) return;
    auto &top = *bench->top;
    if (!top.quiesce_req) {
      top.mission_valid = 0;
      top.mission_data = 0;
      top.secret_load = 0;
      return;
    }
    const uint64_t value = (*rng)();
    const uint32_t data = uint32_t(value >> 8);
    if (data != top.mission_data) ++*changes;
    top.mission_valid = value & 1;
    top.mission_data = data;
    top.secret_load = (value >> 1) & 1;
  });
  const StaggerEnv::CpuOutcome run = s.cpu_run("in-field run with live terminals", true);
  *live = false;
  b.top->mission_valid = 0;
  b.top->mission_data = 0;
  b.top->secret_load = 0;
  b.run(4);
  std::printf("  [%s] core 0 terminals changed in %llu cycles of the run\n", b.name.c_str(),
              (unsigned long long)*changes);
  b.check(run.done && !run.error, "in-field run: IRQ_STATUS " + hex_value(run.irq) + ", expected done alone");
  const LbistOutcome expected = s.predict(p);
  b.model.lbist_finished(expected.pass, expected.first_fail, expected.fail_cores);
  const ApbAgent::Result result = s.apb(false, kApbResult);
  b.check((result.data & 3) == 3, "in-field run: RESULT " + hex_value(result.data) + ", expected done and pass");
  s.check_results("after the in-field run");
  s.w.expect_mission("after the in-field run");
  s.w.mission_traffic("mission after the run", kMissionWords, seed_mission_after);
  b.check_status("after the mission traffic");
}

// Reset values, full and strobed writes, fields of cores beyond NUM_CORES and the read-only word
// in both banks, then the locks: a CONFIG write in the entry flush and an APB write after the
// COMMAND run are refused, and the runs use the old words.
void stagger_register_words(Bench &b) {
  StaggerEnv s(b);
  if (!boot(b, kLcField)) return;
  ApbModel registers(b.model);
  const std::vector<unsigned> words = {kCfgMode, kCfgWeightBase, kCfgWeightBase + 1, kCfgCountBase, kCfgCountBase + 15,
                                       kCfgSlots, kCfgBudget, kCfgLbistCores};
  auto compare = [&](const std::string &where) {
    for (unsigned word : words) {
      const uint32_t tap = s.read_tap(word);
      b.check(tap == b.model.config_read(word), where + ": CONFIG word " + hex_value(word) + " reads " + hex_value(tap) +
                                                    ", expected " + hex_value(b.model.config_read(word)));
      const ApbModel::Expect e = registers.read(bank_address(word));
      const ApbAgent::Result cpu = s.apb(false, bank_address(word));
      b.check(cpu.error == e.error && ((cpu.data ^ e.data) & e.mask) == 0,
              where + ": CPU bank word " + hex_value(word) + " reads " + hex_value(cpu.data) + ", expected " +
                  hex_value(e.data));
    }
  };
  compare("reset values");
  b.check(b.model.config_read(kCfgBudget) == kCfgBudgetMask && b.model.config_read(kCfgMode) == 0,
          "model reset values of BUDGET and MODE");

  // every bit written, in both banks
  for (unsigned word : words) {
    s.write_tap(word, 0xFFFFFFFF);
    const ApbModel::Expect e = registers.write(bank_address(word), 0xFFFFFFFF, 0xF);
    const ApbAgent::Result r = s.apb(true, bank_address(word), 0xFFFFFFFF);
    b.check(r.error == e.error, "APB write of all ones to word " + hex_value(word) + (r.error ? " raised" : " without") +
                                    " pslverr");
  }
  compare("all ones written");

  // strobed APB writes and random CONFIG writes
  std::mt19937_64 rng(seed_register_patterns);
  for (unsigned round = 0; round < 3; round++) {
    for (unsigned word : words) {
      const uint32_t data = uint32_t(rng());
      const unsigned strobe = unsigned(rng() % 16);
      s.write_tap(word, uint32_t(rng()));
      registers.write(bank_address(word), data, strobe);
      const ApbAgent::Result r = [&] {
        b.run_until([&] { return !b.apb.busy(); }, 64);
        b.apb_start(true, bank_address(word), data, 0, strobe);
        b.run_until([&] { return !b.apb.busy(); }, 64);
        return b.apb.result;
      }();
      b.check(r.error == (word == kCfgLbistCores), "strobed write to word " + hex_value(word) + " pslverr " +
                                                       std::to_string(r.error));
    }
    compare("strobed round " + std::to_string(round));
  }

  // Locks: a run of one seed from each bank with a zero budget written while the bank is locked.
  // The CONFIG write is staged while the OTP holds the attempt and updated once quiesce_req has
  // risen, so that it lands in the entry flush at every point.
  LbistPlan p = s.plan({1}, seed_lock_table);
  s.sign(p);
  PowerWords power = reset_words(b);
  s.load_tap(p, power);
  const Challenge before = b.request_challenge(kLevelLbist);
  Challenge now;
  if (!b.poll_challenge(before.serial, now)) return b.fail("no nonce for the locked-bank run");
  const AesBlock tag = expected_response(b.model.personality().test_key, now.nonce, now.device_id, kLevelLbist);
  const double ready = b.otp.ready_probability;
  b.otp.ready_probability = 0;
  b.send_response(tag);
  b.model.response(tag);
  b.config_op(kCfgOpWrite, kCfgBudget, 0, false);
  b.otp.ready_probability = ready;
  const BfsModel::Entry entry = b.model.entry();
  s.checker->arm(b, p, 0, s.intest());
  if (!b.run_until([&] { return bool(b.top->quiesce_req); }, 4000)) return b.fail("the run did not start");
  b.dr_update();
  b.check(!b.model.config_write(kCfgBudget, 0), "model takes a write to the locked TAP bank");
  if (!b.run_until([&] { return s.checker->state() == LbistChecker::kFinished; }, s.run_limit(p)))
    return b.fail("TAP run with the refused write did not end");
  b.model.opened(entry);
  const LbistOutcome expected = s.predict(p);
  b.model.lbist_finished(expected.pass, expected.first_fail, expected.fail_cores);
  b.model.flush_passed();
  StatusMask mask;
  mask.refusal = true;
  b.check(b.read_status().cfg_write_refused, "cfg_write_refused clear after the write in the entry flush");
  s.w.check_status("after the TAP run with the refused write", WrapperFlags{}, mask);
  b.check(s.read_tap(kCfgBudget) == kCfgBudgetMask, "BUDGET changed by the refused CONFIG write");

  if (!s.end_grant("after the TAP run")) return;
  s.cpu_bank = registers.cpu_bank;
  s.load_cpu(p, power, s.intest());
  s.apb(true, kApbIrqStatus, kIrqAll);
  const ApbAgent::Result command = s.apb(true, kApbCommand, kCommandRun);
  b.check(!command.error, "COMMAND run raised pslverr");
  s.checker->arm(b, p, 0, s.intest());
  const ApbAgent::Result locked = s.apb(true, bank_address(kCfgBudget), 0);
  b.check(locked.error, "APB write to BUDGET of the locked CPU bank without pslverr");
  if (!b.run_until([&] { return s.checker->state() == LbistChecker::kFinished; }, s.run_limit(p)))
    return b.fail("CPU run with the refused write did not end");
  b.run(64);
  const uint32_t irq = s.apb(false, kApbIrqStatus).data;
  b.check((irq & 3) == kIrqDoneBit, "CPU run with the refused write: IRQ_STATUS " + hex_value(irq));
  const ApbAgent::Result budget = s.apb(false, bank_address(kCfgBudget));
  b.check(budget.data == kCfgBudgetMask, "BUDGET of the CPU bank " + hex_value(budget.data) + " after the refused write");
  s.apb(true, kApbIrqStatus, kIrqAll);
}

}  // namespace

void add_stagger_tests(std::vector<TestCase> &t) {
  t.push_back({"stagger_signatures", 0x5A01, stagger_signatures});
  t.push_back({"stagger_diagnosis", 0x5A02, stagger_diagnosis});
  t.push_back({"stagger_budget_tap_one_seed", 0x5A03, [](Bench &b) { budget_tap(b, 1); }});
  t.push_back({"stagger_budget_tap_sixteen_seeds", 0x5A04, [](Bench &b) { budget_tap(b, kLbistSeeds); }});
  t.push_back({"stagger_budget_cpu_one_seed", 0x5A05, [](Bench &b) { budget_cpu(b, 1); }});
  t.push_back({"stagger_budget_cpu_sixteen_seeds", 0x5A06, [](Bench &b) { budget_cpu(b, kLbistSeeds); }});
  t.push_back({"stagger_budget_all_left_out", 0x5A07, budget_all_left_out});
  t.push_back({"stagger_extest_refused", 0x5A08, extest_in_lbist});
  t.push_back({"stagger_infield_live_terminals", 0x5A09, infield_live_terminals});
  t.push_back({"stagger_register_words", 0x5A0A, stagger_register_words});
}

}  // namespace bfs
