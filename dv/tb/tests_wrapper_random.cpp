#include <algorithm>
#include <cstdio>
#include <functional>
#include <map>
#include <memory>
#include <string>
#include <vector>

#include "apb_model.h"
#include "bench.h"
#include "repair_env.h"
#include "tests.h"
#include "wrapper_env.h"

namespace bfs {

namespace {

// seeds of the tests
constexpr uint64_t seed_wrapper_random_a = 0x3A77B001;
constexpr uint64_t seed_wrapper_random_b = 0x3A77B002;
constexpr uint64_t seed_wrapper_random_returned = 0x3A77B003;
constexpr uint64_t seed_wrapper_random_cuts_a = 0x3A77B101;
constexpr uint64_t seed_wrapper_random_cuts_b = 0x3A77B102;
constexpr uint64_t seed_wrapper_random_faults = 0x3A77B201;

constexpr uint64_t kCrossing = 16;
// clk cycles of trst_n or test-logic-reset with its tck cycles, with margin
constexpr uint64_t kTapResetCycles = 120;
constexpr unsigned kReservedCodes[] = {0, 4, 5, 6, 7};

std::string hex_word(uint32_t value) {
  char text[16];
  std::snprintf(text, sizeof text, "0x%08x", value);
  return text;
}

unsigned bank_address(unsigned word) { return kApbBank + 4 * word; }

// The first shift cycle of every flush must also be cycle 0 of its WIR check. A flush is taken
// to start at the first shift cycle after the override rose or rst_n was released.
// A load starts only once the check vector of its flush is final, 4 cycles after the last shift.
class FlushStartMonitor {
 public:
  void sample(Bench &b) {
    auto &top = *b.top;
    const bool select = top.wsp_select_wir;
    const bool wrstn = top.wsp_wrstn;
    if (!top.rst_n || !top.core_wrap_flush) {
      armed_ = true;
      previous_select_ = previous_wrstn_ = false;
      return;
    }
    const bool shift = top.core_scan_enable && (top.core_clock_enable & 0xF) == 0xF;
    if (shift) last_shift_ = b.cycle;
    // a load begins with a shift strobe; a check with wsp_wrstn low the cycle before
    if (select && !previous_select_ && previous_wrstn_ && top.wsp_shift) {
      loads++;
      if (b.cycle < last_shift_ + 4 && reported_++ < 4)
        b.fail("load starts at cycle " + std::to_string(b.cycle) + ", " + std::to_string(b.cycle - last_shift_) +
               " cycles after the last flush shift");
    }
    previous_select_ = select;
    previous_wrstn_ = wrstn;
    if (!shift || !armed_) return;
    armed_ = false;
    starts++;
    if (wrstn && reported_++ < 4)
      b.fail("flush shift starts at cycle " + std::to_string(b.cycle) + " with wsp_wrstn high, no WIR check begins");
  }
  uint64_t starts = 0;
  uint64_t loads = 0;

 private:
  bool armed_ = true;
  bool previous_select_ = false;
  bool previous_wrstn_ = false;
  uint64_t last_shift_ = 0;
  unsigned reported_ = 0;
};

enum class Exit { kTapAbort, kApbAbort, kChallenge, kTrst, kTlr, kReset, kApply };
const char *exit_name(Exit exit) {
  static const char *names[] = {"TAP abort", "APB abort", "challenge", "trst_n", "test-logic-reset", "rst_n", "apply"};
  return names[int(exit)];
}

enum class Cut { kApbAbort, kTapAbort, kTrst, kReset };
const char *cut_name(Cut cut) {
  static const char *names[] = {"APB abort", "TAP abort", "trst_n", "rst_n"};
  return names[int(cut)];
}

// A random run: both banks with random codes, sessions of the TAP and runs of the CPU, exits
// by every route, cuts of the load and faults on the wrapper port. The model predicts the
// sessions, the codes loaded, the WIR chain and the wrapper status after every step.
class RandomRun {
 public:
  explicit RandomRun(Bench &bench)
      : b(bench), w(bench), cpu_bank(bench.config), memories(std::make_unique<RepairEnv>(bench)) {
    flushes = std::make_shared<FlushStartMonitor>();
    auto monitor = flushes;
    b.monitors.push_back([monitor](Bench &bb) { monitor->sample(bb); });
  }

  Bench &b;
  WrapperEnv w;
  ConfigBank cpu_bank;
  std::unique_ptr<RepairEnv> memories;
  std::shared_ptr<FlushStartMonitor> flushes;
  unsigned lifecycle = kLcManufacturing;
  unsigned steps = 0;
  // cycles from the APB abort to the last pin cycle of the cut load
  uint64_t cut_latency_min = ~uint64_t(0);
  uint64_t cut_latency_max = 0;
  unsigned cuts_in_load = 0;
  // routes taken, for the cover lines
  std::map<std::string, unsigned> hits;
  bool slow = false;
  // the slow-flush bit of the last commit, which an abort flush out of a held core may run at
  bool committed_slow = false;

  uint64_t rand() { return b.rng(); }
  unsigned pick(unsigned n) { return unsigned(b.rng() % n); }
  bool chance(unsigned percent) { return pick(100) < percent; }

  bool start(unsigned lc) {
    lifecycle = lc;
    if (!boot(b, lc)) return false;
    cpu_bank.reset();
    w.expect_mission("after boot");
    return verify("after boot");
  }

  // codes

  Codes random_codes(bool valid) {
    Codes codes(w.cores);
    for (unsigned &code : codes) code = 1 + pick(3);
    if (!valid) {
      const unsigned bad = 1 + pick(w.cores);
      for (unsigned i = 0; i < bad; i++) codes[pick(w.cores)] = kReservedCodes[pick(5)];
      if (BfsModel::wrapper_codes_allowed(kModeCompressed, codes)) codes[pick(w.cores)] = kReservedCodes[pick(5)];
    }
    return codes;
  }

  // the codes with random bits above the fields of the point, which the bank drops
  uint32_t noisy_word(const Codes &codes) {
    const uint32_t fields = uint32_t((uint64_t{1} << (kWirBits * w.cores)) - 1);
    return codes_word(codes) | (uint32_t(rand()) & ~fields);
  }

  void write_tap_word(uint32_t word) {
    b.config_write(kCfgWrapper, word);
    b.model.config_write(kCfgWrapper, word);
  }

