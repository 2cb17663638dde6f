#include <algorithm>
#include <cstdio>
#include <memory>
#include <random>

#include "apb_model.h"
#include "bench.h"
#include "lbist_checker.h"
#include "tests.h"

namespace bfs {

namespace {

constexpr uint64_t seed_gate_level_stagger = 0x6A7E5309;

// short chains and two patterns a seed keep the netlist run short
constexpr unsigned kStaggerChainLength = 4;
constexpr uint32_t kStaggerPatterns = 2;
// core k weighs the base plus k steps, and the budget is the peak, which must pass
constexpr unsigned kWeightBase = 16;
constexpr unsigned kWeightStep = 8;
// the seed whose stored signature the second run spoils
constexpr unsigned kSpoiledSeed = 2;
constexpr uint64_t kSpoiledBits = 0x8000000000000001ull;

struct GateStagger {
  Bench &b;
  std::shared_ptr<LbistChecker> checker = std::make_shared<LbistChecker>();
  std::shared_ptr<CoreChecker> core;

  explicit GateStagger(Bench &bench) : b(bench), core(std::make_shared<CoreChecker>(bench)) {
    auto lbist = checker;
    auto model = core;
    b.monitors.push_back([model](Bench &bb) { model->sample(bb); });
    b.monitors.push_back([lbist](Bench &bb) { lbist->sample(bb); });
  }

  void write_bank(unsigned address, uint32_t data) {
    b.config_write(address, data);
    b.model.config_write(address, data);
  }

  // only the words that differ from the bank, to keep the TAP scans few
  void write_changed(const std::vector<std::pair<unsigned, uint32_t>> &words) {
    for (auto [address, data] : words)
      if (b.model.tap_bank.read(address) != (data & b.model.tap_bank.mask(address))) write_bank(address, data);
  }

  LbistOutcome predict(const LbistPlan &plan) {
    ComplexModel complex(b.config.num_chains, b.config.num_cores, b.core_chain_length);
    complex.set_instructions(b.model.tap_bank.wir_codes());
    complex.set_override(false);
    return lbist_outcome(ScanConfig{b.config.num_chains, b.config.num_channels}, complex, plan);
  }

  uint32_t apb_read(unsigned address) {
    b.apb_start(false, address, 0, 0, 0xF);
    b.run_until([&] { return !b.apb.busy(); }, 16);
    b.check(b.apb.result.done && !b.apb.result.error, "APB read of " + std::to_string(address));
    return b.apb.result.data;
  }

  // lbist_fail_cores and lbist_budget_error at word 0xC6 over CONFIG and in RESULT over APB
  void check_results(const std::string &where) {
    const BfsModel &m = b.model;
    uint32_t cores = 0;
    if (b.config_read(kCfgLbistCores, cores))
      b.check(cores == m.lbist_cores_word(), where + ": LBIST_CORES " + std::to_string(cores) + " expected " +
                                                 std::to_string(m.lbist_cores_word()));
    else
      b.fail(where + ": LBIST_CORES not read");
    const uint32_t expected = uint32_t(m.lbist_done) | uint32_t(m.lbist_pass) << 1 | uint32_t(m.lbist_running) << 2 |
                              uint32_t(m.lbist_config_error) << 3 | m.lbist_first_fail << 4 |
                              (m.lbist_budget_error ? kResultBudgetError : 0) |
                              m.lbist_fail_cores << kResultFailCoresShift;
    const uint32_t result = apb_read(kApbResult);
    b.check(result == expected,
            where + ": RESULT " + std::to_string(result) + " expected " + std::to_string(expected));
  }

