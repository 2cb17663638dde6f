#include <algorithm>
#include <cstdio>
#include <functional>
#include <map>
#include <memory>

#include "apb_bench.h"
#include "bench.h"
#include "lbist_checker.h"
#include "tests.h"

namespace bfs {

namespace {

// seeds of the tables, and the stimulus of the core model check
constexpr uint64_t seed_lbist_table = 0x1B15700D;
constexpr uint64_t seed_core_stimulus = 0xC0DE5EED;
constexpr uint64_t seed_lbist_random_a = 0x1B150001;
constexpr uint64_t seed_lbist_random_b = 0x1B150002;
constexpr uint64_t seed_gate_level_smoke = 0x6A7E5307;
constexpr uint64_t seed_gate_level_wrapper = 0x6A7E5308;
constexpr uint64_t seed_lbist_abort_sources = 0x1B15AB07;
constexpr uint64_t seed_lbist_zero_length = 0x1B150000;
constexpr uint32_t mission_secret[4] = {0x0BADF00D, 0x5EC0DE01, 0x7E57C0DE, 0x1234ABCD};

constexpr uint64_t kCrossing = 16;
constexpr unsigned kApbStatusHigh = 0x008;

// chain length and pattern count of the gate-level smoke test
constexpr unsigned kSmokeChainLength = 4;
constexpr uint32_t kSmokePatterns = 3;

// codes of the gate-level wrapper session, given to the cores in turn
constexpr unsigned kWrapperMix[] = {kWpIntest, kWpExtest, kWsSafe};
constexpr uint32_t kWrapperStatusOverride = 1u << 18;
constexpr uint64_t kWrapperPatterns = 2;

struct Lbist {
  Bench &bench;
  std::shared_ptr<LbistChecker> checker = std::make_shared<LbistChecker>();
  std::shared_ptr<CoreChecker> core;