  bool write_cpu_word(unsigned address, uint32_t word) {
    const ApbAgent::Result r = w.apb(true, bank_address(address), word);
    if (!r.error) cpu_bank.write(address, word);
    return !r.error;
  }

  void check_banks(const std::string &where) {
    const uint32_t tap = w.read_tap_word(kCfgWrapper);
    b.check(tap == b.model.config_read(kCfgWrapper), where + ": TAP bank WRAPPER reads " + hex_word(tap) + ", model " +
                                                         hex_word(b.model.config_read(kCfgWrapper)));
    const ApbAgent::Result cpu = w.apb(false, bank_address(kCfgWrapper));
    b.check(!cpu.error && cpu.data == cpu_bank.read(kCfgWrapper),
            where + ": CPU bank WRAPPER reads " + hex_word(cpu.data) + ", model " + hex_word(cpu_bank.read(kCfgWrapper)));
  }

  // every wrapper result against the model: STATUS with bits 61 to 63, WRAPPER_STATUS over CONFIG
  // and APB, FAULT bit 7, and the override
  bool verify(const std::string &where, bool refused = false) {
    WrapperFlags flags;
    flags.load_failed = b.model.wrapper_load_failed;
    flags.check_failed = b.model.wrapper_check_failed;
    flags.config_error = b.model.wrapper_config_error;
    // the block clears refusal at a later accepted challenge, which the model does not follow
    StatusMask mask;
    mask.refusal = refused;
    const unsigned before = b.errors;
    w.check_status(where, flags, mask);
    WrapperStatus status = WrapperStatus::decode(b.model.wrapper_status_word());
    status.flush_override = w.port->override_high();
    w.check_wrapper_status(where, status);
    b.check(bool(b.top->core_wrap_flush) == status.flush_override, where + ": core_wrap_flush changed under the reads");
    return b.errors == before;
  }

  // the load of a session that opened: the locked bank's codes, read back and passed
  void expect_loaded(const std::string &where, const Codes &codes, size_t mark) {
    unsigned loads = 0;
    for (const WspOperation &op : w.port->since(mark)) loads += op.kind == WspOperation::kLoad;
    b.check(loads == 1, where + ": " + std::to_string(loads) + " loads for one entry");
    w.expect_session(where, codes);
    b.check(w.port->instructions() == codes, where + ": WIR chain holds " + codes_text(w.port->instructions()) +
                                                 ", loaded " + codes_text(codes));
  }

  // a refused entry: no load, the entry flush's check and the refusal's, then mission
  void expect_refused(const std::string &where, size_t mark, size_t falls) {
    unsigned checks = 0;
    for (const WspOperation &op : w.port->since(mark)) {
      if (op.kind == WspOperation::kLoad) b.fail(where + ": load of the refused codes " + codes_text(op.codes));
      if (op.kind == WspOperation::kCheck) {
        checks++;
        b.check(op.complete && op.passed, where + ": a WIR check failed");
      }
    }
    b.check(checks >= 2, where + ": " + std::to_string(checks) + " WIR checks, expected the entry flush's and the refusal's");
    b.check(w.port->falls.size() == falls + 1, where + ": the override fell " + std::to_string(w.port->falls.size() - falls) + " times");
    b.check(b.pins.strobes == strobes_before_, where + ": pins opened");
    w.expect_mission(where);
  }

  // bank writes in an open session: accepted, and the WIRs keep the session's codes
  void writes_in_session(const std::string &where, const Codes &session) {
    const size_t mark = w.port->mark();
    if (chance(50)) write_tap_word(noisy_word(random_codes(chance(50))));
    if (chance(50)) b.check(write_cpu_word(kCfgWrapper, noisy_word(random_codes(chance(50)))),
                            where + ": APB write to the unlocked CPU bank refused");
    check_banks(where);
    b.check(w.port->since(mark).empty(), where + ": wrapper port operation after a bank write in the session");
    b.check(!w.port->override_high() && w.port->instructions() == session,
            where + ": WIRs " + codes_text(w.port->instructions()) + " after bank writes, session loaded " + codes_text(session));
  }

  // TAP sessions

  uint64_t strobes_before_ = 0;

  bool tap_session(const std::string &where) {
    const unsigned mode = lifecycle == kLcReturned && chance(50) ? kModeFull : kModeCompressed;
    const Codes codes = random_codes(!chance(30));
    const bool valid = BfsModel::wrapper_codes_allowed(mode, codes);
    write_tap_word(noisy_word(codes));
    if (chance(60)) write_cpu_word(kCfgWrapper, noisy_word(random_codes(chance(50))));
    check_banks(where + ", banks written");
    const unsigned length = w.session_length(valid ? codes : uniform_codes(w.cores, kWpIntest));
    b.configure_scan(mode, length);
    slow = chance(20);
    if (slow) {
      b.config_write(kCfgMode, mode | 8);
      b.model.config_write(kCfgMode, mode | 8);
    }
    std::printf("  [%s] %s: TAP %s session%s, %s\n", b.name.c_str(), where.c_str(), mode == kModeFull ? "full" : "compressed",
                slow ? " with the slow flush" : "", codes_text(codes).c_str());
    const size_t mark = w.port->mark();
    const size_t falls = w.port->falls.size();
    strobes_before_ = b.pins.strobes;
    const uint64_t start = b.cycle;
    const uint64_t open_limit = slow ? uint64_t(b.config.flush_length()) * b.config.shift_div + 200 : b.config.grant_to_open_limit();
    // the write is aimed from the rise of quiesce_req, which a held core does not give
    const bool write_in_entry = valid && chance(35) && !b.top->quiesce_req;
    const uint32_t staged_word = noisy_word(random_codes(chance(50)));
    if (write_in_entry) {
      if (!authenticate_staged(scan_level(mode), kCfgOpWrite, kCfgWrapper, staged_word)) return false;
      b.pins.arm(mode, b.model.tap_bank);
      if (!write_in_transition(where, staged_word)) return false;
    } else if (!b.authenticate(scan_level(mode))) {
      return false;
    }
    if (!valid) {
      b.pins.close();
      hits["refused TAP entry"]++;
      // an abort in the refusal's WIR check does not restart it and leaves the refusal as it was
      if (chance(40)) return abort_refusal_check(where, mark, falls, start);
      if (!b.run_until([&] { return b.pins.mission() && b.pins.mission_since > start; }, open_limit + 4000)) {
        b.fail(where + ": refused commit did not return to mission");
        return false;
      }
      b.model.opened(b.model.entry());
      expect_refused(where, mark, falls);
      if (!verify(where + ", refused", true)) return false;
      return end_grant(where);
    }
    const bool poll = chance(40) && !b.model.wrapper_load_failed && !b.model.wrapper_check_failed;
    if (!(poll ? poll_override(where, open_limit + 4000) : b.wait_open(open_limit + 4000))) {
      b.fail(where + ": pins did not open with " + codes_text(codes) + ": " + b.read_status().describe());
      return false;
    }
    if (write_in_entry) {
      b.check(b.read_status().cfg_write_refused, where + ": CONFIG write of the locked TAP bank in the entry not refused");
      check_banks(where + ", after the refused write");
    }
    // from a held core quiesce_req does not rise again, and grant to open is not defined
    const uint64_t grant_to_open = b.pins.first_strobe - b.pins.last_quiesce_rise;
    if (b.pins.last_quiesce_rise > start)
      b.check(grant_to_open <= open_limit, where + ": grant to open " + std::to_string(grant_to_open) + " cycles, limit " +
                                               std::to_string(open_limit));
    b.model.opened(b.model.entry());
    expect_loaded(where, codes, mark);
    hits[std::string("TAP session") + (slow ? " with the slow flush" : "")]++;
    committed_slow = slow;
    // a full-scan pattern shifts every chain of a channel in turn, so one is enough
    w.run_patterns(mode == kModeFull ? 1 : 1 + pick(2));
    if (chance(50)) writes_in_session(where + ", in session", codes);
    if (!verify(where + ", in session")) return false;
    return leave(where, mode, codes);
  }

