#include <algorithm>
#include <cstdio>
#include <functional>
#include <map>
#include <string>
#include <vector>

#include "apb_model.h"
#include "bench.h"
#include "puf_env.h"
#include "repair_env.h"
#include "tests.h"
#include "wrapper_env.h"

namespace bfs {

namespace {

// seeds of the tests
constexpr uint64_t seed_wrapper_intest_one_core = 0x3A770001;
constexpr uint64_t seed_wrapper_extest_all = 0x3A770002;
constexpr uint64_t seed_wrapper_intest_all = 0x3A770003;
constexpr uint64_t seed_wrapper_full_stitch = 0x3A770004;
constexpr uint64_t seed_wrapper_lbist_mixed = 0x3A770005;
constexpr uint64_t seed_wrapper_link_stuck = 0x3A770006;
constexpr uint64_t seed_wrapper_link_bridge = 0x3A770007;
constexpr uint64_t seed_wrapper_link_stuck_zero = 0x3A77001E;
constexpr uint64_t seed_wrapper_mbist_session = 0x3A77001F;
constexpr uint64_t seed_wrapper_enroll_session = 0x3A770020;
constexpr uint64_t seed_wrapper_full_intest_one_core = 0x3A770021;
constexpr uint64_t seed_wrapper_full_intest_all = 0x3A770022;
constexpr uint64_t seed_wrapper_refused_cpu = 0x3A770023;
constexpr uint64_t kDieEnrollSession = 0xD1E0A77E0001ull;
constexpr uint64_t seed_wrapper_core_stuck_cell = 0x3A770008;
constexpr uint64_t seed_wrapper_secret_capture = 0x3A770009;
constexpr uint64_t seed_wrapper_refused_bypass = 0x3A77000A;
constexpr uint64_t seed_wrapper_refused_reserved = 0x3A77000B;
constexpr uint64_t seed_wrapper_bank_write_in_load = 0x3A77000C;
constexpr uint64_t seed_wrapper_repair_intact = 0x3A77000D;
constexpr uint64_t seed_wrapper_infield_lbist = 0x3A77000E;
constexpr uint64_t seed_wrapper_failed_flush_in_session = 0x3A77000F;
constexpr uint64_t seed_wrapper_reset_stuck = 0x3A770010;
constexpr uint64_t seed_wrapper_so_stuck = 0x3A770011;
constexpr uint64_t seed_wrapper_update_stuck = 0x3A770012;
constexpr uint64_t seed_wrapper_chain_short = 0x3A770013;
constexpr uint64_t seed_wrapper_change_in_session = 0x3A770014;
constexpr uint64_t seed_wrapper_abort_load_apb = 0x3A770015;
constexpr uint64_t seed_wrapper_abort_load_tap = 0x3A770016;
constexpr uint64_t seed_wrapper_abort_load_trst = 0x3A770017;
constexpr uint64_t seed_wrapper_abort_exit_check = 0x3A770018;
constexpr uint64_t seed_wrapper_rst_mid_load = 0x3A770019;
constexpr uint64_t seed_wrapper_rst_mid_session = 0x3A77001A;
constexpr uint64_t seed_wrapper_grant_to_open = 0x3A77001B;
constexpr uint64_t seed_wrapper_grant_expiry_load = 0x3A77001D;

// stimulus of the mission batches and the seed tables of the LBIST runs
constexpr uint64_t seed_mission_before = 0x3155B0F0;
constexpr uint64_t seed_mission_after = 0x3155AF7E;
constexpr uint64_t seed_lbist_table = 0x1B15A77E;
constexpr unsigned kMissionWords = 24;

// fixed inputs: the secret terminals driven all ones, a link wire and its bridge partner,
// and a reserved instruction code
constexpr uint32_t kSecretOnes = 0xFFFFFFFF;
constexpr unsigned kStuckWire = 5;
constexpr unsigned kBridgeWire = 3;
constexpr unsigned kBridgePartner = 9;
constexpr unsigned kReservedCode = 5;
constexpr uint64_t kCrossing = 16;
// compressed patterns of the interconnect tests
constexpr uint64_t kLinkPatterns = 8;

// the last core, or core 1 where there are more than two
unsigned chosen_core(const WrapperEnv &w) { return w.cores > 2 ? 1 : w.cores - 1; }

// alternating EXTEST and WS_SAFE, EXTEST on core 0
Codes alternating(unsigned cores) {
  Codes codes(cores);
  for (unsigned k = 0; k < cores; k++) codes[k] = k % 2 ? kWsSafe : kWpExtest;
  return codes;
}

// alternating WP_INTEST and WS_SAFE, the mix that an LBIST session accepts
Codes lbist_alternating(unsigned cores) {
  Codes codes(cores);
  for (unsigned k = 0; k < cores; k++) codes[k] = k % 2 ? kWsSafe : kWpIntest;
  return codes;
}

// The complex without the test's faults, clocked with the block's core ports from the state of
// the lockstep model, counting the chain_out bits in which the complex differs from it.
class FaultFreeShadow {
 public:
  explicit FaultFreeShadow(const ComplexModel &from) : model_(from) {
    model_.set_faults(ComplexFaults{});
    model_.set_stuck(Bits(model_.num_chains(), 0), Bits(model_.num_chains(), 0));
  }
  uint64_t differing_bits = 0;

  void sample(Bench &b) {
    const ComplexModel::Inputs in = b.complex_inputs();
    const ComplexModel::Outputs out = model_.outputs(in);
    const Bits seen = b.chain_out();
    for (unsigned j = 0; j < seen.size(); j++)
      if (!out.chain_out_unknown[j] && seen[j] != out.chain_out[j]) differing_bits++;
    model_.clock(in);
    if (!b.top->core_rst_n) model_.reset_cores();
  }