  explicit Lbist(Bench &b) : bench(b), core(std::make_shared<CoreChecker>(b)) {
    auto lbist = checker;
    auto model = core;
    b.monitors.push_back([model](Bench &bb) { model->sample(bb); });
    b.monitors.push_back([lbist](Bench &bb) { lbist->sample(bb); });
  }
};

void write_bank(Bench &b, unsigned address, uint32_t data) {
  b.config_write(address, data);
  b.model.config_write(address, data);
}

// random seeds, counts given, signatures from the model on a flushed core without faults
LbistPlan make_plan(Bench &b, const std::vector<uint32_t> &counts, unsigned length = 0) {
  std::mt19937_64 rng(seed_lbist_table ^ counts.size());
  LbistPlan plan;
  plan.seeds_in_use = counts.size();
  for (unsigned i = 0; i < counts.size(); i++) {
    plan.counts[i] = counts[i];
    do plan.seeds[i] = rng();
    while (plan.seeds[i] == 0);
  }
  plan.mask.assign(b.config.num_chains, 0);
  // two chains removed from the fold, on one MISR bit where the point has two
  plan.mask[5] = 1;
  plan.mask[b.config.num_chains > 64 ? 69 : 37] = 1;
  plan.length = length ? length : b.core_chain_length;
  return plan;
}

LbistOutcome predict(Bench &b, const LbistPlan &plan, const Bits &stuck_mask = {}, const Bits &stuck_value = {}) {
  ComplexModel core(b.config.num_chains, b.config.num_cores, b.core_chain_length);
  if (!stuck_mask.empty()) core.set_stuck(stuck_mask, stuck_value);
  core.set_instructions(b.model.tap_bank.wir_codes());
  core.set_override(false);
  return lbist_outcome(ScanConfig{b.config.num_chains, b.config.num_channels}, core, plan);
}

void sign(Bench &b, LbistPlan &plan) {
  const LbistOutcome clean = predict(b, plan);
  for (unsigned i = 0; i < clean.signatures.size(); i++) plan.signatures[i] = clean.signatures[i];
}

void load_plan(Bench &b, const LbistPlan &plan) {
  for (auto [address, data] : plan.table_words(b.config.num_chains)) write_bank(b, address, data);
  write_bank(b, kCfgScan, plan.length | (b.config.min_fill() << 16));
  write_bank(b, kCfgTiming, plan.dead | (plan.gap << 8) | (64u << 16));
  write_bank(b, kCfgMode, kModeLbist);
}

uint64_t run_budget(const Bench &b, const LbistPlan &plan) {
  const uint64_t pattern = uint64_t(plan.length) * b.config.shift_div + 2 * plan.dead + 8 + 3 * plan.gap + 16;
  const uint64_t unload = uint64_t(plan.length) * b.config.shift_div + 32;
  return plan.total() * pattern + plan.seeds_in_use * unload + 2 * b.config.flush_length() + 4000;
}

// grant of the given level with the plan in the tap bank, up to the first run shift
bool start_by_grant(Lbist &l, const LbistPlan &plan, unsigned level) {
  Bench &b = l.bench;
  load_plan(b, plan);
  if (!b.authenticate(level)) return false;
  b.pins.close();
  l.checker->arm(b, plan);
  const BfsModel::Entry entry = b.model.entry();
  if (!entry.opens) {
    b.fail("model refuses the LBIST entry");
    return false;
  }
  if (!b.run_until([&] { return l.checker->state() != LbistChecker::kEntry; }, b.config.grant_to_open_limit() + 4000)) {
    b.fail("LBIST did not start: " + b.read_status().describe());
    return false;
  }
  b.model.opened(entry);
  return l.checker->state() == LbistChecker::kRun;
}

// apply under the live grant, from mission
bool start_by_apply(Lbist &l, const LbistPlan &plan) {
  Bench &b = l.bench;
  load_plan(b, plan);
  b.config_op(kCfgOpApply, 0, 0);
  l.checker->arm(b, plan);
  const BfsModel::Entry entry = b.model.entry();
  if (!b.run_until([&] { return l.checker->state() != LbistChecker::kEntry; }, b.config.grant_to_open_limit() + 4000)) {
    b.fail("LBIST did not start after apply: " + b.read_status().describe());
    return false;
  }
  b.model.opened(entry);
  return l.checker->state() == LbistChecker::kRun;
}

// waits for mission after the exit flush and checks the outcome against the model
bool finish(Lbist &l, const LbistPlan &plan, const LbistOutcome &expected, const std::string &where) {
  Bench &b = l.bench;
  if (!b.run_until([&] { return l.checker->state() == LbistChecker::kFinished; }, run_budget(b, plan))) {
    b.fail(where + ": run did not reach mission, " + b.read_status().describe());
    return false;
  }
  b.check(l.checker->completed, where + ": run stopped before its last seed");
  b.check(b.pins.mission(), where + ": core not in mission after the run");
  b.model.lbist_finished(expected.pass, expected.first_fail, expected.fail_cores);
  b.model.flush_passed();
  // tck was stopped during the run, so the first capture may hold an older snapshot
  b.read_status();
  std::printf("  [%s] %s: %u seeds, %llu patterns, %llu shifts and %llu captures checked, run %llu cycles, %s",
              b.name.c_str(), where.c_str(), plan.seeds_in_use, (unsigned long long)plan.total(),
              (unsigned long long)l.checker->shifts_checked, (unsigned long long)l.checker->captures_checked,
              (unsigned long long)(l.checker->run_end - l.checker->run_start), expected.pass ? "pass" : "fail");
  if (!expected.pass) std::printf(", first failing seed %u", expected.first_fail);
  std::printf("\n");
  return b.check_status(where);
}

bool status_while_running(Lbist &l, const std::string &where) {
  Bench &b = l.bench;
  if (l.checker->state() != LbistChecker::kRun) {
    b.fail(where + ": run already over before the status read");
    return false;
  }
  b.read_status();
  const Status seen = b.read_status();
  b.check(l.checker->state() == LbistChecker::kRun, where + ": run ended during the status read");
  const std::string diff = status_diff(b.model.expected_status(), seen, StatusMask{});
  if (!diff.empty()) b.fail(where + ": status " + diff);
  return diff.empty();
}

// abort over CONFIG, update staged so that it lands when the condition holds
bool staged_abort(Lbist &l, const std::function<bool()> &condition, unsigned delay, uint64_t limit,
                  bool stage = true) {
  Bench &b = l.bench;
  if (stage) b.config_op(kCfgOpAbort, 0, 0, false);
  if (!b.run_until(condition, limit)) {
    b.fail("abort point not reached");
    return false;
  }
  b.run(delay);
  b.dr_update();
  l.checker->expect_stop();
  const uint64_t start = b.last_update;
  b.model.abort();
  const uint64_t bound = b.config.abort_to_mission_limit() + kCrossing;
  if (!b.run_until([&] { return l.checker->state() == LbistChecker::kFinished && b.pins.mission(); }, bound + 4000)) {
    b.fail("abort did not reach mission");
    return false;
  }
  const uint64_t took = b.pins.mission_since - start;
  std::printf("  [%s] abort at cycle %llu in the %s phase%s%s, mission after %llu cycles\n", b.name.c_str(),
              (unsigned long long)start, LbistChecker::phase_name(l.checker->stopped_in),
              l.checker->cut_capture.empty() ? "" : ", capture enables ", l.checker->cut_capture.c_str(),
              (unsigned long long)took);
  b.check(took <= bound, std::string("abort in the ") + LbistChecker::phase_name(l.checker->stopped_in) +
                             " phase took " + std::to_string(took) + " cycles, bound " + std::to_string(bound));
  b.model.flush_passed();
  return true;
}

void print_cover(Bench &b, std::map<std::string, unsigned> &hit, const std::string &kind,
                 const std::vector<std::string> &wanted) {
  for (const std::string &phase : wanted) {
    std::printf("  [%s] cover %s in %s: %u\n", b.name.c_str(), kind.c_str(), phase.c_str(), hit[phase]);
    b.check(hit[phase] > 0, "cover point " + kind + " in " + phase + " not hit");
  }
}

// a fresh part once the attempt log runs low: the testbench clears the log,
// which no program can do, and the block boots again
bool refresh_attempt_log(Bench &b) {
  if (parse_log(b.otp.memory, b.config.attempt_slots).next_slot + 4 < b.config.attempt_slots) return false;
  for (unsigned w = 0; w < 4; w++) b.otp.memory[kOtpLog + w] = 0;
  b.assert_rst();
  b.run(5);
  b.release_rst();
  b.wait_boot();
  return true;
}

// tests

// the core model follows the sample core through mission traffic, a compressed
// session with captures, and LBIST
void lbist_core_model(Bench &b) {
  Lbist l(b);
  if (!boot(b, kLcManufacturing)) return;
  std::mt19937_64 rng(seed_core_stimulus);
  for (unsigned w = 0; w < 4; w++) b.top->secret_data[w] = mission_secret[w];
  b.top->secret_load = 1;
  b.mission.stimulus = {0};
  b.mission.enabled = true;
  b.run_until([&] { return b.mission.next == 1; }, 200);
  b.top->secret_load = 0;
  for (unsigned i = 0; i < 40; i++) b.mission.stimulus.push_back(uint32_t(rng()));
  b.run_until([&] { return b.mission.next == b.mission.stimulus.size(); }, 2000);
  b.run(20);

  // a compressed session captures whatever the decompressor loads
  b.configure_scan(kModeCompressed, std::min(b.config.max_chain_len, b.core_chain_length + 8));
  if (b.authenticate(kLevelCompressed) && b.wait_open(b.config.grant_to_open_limit() + 4000)) {
    b.model.opened(b.model.entry());
    const uint64_t target = b.pins.patterns + 4;
    b.run_until([&] { return b.pins.patterns >= target; }, 60000);
    b.config_op(kCfgOpAbort, 0, 0);
    b.pins.closing(b.last_update + kCrossing);
    b.model.abort();
    b.wait_mission(b.config.abort_to_mission_limit() + 2000);
    b.pins.close();
    b.model.flush_passed();
  } else {
    b.fail("compressed session did not open");
  }

  // mission traffic after the session
  const size_t before = b.mission.stimulus.size();
  for (unsigned i = 0; i < 20; i++) b.mission.stimulus.push_back(uint32_t(rng()));
  b.run_until([&] { return b.mission.next == b.mission.stimulus.size(); }, 2000);
  b.check(b.mission.next > before, "mission traffic stopped after the session");
  b.mission.enabled = false;

  LbistPlan plan = make_plan(b, {3, 2});
  sign(b, plan);
  if (start_by_grant(l, plan, kLevelLbist)) finish(l, plan, predict(b, plan), "lbist run");
  std::printf("  [%s] core model checked over %llu cycles, %llu captures in mission traffic\n", b.name.c_str(),
              (unsigned long long)l.core->cycles_checked, (unsigned long long)b.mission.results.size());
  b.check(l.core->cycles_checked > 10000, "core model checked over too few cycles");
}

// a passing run at level 1, then under the same grant a table with one wrong
// signature and one with two
void lbist_lifecycle(Bench &b, unsigned lifecycle) {
  Lbist l(b);
  if (!boot(b, lifecycle)) return;
  LbistPlan plan = make_plan(b, {2, 3, 1, 2, 1});
  sign(b, plan);
  if (!start_by_grant(l, plan, kLevelLbist)) return;
  status_while_running(l, "running");
  if (!finish(l, plan, predict(b, plan), "passing run")) return;

  const unsigned wrong = 1 + lifecycle % 3;
  LbistPlan bad = plan;
  bad.signatures[wrong] ^= uint64_t{1} << (7 * lifecycle + 3);
  if (!start_by_apply(l, bad)) return;
  const LbistOutcome one = predict(b, bad);
  b.check(!one.pass && one.first_fail == wrong, "model does not fail the wrong seed");
  if (!finish(l, bad, one, "one wrong signature")) return;

  bad.signatures[4] ^= 1;
  if (!start_by_apply(l, bad)) return;
  const LbistOutcome two = predict(b, bad);
  b.check(two.failed.size() == 2 && two.first_fail == wrong, "model does not fail both seeds");
  finish(l, bad, two, "two wrong signatures");
}

// a stuck-at-0 cell in one chain, the table of the fault-free core
void lbist_stuck_fault(Bench &b) {
  Lbist l(b);
  if (!boot(b, kLcField)) return;
  LbistPlan plan = make_plan(b, {0, 2, 3, 2});
  sign(b, plan);
  const unsigned chain = b.config.num_chains - 3;
  Bits mask(b.config.num_chains, 0), value(b.config.num_chains, 0);
  mask[chain] = 1;
  for (unsigned w = 0; w < 16; w++) b.top->stuck_mask[w] = b.top->stuck_value[w] = 0;
  b.top->stuck_mask[chain / 32] = 1u << (chain % 32);
  const LbistOutcome faulty = predict(b, plan, mask, value);
  b.check(!faulty.pass, "the model does not see the stuck cell");
  std::printf("  [%s] stuck-at-0 in chain %u: model fails %zu seeds, first %u\n", b.name.c_str(), chain,
              faulty.failed.size(), faulty.first_fail);
  if (!start_by_grant(l, plan, kLevelLbist)) return;
  finish(l, plan, faulty, "stuck cell");
}

void lbist_counts(Bench &b, const std::vector<uint32_t> &counts, unsigned lifecycle) {
  Lbist l(b);
  if (!boot(b, lifecycle)) return;
  LbistPlan plan = make_plan(b, counts);
  sign(b, plan);
  if (!start_by_grant(l, plan, kLevelLbist)) return;
  finish(l, plan, predict(b, plan), "run");
}

// one seed in use, with counts and zero seeds beyond it that the check must ignore
void lbist_one_seed(Bench &b) {
  Lbist l(b);
  if (!boot(b, kLcManufacturing)) return;
  LbistPlan plan = make_plan(b, {5});
  plan.counts[1] = plan.counts[2] = uint32_t(kLbistMaxTotal);
  sign(b, plan);
  if (!start_by_grant(l, plan, kLevelLbist)) return;
  if (!finish(l, plan, predict(b, plan), "run")) return;

  // a failing seed 0 reads as first failing seed 0 with lbist_pass clear
  plan.signatures[0] ^= uint64_t{1} << 63;
  if (!start_by_apply(l, plan)) return;
  const LbistOutcome failed = predict(b, plan);
  b.check(!failed.pass && failed.first_fail == 0, "model does not fail seed 0");
  finish(l, plan, failed, "seed 0 wrong");
}

// sixteen seeds, passing and then with only the last signature wrong
void lbist_sixteen_seeds(Bench &b) {
  Lbist l(b);
  if (!boot(b, kLcField)) return;
  LbistPlan plan = make_plan(b, {1, 2, 1, 1, 2, 1, 1, 1, 2, 1, 1, 1, 1, 2, 1, 3});
  sign(b, plan);
  if (!start_by_grant(l, plan, kLevelLbist)) return;
  if (!finish(l, plan, predict(b, plan), "run")) return;
  plan.signatures[15] ^= 0x8000;
  write_bank(b, kCfgSignatureBase + 30, uint32_t(plan.signatures[15]));
  b.config_op(kCfgOpApply, 0, 0);
  l.checker->arm(b, plan);
  const BfsModel::Entry entry = b.model.entry();
  if (!b.run_until([&] { return l.checker->state() != LbistChecker::kEntry; }, b.config.grant_to_open_limit() + 4000))
    return b.fail("second run did not start");
  b.model.opened(entry);
  const LbistOutcome failed = predict(b, plan);
  b.check(!failed.pass && failed.first_fail == 15, "model does not fail seed 15");
  finish(l, plan, failed, "seed 15 wrong");
}

// the tester stays silent, so the grant expires in the run and stops it at once
void lbist_grant_expiry(Bench &b) {
  Lbist l(b);
  if (b.config.grant_idle_log2 > 16) return b.fail("the idle limit of this build is too long to simulate");
  if (!boot(b, kLcManufacturing)) return;
  const uint64_t limit = b.config.grant_idle_limit();
  LbistPlan plan = make_plan(b, {8, 8, 8, 8});
  sign(b, plan);
  b.check(run_budget(b, plan) > 2 * limit, "run shorter than the idle limit");
  if (!start_by_grant(l, plan, kLevelLbist)) return;
  const uint64_t last_command = b.last_update;
  l.checker->expect_stop();
  if (!b.run_until([&] { return l.checker->state() == LbistChecker::kFinished; }, 2 * limit + 4000))
    return b.fail("grant did not expire in the run");
  const uint64_t idle = b.pins.mission_since - last_command;
  std::printf("  [%s] run stopped in the %s phase, mission %llu cycles after the last command\n", b.name.c_str(),
              LbistChecker::phase_name(l.checker->stopped_in), (unsigned long long)idle);
  b.check(!l.checker->completed, "run finished before the grant expired");
  b.check(idle >= limit, "grant expired after " + std::to_string(idle) + " idle cycles");
  b.check(idle <= limit + b.config.abort_to_mission_limit() + kCrossing,
          "grant expiry to mission took " + std::to_string(idle));
  // the idle time counts from the delivery of the last command, not from the grant that followed it
  const uint64_t stopped = l.checker->run_end - last_command;
  std::printf("  [%s] run stopped %llu cycles after the last command\n", b.name.c_str(), (unsigned long long)stopped);
  b.check(stopped <= limit + kCrossing + 2 * b.config.shift_div,
          "run went on " + std::to_string(stopped) + " cycles after the last command");
  b.model.grant_expired();
  b.model.flush_passed();
  b.read_status();
  b.check_status("after the grant expired in the run");
}

// no dead cycles and no gap between the groups
void lbist_no_dead_cycles(Bench &b) {
  Lbist l(b);
  if (!boot(b, kLcPersonalized)) return;
  LbistPlan plan = make_plan(b, {3, 2, 3});
  plan.dead = 0;
  plan.gap = 0;
  sign(b, plan);
  if (!start_by_grant(l, plan, kLevelLbist)) return;
  finish(l, plan, predict(b, plan), "run with D = 0 and G = 0");
}

// apply of a new table in a run: the run stops at a pattern boundary, the
// flush runs without a release, and the new table runs
void lbist_apply_mid_run(Bench &b) {
  Lbist l(b);
  if (!boot(b, kLcField)) return;
  // long enough to write the next table during the run
  LbistPlan plan = make_plan(b, {60, 60});
  sign(b, plan);
  if (!start_by_grant(l, plan, kLevelLbist)) return;
  LbistPlan next = make_plan(b, {2, 1, 3});
  sign(b, next);
  load_plan(b, next);
  b.run_until([&] { return l.checker->run()->pattern() >= 2 || l.checker->state() != LbistChecker::kRun; },
              run_budget(b, plan));
  if (l.checker->state() != LbistChecker::kRun) return b.fail("run over before the apply");
  l.checker->expect_stop();
  b.config_op(kCfgOpApply, 0, 0);
  const BfsModel::Entry entry = b.model.entry();
  if (!b.run_until([&] { return l.checker->state() != LbistChecker::kRun; }, run_budget(b, plan)))
    return b.fail("apply did not stop the run");
  b.check(l.checker->stopped && l.checker->stopped_at_boundary,
          std::string("run did not stop at a pattern boundary, stopped in the ") +
              LbistChecker::phase_name(l.checker->stopped_in));
  l.checker->arm(b, next, l.checker->exit_shifts);
  if (!b.run_until([&] { return l.checker->state() != LbistChecker::kEntry; }, b.config.grant_to_open_limit() + 4000))
    return b.fail("new table did not start");
  b.model.opened(entry);
  finish(l, next, predict(b, next), "new table");
}

// counts that add up to 2^20 with one-shift patterns and a short capture phase
void lbist_full_total(Bench &b) {
  Lbist l(b);
  b.options.watchdog_cycles = 60000000;
  if (!boot(b, kLcManufacturing)) return;
  std::vector<uint32_t> counts(kLbistSeeds, uint32_t(kLbistMaxTotal / kLbistSeeds));
  counts[0] += 3;
  counts[15] -= 3;
  LbistPlan plan = make_plan(b, counts, 1);
  plan.dead = 1;
  plan.gap = 0;
  b.check(plan.total() == kLbistMaxTotal, "table total is not 2^20");
  // one model run gives the table, which then passes
  LbistOutcome expected = predict(b, plan);
  for (unsigned i = 0; i < expected.signatures.size(); i++) plan.signatures[i] = expected.signatures[i];
  expected.failed.clear();
  expected.pass = true;
  expected.first_fail = 0;
  // the cycle-level core model is left out to keep the run short
  b.monitors.erase(b.monitors.begin());
  if (!start_by_grant(l, plan, kLevelLbist)) return;
  finish(l, plan, expected, "2^20 patterns");
}

// seed tables that the commit refuses
void lbist_refuse_table(Bench &b, const std::function<void(LbistPlan &)> &edit) {
  Lbist l(b);
  if (!boot(b, kLcPersonalized)) return;
  LbistPlan plan = make_plan(b, {2, 2});
  edit(plan);
  load_plan(b, plan);
  b.check(!seed_table_valid(b.model.tap_bank), "model accepts the seed table");
  const uint64_t shifts_before = b.pins.shift_edges;
  b.authenticate(kLevelLbist);
  b.pins.close();
  b.run(b.config.flush_length() + 800);
  const BfsModel::Entry entry = b.model.entry();
  b.check(!entry.opens && entry.lbist_config_error, "model does not refuse the table");
  b.model.opened(entry);
  StatusMask mask;
  mask.refusal = true;
  b.read_status();
  b.check_status("refused table", mask);
  b.check(b.pins.mission(), "not in mission after the refused table");
  // the entry flush, and possibly a second flush on the way back
  const uint64_t shifts = b.pins.shift_edges - shifts_before;
  b.check(shifts == b.config.flush_length() || shifts == 2ull * b.config.flush_length(),
          std::to_string(shifts) + " shifts after a refused table");

  // a valid table under the same grant clears the error
  LbistPlan good = make_plan(b, {1, 2});
  sign(b, good);
  for (unsigned i = good.seeds_in_use; i < kLbistSeeds; i++) {
    good.seeds[i] = plan.seeds[i];
    good.counts[i] = plan.counts[i];
  }
  if (start_by_apply(l, good)) finish(l, good, predict(b, good), "valid table after the refusal");
}

// no grant, level 0, and tap bank modes that level 1 does not open
void lbist_refuse_access(Bench &b) {
  Lbist l(b);
  if (!boot(b, kLcManufacturing)) return;
  LbistPlan plan = make_plan(b, {2});
  sign(b, plan);
  load_plan(b, plan);
  StatusMask mask;
  mask.refusal = true;

  b.config_op(kCfgOpApply, 0, 0);
  b.model.refusal = kRefuseNoGrant;
  b.run(400);
  b.check_status("apply without a grant", mask);

  b.request_challenge(kLevelNone);
  b.run(400);
  b.check_status("challenge for level 0", mask);

  for (unsigned mode : {unsigned(kModeCompressed), 7u}) {
    write_bank(b, kCfgMode, mode);
    b.authenticate(kLevelLbist);
    b.pins.close();
    b.run(b.config.flush_length() + 800);
    const BfsModel::Entry entry = b.model.entry();
    b.check(!entry.opens && !entry.lbist_config_error, "model opens mode " + std::to_string(mode) + " at level 1");
    b.model.opened(entry);
    b.read_status();
    b.check_status("mode " + std::to_string(mode) + " at level 1", mask);
    b.check(b.pins.mission(), "not in mission after the refused mode");
  }
  b.check(l.checker->state() == LbistChecker::kIdle, "checker armed");
}

// the abort bound from every phase, and a launch without its capture for each group
void lbist_abort_phases(Bench &b) {
  Lbist l(b);
  if (!boot(b, kLcManufacturing)) return;
  std::map<std::string, unsigned> hit;
  auto record = [&] {
    hit[LbistChecker::phase_name(l.checker->stopped_in)]++;
    if (l.checker->launch_without_capture >= 0)
      hit["launch-capture " + std::to_string(l.checker->launch_without_capture)]++;
    b.read_status();
    const Status s = b.read_status();
    b.check(!s.lbist_running, "lbist_running after an abort");
    b.check(s.lbist_done == (l.checker->stopped_in == LbistChecker::kPhaseExit),
            "lbist_done after an abort in the " + std::string(LbistChecker::phase_name(l.checker->stopped_in)));
    b.check_status("after an abort in the " + std::string(LbistChecker::phase_name(l.checker->stopped_in)));
  };

  // short patterns, so a sweep of update points covers the capture phase
  LbistPlan plan = make_plan(b, {40, 40}, 4);
  sign(b, plan);
  const uint64_t limit = run_budget(b, plan);

  // the otp holds the pass write while the abort is staged, so the flush starts later
  LbistPlan long_plan = make_plan(b, {3, 3});
  sign(b, long_plan);
  load_plan(b, long_plan);
  if (!b.authenticate(kLevelLbist)) return;
  const double ready = b.otp.ready_probability;
  b.otp.ready_probability = 0;
  b.pins.close();
  l.checker->arm(b, long_plan);
  b.config_op(kCfgOpAbort, 0, 0, false);
  b.otp.ready_probability = ready;
  const unsigned half = b.config.flush_length() / 2;
  if (!staged_abort(l, [&] { return l.checker->entry_shifts() > half; }, 0, limit, false)) return;
  record();

  auto session = [&] { return start_by_grant(l, plan, kLevelLbist); };
  auto in_pattern = [&](unsigned pattern) {
    return [&, pattern] {
      return l.checker->state() == LbistChecker::kRun && l.checker->run()->pattern() >= pattern &&
             l.checker->phase() == LbistChecker::kPhaseCapture;
    };
  };

  // full-length patterns for the shift and unload points
  if (!start_by_grant(l, long_plan, kLevelLbist)) return;
  if (!staged_abort(l, [&] { return l.checker->run() && l.checker->run()->shift_in_pattern() == 2; }, 0, limit)) return;
  record();

  if (!start_by_grant(l, long_plan, kLevelLbist)) return;
  if (!staged_abort(l, [&] { return l.checker->state() == LbistChecker::kRun && l.checker->run()->unloading(); }, 0,
                    limit))
    return;
  record();

  // the exit flush of a run just long enough for the abort to be staged in it
  LbistPlan short_plan = make_plan(b, {6});
  sign(b, short_plan);
  if (!start_by_grant(l, short_plan, kLevelLbist)) return;
  // the run is done before its exit flush, so the abort leaves lbist_done set
  b.model.lbist_finished(true, 0);
  if (!staged_abort(l, [&] { return l.checker->state() == LbistChecker::kExit && l.checker->exit_shifts > half; }, 0,
                    limit))
    return;
  record();
  b.check(l.checker->completed, "short run did not finish before the exit abort");
  load_plan(b, plan);

  // update points are aimed at the launch of each group that has not been hit.
  // The update-to-stop latency is taken from the last pulse of the latest cut
  // capture phase, and the TCK crossing moves it by a cycle or two, so each
  // group is tried at its aim and up to three cycles either side.
  uint64_t period = 0;
  bool calibrated = false;
  // about two TCK cycles to Update-DR and the crossing, until a cut capture phase tells
  int offset = 9 + int(kCrossing);
  unsigned coarse = 0, tries_at_aim = 0;
  const int spread[] = {0, -1, 1, -2, 2, -3, 3};
  for (unsigned attempt = 0; attempt < 80; attempt++) {
    int missing = -1;
    for (int g = 3; g >= 0; g--)
      if (!hit["launch-capture " + std::to_string(g)]) missing = g;
    if (missing < 0) break;
    refresh_attempt_log(b);
    if (!session()) return;
    if (!b.run_until(in_pattern(1), limit)) return b.fail("second capture not reached");
    period = l.checker->capture_period ? l.checker->capture_period : period;
    if (!period) return b.fail("no capture period");
    int aim = 0;
    if (!calibrated && tries_at_aim >= 7) {
      aim = int(3 * coarse++);
    } else {
      const int launch = int(plan.dead + missing * (2 + plan.gap));
      aim = launch - offset + spread[tries_at_aim++ % 7];
    }
    const unsigned delay = unsigned(((aim % int(period)) + int(period)) % int(period));
    if (!staged_abort(l, in_pattern(2), delay, limit)) return;
    const std::string &cut = l.checker->cut_capture;
    const size_t last = cut.find_last_not_of('0');
    // a stop in the dead cycles before the first pulse tells the latency as well
    int landed = -1;
    if (l.checker->stopped_in == LbistChecker::kPhaseCapture && last != std::string::npos)
      landed = int(last);
    else if (l.checker->cut_lead > 0)
      landed = int(l.checker->cut_lead) - 1;
    if (landed >= 0) {
      const bool fresh = !calibrated;
      calibrated = true;
      offset = landed - int(delay);
      if (fresh) tries_at_aim = 0;
    }
    const int before = missing;
    record();
    if (hit["launch-capture " + std::to_string(before)]) tries_at_aim = 0;
  }
  for (const char *phase : {"entry flush", "shift", "unload", "capture", "exit flush", "launch-capture 0",
                            "launch-capture 1", "launch-capture 2", "launch-capture 3"}) {
    std::printf("  [%s] cover abort in %s: %u\n", b.name.c_str(), phase, hit[phase]);
    b.check(hit[phase] > 0, std::string("cover point abort in ") + phase + " not hit");
  }
}

// an APB abort between the launch and the capture pulse of each group
void lbist_apb_abort_capture(Bench &b) {
  Lbist l(b);
  if (!boot(b, kLcManufacturing)) return;
  LbistPlan plan = make_plan(b, {30}, 4);
  sign(b, plan);
  const uint64_t limit = run_budget(b, plan);
  for (unsigned g = 0; g < 4; g++) {
    bool landed = false;
    for (unsigned lead = 0; lead < 7 && !landed; lead++) {
      refresh_attempt_log(b);
      if (!start_by_grant(l, plan, kLevelLbist)) return;
      // capture phase of pattern 2 from the period seen between patterns 1 and 2
      if (!b.run_until([&] { return l.checker->run()->pattern() >= 1 && l.checker->phase() == LbistChecker::kPhaseCapture; },
                       limit))
        return b.fail("capture not reached");
      const uint64_t first = l.checker->capture_start;
      if (!b.run_until([&] { return l.checker->run()->pattern() >= 2 && l.checker->phase() == LbistChecker::kPhaseCapture; },
                       limit))
        return b.fail("capture not reached");
      const uint64_t period = l.checker->capture_start - first;
      const uint64_t launch = l.checker->capture_start + period + plan.dead + g * (2 + plan.gap);
      // the write takes effect at the end of its setup cycle, 1 + lead cycles before the launch
      b.run_until([&] { return b.cycle + 1 + lead >= launch; }, period * 2);
      b.apb_start(true, kApbCommand, kCommandAbort, 0, 0xF);
      l.checker->expect_stop();
      const uint64_t start = b.cycle;
      b.model.abort();
      const uint64_t bound = b.config.abort_to_mission_limit() + 4;
      if (!b.run_until([&] { return l.checker->state() == LbistChecker::kFinished && b.pins.mission(); }, bound + 4000))
        return b.fail("apb abort did not reach mission");
      b.check(b.pins.mission_since - start <= bound,
              "apb abort took " + std::to_string(b.pins.mission_since - start) + " cycles");
      b.check(!b.apb.result.error, "apb abort answered with pslverr");
      b.model.flush_passed();
      landed = l.checker->launch_without_capture == int(g);
      std::printf("  [%s] group %u lead %u: stopped in %s, launch without capture %d\n", b.name.c_str(), g, lead,
                  LbistChecker::phase_name(l.checker->stopped_in), l.checker->launch_without_capture);
    }
    b.check(landed, "no apb abort landed between launch and capture of group " + std::to_string(g));
  }
  // an apb abort also ends the tap grant
  const Status s = b.read_status();
  b.check(s.mode == kModeMission && !s.lbist_running && !s.lbist_done && s.sys_ready && !s.granted,
          "status after the apb aborts: " + s.describe());
}

// rst_n alone in the run: boot flush, results cleared, no grant
void lbist_rst_mid_run(Bench &b) {
  Lbist l(b);
  if (!boot(b, kLcReturned)) return;
  LbistPlan plan = make_plan(b, {6, 6});
  sign(b, plan);
  if (!start_by_grant(l, plan, kLevelLbist)) return;
  b.run_until([&] { return l.checker->run()->pattern() >= 2; }, run_budget(b, plan));
  b.run(3);
  l.checker->expect_stop();
  b.assert_rst();
  b.run(4);
  b.check(b.top->quiesce_req, "quiesce_req low in reset");
  b.release_rst();
  b.apb_start(false, 0x008, 0, 0, 0xF);
  b.run_until([&] { return !b.apb.busy(); }, 64);
  b.check(b.apb.result.done, "apb access after reset never completed");
  b.wait_boot();
  b.check(b.pins.mission(), "core not released after boot");
  // tck stopped with the last command's handshake open, which the system side discards after reset
  b.model.dropped = true;
  b.check_status("after rst_n in the run");

  // a new session runs from a clean start
  if (start_by_grant(l, plan, kLevelLbist)) finish(l, plan, predict(b, plan), "run after rst_n");
}

// trst_n alone in the run: the TAP session is aborted
void lbist_trst_mid_run(Bench &b) {
  Lbist l(b);
  if (!boot(b, kLcField)) return;
  LbistPlan plan = make_plan(b, {8, 8});
  sign(b, plan);
  if (!start_by_grant(l, plan, kLevelLbist)) return;
  b.run_until([&] { return l.checker->run()->pattern() >= 2; }, run_budget(b, plan));
  l.checker->expect_stop();
  const uint64_t start = b.cycle;
  b.trst();
  const uint64_t bound = b.config.abort_to_mission_limit() + 2 * kCrossing + 40;
  if (!b.run_until([&] { return l.checker->state() == LbistChecker::kFinished && b.pins.mission(); }, bound + 4000))
    return b.fail("trst did not end the run");
  b.check(b.pins.mission_since - start <= bound + 200,
          "trst to mission took " + std::to_string(b.pins.mission_since - start));
  b.model.flush_passed();
  b.check_status("after trst in the run");
}

// a challenge in the run ends it at the next pattern boundary
void lbist_challenge_mid_run(Bench &b) {
  Lbist l(b);
  if (!boot(b, kLcManufacturing)) return;
  LbistPlan plan = make_plan(b, {10, 10});
  sign(b, plan);
  if (!start_by_grant(l, plan, kLevelLbist)) return;
  b.run_until([&] { return l.checker->run()->pattern() >= 1 && l.checker->run()->shift_in_pattern() == 3; },
              run_budget(b, plan));
  l.checker->expect_stop();
  const Challenge before = b.request_challenge(kLevelLbist);
  Challenge now;
  if (!b.poll_challenge(before.serial, now)) return b.fail("no nonce after the run");
  b.check(l.checker->state() == LbistChecker::kFinished, "run still going after the nonce");
  b.check(l.checker->stopped && l.checker->stopped_at_boundary,
          std::string("run did not stop at a pattern boundary, stopped in the ") +
              LbistChecker::phase_name(l.checker->stopped_in));
  b.model.flush_passed();
  b.check_status("after the challenge");
}

// RESULT and STATUS_HI over APB after a passing run, a failing run and a refused table
void lbist_result_register(Bench &b) {
  Lbist l(b);
  if (!boot(b, kLcManufacturing)) return;
  auto apb_read = [&](unsigned address) {
    b.apb_start(false, address, 0, 0, 0xF);
    b.run_until([&] { return !b.apb.busy(); }, 16);
    b.check(b.apb.result.done && !b.apb.result.error, "apb read of " + std::to_string(address));
    return b.apb.result.data;
  };
  auto compare = [&](const std::string &where) {
    const BfsModel &m = b.model;
    const uint32_t expected = uint32_t(m.lbist_done) | uint32_t(m.lbist_pass) << 1 |
                              uint32_t(m.lbist_running) << 2 | uint32_t(m.lbist_config_error) << 3 |
                              m.lbist_first_fail << 4 | (m.lbist_budget_error ? kResultBudgetError : 0) |
                              m.lbist_fail_cores << kResultFailCoresShift;
    const uint32_t result = apb_read(kApbResult);
    b.check(result == expected, where + ": RESULT " + std::to_string(result) + " expected " + std::to_string(expected));
    const uint32_t high = apb_read(kApbStatusHigh);
    const uint32_t fields = uint32_t(m.expected_status().encode() >> 43) & 0xFF;
    b.check(((high >> 11) & 0xFF) == fields, where + ": STATUS_HI bits 18:11 " + std::to_string((high >> 11) & 0xFF) +
                                                 " expected " + std::to_string(fields));
  };
  compare("after boot");

  LbistPlan plan = make_plan(b, {2, 1, 2});
  sign(b, plan);
  if (!start_by_grant(l, plan, kLevelLbist)) return;
  compare("running");
  if (!finish(l, plan, predict(b, plan), "passing run")) return;
  compare("after the passing run");

  plan.signatures[2] ^= 0x100;
  if (!start_by_apply(l, plan)) return;
  if (!finish(l, plan, predict(b, plan), "failing run")) return;
  compare("after the failing run");

  // a refused commit keeps the results of the last run
  write_bank(b, kCfgLbist, 0);
  b.config_op(kCfgOpApply, 0, 0);
  b.run(b.config.flush_length() + 800);
  const BfsModel::Entry entry = b.model.entry();
  b.model.opened(entry);
  compare("after a refused table");
}

// random tables and settings under one grant: seeds in use, counts with zeros,
// chain length below and above the core's, dead cycles, group gap, static mask
// and wrong signatures
void lbist_random(Bench &b) {
  Lbist l(b);
  if (!boot(b, kLcManufacturing)) return;
  std::mt19937_64 &rng = b.rng;
  for (unsigned run = 0; run < 6; run++) {
    const unsigned seeds = 1 + rng() % kLbistSeeds;
    std::vector<uint32_t> counts(seeds);
    uint32_t total = 0;
    for (auto &count : counts) total += count = rng() % 4 == 0 ? 0 : 1 + rng() % 3;
    if (total == 0) counts[rng() % seeds] = 1;
    LbistPlan plan = make_plan(b, counts, 1 + rng() % std::min(48u, b.config.max_chain_len));
    for (unsigned i = 0; i < seeds; i++) plan.seeds[i] = rng() | 1;
    plan.dead = rng() % 16;
    plan.gap = rng() % 16;
    for (unsigned j = 0; j < b.config.num_chains; j++) plan.mask[j] = rng() % 8 == 0;
    sign(b, plan);
    for (unsigned i = 0; i < seeds; i++)
      if (rng() % 4 == 0) plan.signatures[i] ^= uint64_t{1} << (rng() % 64);
    std::printf("  [%s] table %u: S %u, L %u, D %u, G %u\n", b.name.c_str(), run, seeds, plan.length, plan.dead,
                plan.gap);
    if (run == 0 ? !start_by_grant(l, plan, kLevelLbist) : !start_by_apply(l, plan)) return;
    if (!finish(l, plan, predict(b, plan), "table " + std::to_string(run))) return;
  }
}

// With L = 0 a pattern is its capture phase alone and the unload has no
// shift, so every signature is zero: the run passes with zero signatures
// and fails on the seed whose signature is not zero
void lbist_zero_length(Bench &b) {
  if (!boot(b, kLcManufacturing)) return;
  LbistPlan plan = make_plan(b, {2, 3}, 1);
  plan.length = 0;
  plan.signatures.fill(0);
  auto pulses = std::make_shared<unsigned>(0);
  auto shifts = std::make_shared<uint64_t>(0);
  b.monitors.push_back([pulses, shifts](Bench &bench) {
    const unsigned cce = bench.top->core_clock_enable & 0xF;
    if (!bench.top->core_scan_enable && cce != 0 && cce != 0xF) (*pulses)++;
    if (bench.top->core_scan_enable && cce == 0xF) (*shifts)++;
  });
  auto run = [&](const std::string &where, bool grant, const LbistPlan &table, bool pass, unsigned first_fail) {
    load_plan(b, table);
    *pulses = 0;
    *shifts = 0;
    const uint64_t start = b.cycle;
    if (grant) {
      if (!b.authenticate(kLevelLbist)) return false;
    } else {
      b.config_op(kCfgOpApply, 0, 0);
    }
    b.pins.close();
    const BfsModel::Entry entry = b.model.entry();
    if (!b.run_until([&] { return b.pins.mission() && b.pins.last_quiesce_rise > start && b.pins.mission_since > start; },
                     4 * b.config.flush_length() + 8000)) {
      b.fail(where + ": no mission after the run");
      return false;
    }
    const unsigned expected = 2 * ComplexModel::kGroups * unsigned(table.total());
    std::printf("  [%s] %s: %u capture pulses, %llu shifts\n", b.name.c_str(), where.c_str(), *pulses,
                (unsigned long long)*shifts);
    b.check(*pulses == expected, where + ": " + std::to_string(*pulses) + " capture pulses, expected " +
                                     std::to_string(expected));
    b.check(*shifts == 2ull * b.config.flush_length(), where + ": " + std::to_string(*shifts) + " shifts");
    b.model.opened(entry);
    b.model.lbist_finished(pass, first_fail);
    b.model.flush_passed();
    b.read_status();
    return b.check_status(where);
  };
  if (!run("zero signatures", true, plan, true, 0)) return;
  plan.signatures[1] = 1;
  run("seed 1 signature not zero", false, plan, false, 1);
}

// APB aborts of a TAP LBIST session in every phase, and CONFIG aborts in the
// acknowledge wait, the flush check and the compare between two seeds, which
// lbist_abort_phases does not aim at
void lbist_abort_sources(Bench &b) {
  Lbist l(b);
  ApbEnv env(b);
  if (!env.boot(kLcField)) return;
  env.write(kApbIrqEnable, 1u << kIrqAbortDone, "enable abort done");
  auto watch = std::make_shared<SessionWatch>();
  auto log = std::make_shared<PhaseLog>();
  std::shared_ptr<LbistChecker> checker = l.checker;
  // between the last unload shift of a seed and the first shift of the next
  auto between_seeds = [checker] {
    const LbistRun *run = checker->run();
    return checker->state() == LbistChecker::kRun && checker->phase() == LbistChecker::kPhaseShift && run &&
           run->seed() > 0 && run->pattern() == 0 && run->shift_in_pattern() == 0;
  };
  b.monitors.push_back([watch, log, checker, between_seeds](Bench &bench) {
    watch->sample(bench);
    std::string label = watch->entry_label(bench);
    if (label.empty()) {
      if (between_seeds())
        label = "seed compare";
      else if (checker->phase() == LbistChecker::kPhaseCapture)
        label = watch->pulses % 2 ? "launch-capture" : "capture";
      else
        label = LbistChecker::phase_name(checker->phase());
    }
    log->record(bench.cycle, label);
  });

  // two seeds of short patterns, so that the compare between them comes soon
  LbistPlan plan = make_plan(b, {2, 2}, 4);
  sign(b, plan);
  const LbistOutcome expected = predict(b, plan);
  const uint64_t limit = run_budget(b, plan);
  std::map<std::string, unsigned> apb_hit, tap_hit;
  // cycles from an abort in the run to mission, the same in every run phase
  uint64_t run_latency = 0;
  std::string last_landed;
  bool loaded = false;

  // grant of level 1 with the plan in the tap bank; the tap abort is staged
  // while the otp holds the attempt
  auto grant = [&](bool stage) {
    // the tap bank keeps the plan until rst_n
    if (refresh_attempt_log(b)) {
      env.model.system_reset();
      env.model.boot(b.otp.memory, false);
      env.write(kApbIrqEnable, 1u << kIrqAbortDone, "enable abort done after the new log");
      loaded = false;
    }
    if (!loaded) load_plan(b, plan);
    loaded = true;
    const Challenge before = b.request_challenge(kLevelLbist);
    Challenge now;
    if (!b.poll_challenge(before.serial, now)) {
      b.fail("no nonce");
      return false;
    }
    const AesBlock tag = expected_response(b.model.personality().test_key, now.nonce, now.device_id, kLevelLbist);
    b.send_response(tag);
    b.model.response(tag);
    l.checker->arm(b, plan);
    if (stage) {
      const double ready = b.otp.ready_probability;
      b.otp.ready_probability = 0;
      b.config_op(kCfgOpAbort, 0, 0, false);
      b.otp.ready_probability = ready;
    }
    return true;
  };
  // the model follows what the run reached before the abort
  auto model_reached = [&](const BfsModel::Entry &entry) {
    if (l.checker->run_start) b.model.opened(entry);
    if (l.checker->completed) b.model.lbist_finished(expected.pass, expected.first_fail, expected.fail_cores);
  };
  auto after_abort = [&](const std::string &where, const std::string &landed) {
    b.check(l.checker->state() == LbistChecker::kFinished, where + ": checker not finished");
    b.model.flush_passed();
    b.read_status();
    const Status s = b.read_status();
    b.check(!s.lbist_running, where + ": lbist_running after the abort");
    if (l.checker->run_start)
      b.check(s.lbist_done == (landed == "exit flush"), where + ": lbist_done " + std::to_string(s.lbist_done));
    b.check_status(where);
    env.check_irq(where);
    env.check_status(where);
  };

  auto apb_abort = [&](const std::string &aim, const std::function<bool()> &point, unsigned delay) {
    env.clear_irq();
    if (!grant(false)) return false;
    const BfsModel::Entry entry = b.model.entry();
    if (!b.run_until(point, limit)) {
      b.fail("apb abort aimed at " + aim + ": point not reached, " + b.read_status().describe());
      return false;
    }
    b.run(delay);
    model_reached(entry);
    l.checker->expect_stop();
    watch->launch_cut = false;
    const uint64_t shifts = b.pins.shift_edges;
    if (!env.abort_run("apb abort aimed at " + aim)) return false;
    const std::string landed = log->at(env.abort_end);
    if (landed == "seed compare") run_latency = b.pins.mission_since - env.abort_end;
    apb_hit[landed]++;
    if (watch->launch_cut && landed != "launch-capture") apb_hit["launch-capture"]++;
    std::printf("  [%s] apb abort aimed at %s landed in %s, the run stopped in the %s phase, mission after %llu cycles\n",
                b.name.c_str(), aim.c_str(), landed.c_str(), LbistChecker::phase_name(l.checker->stopped_in),
                (unsigned long long)(b.pins.mission_since - env.abort_end));
    if (landed == "acknowledge")
      b.check(b.pins.shift_edges == shifts, "flush ran after an apb abort before the acknowledge");
    after_abort("apb abort in " + landed, landed);
    return true;
  };

  b.top->quiesce_ack_block = 1;
  apb_abort("acknowledge", [&] { return bool(b.top->quiesce_req); }, 2);
  b.top->quiesce_ack_block = 0;
  const uint64_t half = b.config.max_chain_len / 2;
  apb_abort("flush", [&] { return watch->flush_shifts > half; }, 0);
  apb_abort("verify", [&] { return watch->flush_shifts > b.config.max_chain_len + 16; }, 0);
  apb_abort("shift", [&] { return l.checker->phase() == LbistChecker::kPhaseShift && l.checker->run()->shift_in_pattern() == 1; }, 0);
  for (unsigned delay = 0; delay < 4 && !apb_hit["capture"]; delay++)
    apb_abort("capture", [&] { return l.checker->phase() == LbistChecker::kPhaseCapture; }, delay);
  apb_abort("unload", [&] { return l.checker->phase() == LbistChecker::kPhaseUnload && l.checker->run()->shift_in_pattern() == 1; }, 0);
  for (unsigned delay = 0; delay < 4 && !apb_hit["seed compare"]; delay++)
    apb_abort("seed compare", [&] {
      return l.checker->phase() == LbistChecker::kPhaseUnload && l.checker->run()->seed() == 0 &&
             l.checker->run()->shift_in_pattern() + 1 == plan.length;
    }, b.config.shift_div - 2 + delay);
  apb_abort("exit flush", [&] { return l.checker->state() == LbistChecker::kExit && l.checker->exit_shifts > half; }, 0);

  // CONFIG aborts: the phase is the one over the whole delivery window, up to
  // the crossing after update-dr, or for the seed compare the run's own stop
  auto tap_abort = [&](const std::string &aim, const std::function<bool()> &point, unsigned delay) {
    if (!grant(true)) return false;
    const BfsModel::Entry entry = b.model.entry();
    if (!b.run_until(point, limit)) {
      b.dr_update();
      b.fail("tap abort aimed at " + aim + ": point not reached, " + b.read_status().describe());
      return false;
    }
    b.run(delay);
    l.checker->expect_stop();
    const uint64_t shifts = b.pins.shift_edges;
    b.dr_update();
    const uint64_t update = b.last_update;
    const uint64_t bound = b.config.abort_to_mission_limit() + kCrossing;
    if (!b.run_until([&] { return l.checker->state() == LbistChecker::kFinished && b.pins.mission() &&
                                  b.pins.mission_since > update && b.cycle > update + kCrossing; },
                     bound + 4000)) {
      b.fail("tap abort aimed at " + aim + " did not reach mission");
      return false;
    }
    // the delivery follows update-dr by 2 to 16 cycles and comes before any effect, and in the run it
    // lies the run latency of the apb aborts before mission
    std::string landed = log->over(update + 2, std::min(update + kCrossing, b.pins.mission_since - 1));
    uint64_t delivery = 0;
    if (l.checker->run_start && run_latency) {
      delivery = b.pins.mission_since - run_latency;
      landed = log->at(delivery);
    }
    tap_hit[landed]++;
    last_landed = landed;
    const uint64_t took = b.pins.mission_since - update;
    std::printf("  [%s] tap abort aimed at %s landed in %s%s, the run stopped in the %s phase, mission after %llu "
                "cycles\n",
                b.name.c_str(), aim.c_str(), landed.c_str(),
                delivery ? (" " + std::to_string(delivery - update) + " cycles after update-dr").c_str() : "",
                LbistChecker::phase_name(l.checker->stopped_in), (unsigned long long)took);
    b.check(took <= bound, "tap abort in " + landed + " took " + std::to_string(took) + " cycles");
    if (landed == "acknowledge")
      b.check(b.pins.shift_edges == shifts, "flush ran after a tap abort before the acknowledge");
    model_reached(entry);
    b.model.abort();
    after_abort("tap abort in " + landed, landed);
    return true;
  };

  b.top->quiesce_ack_block = 1;
  tap_abort("acknowledge", [&] { return bool(b.top->quiesce_req); }, 3);
  b.top->quiesce_ack_block = 0;
  tap_abort("verify", [&] { return watch->flush_shifts > b.config.max_chain_len + 4; }, 0);
  // the update moves later while the run still reached its unload, earlier once seed 1 has shifted
  int delay = 3;
  for (unsigned attempt = 0; attempt < 10 && !tap_hit["seed compare"]; attempt++) {
    if (!tap_abort("seed compare", [&] {
          return l.checker->phase() == LbistChecker::kPhaseUnload && l.checker->run()->seed() == 0 &&
                 l.checker->run()->shift_in_pattern() == 1;
        }, unsigned(delay)))
      return;
    delay += last_landed == "unload" ? 1 : -1;
    delay = std::max(delay, 0);
  }

  // TAP resets, whose level reaches the block without the tck jitter of a
  // CONFIG update, swept over the cycles before the end of the entry flush and
  // before the last unload shift of seed 0
  auto tap_reset = [&](const std::string &aim, const std::function<bool()> &point, unsigned delay) {
    if (!grant(false)) return false;
    const BfsModel::Entry entry = b.model.entry();
    if (!b.run_until(point, limit)) {
      b.fail("tap reset aimed at " + aim + ": point not reached");
      return false;
    }
    b.run(delay);
    l.checker->expect_stop();
    const uint64_t start = b.cycle;
    b.trst();
    const uint64_t bound = b.config.abort_to_mission_limit() + 2 * kCrossing + 40;
    if (!b.run_until([&] { return l.checker->state() == LbistChecker::kFinished && b.pins.mission() &&
                                  b.pins.mission_since > start; }, bound + 4000)) {
      b.fail("tap reset aimed at " + aim + " did not reach mission");
      return false;
    }
    // a run that started before the reset cleared the results of the last one
    if (l.checker->run_start) {
      b.model.opened(entry);
      b.model.abort();
    }
    const std::string landed = log->over(start, start + 4);
    tap_hit[landed]++;
    std::printf("  [%s] tap reset aimed at %s landed in %s, the run stopped in the %s phase, mission after %llu cycles\n",
                b.name.c_str(), aim.c_str(), landed.c_str(), LbistChecker::phase_name(l.checker->stopped_in),
                (unsigned long long)(b.pins.mission_since - start));
    b.check(b.pins.mission_since - start <= bound, "tap reset in " + landed + " took " +
                                                       std::to_string(b.pins.mission_since - start) + " cycles");
    after_abort("tap reset in " + landed, landed);
    return true;
  };
  const unsigned lead = 20;
  for (int offset = -6; offset <= -2; offset += 2)
    tap_reset("verify", [&] {
      return l.checker->state() == LbistChecker::kEntry && l.checker->entry_shifts() + lead == b.config.flush_length();
    }, unsigned(int(lead) + offset));
  for (int offset = -6; offset <= -2; offset++)
    tap_reset("seed compare", [&] {
      return l.checker->phase() == LbistChecker::kPhaseUnload && l.checker->run()->seed() == 0 &&
             l.checker->run()->shift_in_pattern() + 2 == plan.length;
    }, unsigned(int(2 * b.config.shift_div) + offset));

  print_cover(b, apb_hit, "apb abort of a tap lbist session",
              {"acknowledge", "flush", "verify", "shift", "capture", "unload", "seed compare", "exit flush"});
  print_cover(b, tap_hit, "tap abort of a tap lbist session", {"acknowledge", "verify", "seed compare"});
}

// A short test that uses the ports of the top only, so that it also runs on the
// synthesized netlist: authentication, two scrambled compressed patterns, then
// an apply under the same grant into an LBIST run of one seed.
void gate_level_smoke(Bench &b) {
  Lbist l(b);
  if (!boot(b, kLcManufacturing)) return;
  const unsigned length = std::min(b.config.max_chain_len, kSmokeChainLength);

  b.configure_scan(kModeCompressed, length);
  if (!b.authenticate(kLevelCompressed)) return;
  if (!b.wait_open(b.config.grant_to_open_limit() + 4000))
    return b.fail("pins did not open: " + b.read_status().describe());
  const uint64_t grant_to_open = b.pins.first_strobe - b.pins.last_quiesce_rise;
  b.check(grant_to_open <= b.config.grant_to_open_limit(), "grant to open " + std::to_string(grant_to_open));
  b.model.opened(b.model.entry());
  const uint64_t target = b.pins.patterns + 2;
  const uint64_t pattern = uint64_t(b.config.chains_per_channel() + b.config.min_fill() + length) *
                               b.config.shift_div * 4 + 2000;
  if (!b.run_until([&] { return b.pins.patterns >= target; }, 2 * pattern))
    return b.fail("patterns stopped at " + std::to_string(b.pins.patterns));
  b.check(b.pins.shifts_checked >= 2 * length && b.pins.captures_checked >= 1, "too few shifts checked");
  b.check(b.tester.session().tick() == b.pins.strobes, "tester tick count differs from the strobes");
  b.check_status("compressed session");

  // no chain masked, and only the words that differ from the bank are written, to keep the scans few
  LbistPlan plan = make_plan(b, {kSmokePatterns}, length);
  plan.mask.assign(b.config.num_chains, 0);
  sign(b, plan);
  const LbistOutcome expected = predict(b, plan);
  b.check(expected.pass, "model fails its own signature");
  std::vector<std::pair<unsigned, uint32_t>> words = plan.table_words(b.config.num_chains);
  words.push_back({kCfgScan, plan.length | (b.config.min_fill() << 16)});
  words.push_back({kCfgTiming, plan.dead | (plan.gap << 8) | (64u << 16)});
  words.push_back({kCfgMode, kModeLbist});
  for (auto [address, data] : words)
    if (b.model.tap_bank.read(address) != (data & b.model.tap_bank.mask(address))) write_bank(b, address, data);
  const uint64_t patterns = b.pins.patterns;
  b.config_op(kCfgOpApply, 0, 0);
  b.pins.closing(~uint64_t(0));
  if (!b.run_until([&] { return b.pins.patterns > patterns && b.pins.flush_count > 0; }, 2 * pattern))
    return b.fail("apply did not reach the flush");
  b.pins.close();
  l.checker->arm(b, plan, b.pins.flush_count);
  const BfsModel::Entry entry = b.model.entry();
  if (!b.run_until([&] { return l.checker->state() != LbistChecker::kEntry; }, b.config.flush_length() + 4000))
    return b.fail("LBIST did not start after apply: " + b.read_status().describe());
  b.model.opened(entry);
  finish(l, plan, expected, "one seed");
}

// The wrapper serial port as the block drives it: one entry per operation, from the first to
// the last cycle of wsp_select_wir, with a letter per strobe (s0 and s1 are shifts of wsp_si),
// and the cycles of wsp_wrstn low and the rises of the override.
struct WrapperPort {
  std::vector<std::string> operations;
  std::string current;
  unsigned resets = 0;
  uint64_t override_rises = 0;
  bool previous_override = true;