  // the grant of a TAP session ends by a random route
  bool leave(const std::string &where, unsigned mode, const Codes &codes) {
    const Exit exit = Exit(pick(7));
    const std::string how = where + ", exit by " + exit_name(exit);
    hits[std::string("exit by ") + exit_name(exit)]++;
    const uint64_t bound = abort_bound();
    const size_t mark = w.port->mark();
    uint64_t from = 0;
    uint64_t limit = bound;
    switch (exit) {
      case Exit::kTapAbort:
        b.config_op(kCfgOpAbort, 0, 0);
        from = b.last_update;
        b.pins.closing(from + kCrossing);
        b.model.abort();
        limit = bound + kCrossing;
        break;
      case Exit::kApbAbort:
        b.apb_start(true, kApbCommand, kCommandAbort, 0, 0xF);
        from = b.cycle;
        b.pins.closing(b.cycle + 2 * kCrossing);
        b.model.abort();
        break;
      case Exit::kChallenge:
        b.request_challenge(scan_level(mode));
        b.pins.closing(~uint64_t(0));
        from = b.cycle;
        limit = 4 * uint64_t(b.config.chains_per_channel()) * b.config.max_chain_len * b.config.shift_div + bound + 4000;
        break;
      case Exit::kTrst:
        // the TAP reset may cut a capture phase, so the pins are closing before it
        b.pins.closing(b.cycle + kTapResetCycles + 2 * kCrossing);
        from = b.cycle;
        b.trst();
        limit = bound + 2 * kCrossing;
        break;
      case Exit::kTlr:
        // counted from the idle state after test-logic-reset, a little after the reset itself
        b.pins.closing(b.cycle + kTapResetCycles + 2 * kCrossing);
        b.tlr();
        from = b.cycle;
        limit = bound + 2 * kCrossing;
        break;
      case Exit::kReset:
        return reset_boot(how, -1);
      case Exit::kApply:
        return apply_codes(how, mode, codes);
    }
    if (!b.run_until([&] { return b.pins.mission() && b.pins.mission_since > from; }, limit + 4000)) {
      b.fail(how + ": no return to mission");
      return false;
    }
    const uint64_t took = b.pins.mission_since - from;
    b.check(took <= limit, how + ": mission after " + std::to_string(took) + " cycles, bound " + std::to_string(limit));
    b.pins.close();
    b.model.flush_passed();
    if (exit == Exit::kApbAbort) {
      const uint32_t irq = abort_done_irq();
      b.check((irq & 0xB) == 0x8, how + ": IRQ_STATUS " + hex_word(irq) + ", expected abort done alone");
      w.apb(true, kApbIrqStatus, 0xF);
    }
    exit_checks(how, mark);
    return verify(how);
  }

  // IRQ_STATUS once abort done is set, which follows the fall of quiesce_req by a few cycles
  uint32_t abort_done_irq() {
    uint32_t irq = 0;
    for (int poll = 0; poll < 32 && !(irq & (1u << kIrqAbortDone)); poll++) irq = w.apb(false, kApbIrqStatus).data;
    return irq;
  }

  // the abort bound, SHIFT_DIV times the flush with the slow-flush bit
  uint64_t abort_bound() const {
    const TopConfig &c = b.config;
    return slow || committed_slow ? uint64_t(c.flush_length()) * c.shift_div + 32 : c.abort_to_mission_limit();
  }

  // an APB abort in the WIR check that follows a refused commit
  bool abort_refusal_check(const std::string &where, size_t mark, size_t falls, uint64_t start) {
    const unsigned n = w.cores;
    if (!b.run_until([&] { return w.port->since(mark).size() == 1 && w.port->busy(); }, 4 * uint64_t(b.config.flush_length()) * b.config.shift_div + 4000)) {
      b.fail(where + ": no WIR check after the refused commit");
      return false;
    }
    b.run(pick(3 * n + 2));
    const std::string how = where + ", APB abort in the refusal's WIR check";
    hits["APB abort in the refusal's WIR check"]++;
    b.apb_start(true, kApbCommand, kCommandAbort, 0, 0xF);
    const uint64_t from = b.cycle;
    if (!b.run_until([&] { return b.pins.mission() && b.pins.mission_since > start; }, abort_bound() + 4000)) {
      b.fail(how + ": no return to mission");
      return false;
    }
    const uint64_t took = b.pins.mission_since > from ? b.pins.mission_since - from : 0;
    b.check(took <= abort_bound(), how + ": mission after " + std::to_string(took) + " cycles");
    b.model.opened(b.model.entry());
    b.model.abort();
    const uint32_t irq = abort_done_irq();
    b.check((irq & 0xB) == 0x8, how + ": IRQ_STATUS " + hex_word(irq) + ", expected abort done alone");
    w.apb(true, kApbIrqStatus, 0xF);
    std::printf("  [%s] %s, mission %llu cycles after the abort\n", b.name.c_str(), how.c_str(), (unsigned long long)took);
    expect_refused(how, mark, falls);
    const std::vector<WspOperation> ops = w.port->since(mark);
    b.check(ops.size() == 2, how + ": " + std::to_string(ops.size()) + " wrapper port operations, the check was restarted");
    return verify(how, true);
  }