  // from the arm at the entry flush to mission after the exit flush
  bool run(const LbistPlan &plan, const LbistOutcome &expected, const std::string &where) {
    const BfsModel::Entry entry = b.model.entry();
    if (!entry.opens) {
      b.fail(where + ": model refuses the LBIST entry");
      return false;
    }
    const uint64_t staggered_flush = uint64_t(b.config.flush_length()) * b.config.shift_div + b.config.shift_div;
    if (!b.run_until([&] { return checker->state() != LbistChecker::kEntry; }, staggered_flush + 4000)) {
      b.fail(where + ": LBIST did not start, " + b.read_status().describe());
      return false;
    }
    b.model.opened(entry);
    const uint64_t pattern = uint64_t(plan.length) * b.config.shift_div + 2 * plan.dead + 8 + 3 * plan.gap + 16;
    const uint64_t unload = uint64_t(plan.length) * b.config.shift_div + 32;
    const uint64_t budget = plan.total() * pattern + plan.seeds_in_use * unload + staggered_flush + 4000;
    if (!b.run_until([&] { return checker->state() == LbistChecker::kFinished; }, budget)) {
      b.fail(where + ": run did not reach mission, " + b.read_status().describe());
      return false;
    }
    b.check(checker->completed, where + ": run stopped before its last seed");
    b.check(b.pins.mission(), where + ": core not in mission after the run");
    b.model.lbist_finished(expected.pass, expected.first_fail, expected.fail_cores);
    b.model.flush_passed();
    // tck was stopped during the run, so the first capture may hold an older snapshot
    b.read_status();
    std::printf("  [%s] %s: %u seeds of one core, %llu shifts and %llu captures checked, run %llu cycles, %s, "
                "fail cores 0x%02x\n",
                b.name.c_str(), where.c_str(), plan.seeds_in_use, (unsigned long long)checker->shifts_checked,
                (unsigned long long)checker->captures_checked,
                (unsigned long long)(checker->run_end - checker->run_start), expected.pass ? "pass" : "fail",
                expected.fail_cores);
    if (!b.check_status(where)) return false;
    check_results(where);
    return true;
  }
};

// A staggered LBIST session on the ports of the top only, so that it also runs on the synthesized
// netlist: one core per seed on edge slots in falling order, a budget equal to the peak, a passing
// run under a grant, then an apply of the same table with one stored signature spoiled.
void gate_level_stagger(Bench &b) {
  GateStagger g(b);
  if (!boot(b, kLcManufacturing)) return;
  const unsigned cores = std::min(b.config.num_cores, unsigned(kLbistSeeds));
  const unsigned shift_div = b.config.shift_div;

  std::mt19937_64 rng(seed_gate_level_stagger);
  LbistPlan plan;
  plan.seeds_in_use = cores;
  for (unsigned i = 0; i < cores; i++) {
    do plan.seeds[i] = rng();
    while (plan.seeds[i] == 0);
    plan.counts[i] = kStaggerPatterns;
    plan.skip[i] = ((1u << b.config.num_cores) - 1) & ~(1u << i);
  }
  plan.mask.assign(b.config.num_chains, 0);
  plan.length = std::min(b.config.max_chain_len, kStaggerChainLength);
  plan.stagger = true;

  // slots in falling order, so core 0 shifts on the last edge of the tick
  uint32_t slots = 0;
  std::vector<unsigned> weights;
  for (unsigned k = 0; k < b.config.num_cores; k++) {
    const unsigned slot = (shift_div - 1 - k % shift_div) & 7;
    plan.edges.push_back(slot);
    slots |= slot << (kSlotBits * k);
    weights.push_back(kWeightBase + kWeightStep * k);
  }
  uint32_t weight_words[2] = {0, 0};
  for (unsigned k = 0; k < b.config.num_cores && k < 8; k++) weight_words[k / 4] |= weights[k] << (kWeightBits * (k % 4));

  // each seed peaks at its own core's weight, and the staggered flush at the heaviest edge
  std::vector<unsigned> edge_load(shift_div, 0);
  for (unsigned k = 0; k < b.config.num_cores; k++) edge_load[plan.edge(k, shift_div)] += weights[k];
  const unsigned budget = std::max(*std::max_element(edge_load.begin(), edge_load.end()),
                                   *std::max_element(weights.begin(), weights.end()));

  const LbistOutcome clean = g.predict(plan);
  for (unsigned i = 0; i < clean.signatures.size(); i++) plan.signatures[i] = clean.signatures[i];
  const LbistOutcome expected = g.predict(plan);
  b.check(expected.pass && expected.fail_cores == 0, "model fails its own signatures");

  std::vector<std::pair<unsigned, uint32_t>> words = plan.table_words(b.config.num_chains);
  words.push_back({kCfgScan, plan.length | (b.config.min_fill() << 16)});
  words.push_back({kCfgTiming, plan.dead | (plan.gap << 8) | (64u << 16)});
  words.push_back({kCfgWeightBase, weight_words[0]});
  words.push_back({kCfgWeightBase + 1, weight_words[1]});
  words.push_back({kCfgSlots, slots});
  words.push_back({kCfgBudget, budget});
  words.push_back({kCfgMode, kModeLbist | kModeStaggerBit});
  g.write_changed(words);

  // passing run under a grant
  if (!b.authenticate(kLevelLbist)) return;
  b.pins.close();
  g.checker->arm(b, plan);
  if (!g.run(plan, expected, "passing run")) return;

  // the same table with a spoiled signature, applied under the live grant
  const unsigned spoiled = std::min(kSpoiledSeed, cores - 1);
  plan.signatures[spoiled] ^= kSpoiledBits;
  const LbistOutcome failing = g.predict(plan);
  b.check(!failing.pass && failing.first_fail == spoiled && failing.fail_cores == 1u << spoiled,
          "model does not fail only the spoiled seed");
  g.write_changed({{kCfgSignatureBase + 2 * spoiled, uint32_t(plan.signatures[spoiled])},
                   {kCfgSignatureBase + 2 * spoiled + 1, uint32_t(plan.signatures[spoiled] >> 32)}});
  b.config_op(kCfgOpApply, 0, 0);
  g.checker->arm(b, plan);
  g.run(plan, failing, "failing run");
}

}  // namespace

void add_gate_stagger_tests(std::vector<TestCase> &t) {
  t.push_back({"gate_level_stagger", seed_gate_level_stagger, gate_level_stagger});
}

}  // namespace bfs