 private:
  ComplexModel model_;
};

bool needs_two_cores(WrapperEnv &w) {
  if (w.cores >= 2) return true;
  w.b.fail("the test needs two cores or more, the point has " + std::to_string(w.cores));
  return false;
}

// a fresh attempt log once it runs low: the testbench clears it, which no program can do
void refresh_attempt_log(Bench &b) {
  if (parse_log(b.otp.memory, b.config.attempt_slots).next_slot + 4 < b.config.attempt_slots) return;
  for (unsigned w = 0; w < 4; w++) b.otp.memory[kOtpLog + w] = 0;
  b.assert_rst();
  b.run(5);
  b.release_rst();
  b.wait_boot();
}

WrapperFlags no_flags() { return WrapperFlags{}; }

void write_bank(Bench &b, unsigned address, uint32_t data) {
  b.config_write(address, data);
  b.model.config_write(address, data);
}

// a compressed or full session, patterns checked against the model, mission traffic before
// and after
void scan_session(Bench &b, unsigned lifecycle, unsigned mode, const Codes &codes, bool secret) {
  WrapperEnv w(b);
  if (!boot(b, lifecycle)) return;
  w.expect_mission("after boot");
  w.mission_traffic("mission before the session", kMissionWords, seed_mission_before);
  auto secrets = std::make_shared<SecretMonitor>(w.cores, b.config.num_chains / w.cores, b.core_chain_length);
  secrets->set_codes(codes);
  if (secret) {
    for (unsigned i = 0; i < 4; i++) b.top->secret_data[i] = kSecretOnes;
    b.top->secret_load = 1;
    secrets->expect_secret_load = true;
  }
  b.monitors.push_back([secrets](Bench &bb) { secrets->sample(bb); });
  if (!w.open_scan(mode, codes)) return;
  w.run_patterns(3);
  w.check_status("in session", no_flags());
  w.abort_tap("abort");
  w.check_status("after the session", no_flags());
  if (secret) {
    for (unsigned i = 0; i < 4; i++) b.top->secret_data[i] = 0;
    b.top->secret_load = 0;
  }
  std::printf("  [%s] %s: grant to open %llu cycles, %llu secret cells and %llu secret_load cells checked\n",
              b.name.c_str(), codes_text(codes).c_str(), (unsigned long long)w.last_grant_to_open,
              (unsigned long long)secrets->secret_bits_checked, (unsigned long long)secrets->plain_bits_checked);
  if (secret) b.check(secrets->secret_bits_checked > 0, "no secret input cell was unloaded");
  w.mission_traffic("mission after the session", kMissionWords, seed_mission_after);
}

// LBIST of the TAP with mixed instructions, signatures from the model, mission traffic around
void lbist_mixed(Bench &b) {
  WrapperEnv w(b);
  if (!boot(b, kLcManufacturing)) return;
  w.mission_traffic("mission before LBIST", kMissionWords, seed_mission_before);
  // WP_EXTEST is refused in LBIST, so the interconnect is tested in compressed scan below
  const std::vector<Codes> sets = {one_core(w.cores, chosen_core(w), kWpIntest, kWsSafe),
                                   uniform_codes(w.cores, kWpIntest), lbist_alternating(w.cores)};
  for (const Codes &codes : sets) {
    LbistPlan plan = w.lbist_plan({2, 1}, w.session_length(codes), seed_lbist_table);
    const LbistOutcome clean = w.predict_lbist(plan, codes, ComplexFaults{});
    for (unsigned i = 0; i < clean.signatures.size(); i++) plan.signatures[i] = clean.signatures[i];
    const LbistOutcome expected = w.predict_lbist(plan, codes, ComplexFaults{});
    b.check(expected.pass, "model fails its own signatures");
    if (!w.lbist_tap(plan, codes, expected, "LBIST " + codes_text(codes))) return;
    w.mission_traffic("mission after LBIST " + codes_text(codes), kMissionWords, seed_mission_after);
    refresh_attempt_log(b);
  }
}

// A fault on the line between two cores, found by a compressed session in WP_EXTEST: the chain
// outputs differ from those of the complex without the fault, which the lockstep model with the
// fault follows bit for bit.
void link_fault(Bench &b, unsigned kind, bool value) {
  WrapperEnv w(b);
  if (!needs_two_cores(w)) return;
  if (!boot(b, kLcManufacturing)) return;
  const Codes codes = uniform_codes(w.cores, kWpExtest);
  auto shadow = std::make_shared<FaultFreeShadow>(w.complex->model());
  b.monitors.push_back([shadow](Bench &bb) { shadow->sample(bb); });

  w.faults.link_kind = kind;
  w.faults.link = w.cores - 2;
  w.faults.wire = kind == ComplexFaults::kLinkStuck ? kStuckWire : kBridgeWire;
  w.faults.wire2 = kBridgePartner;
  w.faults.value = value;
  w.apply_faults();
  if (!w.open_scan(kModeCompressed, codes)) return;
  w.run_patterns(kLinkPatterns);
  w.abort_tap("EXTEST session with the link fault");
  std::printf("  [%s] link %u wire %u%s: %llu chain_out bits differ from the fault-free complex\n", b.name.c_str(),
              w.faults.link, w.faults.wire,
              kind == ComplexFaults::kLinkBridge ? " bridged to wire 9" : value ? " stuck at 1" : " stuck at 0",
              (unsigned long long)shadow->differing_bits);
  b.check(shadow->differing_bits > 0, "the link fault changed no chain_out bit under EXTEST");

  // mission traffic once the fault is gone
  w.clear_faults();
  refresh_attempt_log(b);
  w.mission_traffic("mission after the fault is cleared", kMissionWords, seed_mission_after);
}

// a stuck-at-0 cell in one core chain fails WP_INTEST of that core alone and not of another
void core_stuck_cell(Bench &b) {
  WrapperEnv w(b);
  if (!boot(b, kLcManufacturing)) return;
  const unsigned core = chosen_core(w);
  const unsigned per = b.config.num_chains / w.cores;
  const unsigned chain = core * per + per / 2 + 1;
  Bits mask(b.config.num_chains, 0);
  mask[chain] = 1;
  for (unsigned i = 0; i < 16; i++) b.top->stuck_mask[i] = b.top->stuck_value[i] = 0;
  b.top->stuck_mask[chain / 32] = 1u << (chain % 32);

  const Codes alone = one_core(w.cores, core, kWpIntest, kWsSafe);
  LbistPlan plan = w.lbist_plan({2, 3}, w.session_length(alone), seed_lbist_table + 1);
  const LbistOutcome clean = w.predict_lbist(plan, alone, ComplexFaults{});
  for (unsigned i = 0; i < clean.signatures.size(); i++) plan.signatures[i] = clean.signatures[i];

  const LbistOutcome faulty = w.predict_lbist(plan, alone, ComplexFaults{}, mask);
  b.check(!faulty.pass, "the model does not see the stuck cell under INTEST of its core");
  w.lbist_tap(plan, alone, faulty, "INTEST of core " + std::to_string(core) + " with the stuck cell");
  refresh_attempt_log(b);

  if (w.cores < 2) return;
  const Codes other = one_core(w.cores, (core + 1) % w.cores, kWpIntest, kWsSafe);
  LbistPlan plan_other = w.lbist_plan({2, 3}, w.session_length(other), seed_lbist_table + 2);
  const LbistOutcome clean_other = w.predict_lbist(plan_other, other, ComplexFaults{});
  for (unsigned i = 0; i < clean_other.signatures.size(); i++) plan_other.signatures[i] = clean_other.signatures[i];
  const LbistOutcome hidden = w.predict_lbist(plan_other, other, ComplexFaults{}, mask);
  b.check(hidden.pass, "the model sees a cell of a core in WS_SAFE");
  w.lbist_tap(plan_other, other, hidden, "INTEST of another core");
  for (unsigned i = 0; i < 16; i++) b.top->stuck_mask[i] = 0;
}

// a refused commit: no load, the override never falls before quiesce_req, the WIRs read WS_BYPASS
void refused_codes(Bench &b, const Codes &codes) {
  WrapperEnv w(b);
  if (!boot(b, kLcManufacturing)) return;
  w.set_tap_codes(codes);
  b.configure_scan(kModeCompressed, w.session_length(uniform_codes(w.cores, kWpIntest)));
  const size_t mark = w.port->mark();
  const size_t falls = w.port->falls.size();
  const uint64_t start = b.cycle;
  if (!b.authenticate(kLevelCompressed)) return;
  b.pins.close();
  if (!b.run_until([&] { return b.pins.mission() && b.pins.mission_since > start; }, b.config.grant_to_open_limit() + 4000)) {
    b.fail("refused commit did not return to mission");
    return;
  }
  const BfsModel::Entry entry = b.model.entry();
  b.check(!entry.opens && entry.wrapper_config_error, "the model accepts the codes " + codes_text(codes));
  b.model.opened(entry);
  b.check(b.pins.strobes == 0, "pins opened with " + codes_text(codes));
  const std::vector<WspOperation> ops = w.port->since(mark);
  unsigned checks = 0;
  for (const WspOperation &op : ops) {
    if (op.kind == WspOperation::kLoad) b.fail("instruction load with the refused codes " + codes_text(op.codes));
    if (op.kind == WspOperation::kCheck) checks++;
  }
  b.check(checks >= 2, std::to_string(checks) + " WIR checks, expected the entry flush's and the refusal's");
  b.check(w.port->falls.size() == falls + 1, "the override fell " + std::to_string(w.port->falls.size() - falls) + " times");
  w.expect_mission("after the refused commit");
  StatusMask mask;
  mask.refusal = true;
  WrapperFlags flags;
  flags.config_error = true;
  w.check_status("after the refused commit", flags, mask);
  b.check(w.read_tap_word(kCfgWrapper) == codes_word(codes), "WRAPPER word changed by the refused commit");
  w.check_wrapper_status("after the refused commit", WrapperStatus{});
  w.mission_traffic("mission after the refused commit", kMissionWords, seed_mission_after);

  // a session that opens clears the configuration error
  refresh_attempt_log(b);
  if (!w.open_scan(kModeCompressed, uniform_codes(w.cores, kWpIntest))) return;
  w.run_patterns(1);
  w.check_status("in the next session", no_flags());
  w.abort_tap("abort");
}

// the CPU bank word, and CPU LBIST runs over APB
unsigned bank_address(unsigned word) { return kApbBank + 4 * word; }

struct CpuRun {
  bool done = false;
  bool error = false;
  bool pass = false;
  unsigned first_fail = 0;
};

// writes the plan into the CPU bank and runs it; at_load, when set, runs once the checker sees
// that load pin cycle
CpuRun cpu_lbist(WrapperEnv &w, const LbistPlan &plan, const Codes &codes, int at_load = -1,
                 const std::function<void()> &in_load = nullptr) {
  Bench &b = w.b;
  CpuRun run;
  for (auto [address, data] : plan.table_words(b.config.num_chains)) w.apb(true, bank_address(address), data);
  w.apb(true, bank_address(kCfgScan), plan.length | (b.config.min_fill() << 16));
  w.apb(true, bank_address(kCfgMode), kModeLbist);
  w.apb(true, bank_address(kCfgWrapper), codes_word(codes));
  w.apb(true, kApbIrqStatus, 0xF);
  w.apb(true, kApbCommand, 1);
  if (at_load >= 0 && in_load) {
    if (!b.run_until([&] { return w.port->load_cycle() == at_load; }, 4 * uint64_t(b.config.flush_length()) + 4000)) {
      b.fail("the CPU run's load never reached cycle " + std::to_string(at_load));
    } else {
      in_load();
    }
  }
  const uint64_t pattern = uint64_t(plan.length) * b.config.shift_div + 2 * plan.dead + 8 + 3 * plan.gap + 16;
  const uint64_t deadline = b.cycle + plan.total() * pattern + plan.seeds_in_use * (pattern + 32) +
                            4 * uint64_t(b.config.flush_length()) + 20000;
  while (b.cycle < deadline) {
    b.run(128);
    const uint32_t irq = w.apb(false, kApbIrqStatus).data;
    if (irq & 3) {
      run.done = irq & 1;
      run.error = irq & 2;
      const uint32_t result = w.apb(false, kApbResult).data;
      run.pass = result & 2;
      run.first_fail = (result >> 4) & 0xF;
      return run;
    }
  }
  b.fail("CPU LBIST run did not end");
  return run;
}

// a CPU run with a core in WS_BYPASS ends with the error interrupt, no load and no session
void refused_cpu(Bench &b) {
  WrapperEnv w(b);
  if (!boot(b, kLcField)) return;
  const Codes codes = one_core(w.cores, 0, kWsBypass, kWsSafe);
  const Codes good = uniform_codes(w.cores, kWpIntest);
  LbistPlan plan = w.lbist_plan({1}, w.session_length(good), seed_lbist_table + 5);
  const size_t mark = w.port->mark();
  const size_t falls = w.port->falls.size();
  const CpuRun run = cpu_lbist(w, plan, codes);
  b.check(run.error && !run.done, "CPU run with " + codes_text(codes) + ": done " + std::to_string(run.done) + " error " +
                                      std::to_string(run.error));
  for (const WspOperation &op : w.port->since(mark))
    if (op.kind == WspOperation::kLoad) b.fail("instruction load in the refused CPU run");
  b.check(w.port->falls.size() == falls + 1, "the override fell " + std::to_string(w.port->falls.size() - falls) + " times");
  w.expect_mission("after the refused CPU run");
  b.model.wrapper_config_error = !BfsModel::wrapper_codes_allowed(kModeLbist, codes);
  WrapperFlags refused;
  refused.config_error = true;
  w.check_status("after the refused CPU run", refused);
  w.mission_traffic("mission after the refused CPU run", kMissionWords, seed_mission_after);

  // the same run with good codes passes and clears the error
  const LbistOutcome expected = w.predict_lbist(plan, good, ComplexFaults{});
  for (unsigned i = 0; i < expected.signatures.size(); i++) plan.signatures[i] = expected.signatures[i];
  const CpuRun passed = cpu_lbist(w, plan, good);
  b.check(passed.done && passed.pass && !passed.error, "CPU run with " + codes_text(good) + " did not pass");
  b.model.wrapper_config_error = false;
  b.model.lbist_finished(true, 0);
  w.check_status("after the passing CPU run", no_flags());
  w.expect_mission("after the passing CPU run");
}

// CONFIG and APB writes to the locked bank during the load are refused
void bank_write_in_load(Bench &b) {
  WrapperEnv w(b);
  if (!boot(b, kLcManufacturing)) return;
  const unsigned n = w.cores;
  const Codes codes = one_core(n, chosen_core(w), kWpIntest, kWsSafe);
  const Codes other = uniform_codes(n, kWpExtest);

  // TAP: the write staged up to exit1-dr while the OTP holds the attempt, then updated so that
  // it lands in the load; the load start is taken from a first session
  b.tck_jitter = false;
  if (!w.open_scan(kModeCompressed, codes)) return;
  const WspOperation *first = w.port->last(WspOperation::kLoad);
  const std::vector<WspOperation> &all = w.port->operations;
  uint64_t check_start = 0;
  for (const WspOperation &op : all)
    if (op.kind == WspOperation::kCheck && op.start < first->start) check_start = op.start;
  const uint64_t check_to_load = first->start - check_start;
  w.abort_tap("first session");
  refresh_attempt_log(b);

  const Challenge before = b.request_challenge(kLevelCompressed);
  Challenge now;
  if (!b.poll_challenge(before.serial, now)) return b.fail("no nonce");
  const AesBlock tag = expected_response(b.model.personality().test_key, now.nonce, now.device_id, kLevelCompressed);
  const double ready = b.otp.ready_probability;
  b.otp.ready_probability = 0;
  b.send_response(tag);
  b.model.response(tag);
  b.pins.arm(kModeCompressed, b.model.tap_bank);
  b.config_op(kCfgOpWrite, kCfgWrapper, codes_word(other), false);
  b.otp.ready_probability = ready;
  const size_t mark = w.port->mark();
  if (!b.run_until([&] { return w.port->operations.size() > mark; }, 40000)) return b.fail("no entry check");
  const uint64_t target = w.port->operations[mark].start + check_to_load + 3 * n / 2;
  // the update edge comes half a tck period into dr_update, and the crossing follows it
  const uint64_t update_lead = kCrossing + 5;
  b.run_until([&] { return b.cycle + update_lead >= target; }, 40000);
  b.dr_update();
  b.model.config_write(kCfgWrapper, codes_word(other));
  if (!b.wait_open(b.config.grant_to_open_limit() + 4000)) return b.fail("session did not open");
  b.model.opened(b.model.entry());
  w.expect_session("session with the refused write", codes);
  const WspOperation *load = w.port->last(WspOperation::kLoad);
  std::printf("  [%s] CONFIG write updated at cycle %llu, load from %llu to %llu\n", b.name.c_str(),
              (unsigned long long)b.last_update, (unsigned long long)load->start, (unsigned long long)load->end);
  w.run_patterns(2);
  Status s = b.read_status();
  b.check(s.cfg_write_refused, "cfg_write_refused not set by the write during the load");
  StatusMask mask;
  mask.refusal = true;
  w.check_status("after the refused CONFIG write", no_flags(), mask);
  w.abort_tap("abort");
  b.check(w.read_tap_word(kCfgWrapper) == codes_word(codes),
          "WRAPPER word " + std::to_string(w.read_tap_word(kCfgWrapper)) + " after the refused write");

  // CPU: an APB write to the CPU bank in the load of a run
  const Codes cpu_codes = lbist_alternating(n);
  LbistPlan plan = w.lbist_plan({2}, w.session_length(cpu_codes), seed_lbist_table + 3);
  const LbistOutcome expected = w.predict_lbist(plan, cpu_codes, ComplexFaults{});
  for (unsigned i = 0; i < expected.signatures.size(); i++) plan.signatures[i] = expected.signatures[i];
  ApbAgent::Result refused;
  const CpuRun run = cpu_lbist(w, plan, cpu_codes, int(3 * n / 2), [&] {
    b.apb_start(true, bank_address(kCfgWrapper), codes_word(other), 0, 0xF);
    b.run_until([&] { return !b.apb.busy(); }, 64);
    refused = b.apb.result;
  });
  b.check(refused.done && refused.error, "APB write to the locked CPU bank during the load not refused");
  b.check(run.done && run.pass, "CPU run with the old codes did not pass: done " + std::to_string(run.done) +
                                    " pass " + std::to_string(run.pass));
  const uint32_t word = w.apb(false, bank_address(kCfgWrapper)).data;
  b.check(word == codes_word(cpu_codes), "CPU bank WRAPPER word " + std::to_string(word) + " after the refused write");
  b.model.lbist_finished(true, 0);
  w.expect_mission("after the CPU run");
}

// boot repair applied under the wrappers' override, and a committed repair intact after INTEST,
// EXTEST and LBIST sessions
void repair_intact(Bench &b) {
  RepairEnv env(b);
  WrapperEnv w(b);
  const unsigned t = b.config.rs_t;
  const SlotImage *image = env.vectors.find(t, env.point.num_mems, env.point.spare_rows, "record_one_row_each");
  const SlotImage *blank = env.vectors.find(t, env.point.num_mems, env.point.spare_rows, "blank");
  if (!image || !blank) return b.fail("no slot vectors record_one_row_each and blank");
  SlotImages images{blank->words, blank->words, blank->words, blank->words};
  images[0] = image->words;
  if (!env.boot(kLcManufacturing, images)) return;
  env.check_live("boot repair", image->entries);
  w.expect_mission("after the boot with a sealed slot");
  w.set_tap_codes(uniform_codes(w.cores, kWpIntest));
  env.compressed_session("INTEST session after the boot repair");
  env.check_live("boot repair after the INTEST session", image->entries);

  // a repair committed by a run from blank slots
  if (!env.boot(kLcManufacturing)) return;
  const std::vector<uint16_t> entries = env.vectors_entries("record_one_row_each");
  env.inject_rows(entries);
  MbistSettings settings;
  settings.algorithm = kMatsPlus;
  settings.backgrounds = 1u << kSolid;
  settings.memories = env.point.memory_mask();
  settings.repair = true;
  if (!env.cpu_run(settings, "repair run")) return;
  env.check_live("committed repair", entries);

  w.set_tap_codes(uniform_codes(w.cores, kWpIntest));
  env.compressed_session("INTEST session");
  env.check_live("after the INTEST session", entries);

  w.set_tap_codes(uniform_codes(w.cores, kWpExtest));
  env.compressed_session("EXTEST session");
  env.check_live("after the EXTEST session", entries);

  w.apb(true, bank_address(kCfgWrapper), codes_word(one_core(w.cores, chosen_core(w), kWpIntest, kWsSafe)));
  env.cpu_lbist("LBIST run with mixed instructions");
  env.check_live("after the LBIST run", entries);
  w.expect_mission("after the sessions");

  // the repair still hides the faults
  settings.repair = false;
  if (!env.cpu_run(settings, "run without repair")) return;
  b.check((env.last.result & 3) == 3 && env.last.fail_count == 0, "memory BIST after the sessions did not pass");
}

// the sessions whose wrappers run WS_BYPASS: no load, the override falls after the entry check
void expect_bypass_session(WrapperEnv &w, const std::string &where, size_t mark, size_t falls) {
  Bench &b = w.b;
  bool bypass = false;
  for (size_t i = falls; i < w.port->falls.size(); i++) bypass = bypass || w.port->falls[i].kind == WspChecker::kFallBypassSession;
  b.check(bypass, where + ": the override never fell into the session");
  for (const WspOperation &op : w.port->since(mark))
    if (op.kind == WspOperation::kLoad) b.fail(where + ": instruction load in a session that runs WS_BYPASS");
  w.expect_mission(where);
}

void mbist_session(Bench &b) {
  RepairEnv env(b);
  WrapperEnv w(b);
  if (!env.boot(kLcManufacturing)) return;
  w.mission_traffic("mission before the memory BIST run", kMissionWords, seed_mission_before);
  const size_t mark = w.port->mark();
  const size_t falls = w.port->falls.size();
  MbistSettings settings;
  settings.algorithm = kMatsPlus;
  settings.backgrounds = 1u << kSolid;
  settings.memories = env.point.memory_mask();
  if (!env.cpu_run(settings, "memory BIST run")) return;
  expect_bypass_session(w, "memory BIST run", mark, falls);
  w.mission_traffic("mission after the memory BIST run", kMissionWords, seed_mission_after);
}

void enroll_session(Bench &b) {
  PufEnv env(b);
  env.die(kDieEnrollSession);
  WrapperEnv w(b);
  if (!env.boot(kLcManufacturing)) return;
  w.mission_traffic("mission before the enrollment", kMissionWords, seed_mission_before);
  const size_t mark = w.port->mark();
  const size_t falls = w.port->falls.size();
  if (!env.cpu_enroll("CPU enrollment")) return;
  expect_bypass_session(w, "CPU enrollment", mark, falls);
  w.mission_traffic("mission after the enrollment", kMissionWords, seed_mission_after);
}

// in-field LBIST by the CPU with mixed instructions, then mission traffic, no reset
void infield_lbist(Bench &b) {
  WrapperEnv w(b);
  if (!boot(b, kLcField)) return;
  w.mission_traffic("mission before the run", kMissionWords, seed_mission_before);
  const Codes codes = lbist_alternating(w.cores);
  LbistPlan plan = w.lbist_plan({3, 2}, w.session_length(codes), seed_lbist_table + 4);
  const LbistOutcome expected = w.predict_lbist(plan, codes, ComplexFaults{});
  for (unsigned i = 0; i < expected.signatures.size(); i++) plan.signatures[i] = expected.signatures[i];
  const size_t falls = w.port->falls.size();
  const CpuRun run = cpu_lbist(w, plan, codes);
  b.check(run.done && !run.error && run.pass, "CPU run: done " + std::to_string(run.done) + " error " +
                                                  std::to_string(run.error) + " pass " + std::to_string(run.pass));
  bool session = false;
  for (size_t i = falls; i < w.port->falls.size(); i++)
    session = session || (w.port->falls[i].kind == WspChecker::kFallSession && w.port->falls[i].codes == codes);
  b.check(session, "the override never fell into the run with " + codes_text(codes));
  b.model.lbist_finished(true, 0);
  w.expect_mission("after the run");
  w.mission_traffic("mission after the run", kMissionWords, seed_mission_after);
  w.check_status("after the run", no_flags());
}

// a flush inside a session fails: the override stays high and the core is held
void failed_flush_in_session(Bench &b) {
  WrapperEnv w(b);
  if (!boot(b, kLcManufacturing)) return;
  const Codes codes = uniform_codes(w.cores, kWpIntest);
  if (!w.open_scan(kModeCompressed, codes)) return;
  w.run_patterns(1);
  const unsigned chain = 3;
  const uint64_t start = b.cycle;
  write_bank(b, kCfgScan, w.session_length(codes) | ((b.config.min_fill() + 1) << 16));
  b.config_op(kCfgOpApply, 0, 0);
  b.pins.closing(~uint64_t(0));
  // the chain sticks once the flush has begun, so the patterns before it stay clean
  if (!b.run_until([&] { return w.port->override_high(); }, 400000)) return b.fail("the apply did not start a flush");
  b.set_stuck({chain});
  b.run(b.config.grant_to_open_limit() + 2000);
  b.check(w.port->override_high(), "override low after the failed flush");
  b.check(b.top->quiesce_req && (b.top->core_clock_enable & 0xF) == 0, "core not held after the failed flush");
  b.check(!w.port->rises.empty() && w.port->rises.back() > start, "override did not rise for the flush");
  b.pins.close();
  b.model.flush_failed(b.model.check_vector({chain}));
  const Status s = b.read_status();
  b.model.mode = s.mode;
  b.model.granted = s.granted;
  b.model.owner = s.owner;
  b.model.grant_level = s.level;
  b.model.bank_locked = false;
  w.check_status("after the failed flush", no_flags());
  WrapperStatus held;
  held.flush_override = true;
  w.check_wrapper_status("after the failed flush", held);

  b.set_stuck({});
  w.abort_tap("abort after the repair");
  w.check_status("after the abort", no_flags());
  w.mission_traffic("mission after the held core", kMissionWords, seed_mission_after);
}

// a held core after a failed wrapper check or load: status, alarm, override high
void expect_held(WrapperEnv &w, const std::string &where, const WrapperFlags &flags, const WrapperStatus &expected) {
  Bench &b = w.b;
  b.check(w.port->override_high(), where + ": override low");
  b.check(b.top->quiesce_req && (b.top->core_clock_enable & 0xF) == 0, where + ": core not held");
  b.check(b.pins.state() != PinChecker::kOpen, where + ": pins open");
  b.model.alarm = true;
  b.model.core_held = true;
  const Status s = b.read_status();
  b.model.mode = s.mode;
  b.model.granted = s.granted;
  b.model.owner = s.owner;
  b.model.grant_level = s.level;
  b.model.bank_locked = false;
  b.model.transition_failed = s.transition_failed;
  std::printf("  [%s] %s: transition_failed %d, core_held %d, mode %u\n", b.name.c_str(), where.c_str(),
              s.transition_failed, s.core_held, s.mode);
  w.check_status(where, flags);
  w.check_wrapper_status(where, expected);
}

// a wrapper whose reset input is stuck inactive keeps its code through the exit flush and
// through rst_n
void reset_stuck(Bench &b) {
  WrapperEnv w(b);
  if (!boot(b, kLcManufacturing)) return;
  const unsigned core = chosen_core(w);
  const Codes codes = uniform_codes(w.cores, kWpExtest);
  if (!w.open_scan(kModeCompressed, codes)) return;
  w.run_patterns(1);
  w.faults.reset_stuck = 1u << core;
  w.apply_faults();

  // after a session
  b.config_op(kCfgOpAbort, 0, 0);
  b.pins.closing(b.last_update + kCrossing);
  b.model.abort();
  b.run(b.config.abort_to_mission_limit() + 400);
  b.pins.close();
  const WspOperation *check = w.port->last(WspOperation::kCheck);
  b.check(check && check->complete && !check->passed && check->cores == (1u << core),
          "exit WIR check did not fail on core " + std::to_string(core));
  WrapperFlags flags;
  flags.check_failed = true;
  WrapperStatus status;
  status.check_cores = 1u << core;
  status.check_failed = true;
  status.flush_override = true;
  expect_held(w, "exit check with the stuck reset", flags, status);

  // at boot: rst_n leaves the code in the wrapper, and the boot check finds it. The handshake of
  // the last CONFIG command ends only with tck running, so a STATUS scan comes first, or the
  // booting system side would find the request and drop it.
  b.read_status();
  b.run(100);
  b.assert_rst();
  b.run(8);
  b.release_rst();
  if (!b.wait_boot()) return;
  b.run(200);
  const WspOperation *boot_check = w.port->last(WspOperation::kCheck);
  b.check(boot_check && boot_check->complete && !boot_check->passed && boot_check->cores == (1u << core),
          "boot WIR check did not fail on core " + std::to_string(core));
  b.model.alarm = true;
  expect_held(w, "boot check with the stuck reset", flags, status);
  b.check(w.port->falls.empty() || w.port->falls.back().cycle < boot_check->start, "override fell after the boot check");

  // a good reset net: the next boot releases the core
  w.clear_faults();
  b.assert_rst();
  b.run(8);
  b.release_rst();
  if (!b.wait_boot()) return;
  b.run(200);
  w.expect_mission("after the repaired reset");
  w.mission_traffic("mission after the repaired reset", kMissionWords, seed_mission_after);
}

// a read-back mismatch: wrapper_load_failed, load_cores from the WIR chain, alarm, core held
void readback_mismatch(Bench &b, const std::function<void(WrapperEnv &)> &inject, bool after_check, const Codes &codes,
                       const std::string &what) {
  WrapperEnv w(b);
  if (!boot(b, kLcManufacturing)) return;
  if (!after_check) inject(w);
  w.set_tap_codes(codes);
  b.configure_scan(kModeCompressed, w.session_length(codes));
  const size_t mark = w.port->mark();
  if (!b.authenticate(kLevelCompressed)) return;
  b.pins.close();
  if (after_check) {
    // the fault comes after the entry flush's WIR check, before the load's update
    if (!b.run_until([&] { return w.port->operations.size() > mark; }, 40000)) return b.fail("no entry check");
    inject(w);
  }
  if (!b.run_until([&] { return w.port->last(WspOperation::kLoad) && w.port->operations.size() > mark + 1; },
                   b.config.grant_to_open_limit() + 4000))
    return b.fail("no load");
  b.run(200);
  const WspOperation *load = w.port->last(WspOperation::kLoad);
  b.check(load->complete && !load->passed, what + ": the load passed");
  b.check(load->predicted_known && load->cores == load->predicted_cores,
          what + ": mismatching cores " + std::to_string(load->cores) + ", WIR chain gives " +
              std::to_string(load->predicted_cores));
  std::printf("  [%s] %s: load of %s mismatches on cores 0x%x\n", b.name.c_str(), what.c_str(), codes_text(codes).c_str(),
              load->cores);
  WrapperFlags flags;
  flags.load_failed = true;
  WrapperStatus status;
  status.load_cores = load->predicted_cores;
  status.load_failed = true;
  status.flush_override = true;
  expect_held(w, what, flags, status);

  // the fault removed, an abort returns to mission through a passed check
  w.clear_faults();
  w.abort_tap("abort after " + what);
  b.model.core_held = false;
  w.check_status("after the abort", flags);
  w.mission_traffic("mission after " + what, kMissionWords, seed_mission_after);
}

// a change of the instructions alone inside a session
void change_in_session(Bench &b) {
  WrapperEnv w(b);
  if (!boot(b, kLcManufacturing)) return;
  const Codes first = uniform_codes(w.cores, kWpIntest);
  const Codes second = w.cores > 1 ? alternating(w.cores) : uniform_codes(1, kWpExtest);
  const unsigned length = std::max(w.session_length(first), w.session_length(second));
  if (!w.open_scan(kModeCompressed, first, length)) return;
  w.run_patterns(2);
  const size_t mark = w.port->mark();
  const uint64_t patterns = b.pins.patterns;
  w.set_tap_codes(second);
  b.config_op(kCfgOpApply, 0, 0);
  b.pins.closing(~uint64_t(0));
  b.pins.capture_cut = false;
  if (!b.run_until([&] { return b.pins.state() == PinChecker::kClosing && w.port->operations.size() > mark &&
                                !w.port->busy() && w.port->override_high(); },
                   400000))
    return b.fail("the apply did not start a transition");
  b.check(!b.pins.capture_cut, "the change cut a capture phase");
  b.pins.arm(kModeCompressed, b.model.tap_bank);
  if (!b.wait_open(b.config.grant_to_open_limit() + 4000)) return b.fail("session did not reopen");
  b.model.opened(b.model.entry());
  const std::vector<WspOperation> ops = w.port->since(mark);
  b.check(ops.size() >= 2 && ops[0].kind == WspOperation::kCheck && ops.back().kind == WspOperation::kLoad,
          "the change did not run a WIR check and a load");
  w.expect_session("after the change", second);
  std::printf("  [%s] change after %llu patterns: %s to %s\n", b.name.c_str(), (unsigned long long)patterns,
              codes_text(first).c_str(), codes_text(second).c_str());
  w.run_patterns(2);
  w.abort_tap("abort");
  w.check_status("after the change", no_flags());
}

// load steps that an abort is aimed at, as load pin cycles; the commit as cycles after the load
struct Step {
  std::string name;
  int cycle;
  int after;
};

std::vector<Step> load_steps(unsigned n) {
  const int m = int(n);
  return {{"shift-in", 1, -1},
          {"shift-in", 3 * m / 2, -1},
          {"shift-in", 3 * m - 1, -1},
          {"update", 3 * m, -1},
          {"capture", 3 * m + 1, -1},
          {"read-back", 3 * m + 2, -1},
          {"read-back", 6 * m + 1, -1},
          {"commit", -1, 0},
          {"commit", -1, 1}};
}

enum class AbortSource { kApb, kTap, kTrst };

// aborts aimed at each step of the load; returns the longest latency from the abort to mission
uint64_t abort_load_steps(Bench &b, AbortSource source) {
  WrapperEnv w(b);
  if (!boot(b, kLcManufacturing)) return 0;
  b.tck_jitter = false;
  const unsigned n = w.cores;
  const Codes codes = alternating(n);
  const unsigned length = w.session_length(codes);
  std::map<std::string, unsigned> hit;
  uint64_t longest = 0;
  // cycles from the start of the entry check to the load, and from each source's action to the
  // cut of the load
  int64_t check_to_load = -1;
  int64_t leads[3] = {0, int64_t(kCrossing) + 5, int64_t(kCrossing) + 5};
  const std::vector<Step> steps = load_steps(n);
  for (size_t index = 0; index < steps.size();) {
    const Step &step = steps[index];
    refresh_attempt_log(b);
    w.set_tap_codes(codes);
    b.configure_scan(kModeCompressed, length);
    const size_t mark = w.port->mark();
    const size_t falls = w.port->falls.size();
    uint64_t arrival = 0;
    if (source == AbortSource::kTap) {
      const Challenge before = b.request_challenge(kLevelCompressed);
      Challenge now;
      if (!b.poll_challenge(before.serial, now)) return b.fail("no nonce"), 0;
      const AesBlock tag = expected_response(b.model.personality().test_key, now.nonce, now.device_id, kLevelCompressed);
      const double ready = b.otp.ready_probability;
      b.otp.ready_probability = 0;
      b.send_response(tag);
      b.model.response(tag);
      b.pins.arm(kModeCompressed, b.model.tap_bank);
      b.config_op(kCfgOpAbort, 0, 0, false);
      b.otp.ready_probability = ready;
    } else {
      if (!b.authenticate(kLevelCompressed)) return 0;
    }
    if (!b.run_until([&] { return w.port->operations.size() > mark; }, 40000)) return b.fail("no entry check"), 0;
    const uint64_t check_start = w.port->operations[mark].start;

    // aim: the APB access, the tap's update and trst_n come ahead of the chosen load cycle by a
    // lead that every cut load corrects, after a first attempt has measured the distance from the
    // entry check to the load; an APB abort after the load is issued in its chosen cycle
    const int64_t wanted = step.cycle >= 0 ? step.cycle : int64_t(6 * n + 2 + step.after);
    int64_t target = 0;
    bool aimed = true;
    uint64_t fired = 0;
    if (source == AbortSource::kApb && step.cycle < 0) {
      if (!b.run_until([&] { return w.port->operations.size() > mark + 1; }, 40000)) return b.fail("no load"), 0;
      b.run(uint64_t(step.after));
      const WspOperation *load = w.port->busy() ? nullptr : w.port->last(WspOperation::kLoad);
      b.apb_start(true, kApbCommand, 2, 0, 0xF);
      arrival = b.cycle;
      target = int64_t(arrival);
      if (load && load->start > check_start) target = int64_t(load->start) + wanted;
    } else {
      if (check_to_load < 0) {
        if (!b.run_until([&] { return w.port->load_cycle() >= 0; }, 40000)) return b.fail("no load"), 0;
        check_to_load = int64_t(b.cycle - check_start);
        aimed = false;
      }
      target = int64_t(check_start) + check_to_load + wanted;
      if (aimed) b.run_until([&] { return int64_t(b.cycle) + leads[int(source)] >= target; }, 40000);
      fired = b.cycle;
      if (source == AbortSource::kApb) {
        b.apb_start(true, kApbCommand, 2, 0, 0xF);
      } else if (source == AbortSource::kTap) {
        b.dr_update();
      } else {
        b.trst();
        // a TAP access in the first tck cycle after trst_n
        b.check(b.read_status().sys_ready, "STATUS right after trst_n does not show sys_ready");
      }
      arrival = source == AbortSource::kApb ? b.cycle : uint64_t(target);
    }
    b.pins.closing(b.cycle + 2 * kCrossing);
    b.model.abort();
    const uint64_t bound = b.config.abort_to_mission_limit();
    if (!b.run_until([&] { return b.pins.mission() && b.pins.mission_since > check_start; }, bound + 4000))
      return b.fail("abort did not reach mission"), 0;
    b.pins.close();
    b.model.flush_passed();
    // The attempt that measured the distance to the load aimed at nothing, so the step comes
    // again. Its cut gives the lead: from the action to the last pin cycle of the load.
    if (!aimed) {
      for (const WspOperation &op : w.port->since(mark))
        if (op.kind == WspOperation::kLoad && !op.complete)
          leads[int(source)] = int64_t(op.start + op.cycles - 1) - int64_t(fired);
      continue;
    }
    index++;

    // where the abort landed: by the last pin cycle of the cut load, in which for the tap and
    // trst_n an update is always followed by its capture
    const std::vector<WspOperation> ops = w.port->since(mark);
    const WspOperation *load = nullptr;
    for (const WspOperation &op : ops)
      if (op.kind == WspOperation::kLoad) load = &op;
    bool opened = false;
    for (size_t i = falls; i < w.port->falls.size(); i++) opened = opened || w.port->falls[i].kind == WspChecker::kFallSession;
    const int last_pin = load && !load->complete ? int(load->cycles) - 1 : -1;
    std::string landed = "flush";
    if (source == AbortSource::kApb && load) {
      landed = load->complete                 ? "commit"
               : last_pin < int(3 * n)        ? "shift-in"
               : last_pin == int(3 * n)       ? "update"
               : last_pin == int(3 * n + 1)   ? "capture"
                                              : "read-back";
      if (!load->complete && step.cycle >= 0) leads[0] += int64_t(load->start + load->cycles - 1) - target;
    } else if (load && !load->complete) {
      landed = last_pin < int(3 * n) ? "shift-in" : last_pin <= int(3 * n + 1) ? "update-capture" : "read-back";
      // the strobes fall within two cycles of the abort, so the abort came no later than this
      arrival = load->start + load->cycles - 2;
      if (aimed) leads[int(source)] += int64_t(load->start + load->cycles - 1) - target;
    } else if (load) {
      landed = "commit";
      // a tap abort that meant to cut the load came too late
      if (source != AbortSource::kApb && wanted < int64_t(6 * n + 2)) leads[int(source)] += 2;
    } else if (source != AbortSource::kApb) {
      // before the load: too early
      leads[int(source)] -= 3;
    }
    if (opened) landed = "session";
    const uint64_t took = b.pins.mission_since > arrival ? b.pins.mission_since - arrival : 0;
    if (landed != "flush") longest = std::max(longest, took);
    hit[landed]++;
    unsigned checks_after = 0;
    bool load_seen = false;
    for (const WspOperation &op : ops) {
      if (op.kind == WspOperation::kLoad) load_seen = true;
      if (load_seen && op.kind == WspOperation::kCheck) checks_after++;
    }
    std::printf("  [%s] abort aimed at %s (cycle %lld), load cut after cycle %d, landed in %s, mission after %llu cycles\n",
                b.name.c_str(), step.name.c_str(), (long long)wanted, last_pin, landed.c_str(), (unsigned long long)took);
    if (load_seen) b.check(checks_after == 1, "abort in the " + landed + " step ran " + std::to_string(checks_after) + " WIR checks after the load");
    b.check(!opened || step.cycle < 0, "the override fell into the session after an abort in the load");
    b.check(took <= bound + (source == AbortSource::kApb ? 0 : 2 * kCrossing),
            "abort in the " + landed + " step took " + std::to_string(took) + " cycles, bound " + std::to_string(bound));
    w.expect_mission("after the abort in the " + landed + " step");
  }
  const std::vector<const char *> wanted_steps =
      source == AbortSource::kApb ? std::vector<const char *>{"shift-in", "update", "capture", "read-back", "commit"}
                                  : std::vector<const char *>{"shift-in", "update-capture", "read-back", "commit"};
  for (const char *name : wanted_steps) {
    std::printf("  [%s] cover abort in the load's %s step: %u\n", b.name.c_str(), name, hit[name]);
    b.check(hit[name] > 0, std::string("cover point abort in the load's ") + name + " step not hit");
  }
  static const char *names[] = {"apb", "tap", "trst"};
  if (source != AbortSource::kApb)
    std::printf("  [%s] %s lead from the action to the last pin cycle of the cut load: %lld cycles\n", b.name.c_str(),
                names[int(source)], (long long)leads[int(source)]);
  std::printf("wrapper-abort-latency source %s NUM_CORES %u MAX_CHAIN_LEN %u cycles %llu limit %u %s\n", names[int(source)], n,
              b.config.max_chain_len, (unsigned long long)longest, b.config.abort_to_mission_limit(),
              longest <= b.config.abort_to_mission_limit() && b.errors == 0 ? "met" : "missed");
  return longest;
}

// The grant expires 2^GRANT_IDLE_LOG2 cycles after the last delivered TAP command. An apply in
// a full-scan session waits for the pattern boundary, which is further off than the idle limit,
// so its delivery can be placed for the expiry to land in a chosen step of the load that follows.
void grant_expiry_load(Bench &b) {
  WrapperEnv w(b);
  const uint64_t limit = b.config.grant_idle_limit();
  if (b.config.grant_idle_log2 > 16) return b.fail("the idle limit of this build is too long to simulate");
  if (!boot(b, kLcReturned)) return;
  b.tck_jitter = false;
  const unsigned n = w.cores;
  const Codes codes = alternating(n);
  // the longest pattern the point allows
  const unsigned length = b.config.max_chain_len;
  const uint64_t pattern = uint64_t(b.config.chains_per_channel()) * length * b.config.shift_div;
  if (pattern <= limit + b.config.flush_length() + 200)
    return b.fail("a full-scan pattern of " + std::to_string(pattern) + " cycles is shorter than the idle limit");
  std::map<std::string, unsigned> hit;
  // open to the rise of the override, rise to the load, and the tap's lead, learnt on the way
  int64_t open_to_rise = int64_t(pattern) + 24;
  int64_t rise_to_load = -1;
  int64_t lead = int64_t(kCrossing) + 5;
  uint64_t longest = 0;
  for (const Step &step : load_steps(n)) {
    for (unsigned attempt = 0; attempt < 3; attempt++) {
      refresh_attempt_log(b);
      const size_t rises = w.port->rises.size();
      if (!w.open_scan(kModeFull, codes, length)) return;
      if (rise_to_load < 0) {
        const WspOperation *load = w.port->last(WspOperation::kLoad);
        if (w.port->rises.size() <= rises) return b.fail("override did not rise for the entry flush");
        rise_to_load = int64_t(load->start) - int64_t(w.port->rises.back());
      }
      const uint64_t open = b.pins.first_strobe;
      const int64_t wanted = step.cycle >= 0 ? step.cycle : int64_t(6 * n + 2 + step.after);
      const int64_t target = int64_t(open) + open_to_rise + rise_to_load + wanted;
      const size_t mark = w.port->mark();
      const size_t falls = w.port->falls.size();
      // a CONFIG read keeps the grant past the idle limit counted from the RESPONSE
      b.config_op(kCfgOpRead, kCfgMode, 0);
      b.config_op(kCfgOpApply, 0, 0, false);
      b.run_until([&] { return int64_t(b.cycle) + lead + int64_t(limit) >= target; }, 4 * pattern);
      b.dr_update();
      b.pins.closing(~uint64_t(0));
      const uint64_t update = b.last_update;
      if (!b.run_until([&] { return w.port->rises.size() > rises + 1 || b.pins.mission(); }, 2 * pattern))
        return b.fail("the apply never reached its flush");
      if (w.port->rises.size() > rises + 1) open_to_rise = int64_t(w.port->rises.back()) - int64_t(open);
      const uint64_t bound = b.config.abort_to_mission_limit();
      if (!b.run_until([&] { return b.pins.mission() && b.pins.mission_since > update; }, limit + pattern + bound))
        return b.fail("the grant did not expire");
      b.pins.close();
      b.model.grant_expired();
      b.model.flush_passed();

      const std::vector<WspOperation> ops = w.port->since(mark);
      std::string landed = "flush";
      uint64_t arrival = uint64_t(target);
      for (const WspOperation &op : ops)
        if (op.kind == WspOperation::kLoad) {
          landed = op.step();
          if (landed == "update" || landed == "capture") landed = "update-capture";
          if (!op.complete) {
            arrival = op.start + op.cycles - 2;
            lead += int64_t(arrival) - target;
          }
        }
      bool opened = false;
      for (size_t i = falls; i < w.port->falls.size(); i++) opened = opened || w.port->falls[i].kind == WspChecker::kFallSession;
      if (landed == "complete") landed = opened ? "session" : "commit";
      const uint64_t took = b.pins.mission_since - arrival;
      std::printf("  [%s] expiry aimed at %s (cycle %lld), attempt %u, landed in %s, mission after %llu cycles\n",
                  b.name.c_str(), step.name.c_str(), (long long)wanted, attempt, landed.c_str(), (unsigned long long)took);
      w.expect_mission("after the expiry in the " + landed + " step");
      if (landed == "flush" || landed == "session") continue;
      hit[landed]++;
      longest = std::max(longest, took);
      b.check(took <= bound + 2, "expiry in the " + landed + " step took " + std::to_string(took) + " cycles, bound " +
                                     std::to_string(bound));
      if (landed == step.name || (landed == "update-capture" && (step.name == "update" || step.name == "capture"))) break;
    }
  }
  for (const char *name : {"shift-in", "update-capture", "read-back", "commit"}) {
    std::printf("  [%s] cover grant expiry in the load's %s step: %u\n", b.name.c_str(), name, hit[name]);
    b.check(hit[name] > 0, std::string("cover point grant expiry in the load's ") + name + " step not hit");
  }
  std::printf("wrapper-abort-latency source expiry NUM_CORES %u MAX_CHAIN_LEN %u cycles %llu limit %u %s\n", n,
              b.config.max_chain_len, (unsigned long long)longest, b.config.abort_to_mission_limit(),
              longest <= b.config.abort_to_mission_limit() && b.errors == 0 ? "met" : "missed");
}

// an APB abort during the WIR check of the exit flush: the check is not restarted
void abort_exit_check(Bench &b) {
  WrapperEnv w(b);
  if (!boot(b, kLcManufacturing)) return;
  const Codes codes = uniform_codes(w.cores, kWpIntest);
  if (!w.open_scan(kModeCompressed, codes)) return;
  w.run_patterns(1);
  // a challenge ends the session at its pattern boundary through the exit flush
  const size_t mark = w.port->mark();
  b.request_challenge(kLevelCompressed);
  b.pins.closing(~uint64_t(0));
  if (!b.run_until([&] { return w.port->busy(); }, 400000)) return b.fail("no exit check");
  b.run(3);
  b.apb_start(true, kApbCommand, 2, 0, 0xF);
  const uint64_t arrival = b.cycle;
  b.model.abort();
  const uint64_t bound = b.config.abort_to_mission_limit();
  if (!b.run_until([&] { return b.pins.mission() && b.pins.mission_since > arrival; }, bound + 4000))
    return b.fail("abort did not reach mission");
  const uint64_t took = b.pins.mission_since - arrival;
  b.check(took <= bound, "abort in the exit check took " + std::to_string(took) + " cycles, bound " + std::to_string(bound));
  b.pins.close();
  b.model.flush_passed();
  const std::vector<WspOperation> ops = w.port->since(mark);
  unsigned checks = 0;
  for (const WspOperation &op : ops) checks += op.kind == WspOperation::kCheck;
  b.check(checks == 1 && ops.front().complete && ops.front().passed,
          std::to_string(checks) + " WIR checks in the exit flush with the abort");
  std::printf("  [%s] abort in cycle %llu of the exit check, mission after %llu cycles\n", b.name.c_str(),
              (unsigned long long)(arrival - ops.front().start), (unsigned long long)took);
  w.expect_mission("after the abort in the exit check");
}

// rst_n alone at a point: override high and wsp_wrstn low through reset, the boot check, and an
// access on every port in the first cycle after the release
void rst_then_boot(WrapperEnv &w, const std::string &where) {
  Bench &b = w.b;
  const size_t mark = w.port->mark();
  b.assert_rst();
  b.run(3);
  b.check(b.top->core_wrap_flush && !b.top->wsp_wrstn, where + ": override low or wsp_wrstn high in reset");
  b.read_challenge(true, kLevelCompressed, false);
  b.release_rst();
  b.apb_start(false, kApbWrapperStatus, 0, 0, 0xF);
  b.dr_update();
  b.run_until([&] { return !b.apb.busy(); }, 64);
  b.check(b.apb.result.done, where + ": APB access after reset never completed");
  b.check(b.apb.result.error || (b.apb.result.data & kWrapperStatusOverride),
          where + ": WRAPPER_STATUS after reset reads " + std::to_string(b.apb.result.data));
  b.wait_boot();
  b.run(200);
  const std::vector<WspOperation> ops = w.port->since(mark);
  b.check(!ops.empty() && ops.back().kind == WspOperation::kCheck && ops.back().complete && ops.back().passed,
          where + ": no passed WIR check in the boot flush");
  w.expect_mission(where + ": after boot");
  Status s = b.read_status();
  b.model.dropped = s.dropped;
  b.model.refusal = s.refusal;
  b.check(!s.nonce_pending, where + ": a challenge sent during boot was kept");
  w.check_status(where + ": after boot", no_flags());
}

void rst_mid_load(Bench &b) {
  WrapperEnv w(b);
  if (!boot(b, kLcManufacturing)) return;
  const unsigned n = w.cores;
  for (int cycle : {1, int(3 * n), int(3 * n + 4)}) {
    const Codes codes = uniform_codes(n, kWpIntest);
    w.set_tap_codes(codes);
    b.configure_scan(kModeCompressed, w.session_length(codes));
    if (!b.authenticate(kLevelCompressed)) return;
    b.pins.close();
    if (!b.run_until([&] { return w.port->load_cycle() == cycle; }, 40000)) return b.fail("load not reached");
    rst_then_boot(w, "rst_n in load cycle " + std::to_string(cycle));
    w.mission_traffic("mission after rst_n in the load", kMissionWords, seed_mission_after);
  }
  if (!w.open_scan(kModeCompressed, uniform_codes(n, kWpIntest))) return;
  w.run_patterns(1);
  w.abort_tap("abort");
}

void rst_mid_session(Bench &b) {
  WrapperEnv w(b);
  if (!boot(b, kLcManufacturing)) return;
  const Codes codes = alternating(w.cores);
  if (!w.open_scan(kModeCompressed, codes)) return;
  w.run_patterns(1);
  b.run_until([&] { return b.pins.phase() == 3; }, 40000);
  b.run(5);
  b.pins.closing(~uint64_t(0));
  rst_then_boot(w, "rst_n mid session");
  b.pins.close();
  w.mission_traffic("mission after rst_n in the session", kMissionWords, seed_mission_after);
  if (!w.open_scan(kModeCompressed, codes)) return;
  w.run_patterns(1);
  w.abort_tap("abort");
}

// grant to scan open with the load, printed for the measure target
void grant_to_open(Bench &b) {
  WrapperEnv w(b);
  if (!boot(b, kLcManufacturing)) return;
  const Codes codes = uniform_codes(w.cores, kWpIntest);
  const bool opened = w.open_scan(kModeCompressed, codes, std::min(b.config.max_chain_len, 40u));
  const WspOperation *load = w.port->last(WspOperation::kLoad);
  const uint64_t cycles = opened ? w.last_grant_to_open : 0;
  std::printf("wrapper-grant-to-open NUM_CORES %u MAX_CHAIN_LEN %u cycles %llu limit %u %s load %llu\n", w.cores,
              b.config.max_chain_len, (unsigned long long)cycles, b.config.grant_to_open_limit(),
              opened && cycles <= b.config.grant_to_open_limit() && b.errors == 0 ? "met" : "missed",
              (unsigned long long)(load ? load->end - load->start : 0));
  if (opened) w.abort_tap("abort");
}

}  // namespace

void add_wrapper_tests(std::vector<TestCase> &tests) {
  auto add = [&](const char *name, uint64_t seed, std::function<void(Bench &)> body, bool in_full_run = true) {
    tests.push_back({name, seed, body, in_full_run});
  };
  add("wrapper_intest_one_core", seed_wrapper_intest_one_core, [](Bench &b) {
    const unsigned cores = b.config.num_cores;
    scan_session(b, kLcManufacturing, kModeCompressed, one_core(cores, cores > 2 ? 1 : cores - 1, kWpIntest, kWsSafe), false);
  });
  add("wrapper_extest_all", seed_wrapper_extest_all, [](Bench &b) {
    scan_session(b, kLcManufacturing, kModeCompressed, uniform_codes(b.config.num_cores, kWpExtest), false);
  });
  add("wrapper_intest_all", seed_wrapper_intest_all, [](Bench &b) {
    scan_session(b, kLcManufacturing, kModeCompressed, uniform_codes(b.config.num_cores, kWpIntest), false);
  });
  add("wrapper_full_stitch", seed_wrapper_full_stitch,
      [](Bench &b) { scan_session(b, kLcReturned, kModeFull, alternating(b.config.num_cores), false); });
  add("wrapper_full_intest_one_core", seed_wrapper_full_intest_one_core, [](Bench &b) {
    const unsigned cores = b.config.num_cores;
    scan_session(b, kLcReturned, kModeFull, one_core(cores, cores > 2 ? 1 : cores - 1, kWpIntest, kWsSafe), false);
  });
  add("wrapper_full_intest_all", seed_wrapper_full_intest_all, [](Bench &b) {
    scan_session(b, kLcReturned, kModeFull, uniform_codes(b.config.num_cores, kWpIntest), false);
  });
  add("wrapper_secret_capture", seed_wrapper_secret_capture, [](Bench &b) {
    scan_session(b, kLcReturned, kModeFull, uniform_codes(b.config.num_cores, kWpExtest), true);
  });
  add("wrapper_lbist_mixed", seed_wrapper_lbist_mixed, lbist_mixed);
  add("wrapper_link_stuck", seed_wrapper_link_stuck, [](Bench &b) { link_fault(b, ComplexFaults::kLinkStuck, true); });
  add("wrapper_link_stuck_zero", seed_wrapper_link_stuck_zero,
      [](Bench &b) { link_fault(b, ComplexFaults::kLinkStuck, false); });
  add("wrapper_link_bridge", seed_wrapper_link_bridge, [](Bench &b) { link_fault(b, ComplexFaults::kLinkBridge, false); });
  add("wrapper_core_stuck_cell", seed_wrapper_core_stuck_cell, core_stuck_cell);
  add("wrapper_refused_bypass", seed_wrapper_refused_bypass, [](Bench &b) {
    const unsigned cores = b.config.num_cores;
    refused_codes(b, one_core(cores, cores - 1, kWsBypass, kWpIntest));
  });
  add("wrapper_refused_reserved", seed_wrapper_refused_reserved,
      [](Bench &b) { refused_codes(b, one_core(b.config.num_cores, 0, kReservedCode, kWpExtest)); });
  add("wrapper_refused_cpu", seed_wrapper_refused_cpu, refused_cpu);
  add("wrapper_bank_write_in_load", seed_wrapper_bank_write_in_load, bank_write_in_load);
  add("wrapper_repair_intact", seed_wrapper_repair_intact, repair_intact);
  add("wrapper_infield_lbist", seed_wrapper_infield_lbist, infield_lbist);
  add("wrapper_mbist_session", seed_wrapper_mbist_session, mbist_session);
  add("wrapper_enroll_session", seed_wrapper_enroll_session, enroll_session);
  add("wrapper_failed_flush_in_session", seed_wrapper_failed_flush_in_session, failed_flush_in_session);
  add("wrapper_reset_stuck", seed_wrapper_reset_stuck, reset_stuck);
  add("wrapper_so_stuck", seed_wrapper_so_stuck, [](Bench &b) {
    readback_mismatch(
        b,
        [](WrapperEnv &w) {
          w.faults.so_stuck = true;
          w.faults.so_stuck_value = false;
          w.apply_faults();
        },
        false, uniform_codes(b.config.num_cores, kWpIntest), "wsp_so stuck at 0");
  });
  add("wrapper_update_stuck", seed_wrapper_update_stuck, [](Bench &b) {
    const unsigned cores = b.config.num_cores;
    const unsigned core = cores > 2 ? 1 : cores - 1;
    readback_mismatch(
        b,
        [core](WrapperEnv &w) {
          // The testbench forces the update stage, which the wrapper's own assertion on the
          // update strobe reports, so assertions are off in the cycles the force takes hold.
          w.b.context->assertOn(false);
          w.faults.update_stuck = 1u << core;
          w.apply_faults();
          w.b.run(2);
          w.b.context->assertOn(true);
        },
        true, uniform_codes(cores, kWpExtest), "update bit 0 of wrapper " + std::to_string(core) + " stuck at 1");
  });
  add("wrapper_chain_short", seed_wrapper_chain_short, [](Bench &b) {
    const unsigned cores = b.config.num_cores;
    const unsigned core = cores > 2 ? 1 : cores - 1;
    readback_mismatch(
        b,
        [core](WrapperEnv &w) {
          w.faults.skip = 1u << core;
          w.apply_faults();
        },
        false, alternating(cores), "WIR chain without wrapper " + std::to_string(core));
  });
  add("wrapper_change_in_session", seed_wrapper_change_in_session, change_in_session);
  add("wrapper_abort_load_apb", seed_wrapper_abort_load_apb, [](Bench &b) { abort_load_steps(b, AbortSource::kApb); });
  add("wrapper_abort_load_tap", seed_wrapper_abort_load_tap, [](Bench &b) { abort_load_steps(b, AbortSource::kTap); });
  add("wrapper_abort_load_trst", seed_wrapper_abort_load_trst,
      [](Bench &b) { abort_load_steps(b, AbortSource::kTrst); });
  add("wrapper_abort_exit_check", seed_wrapper_abort_exit_check, abort_exit_check);
  // the idle point's short idle limit
  add("wrapper_grant_expiry_load", seed_wrapper_grant_expiry_load, grant_expiry_load, false);
  add("wrapper_rst_mid_load", seed_wrapper_rst_mid_load, rst_mid_load);
  add("wrapper_rst_mid_session", seed_wrapper_rst_mid_session, rst_mid_session);
  add("wrapper_grant_to_open", seed_wrapper_grant_to_open, grant_to_open);
}

}  // namespace bfs