  // the way out: exactly one WIR check, passed, every WIR in WS_BYPASS, the override low
  void exit_checks(const std::string &where, size_t mark) {
    unsigned checks = 0;
    for (const WspOperation &op : w.port->since(mark)) {
      if (op.kind == WspOperation::kLoad) b.fail(where + ": load on the way to mission");
      if (op.kind == WspOperation::kCheck) {
        checks++;
        b.check(op.complete && op.passed, where + ": WIR check on the way out failed");
      }
    }
    b.check(checks == 1, where + ": " + std::to_string(checks) + " WIR checks on the way to mission");
    w.expect_mission(where);
  }

  // a change of the codes alone inside the session
  bool apply_codes(const std::string &where, unsigned mode, const Codes &old) {
    const Codes codes = random_codes(!chance(35));
    const bool valid = BfsModel::wrapper_codes_allowed(mode, codes);
    const unsigned length = b.model.tap_bank.chain_length();
    if (valid && w.session_length(codes) > length) {
      const uint32_t scan = w.session_length(codes) | (b.model.tap_bank.fill() << 16);
      b.config_write(kCfgScan, scan);
      b.model.config_write(kCfgScan, scan);
    }
    write_tap_word(noisy_word(codes));
    std::printf("  [%s] %s: %s to %s\n", b.name.c_str(), where.c_str(), codes_text(old).c_str(), codes_text(codes).c_str());
    const size_t mark = w.port->mark();
    const size_t falls = w.port->falls.size();
    strobes_before_ = b.pins.strobes;
    b.config_op(kCfgOpApply, 0, 0);
    b.pins.closing(~uint64_t(0));
    if (!b.run_until([&] { return w.port->override_high() && !w.port->since(mark).empty() && !w.port->busy(); }, 400000)) {
      b.fail(where + ": the apply did not start a transition");
      return false;
    }
    if (!valid) {
      const uint64_t from = b.cycle;
      if (!b.run_until([&] { return b.pins.mission() && b.pins.mission_since > from; }, b.config.grant_to_open_limit() + 4000)) {
        b.fail(where + ": refused apply did not return to mission");
        return false;
      }
      b.pins.close();
      b.model.opened(b.model.entry());
      strobes_before_ = b.pins.strobes;
      expect_refused(where, mark, falls);
      if (!verify(where + ", refused", true)) return false;
      return end_grant(where);
    }
    b.pins.arm(mode, b.model.tap_bank);
    if (!b.wait_open(b.config.grant_to_open_limit() + 4000)) {
      b.fail(where + ": session did not reopen with " + codes_text(codes));
      return false;
    }
    b.model.opened(b.model.entry());
    expect_loaded(where, codes, mark);
    w.run_patterns(1);
    if (!verify(where + ", after the change")) return false;
    return abort_by_tap(where + ", abort");
  }

  // the grant outlives a refused commit, and a CPU run would be refused while the TAP owns the
  // resource, so a TAP abort ends it in mission
  bool end_grant(const std::string &where) {
    b.config_op(kCfgOpAbort, 0, 0);
    b.model.abort();
    b.run(4 * kCrossing);
    b.run_until([&] { return b.pins.mission() && !w.port->override_high() && !w.port->busy(); },
                b.config.abort_to_mission_limit());
    b.check(b.pins.mission() && !w.port->override_high(), where + ": not in mission after the abort of the remaining grant");
    return verify(where + ", grant aborted");
  }

  // a TAP abort of an open session, within the bound of its flush rate
  bool abort_by_tap(const std::string &how) {
    const size_t mark = w.port->mark();
    b.config_op(kCfgOpAbort, 0, 0);
    const uint64_t from = b.last_update;
    b.pins.closing(from + kCrossing);
    b.model.abort();
    const uint64_t limit = abort_bound() + kCrossing;
    if (!b.run_until([&] { return b.pins.mission() && b.pins.mission_since > from; }, limit + 4000)) {
      b.fail(how + ": no return to mission");
      return false;
    }
    const uint64_t took = b.pins.mission_since - from;
    b.check(took <= limit, how + ": mission after " + std::to_string(took) + " cycles, bound " + std::to_string(limit));
    b.pins.close();
    b.model.flush_passed();
    exit_checks(how, mark);
    return verify(how);
  }

  // CPU runs

  LbistPlan cpu_plan(const Codes &codes, bool valid) {
    std::vector<uint32_t> counts{1 + unsigned(pick(2))};
    if (chance(40)) counts.push_back(1);
    LbistPlan plan = w.lbist_plan(counts, w.session_length(valid ? codes : uniform_codes(w.cores, kWpIntest)), rand());
    if (valid) {
      const LbistOutcome expected = w.predict_lbist(plan, codes, ComplexFaults{});
      for (unsigned i = 0; i < expected.signatures.size(); i++) plan.signatures[i] = expected.signatures[i];
    }
    return plan;
  }

  void write_cpu_plan(const LbistPlan &plan, const Codes &codes) {
    for (auto [address, data] : plan.table_words(b.config.num_chains)) write_cpu_word(address, data);
    write_cpu_word(kCfgScan, plan.length | (b.config.min_fill() << 16));
    write_cpu_word(kCfgMode, kModeLbist);
    write_cpu_word(kCfgWrapper, noisy_word(codes));
    w.apb(true, kApbIrqStatus, 0xF);
  }

  // the interrupt of a run, or zero when none came before the deadline
  uint32_t wait_irq(uint64_t deadline) {
    while (b.cycle < deadline) {
      b.run(128);
      const uint32_t irq = w.apb(false, kApbIrqStatus).data;
      if (irq & 0xB) return irq;
    }
    return 0;
  }