  void sample(Bench &b) {
    const auto &top = *b.top;
    if (!top.wsp_wrstn) resets++;
    if (top.wsp_select_wir) {
      if (top.wsp_shift) current += top.wsp_si ? "s1" : "s0";
      if (top.wsp_update) current += "u";
      if (top.wsp_capture) current += "c";
    } else if (!current.empty()) {
      operations.push_back(current);
      current.clear();
    }
    if (top.core_wrap_flush && !previous_override) override_rises++;
    previous_override = top.core_wrap_flush;
  }
};

// A session of mixed wrapper instructions on the ports of the top only, so that it also runs on
// the synthesized netlist: the codes go to the TAP bank, a compressed grant loads them, two
// patterns run under them, and an apply of mission returns through the exit flush.
void gate_level_wrapper(Bench &b) {
  Lbist l(b);
  auto port = std::make_shared<WrapperPort>();
  b.monitors.push_back([port](Bench &bb) { port->sample(bb); });
  if (!boot(b, kLcManufacturing)) return;
  const unsigned cores = b.config.num_cores;

  std::vector<unsigned> codes;
  uint32_t word = 0;
  for (unsigned k = 0; k < cores; k++) {
    codes.push_back(kWrapperMix[k % 3]);
    word |= codes[k] << (3 * k);
  }
  write_bank(b, kCfgWrapper, word);
  ComplexModel session(b.config.num_chains, cores, b.core_chain_length);
  session.set_instructions(codes);
  const unsigned length = std::min(b.config.max_chain_len, session.longest_chain());

  // load: 3N shifts of the codes, core N - 1 first and each code from bit 0, update, capture,
  // and 3N shifts of the complement
  std::string shifted, complement;
  for (unsigned j = 0; j < 3 * cores; j++) {
    const bool bit = (codes[cores - 1 - j / 3] >> (j % 3)) & 1;
    shifted += bit ? "s1" : "s0";
    complement += bit ? "s0" : "s1";
  }
  const std::string load = shifted + "uc" + complement;
  std::string check = "c";
  for (unsigned j = 0; j < 3 * cores; j++) check += "s0";

  const size_t before = port->operations.size();
  const unsigned resets = port->resets;
  b.configure_scan(kModeCompressed, length);
  if (!b.authenticate(kLevelCompressed)) return;
  if (!b.wait_open(b.config.grant_to_open_limit() + 4000))
    return b.fail("pins did not open: " + b.read_status().describe());
  const uint64_t grant_to_open = b.pins.first_strobe - b.pins.last_quiesce_rise;
  b.check(grant_to_open <= b.config.grant_to_open_limit(), "grant to open " + std::to_string(grant_to_open));
  b.model.opened(b.model.entry());
  b.check(port->operations.size() == before + 2, "entry took " + std::to_string(port->operations.size() - before) +
                                                     " wrapper port operations, not a check and a load");
  if (port->operations.size() == before + 2) {
    b.check(port->operations[before] == check, "entry check " + port->operations[before]);
    b.check(port->operations[before + 1] == load, "load " + port->operations[before + 1] + " expected " + load);
  }
  b.check(port->resets == resets + 1, "wsp_wrstn low in " + std::to_string(port->resets - resets) +
                                          " cycles of the entry, not one");
  b.check(!b.top->core_wrap_flush, "override high in the open session");
  for (unsigned k = 0; k < cores; k++)
    b.check(l.core->model().wrapper(k).wir_update() == codes[k],
            "wrapper " + std::to_string(k) + " runs " + std::to_string(l.core->model().wrapper(k).wir_update()));

  const uint64_t open_rises = port->override_rises;
  const uint64_t target = b.pins.patterns + kWrapperPatterns;
  const uint64_t pattern = uint64_t(b.config.chains_per_channel() + b.config.min_fill() + length) *
                               b.config.shift_div * 4 + 2000;
  if (!b.run_until([&] { return b.pins.patterns >= target; }, 2 * pattern))
    return b.fail("patterns stopped at " + std::to_string(b.pins.patterns));
  b.check(b.pins.shifts_checked >= length && b.pins.captures_checked >= 1,
          "too few shifts checked: " + std::to_string(b.pins.shifts_checked));
  b.check(port->override_rises == open_rises && !b.top->core_wrap_flush, "override rose in the session");
  b.check_status("wrapper session");

  // exit at the pattern boundary, with the wrappers reset and checked in the exit flush
  const size_t exit_before = port->operations.size();
  const unsigned exit_resets = port->resets;
  write_bank(b, kCfgMode, kModeMission);
  const uint64_t start = b.cycle;
  b.config_op(kCfgOpApply, 0, 0);
  b.pins.closing(~uint64_t(0));
  if (!b.run_until([&] { return b.pins.mission() && b.pins.mission_since > start; },
                   2 * pattern + b.config.abort_to_mission_limit()))
    return b.fail("apply to mission did not reach mission: " + b.read_status().describe());
  b.pins.close();
  b.model.opened(b.model.entry());
  b.run(4);
  // one WIR check in the exit flush and one before the return to mission
  const size_t exit_operations = port->operations.size() - exit_before;
  b.check(exit_operations == 2, "exit took " + std::to_string(exit_operations) + " wrapper port operations");
  for (size_t i = exit_before; i < port->operations.size(); i++)
    b.check(port->operations[i] == check, "exit check " + port->operations[i]);
  b.check(port->resets == exit_resets + 2, "wsp_wrstn low in " + std::to_string(port->resets - exit_resets) +
                                               " cycles of the exit, not two");
  b.check(port->override_rises == open_rises + 1,
          "override rose " + std::to_string(port->override_rises - open_rises) + " times in the exit");
  b.check(!b.top->core_wrap_flush, "override high in mission");
  for (unsigned k = 0; k < cores; k++)
    b.check(l.core->model().wrapper(k).wir_update() == kWsBypass,
            "wrapper " + std::to_string(k) + " left in " + std::to_string(l.core->model().wrapper(k).wir_update()));
  uint32_t status = 0;
  if (b.config_read(kCfgWrapperStatus, status)) {
    const uint32_t expected = b.model.config_read(kCfgWrapperStatus);
    b.check((status & ~kWrapperStatusOverride) == expected,
            "wrapper status " + std::to_string(status) + " expected " + std::to_string(expected));
    b.check(!(status & kWrapperStatusOverride), "wrapper status shows the override in mission");
  } else {
    b.fail("wrapper status not read");
  }
  b.check_status("mission after the wrapper session");
  std::printf("  [%s] codes 0x%03x, %u-cell chains, %llu shifts and %llu captures checked, mission after %llu cycles\n",
              b.name.c_str(), unsigned(word), length, (unsigned long long)b.pins.shifts_checked,
              (unsigned long long)b.pins.captures_checked, (unsigned long long)(b.pins.mission_since - start));
}

}  // namespace

void add_lbist_tests(std::vector<TestCase> &t) {
  t.push_back({"lbist_core_model", 0x2001, lbist_core_model});
  t.push_back({"lbist_manufacturing", 0x2002, [](Bench &b) { lbist_lifecycle(b, kLcManufacturing); }});
  t.push_back({"lbist_personalized", 0x2003, [](Bench &b) { lbist_lifecycle(b, kLcPersonalized); }});
  t.push_back({"lbist_field", 0x2004, [](Bench &b) { lbist_lifecycle(b, kLcField); }});
  t.push_back({"lbist_returned", 0x2005, [](Bench &b) { lbist_lifecycle(b, kLcReturned); }});
  t.push_back({"lbist_stuck_fault", 0x2006, lbist_stuck_fault});
  t.push_back({"lbist_one_seed", 0x2007, lbist_one_seed});
  t.push_back({"lbist_sixteen_seeds", 0x2008, lbist_sixteen_seeds});
  t.push_back({"lbist_count_one", 0x2009, [](Bench &b) { lbist_counts(b, {1}, kLcPersonalized); }});
  t.push_back({"lbist_count_zero", 0x200A, [](Bench &b) { lbist_counts(b, {2, 0, 1}, kLcReturned); }});
  t.push_back({"lbist_full_total", 0x200B, lbist_full_total, false});
  t.push_back({"lbist_refuse_seeds_zero", 0x200C, [](Bench &b) {
    lbist_refuse_table(b, [](LbistPlan &p) { p.seeds_in_use = 0; });
  }});
  t.push_back({"lbist_refuse_seeds_seventeen", 0x200D, [](Bench &b) {
    lbist_refuse_table(b, [](LbistPlan &p) { p.seeds_in_use = 17; });
  }});
  t.push_back({"lbist_refuse_total_zero", 0x200E, [](Bench &b) {
    lbist_refuse_table(b, [](LbistPlan &p) { p.counts[0] = p.counts[1] = 0; });
  }});
  t.push_back({"lbist_refuse_total_over", 0x200F, [](Bench &b) {
    lbist_refuse_table(b, [](LbistPlan &p) {
      p.counts[0] = uint32_t(kLbistMaxTotal);
      p.counts[1] = 1;
    });
  }});
  t.push_back({"lbist_refuse_zero_seed", 0x2010, [](Bench &b) {
    lbist_refuse_table(b, [](LbistPlan &p) { p.seeds[1] = 0; });
  }});
  t.push_back({"lbist_refuse_access", 0x2011, lbist_refuse_access});
  t.push_back({"lbist_abort_phases", 0x2012, lbist_abort_phases});
  t.push_back({"lbist_apb_abort_capture", 0x2013, lbist_apb_abort_capture});
  t.push_back({"lbist_rst_mid_run", 0x2014, lbist_rst_mid_run});
  t.push_back({"lbist_trst_mid_run", 0x2015, lbist_trst_mid_run});
  t.push_back({"lbist_challenge_mid_run", 0x2016, lbist_challenge_mid_run});
  t.push_back({"lbist_result_register", 0x2017, lbist_result_register});
  t.push_back({"lbist_no_dead_cycles", 0x2018, lbist_no_dead_cycles});
  t.push_back({"lbist_apply_mid_run", 0x2019, lbist_apply_mid_run});
  t.push_back({"lbist_grant_expiry", 0x201A, lbist_grant_expiry, false});
  t.push_back({"lbist_random_a", seed_lbist_random_a, lbist_random});
  t.push_back({"lbist_random_b", seed_lbist_random_b, lbist_random});
  t.push_back({"lbist_abort_sources", seed_lbist_abort_sources, lbist_abort_sources});
  t.push_back({"lbist_zero_length", seed_lbist_zero_length, lbist_zero_length});
  t.push_back({"gate_level_smoke", seed_gate_level_smoke, gate_level_smoke});
  t.push_back({"gate_level_wrapper", seed_gate_level_wrapper, gate_level_wrapper});
}

}  // namespace bfs