  uint64_t run_deadline(const LbistPlan &plan) const {
    const uint64_t pattern = uint64_t(plan.length) * b.config.shift_div + 2 * plan.dead + 8 + 3 * plan.gap + 16;
    return b.cycle + plan.total() * pattern + plan.seeds_in_use * (pattern + 32) + 4 * uint64_t(b.config.flush_length()) + 20000;
  }

  bool cpu_run(const std::string &where) {
    const Codes codes = random_codes(!chance(30));
    const bool valid = BfsModel::wrapper_codes_allowed(kModeLbist, codes);
    slow = false;
    if (chance(60)) write_tap_word(noisy_word(random_codes(chance(50))));
    const LbistPlan plan = cpu_plan(codes, valid);
    write_cpu_plan(plan, codes);
    check_banks(where + ", banks written");
    std::printf("  [%s] %s: CPU LBIST run, %s, %u seeds\n", b.name.c_str(), where.c_str(), codes_text(codes).c_str(),
                plan.seeds_in_use);
    hits[valid ? "CPU run" : "refused CPU run"]++;
    const size_t mark = w.port->mark();
    const size_t falls = w.port->falls.size();
    strobes_before_ = b.pins.strobes;
    w.apb(true, kApbCommand, kCommandRun);

    // a write to the locked CPU bank in the load is refused
    bool wrote = false;
    if (valid && chance(50)) {
      // the checker's count shows pin cycle c once cycle c - 1 has been sampled, so c starts at 1
      const int cycle = 1 + int(pick(6 * w.cores + 1));
      if (b.run_until([&] { return w.port->load_cycle() == cycle; }, 4 * uint64_t(b.config.flush_length()) + 4000)) {
        b.apb_start(true, bank_address(kCfgWrapper), noisy_word(random_codes(true)), 0, 0xF);
        b.run_until([&] { return !b.apb.busy(); }, 64);
        b.check(b.apb.result.done && b.apb.result.error, where + ": APB write to the locked CPU bank in load cycle " +
                                                             std::to_string(cycle) + " not refused");
        wrote = true;
      } else {
        b.fail(where + ": the run's load never reached cycle " + std::to_string(cycle));
      }
    }
    const uint32_t irq = wait_irq(run_deadline(plan));
    if (!irq) {
      b.fail(where + ": CPU run did not end");
      return false;
    }
    w.apb(true, kApbIrqStatus, 0xF);
    const uint32_t result = w.apb(false, kApbResult).data;
    b.check(((result & kResultRefusalMask) >> kResultRefusalShift) == 0,
            where + ": run_refusal " + std::to_string((result & kResultRefusalMask) >> kResultRefusalShift) + " for an accepted run");
    if (valid) {
      b.check((irq & 3) == 1 && (result & 2), where + ": IRQ_STATUS " + hex_word(irq) + ", RESULT " + hex_word(result) +
                                                  ", expected done and pass");
      bool session = false;
      for (size_t i = falls; i < w.port->falls.size(); i++)
        session = session || (w.port->falls[i].kind == WspChecker::kFallSession && w.port->falls[i].codes == codes);
      b.check(session, where + ": the override never fell into the run with " + codes_text(codes));
      unsigned loads = 0;
      for (const WspOperation &op : w.port->since(mark))
        if (op.kind == WspOperation::kLoad) {
          loads++;
          b.check(op.complete && op.passed && op.codes == codes, where + ": loaded " + codes_text(op.codes) + ", CPU bank holds " +
                                                                     codes_text(codes));
        }
      b.check(loads == 1, where + ": " + std::to_string(loads) + " loads in the run");
      b.model.lbist_finished(true, 0);
      committed_slow = false;
      b.model.wrapper_config_error = false;
    } else {
      b.check((irq & 3) == 2, where + ": IRQ_STATUS " + hex_word(irq) + ", expected the error alone");
      b.check(!(result & 8), where + ": RESULT shows a seed table error for refused codes");
      expect_refused(where, mark, falls);
      b.model.wrapper_config_error = true;
    }
    w.expect_mission(where);
    if (wrote) check_banks(where + ", after the refused write");
    return verify(where);
  }

  // A memory BIST run of the CPU loads no instruction whatever the CPU bank holds, reserved codes
  // included, and the override falls into it with every WIR in WS_BYPASS.
  bool mbist_run(const std::string &where) {
    Codes codes(w.cores);
    for (unsigned &code : codes) code = pick(8);
    slow = false;
    write_cpu_word(kCfgWrapper, noisy_word(codes));
    const std::string how = where + ": CPU memory BIST run, CPU bank " + codes_text(codes);
    std::printf("  [%s] %s\n", b.name.c_str(), how.c_str());
    hits["CPU memory BIST run"]++;
    MbistSettings settings;
    settings.algorithm = kMatsPlus;
    settings.backgrounds = 1u << kSolid;
    settings.memories = memories->point.memory_mask();
    const size_t mark = w.port->mark();
    const size_t falls = w.port->falls.size();
    if (!memories->cpu_run(settings, how)) return false;
    w.apb(true, kApbIrqStatus, 0xF);
    cpu_bank.write(kCfgMode, kModeMbist);
    cpu_bank.write(kCfgMbist, settings.word());
    for (const WspOperation &op : w.port->since(mark)) {
      if (op.kind == WspOperation::kLoad) b.fail(how + ": load of " + codes_text(op.codes) + " in a memory BIST run");
      if (op.kind == WspOperation::kCheck) b.check(op.complete && op.passed, how + ": a WIR check failed");
    }
    bool bypass = false;
    for (size_t i = falls; i < w.port->falls.size(); i++) bypass = bypass || w.port->falls[i].kind == WspChecker::kFallBypassSession;
    b.check(bypass, how + ": the override never fell into the run");
    w.expect_mission(how);
    b.model.wrapper_config_error = false;
    check_banks(how);
    return verify(how);
  }

  // cuts of the load

  // a response whose attempt is held in the OTP while an abort is staged at exit1-dr
  bool authenticate_staged(unsigned level, unsigned op = kCfgOpAbort, unsigned address = 0, uint32_t data = 0) {
    const Challenge before = b.request_challenge(level);
    Challenge now;
    if (!b.poll_challenge(before.serial, now)) {
      b.fail("no nonce");
      return false;
    }
    const AesBlock tag = expected_response(b.model.personality().test_key, now.nonce, now.device_id, level);
    const double ready = b.otp.ready_probability;
    b.otp.ready_probability = 0;
    b.send_response(tag);
    b.model.response(tag);
    b.config_op(op, address, data, false);
    b.otp.ready_probability = ready;
    return true;
  }

  // The staged CONFIG write is updated at a random cycle after the rise of quiesce_req, so that it
  // reaches the locked bank in the entry flush, or at eight cores also in the first part of the
  // load, ahead of the commit by more than the crossing.
  bool write_in_transition(const std::string &where, uint32_t word) {
    const uint64_t start = b.cycle;
    if (!b.run_until([&] { return b.pins.last_quiesce_rise > start; }, 40000)) {
      b.fail(where + ": no transition after the grant");
      return false;
    }
    const uint64_t flush = slow ? uint64_t(b.config.flush_length()) * b.config.shift_div : b.config.flush_length();
    const uint64_t into_load = 6 * w.cores > 3 * kCrossing ? 6 * w.cores - 3 * kCrossing : 0;
    const uint64_t delay = rand() % (flush + into_load - 2 * kCrossing);
    const uint64_t rise = b.pins.last_quiesce_rise;
    b.run_until([&] { return b.cycle >= rise + delay; }, flush + 4000);
    b.dr_update();
    b.model.config_write(kCfgWrapper, word);
    hits["CONFIG write of the locked bank in the entry"]++;
    std::printf("  [%s] %s: CONFIG write updated %llu cycles after the rise of quiesce_req\n", b.name.c_str(), where.c_str(),
                (unsigned long long)(b.last_update - b.pins.last_quiesce_rise));
    return true;
  }

  // WRAPPER_STATUS read over APB back to back until the pins open: zero results, and bit 18 the
  // level of core_wrap_flush in the setup or the access cycle of the read
  bool poll_override(const std::string &where, uint64_t limit) {
    const uint64_t end = b.cycle + limit;
    unsigned reads = 0, reported = 0, high = 0;
    while (b.cycle < end && b.pins.state() != PinChecker::kOpen) {
      const bool at_setup = b.top->core_wrap_flush;
      b.apb_start(false, kApbWrapperStatus, 0, 0, 0xF);
      b.run_until([&] { return !b.apb.busy(); }, 64);
      const bool at_access = b.top->core_wrap_flush;
      const uint32_t word = b.apb.result.data;
      const bool bit = word & kWrapperStatusOverride;
      reads++;
      high += bit;
      if ((b.apb.result.error || (word & ~kWrapperStatusOverride) || (bit != at_setup && bit != at_access)) && reported++ < 3)
        b.fail(where + ": WRAPPER_STATUS " + hex_word(word) + " at cycle " + std::to_string(b.cycle) + " with the override " +
               std::to_string(at_setup) + " then " + std::to_string(at_access));
    }
    hits["WRAPPER_STATUS polled through an entry"]++;
    b.check(high > 0, where + ": WRAPPER_STATUS never showed the override in " + std::to_string(reads) + " reads");
    return b.pins.state() == PinChecker::kOpen;
  }

  bool cut_load(const std::string &where) {
    const bool cpu = chance(40);
    Codes codes = random_codes(true);
    // a CPU run is LBIST, which refuses WP_EXTEST before any load
    if (cpu) std::replace(codes.begin(), codes.end(), unsigned(kWpExtest), unsigned(kWpIntest));
    Cut cut = cpu ? (chance(70) ? Cut::kApbAbort : Cut::kReset) : Cut(pick(4));
    const unsigned n = w.cores;
    const int cycle = 1 + int(pick(6 * n + 1));
    const std::string how = where + ", " + cut_name(cut) + " in load cycle " + std::to_string(cycle) + " of a " +
                            (cpu ? "CPU run" : "TAP session") + " with " + codes_text(codes);
    std::printf("  [%s] %s\n", b.name.c_str(), how.c_str());
    hits[std::string(cut_name(cut)) + " in the load of a " + (cpu ? "CPU run" : "TAP session")]++;
    slow = false;
    const size_t mark = w.port->mark();
    const size_t falls = w.port->falls.size();
    b.tck_jitter = false;
    if (cpu) {
      write_cpu_plan(cpu_plan(codes, true), codes);
      w.apb(true, kApbCommand, kCommandRun);
    } else {
      write_tap_word(noisy_word(codes));
      b.configure_scan(kModeCompressed, w.session_length(codes));
      if (cut == Cut::kTapAbort) {
        if (!authenticate_staged(kLevelCompressed)) return false;
        b.pins.arm(kModeCompressed, b.model.tap_bank);
      } else if (!b.authenticate(kLevelCompressed)) {
        return false;
      }
    }
    // the TAP's update reaches the load about a crossing later, so it goes out that much earlier
    const int lead = cut == Cut::kTapAbort ? int(kCrossing) + 5 : 0;
    const int aim = std::max(1, cycle - lead);
    if (!b.run_until([&] { return w.port->load_cycle() >= aim; }, 4 * uint64_t(b.config.flush_length()) + 40000)) {
      b.fail(how + ": the load never started");
      return false;
    }
    const uint64_t bound = b.config.abort_to_mission_limit();
    uint64_t from = b.cycle;
    uint64_t limit = bound;
    switch (cut) {
      case Cut::kApbAbort:
        b.apb_start(true, kApbCommand, kCommandAbort, 0, 0xF);
        from = b.cycle;
        b.model.abort();
        break;
      case Cut::kTapAbort:
        b.dr_update();
        from = b.last_update;
        limit = bound + kCrossing;
        b.model.abort();
        break;
      case Cut::kTrst:
        b.pins.closing(b.cycle + kTapResetCycles + 2 * kCrossing);
        b.trst();
        limit = bound + 2 * kCrossing;
        break;
      case Cut::kReset:
        return reset_boot(how, cycle);
    }
    b.pins.closing(b.cycle + 2 * kCrossing);
    if (!b.run_until([&] { return b.pins.mission() && b.pins.mission_since > from; }, limit + 4000)) {
      b.fail(how + ": no return to mission");
      return false;
    }
    const uint64_t took = b.pins.mission_since - from;
    b.check(took <= limit, how + ": mission after " + std::to_string(took) + " cycles, bound " + std::to_string(limit));
    b.pins.close();
    b.model.flush_passed();

    const WspOperation *load = nullptr;
    unsigned checks_after = 0;
    for (size_t i = mark; i < w.port->operations.size(); i++) {
      const WspOperation &op = w.port->operations[i];
      if (op.kind == WspOperation::kLoad) load = &op;
      if (load && op.kind == WspOperation::kCheck) {
        checks_after++;
        b.check(op.complete && op.passed, how + ": WIR check after the cut failed");
      }
    }
    bool opened = false;
    for (size_t i = falls; i < w.port->falls.size(); i++) opened = opened || w.port->falls[i].kind == WspChecker::kFallSession;
    // a TAP abort can reach the system side after the commit, and the session that opens clears the flag
    if (opened) b.model.wrapper_config_error = false;
    if (!load) {
      b.fail(how + ": no load seen");
    } else {
      b.check(checks_after == 1, how + ": " + std::to_string(checks_after) + " WIR checks after the load");
      if (!load->complete) {
        cuts_in_load++;
        b.check(!opened, how + ": the override fell into the session after a cut load");
        if (cut == Cut::kApbAbort) {
          const uint64_t latency = load->start + load->cycles - 1 - from;
          cut_latency_min = std::min(cut_latency_min, latency);
          cut_latency_max = std::max(cut_latency_max, latency);
        }
      } else if (cut == Cut::kApbAbort && cycle + 8 < int(6 * n + 1)) {
        // the path from the APB access to the transition sequencer is not specified, so 8 cycles are allowed
        b.fail(how + ": the load ran to its end after the abort");
      }
      std::printf("  [%s] load %s after %u pin cycles, %s, mission after %llu cycles\n", b.name.c_str(),
                  load->complete ? "complete" : "cut", load->cycles, opened ? "session opened" : "no session",
                  (unsigned long long)took);
    }
    if (cpu) {
      const uint32_t irq = abort_done_irq();
      b.check((irq & 0xB) == 0x8, how + ": IRQ_STATUS " + hex_word(irq) + ", expected abort done alone");
      w.apb(true, kApbIrqStatus, 0xF);
    } else if (cut == Cut::kApbAbort) {
      w.apb(true, kApbIrqStatus, 0xF);
    }
    b.tck_jitter = true;
    w.expect_mission(how);
    return verify(how);
  }

  // rst_n at once, or in load cycle `cycle` when it is not negative, then the boot with its check
  bool reset_boot(const std::string &where, int cycle) {
    if (cycle >= 0) {
      b.check(w.port->load_cycle() >= 0, where + ": rst_n outside the load");
    } else {
      // the handshake of the last CONFIG command ends only with tck running
      b.read_status();
      b.run(100);
    }
    const size_t mark = w.port->mark();
    b.assert_rst();
    b.check(b.top->core_wrap_flush && !b.top->wsp_wrstn, where + ": override low or wsp_wrstn high in the cycle of rst_n");
    b.run(2 + pick(20));
    b.release_rst();
    cpu_bank.reset();
    committed_slow = false;
    if (!b.wait_boot()) return false;
    b.run(200);
    const std::vector<WspOperation> ops = w.port->since(mark);
    b.check(!ops.empty() && ops.back().kind == WspOperation::kCheck && ops.back().complete && ops.back().passed,
            where + ": no passed WIR check in the boot flush");
    b.tck_jitter = true;
    // a TAP command still crossing at rst_n is dropped, which the crossing's timing decides
    const Status s = b.read_status();
    b.model.dropped = s.dropped;
    b.model.refusal = s.refusal;
    w.expect_mission(where + ", after boot");
    check_banks(where + ", after boot");
    return verify(where + ", after boot");
  }

  // faults on the wrapper port

  // a wrapper whose wsp_wrstn is stuck inactive from inside a session keeps its code through the
  // exit flush, whose WIR check fails on that core; a later entry rearms the wrappers
  bool reset_stuck_session(const std::string &where) {
    const Codes codes = random_codes(true);
    const unsigned core = pick(w.cores);
    const std::string how = where + ", wsp_wrstn of wrapper " + std::to_string(core) + " stuck high, " + codes_text(codes);
    std::printf("  [%s] %s\n", b.name.c_str(), how.c_str());
    hits["failed exit WIR check"]++;
    slow = false;
    committed_slow = false;
    write_tap_word(noisy_word(codes));
    b.configure_scan(kModeCompressed, w.session_length(codes));
    const size_t mark = w.port->mark();
    if (!b.authenticate(kLevelCompressed)) return false;
    if (!b.wait_open(b.config.grant_to_open_limit() + 4000)) {
      b.fail(how + ": pins did not open");
      return false;
    }
    b.model.opened(b.model.entry());
    expect_loaded(how, codes, mark);
    w.run_patterns(1);
    w.faults = ComplexFaults{};
    w.faults.reset_stuck = 1u << core;
    w.apply_faults();

    const size_t exit_mark = w.port->mark();
    b.config_op(kCfgOpAbort, 0, 0);
    b.pins.closing(b.last_update + kCrossing);
    b.model.abort();
    b.run(abort_bound() + 400);
    b.pins.close();
    const WspOperation *check = w.port->last(WspOperation::kCheck);
    b.check(w.port->since(exit_mark).size() == 1 && check && check->complete && !check->passed && check->predicted_known &&
                check->cores == check->predicted_cores && check->cores == (1u << core),
            how + ": exit WIR check did not fail on core " + std::to_string(core) + " alone");
    b.check(w.port->override_high() && b.top->quiesce_req && (b.top->core_clock_enable & 0xF) == 0, how + ": core not held");
    b.model.alarm = true;
    b.model.core_held = true;
    const Status s = b.read_status();
    b.model.mode = s.mode;
    b.model.transition_failed = s.transition_failed;
    if (!verify(how + ", held")) return false;

    // the next transition's flush and WIR check release the core
    w.clear_faults();
    b.model.core_held = false;
    b.model.transition_failed = false;
    b.model.mode = kModeMission;
    if (chance(50)) return reset_boot(how + ", rst_n", -1);
    return tap_session(how + ", next entry");
  }

  bool fault_session(const std::string &where) {
    const Codes codes = random_codes(true);
    const unsigned n = w.cores;
    if (chance(25)) return reset_stuck_session(where);
    unsigned kind = pick(n > 1 ? 3 : 2);
    w.faults = ComplexFaults{};
    std::string what;
    if (kind == 0) {
      w.faults.so_stuck = true;
      w.faults.so_stuck_value = false;
      what = "wsp_so stuck at 0";
    } else if (kind == 1) {
      w.faults.so_stuck = true;
      w.faults.so_stuck_value = true;
      what = "wsp_so stuck at 1";
    } else {
      const unsigned core = pick(n);
      w.faults.skip = 1u << core;
      what = "WIR chain without wrapper " + std::to_string(core);
    }
    const std::string how = where + ", " + what + ", " + codes_text(codes);
    std::printf("  [%s] %s\n", b.name.c_str(), how.c_str());
    hits[kind == 1 ? "failed WIR check" : "failed load"]++;
    slow = false;
    w.apply_faults();
    write_tap_word(noisy_word(codes));
    b.configure_scan(kModeCompressed, w.session_length(codes));
    const size_t mark = w.port->mark();
    if (!b.authenticate(kLevelCompressed)) return false;
    b.pins.close();
    const bool check_fails = kind == 1;
    if (!b.run_until([&] {
          const auto ops = w.port->since(mark);
          return !ops.empty() && !w.port->busy() && (check_fails || ops.back().kind == WspOperation::kLoad);
        },
                     b.config.grant_to_open_limit() + 4000)) {
      b.fail(how + ": no failed operation");
      return false;
    }
    // a failed WIR check holds the core only once its flush has ended
    b.run(check_fails ? uint64_t(b.config.flush_length()) + 400 : 200);
    const std::vector<WspOperation> ops = w.port->since(mark);
    const WspOperation &op = ops.back();
    b.check(op.complete && !op.passed && op.predicted_known && op.cores == op.predicted_cores,
            how + ": operation passed " + std::to_string(op.passed) + ", cores " + std::to_string(op.cores) +
                ", WIR chain gives " + std::to_string(op.predicted_cores));
    if (check_fails) b.check(ops.size() == 1 && op.kind == WspOperation::kCheck, how + ": a load after the failed WIR check");
    b.check(w.port->override_high(), how + ": override low");
    b.check(b.top->quiesce_req && (b.top->core_clock_enable & 0xF) == 0, how + ": core not held");
    b.model.alarm = true;
    b.model.core_held = true;
    // the specification leaves these fields of a failed wrapper step open, so they are taken as read
    const Status s = b.read_status();
    b.model.mode = s.mode;
    b.model.granted = s.granted;
    b.model.owner = s.owner;
    b.model.grant_level = s.level;
    b.model.bank_locked = false;
    b.model.transition_failed = s.transition_failed;
    if (!verify(how + ", held")) return false;

    // the fault gone, an abort leaves through a passed WIR check
    w.clear_faults();
    // the abort flush runs at the rate of the last committed session, which the failed entry did not replace
    b.model.core_held = false;
    return abort_by_tap(how + ", abort");
  }

  // one step of the mix
  bool step(unsigned tap_weight, unsigned cpu_weight, unsigned cut_weight, unsigned fault_weight) {
    const std::string where = "step " + std::to_string(steps++);
    const unsigned draw = pick(tap_weight + cpu_weight + cut_weight + fault_weight);
    if (draw < tap_weight) return tap_session(where);
    if (draw < tap_weight + cpu_weight) return chance(20) ? mbist_run(where) : cpu_run(where);
    if (draw < tap_weight + cpu_weight + cut_weight) return cut_load(where);
    return fault_session(where);
  }

  void finish() {
    b.check(flushes->starts > 0 && flushes->loads > 0, "no flush or no load seen");
    for (const auto &[name, count] : hits) std::printf("  [%s] cover %s: %u\n", b.name.c_str(), name.c_str(), count);
    std::printf("  [%s] %u steps, %llu flush starts checked, %u cuts inside the load", b.name.c_str(), steps,
                (unsigned long long)flushes->starts, cuts_in_load);
    if (cut_latency_max > 0)
      std::printf(", APB abort to the last strobe %llu to %llu cycles", (unsigned long long)cut_latency_min,
                  (unsigned long long)cut_latency_max);
    std::printf("\n");
    if (cut_latency_max > 0)
      b.check(cut_latency_max - cut_latency_min <= 2, "the APB abort cut the load after " + std::to_string(cut_latency_min) +
                                                          " to " + std::to_string(cut_latency_max) + " cycles");
  }
};

// fewer steps where the flush is long, to keep each test short
unsigned step_count(const Bench &b, unsigned steps) { return b.config.max_chain_len > 256 ? steps * 3 / 4 : steps; }

// step weights: TAP sessions, CPU runs, cuts of the load, port faults
struct StepWeights {
  unsigned tap, cpu, cut, fault;
};

constexpr StepWeights kMixWeights{4, 3, 2, 0};
constexpr StepWeights kCutWeights{1, 0, 5, 0};
constexpr StepWeights kFaultWeights{2, 1, 0, 2};

void random_run(Bench &b, unsigned lifecycle, const StepWeights &weights, unsigned steps) {
  RandomRun run(b);
  if (!run.start(lifecycle)) return;
  steps = step_count(b, steps);
  for (unsigned i = 0; i < steps && b.errors == 0; i++)
    if (!run.step(weights.tap, weights.cpu, weights.cut, weights.fault)) break;
  run.finish();
}

}  // namespace

void add_wrapper_random_tests(std::vector<TestCase> &tests) {
  tests.push_back({"wrapper_random_a", seed_wrapper_random_a,
                   [](Bench &b) { random_run(b, kLcManufacturing, kMixWeights, 8); }});
  tests.push_back({"wrapper_random_b", seed_wrapper_random_b,
                   [](Bench &b) { random_run(b, kLcManufacturing, kMixWeights, 8); }});
  tests.push_back({"wrapper_random_returned", seed_wrapper_random_returned,
                   [](Bench &b) { random_run(b, kLcReturned, kMixWeights, 8); }});
  tests.push_back({"wrapper_random_cuts_a", seed_wrapper_random_cuts_a,
                   [](Bench &b) { random_run(b, kLcManufacturing, kCutWeights, 8); }});
  tests.push_back({"wrapper_random_cuts_b", seed_wrapper_random_cuts_b,
                   [](Bench &b) { random_run(b, kLcManufacturing, kCutWeights, 8); }});
  tests.push_back({"wrapper_random_faults", seed_wrapper_random_faults,
                   [](Bench &b) { random_run(b, kLcManufacturing, kFaultWeights, 8); }});
}

}  // namespace bfs
