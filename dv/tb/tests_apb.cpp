#include <algorithm>
#include <cstdio>
#include <functional>
#include <map>
#include <memory>

#include "apb_bench.h"
#include "tests.h"

namespace bfs {

namespace {

constexpr uint64_t seed_apb_protocol = 0xA9B00001;
constexpr uint64_t seed_apb_rst_mid_transfer = 0xA9B00002;
constexpr uint64_t seed_apb_rst_mid_run = 0xA9B00003;
constexpr uint64_t seed_scheduler_pass = 0xA9B00004;
constexpr uint64_t seed_scheduler_fail = 0xA9B00005;
constexpr uint64_t seed_scheduler_abort_phases = 0xA9B00006;
constexpr uint64_t seed_irq_causes = 0xA9B00007;
constexpr uint64_t seed_irq_clear_meets_event = 0xA9B00008;
constexpr uint64_t seed_lifecycle_advance_apb = 0xA9B00009;
constexpr uint64_t seed_lifecycle_advance_ends_grant = 0xA9B0000A;
constexpr uint64_t seed_advance_kills_nonce = 0xA9B000A1;
constexpr uint64_t seed_run_meets_grant = 0xA9B0000B;
constexpr uint64_t seed_run_refusals = 0xA9B0000C;
constexpr uint64_t seed_bank_cross_writes = 0xA9B0000D;
constexpr uint64_t seed_run_tap_locked = 0xA9B0000E;
constexpr uint64_t seed_run_commit_refusals = 0xA9B0000F;
constexpr uint64_t seed_tap_and_apb_abort = 0xA9B00010;
constexpr uint64_t seed_run_with_live_nonce = 0xA9B00011;
constexpr uint64_t seed_fault_sources = 0xA9B00012;
constexpr uint64_t seed_abort_commands = 0xA9B00013;
constexpr uint64_t seed_abort_meets_grant = 0xA9B00014;
constexpr uint64_t seed_lifecycle_advance_otp_error = 0xA9B00015;
constexpr uint64_t seed_apb_during_boot = 0xA9B00016;
constexpr uint64_t seed_apb_abort_tap_session = 0xA9B00017;
constexpr uint64_t seed_result_of_tap_run = 0xA9B00018;
constexpr uint64_t seed_run_from_interrupt = 0xA9B00019;
constexpr uint64_t seed_scheduler_slow_flush = 0xA9B0001A;
constexpr uint64_t seed_abort_sources_compressed = 0xA9B0001B;
constexpr uint64_t seed_abort_sources_cpu_run = 0xA9B0001C;
constexpr uint64_t seed_run_exit_flush_fails = 0xA9B0001D;
constexpr uint64_t seed_pslverr_causes = 0xA9B0001E;
constexpr uint64_t seed_run_during_abort = 0xA9B0001F;
constexpr uint64_t seed_advance_during_run = 0xA9B00020;
constexpr uint64_t seed_check_vector_in_flush = 0xA9B00021;
constexpr uint64_t seed_apb_random_a = 0xA9B0A001;
constexpr uint64_t seed_apb_random_b = 0xA9B0A002;
constexpr uint64_t seed_apb_random_c = 0xA9B0A003;

// cycles from update-dr until a tap command acts in the clk domain
constexpr uint64_t kCrossing = 16;

unsigned lbist_length(const Bench &b) { return std::min(b.config.max_chain_len, b.core_chain_length + 8); }

std::vector<uint64_t> random_seeds(Bench &b, unsigned count) {
  std::vector<uint64_t> seeds;
  while (seeds.size() < count) {
    const uint64_t seed = b.rng();
    if (seed) seeds.push_back(seed);
  }
  return seeds;
}

// a compressed scan session of the tap, as the tap tests open it
bool open_tap_session(ApbEnv &env) {
  Bench &b = env.b;
  b.configure_scan(kModeCompressed, lbist_length(b));
  if (!b.authenticate(kLevelCompressed)) return false;
  if (!b.wait_open(b.config.grant_to_open_limit() + 4000)) {
    b.fail("tap session did not open");
    return false;
  }
  b.model.opened(b.model.entry());
  return true;
}

bool close_tap_session(ApbEnv &env) {
  Bench &b = env.b;
  b.config_op(kCfgOpAbort, 0, 0);
  const uint64_t start = b.last_update;
  b.pins.closing(start + kCrossing);
  b.model.abort();
  if (!b.run_until([&] { return b.pins.mission() && b.pins.mission_since > start; },
                   b.config.abort_to_mission_limit() + 4000)) {
    b.fail("tap abort did not reach mission");
    return false;
  }
  b.pins.close();
  b.model.flush_passed();
  return true;
}

// the first capture may show the snapshot that waited in the crossing while tck was stopped
bool check_tap_status(Bench &b, const std::string &where, const StatusMask &mask = {}) {
  b.read_status();
  return b.check_status(where, mask);
}

bool wait_otp_program(Bench &b, unsigned addr, uint32_t bits, size_t from, uint64_t limit) {
  return b.run_until(
      [&] {
        for (size_t i = from; i < b.otp.events.size(); i++) {
          const auto &e = b.otp.events[i];
          if (e.response && e.write && e.addr == addr && e.wdata == bits) return true;
        }
        return false;
      },
      limit);
}

// the signatures of the cpu bank's plan, from the core model
std::vector<uint64_t> model_signatures(ApbEnv &env) {
  Bench &b = env.b;
  const LbistPlan plan = LbistPlan::from_bank(env.model.cpu_bank, b.config.num_chains);
  ComplexModel flushed(b.config.num_chains, b.config.num_cores, b.core_chain_length);
  flushed.set_instructions(env.model.cpu_bank.wir_codes());
  flushed.set_override(false);
  return lbist_outcome(ScanConfig{b.config.num_chains, b.config.num_channels}, flushed, plan).signatures;
}

void write_signatures(ApbEnv &env, const std::vector<uint64_t> &signatures) {
  for (unsigned i = 0; i < signatures.size(); i++) {
    env.bank_write(kCfgSignatureBase + 2 * i, uint32_t(signatures[i]), "signature");
    env.bank_write(kCfgSignatureBase + 2 * i + 1, uint32_t(signatures[i] >> 32), "signature");
  }
}

// register map and protocol

void apb_protocol(Bench &b) {
  ApbEnv env(b);
  if (!env.boot(kLcManufacturing)) return;

  // back to back: each setup follows the previous access phase
  const size_t before = env.master.finished.size();
  for (unsigned addr : {kApbId, kApbStatusLo, kApbStatusHi, kApbIrqEnable, kApbResult, kApbFault, kApbBank}) {
    ApbMaster::Transfer t;
    t.addr = addr;
    env.master.queue.push_back(t);
  }
  ApbMaster::Transfer w;
  w.write = true;
  w.addr = kApbIrqEnable;
  w.data = 0x5;
  env.master.queue.push_back(w);
  ApbMaster::Transfer r;
  r.addr = kApbIrqEnable;
  env.master.queue.push_back(r);
  b.run_until([&] { return env.master.finished.size() >= before + 9; }, 100);
  if (env.master.finished.size() < before + 9) return b.fail("back-to-back transfers did not complete");
  for (size_t i = before; i < before + 9; i++) {
    const auto &t = env.master.finished[i];
    b.check(t.end == t.setup + 1, "back-to-back transfer " + std::to_string(i - before) + " waited");
    if (i > before) b.check(t.setup == env.master.finished[i - 1].end + 1, "gap between back-to-back transfers");
    b.check(!t.error, "back-to-back transfer " + std::to_string(i - before) + " raised pslverr");
  }
  b.check(env.master.finished[before].rdata == kApbIdValue, "id in a back-to-back read");
  b.check(env.master.finished[before + 8].rdata == 0x5, "irq enable written and read back to back");
  env.model.irq_enable = 0x5;

  // every register against the model
  env.check_registers("after boot");

  // non-secure accesses have no effect
  for (unsigned prot : {2u, 3u, 6u, 7u}) {
    env.read(kApbId, "non-secure", prot);
    env.write(kApbIrqEnable, 0xA, "non-secure", 0xF, prot);
    env.write(kApbBank + 4 * kCfgSeedBase, 0xDEADBEEF, "non-secure", 0xF, prot);
  }
  for (unsigned prot : {1u, 4u, 5u}) env.read(kApbIrqEnable, "secure with other pprot bits", prot);
  env.read(kApbBank + 4 * kCfgSeedBase, "after the non-secure writes");

  // unmapped, including the holes of the bank window
  const unsigned masks = b.config.mask_words();
  std::vector<unsigned> unmapped{0x02C, 0x100, 0x3FC, 0x7C0, 0x800, 0xFFC};
  for (unsigned word : {kCfgMaskBase + masks, 0x72u, 0xBFu, 0xC7u, 0xCFu, kCfgCheckBase + masks, 0xEFu}) {
    if (word == 0xEF && kCfgCheckBase + masks > 0xEF) continue;
    // at 512 chains the mask words run up to SLOTS
    if (word == kCfgSlots) continue;
    unmapped.push_back(kApbBank + 4 * word);
  }
  for (unsigned addr : unmapped) {
    b.check(!env.model.mapped(addr), "model maps " + std::to_string(addr));
    env.read(addr, "unmapped");
    env.write(addr, 0xFFFFFFFF, "unmapped");
  }

  // read-only registers and words
  std::vector<unsigned> read_only{kApbId,    kApbStatusLo,  kApbStatusHi,
                                  kApbResult, kApbFault,    kApbPufStatus, kApbWrapperStatus};
  for (unsigned w = 0; w < masks; w++) read_only.push_back(kApbBank + 4 * (kCfgCheckBase + w));
  for (unsigned w : {kCfgMbistResult, kCfgRepairStatus, kCfgPufStatus, kCfgWrapperStatus, kCfgFailLogBase,
                     kCfgFailLogBase + 15})
    read_only.push_back(kApbBank + 4 * w);
  for (unsigned addr : read_only) env.write(addr, 0xFFFFFFFF, "read only");
  env.check_registers("after the refused writes");

  // write-only registers read zero
  env.read(kApbCommand, "write only");
  env.read(kApbLcAdvance, "write only");

  // byte strobes on every writable register and bank word
  std::vector<unsigned> writable{kApbIrqEnable};
  for (unsigned w = 0; w <= kCfgCheckBase + masks; w++)
    if (env.model.mapped(kApbBank + 4 * w) && !env.model.read_only(kApbBank + 4 * w))
      writable.push_back(kApbBank + 4 * w);
  for (unsigned addr : writable) {
    env.write(addr, uint32_t(b.rng()), "full write");
    const unsigned strobe = 1 + b.rng() % 14;
    env.write(addr, uint32_t(b.rng()), "partial write", strobe);
    env.write(addr, uint32_t(b.rng()), "write without strobes", 0);
    env.read(addr, "after the strobed writes");
  }
  // set bits of irq status to clear with strobes: an abort with nothing to abort
  env.abort_run("abort with nothing to abort");
  env.read(kApbIrqStatus, "abort done set");
  env.write(kApbIrqStatus, kIrqAll, "clear without byte 0", 0xE);
  env.read(kApbIrqStatus, "clear without byte 0");
  env.write(kApbIrqStatus, kIrqAll, "clear", 0x1);
  env.read(kApbIrqStatus, "cleared");

  // commands without their byte do nothing and raise no error
  env.setup_lbist(random_seeds(b, 1), {1}, {}, lbist_length(b));
  for (unsigned strobe : {0x0u, 0xEu}) {
    const auto t = env.access(true, kApbCommand, kCommandRun | kCommandAbort, strobe);
    b.check(!t.error, "COMMAND without byte 0 raised pslverr");
    b.run(60);
    b.check(b.pins.mission() && !b.top->quiesce_req, "COMMAND without byte 0 started a run");
  }
  env.write(kApbLcAdvance, 1, "advance without strobes", 0);
  b.run(100);
  env.check_registers("end");
  env.check_status("end");
}

// rst_n with an access waiting, and accesses in the first cycle after release
void apb_rst_mid_transfer(Bench &b) {
  ApbEnv env(b);
  if (!env.boot(kLcManufacturing)) return;

  for (unsigned phase : {1u, 2u}) {
    // write waiting across the reset completes once it has ended
    ApbMaster::Transfer t;
    t.write = true;
    t.addr = kApbIrqEnable;
    t.data = 0x9;
    const size_t before = env.master.finished.size();
    env.master.queue.push_back(t);
    b.run_until([&] { return !env.master.queue.empty() ? false : true; }, 4);
    if (phase == 2) b.run(1);
    env.assert_rst();
    b.run(5);
    b.check(env.master.finished.size() == before, "access completed in reset");
    b.release_rst();
    const uint64_t release = b.cycle;
    if (!b.run_until([&] { return env.master.finished.size() > before; }, 40))
      return b.fail("access never completed after reset");
    const auto &done = env.master.finished.back();
    std::printf("  [%s] access waiting in phase %u completed %llu cycles after rst_n rose\n", b.name.c_str(), phase,
                (unsigned long long)(done.end - release));
    b.check(done.end >= release + 2, "access completed inside the release synchronizer");
    b.check(done.end <= release + 3,
            "access waited " + std::to_string(done.end - release) + " cycles after rst_n rose");
    b.check(!done.error, "waiting write raised pslverr");
    env.model.irq_enable = 0x9;
    b.wait_boot();
    env.model.boot(b.otp.memory, false);
    env.read(kApbIrqEnable, "write that waited across rst_n");
    env.write(kApbIrqEnable, 0, "clear enable");
  }

  // read and write in the first cycle after rst_n ends
  env.assert_rst();
  b.run(4);
  ApbMaster::Transfer read_status;
  read_status.addr = kApbStatusLo;
  ApbMaster::Transfer write_enable;
  write_enable.write = true;
  write_enable.addr = kApbIrqEnable;
  write_enable.data = 0x6;
  ApbMaster::Transfer read_id;
  read_id.addr = kApbId;
  const size_t before = env.master.finished.size();
  env.master.queue.push_back(read_status);
  env.master.queue.push_back(write_enable);
  env.master.queue.push_back(read_id);
  b.release_rst();
  const uint64_t release = b.cycle;
  if (!b.run_until([&] { return env.master.finished.size() >= before + 3; }, 60))
    return b.fail("accesses after reset never completed");
  const auto &status = env.master.finished[before];
  b.check(status.setup <= release + 1, "status read not set up in the first cycle after reset");
  b.check(status.end >= release + 2, "status read completed inside the release synchronizer");
  b.check(!status.error, "status read after reset raised pslverr");
  b.check((status.rdata & 1) == 0, "status after reset shows sys_ready");
  b.check(!env.master.finished[before + 1].error, "write after reset raised pslverr");
  b.check(env.master.finished[before + 2].rdata == kApbIdValue && !env.master.finished[before + 2].error,
          "id read after reset");
  env.model.irq_enable = 0x6;
  b.wait_boot();
  env.model.boot(b.otp.memory, false);
  env.check_registers("after the accesses at release");
}

// rst_n alone during a cpu run; the next run after boot passes through
void apb_rst_mid_run(Bench &b) {
  ApbEnv env(b);
  if (!env.boot(kLcManufacturing)) return;
  const auto seeds = random_seeds(b, 2);
  const unsigned half = b.config.flush_length() / 2;
  const std::vector<std::pair<std::string, std::function<bool()>>> points{
      {"the entry flush", [&] { return env.lbist.entry_flush_shifts > half; }},
      {"the second pattern", [&] { return env.lbist.phase() == LbistMonitor::kShift && env.lbist.pattern() == 1; }},
      {"a capture phase", [&] { return env.lbist.phase() == LbistMonitor::kCapture; }},
      {"the exit flush", [&] { return env.lbist.exit_flush_shifts > half; }}};
  for (const auto &[name, point] : points) {
    env.setup_lbist(seeds, {3, 2}, {}, lbist_length(b));
    env.write(kApbIrqEnable, kIrqAll, "enable");
    if (!env.start_run()) return b.fail("run refused");
    if (!b.run_until(point, 20000)) return b.fail("run did not reach " + name);
    b.run(5);
    env.assert_rst();
    b.run(4);
    b.check(b.top->quiesce_req && !b.top->irq_o && !b.top->core_scan_enable, "outputs in reset");
    b.release_rst();
    if (!b.wait_boot()) return;
    env.model.boot(b.otp.memory, false);
    b.check(b.pins.mission(), "core not released by the boot flush");
    env.check_registers("after rst_n in " + name);
    env.check_irq("after rst_n in " + name);
    for (unsigned word : {kCfgMode, kCfgScan, kCfgLbist, kCfgSeedBase, kCfgCountBase})
      env.read(kApbBank + 4 * word, "cpu bank after rst_n in " + name);
  }

  env.setup_lbist(seeds, {3, 2}, {}, lbist_length(b));
  env.write(kApbIrqEnable, kIrqAll, "enable");
  if (!env.start_run()) return b.fail("run after reset refused");
  env.finish_run("run after reset");
  env.check_registers("after the run");
}

// scheduler runs

void scheduler_pass(Bench &b) {
  ApbEnv env(b);
  std::vector<uint32_t> stimulus;
  for (int i = 0; i < 48; i++) stimulus.push_back(uint32_t(b.rng()));
  std::vector<uint32_t> other;
  for (int i = 0; i < 24; i++) other.push_back(uint32_t(b.rng()));
  if (!env.boot(kLcManufacturing)) return;

  // mission reference from the boot state
  b.mission.stimulus = stimulus;
  b.mission.next = 0;
  b.mission.enabled = true;
  b.run_until([&] { return b.mission.next >= stimulus.size(); }, 20000);
  b.run(200);
  const std::vector<uint32_t> reference = b.mission.results;
  // more traffic moves the core away from it
  b.mission.results.clear();
  b.mission.stimulus = other;
  b.mission.next = 0;
  b.run_until([&] { return b.mission.next >= other.size(); }, 20000);
  b.run(200);
  b.mission.enabled = false;

  const auto seeds = random_seeds(b, 3);
  env.setup_lbist(seeds, {3, 1, 2}, {}, lbist_length(b), 0xF00F0001);
  const std::vector<uint64_t> signatures = model_signatures(env);
  write_signatures(env, signatures);
  env.write(kApbIrqEnable, kIrqAll, "enable");
  if (!env.start_run()) return b.fail("run refused");
  // in the middle of the run
  if (!b.run_until([&] { return env.lbist.phase() == LbistMonitor::kShift && env.lbist.seed() == 1; }, 20000))
    return b.fail("run did not reach seed 1");
  env.check_status("in the run");
  env.read(kApbResult, "in the run");
  check_tap_status(b, "tap status in the run");
  env.finish_run("run with the model's signatures");
  b.check(env.model.block.lbist_pass, "model expects a failure");
  b.check(env.lbist.signatures == signatures, "signatures at the core ports differ from the model's");
  env.check_registers("after the passing run");
  env.check_irq("after the passing run");
  check_tap_status(b, "tap status after the run");

  // mission traffic after the run equals the run from the boot state
  b.mission.results.clear();
  b.mission.stimulus = stimulus;
  b.mission.next = 0;
  b.mission.enabled = true;
  b.run_until([&] { return b.mission.next >= stimulus.size(); }, 20000);
  b.run(200);
  b.check(!reference.empty() && b.mission.results == reference,
          "mission results after the run differ from those after boot (" + std::to_string(b.mission.results.size()) +
              " vs " + std::to_string(reference.size()) + ")");
}

void scheduler_fail(Bench &b) {
  ApbEnv env(b);
  if (!env.boot(kLcPersonalized)) return;
  const auto seeds = random_seeds(b, 4);
  // seed 1 runs only its unload and compare
  env.setup_lbist(seeds, {2, 0, 3, 1}, {}, lbist_length(b));
  std::vector<uint64_t> signatures = model_signatures(env);
  const std::vector<uint64_t> clean = signatures;
  signatures[1] ^= 0x0000000100000000ull;
  signatures[3] ^= 1;
  write_signatures(env, signatures);
  env.write(kApbIrqEnable, kIrqAll, "enable");
  if (!env.start_run()) return b.fail("run refused");
  env.finish_run("run with two wrong signatures");
  b.check(!env.model.block.lbist_pass && env.model.block.lbist_first_fail == 1, "model expects another outcome");
  b.check(env.lbist.signatures == clean, "signatures at the core ports differ from the model's");
  env.check_registers("after the failing run");
  env.check_irq("after the failing run");
}

// apb abort in every phase of a cpu run
void scheduler_abort_phases(Bench &b) {
  ApbEnv env(b);
  if (!env.boot(kLcManufacturing)) return;
  const auto seeds = random_seeds(b, 2);
  const std::vector<uint32_t> counts{3, 2};
  env.setup_lbist(seeds, counts, {}, lbist_length(b));
  env.write(kApbIrqEnable, kIrqAll, "enable");
  const unsigned dead = env.model.cpu_bank.dead_cycles(), gap = env.model.cpu_bank.group_gap();
  std::map<std::string, unsigned> hit;

  auto attempt = [&](const std::string &name, const std::function<bool()> &point, unsigned delay) {
    env.clear_irq();
    if (!env.start_run()) {
      b.fail(name + ": run refused");
      return false;
    }
    if (!b.run_until(point, 40000)) {
      b.fail(name + ": abort point not reached");
      return false;
    }
    b.run(delay);
    // the phase seen in the cycle whose edge ends the access phase is where the abort lands
    const size_t before = env.master.finished.size();
    env.master.queue.push_back(ApbMaster::Transfer{true, kApbCommand, kCommandAbort});
    LbistMonitor::Phase phase = env.lbist.phase();
    bool launch = false;
    b.run_until(
        [&] {
          if (env.master.finished.size() > before) return true;
          phase = env.lbist.phase();
          launch = env.lbist.launch_pending();
          return false;
        },
        20);
    if (env.master.finished.size() <= before) {
      b.fail(name + ": abort access never completed");
      return false;
    }
    phase = env.lbist.phase();
    launch = env.lbist.launch_pending();
    const ApbMaster::Transfer &t = env.master.finished.back();
    if (t.error) b.fail(name + ": COMMAND abort raised pslverr");
    const std::string landed = launch ? "launch-capture" : LbistMonitor::phase_name(phase);
    hit[landed]++;
    const uint64_t start = t.end;
    // an exit flush follows a run that finished every seed; before it, the compare of a failing
    // seed has already named its cores
    if (phase == LbistMonitor::kExitFlush) env.model.finished(env.lbist.signatures);
    for (unsigned i = 0; phase != LbistMonitor::kExitFlush && i < env.lbist.signatures.size(); i++)
      if (env.lbist.signatures[i] != env.model.active.signatures[i])
        env.model.block.lbist_fail_cores |= env.model.active.cores(i, b.config.num_cores);
    env.lbist.aborted();
    env.commit_pending = false;
    env.model.abort();
    b.pins.closing(start + 4);
    if (!b.run_until([&] { return b.pins.mission() && b.pins.mission_since > start; }, env.abort_bound() + 4000)) {
      b.fail(name + ": abort did not reach mission");
      return false;
    }
    const uint64_t took = b.pins.mission_since - start;
    std::printf("  [%s] abort in %s (%s): mission after %llu cycles\n", b.name.c_str(), name.c_str(), landed.c_str(),
                (unsigned long long)took);
    if (took > env.abort_bound())
      b.fail(name + " (" + landed + "): abort to mission took " + std::to_string(took) + " cycles, bound " +
             std::to_string(env.abort_bound()));
    b.pins.close();
    env.model.block.flush_passed();
    env.model.raise(kIrqAbortDone);
    const size_t rises = env.irq_rises.size();
    if (!b.run_until([&] { return env.irq_rises.size() > rises || b.top->irq_o; }, 200))
      b.fail(name + ": no abort-done interrupt");
    env.check_irq(name);
    env.check_status(name);
    env.read(kApbResult, name);
    return true;
  };

  // waiting for the acknowledge
  env.bank_write(kCfgTiming, dead | gap << 8 | 255u << 16, "long quiesce limit");
  b.top->quiesce_ack_block = 1;
  const uint64_t shifts = b.pins.shift_edges;
  attempt(
      "quiesce", [&] { return bool(b.top->quiesce_req); }, 4);
  b.check(b.pins.shift_edges == shifts, "flush ran after an abort before the acknowledge");
  b.top->quiesce_ack_block = 0;
  env.bank_write(kCfgTiming, dead | gap << 8 | 64u << 16, "quiesce limit");

  const unsigned half = b.config.flush_length() / 2;
  attempt(
      "entry flush",
      [&] { return env.lbist.phase() == LbistMonitor::kEntryFlush && env.lbist.entry_flush_shifts > half; }, 0);
  attempt(
      "shift", [&] { return env.lbist.phase() == LbistMonitor::kShift && env.lbist.shift_in_pattern() > 5; }, 1);
  attempt(
      "capture", [&] { return env.lbist.phase() == LbistMonitor::kCapture; }, 1);
  attempt(
      "unload", [&] { return env.lbist.phase() == LbistMonitor::kUnload && env.lbist.shift_in_pattern() > 3; }, 2);
  attempt(
      "second seed", [&] { return env.lbist.phase() == LbistMonitor::kShift && env.lbist.seed() == 1; }, 0);
  attempt(
      "exit flush", [&] { return env.lbist.phase() == LbistMonitor::kExitFlush && env.lbist.exit_flush_shifts > half; },
      0);

  // the access phase ends at a launch pulse: swept over the cycles before each group's launch
  for (unsigned group = 0; group < 4 && !hit["launch-capture"]; group++)
    for (unsigned step = 0; step < 8 && !hit["launch-capture"]; step++) {
      const unsigned launch_index = dead + group * (2 + gap) + 4;
      attempt(
          "launch " + std::to_string(group), [&] { return env.lbist.phase() == LbistMonitor::kCapture; },
          launch_index > step ? launch_index - step : 0);
    }
  for (const char *phase : {"quiesce", "entry flush", "shift", "capture", "unload", "exit flush", "launch-capture"}) {
    std::printf("  [%s] cover abort in %s: %u\n", b.name.c_str(), phase, hit[phase]);
    b.check(hit[phase] > 0, std::string("cover point abort in ") + phase + " not hit");
  }
  env.check_registers("after the aborts");
}

// interrupt

void irq_causes(Bench &b) {
  ApbEnv env(b);
  if (!env.boot(kLcManufacturing)) return;
  const auto seeds = random_seeds(b, 1);

  // error: the cpu bank still selects mission, so the commit refuses the run
  const uint64_t start = b.cycle;
  if (!env.start_run()) return b.fail("run refused");
  if (!b.run_until([&] { return b.pins.mission() && b.pins.mission_since > start; }, b.config.flush_length() + 2000))
    return b.fail("no mission after the refused commit");
  b.run(20);
  env.model.commit();
  env.check_irq("error while disabled");
  env.check_status("after the refused commit");
  env.write(kApbIrqEnable, 1u << kIrqError, "enable error");
  env.check_irq("error enabled");
  env.write(kApbIrqEnable, 1u << kIrqDone, "enable done only");
  env.check_irq("error masked");
  env.write(kApbIrqStatus, 1u << kIrqError, "clear error");
  env.write(kApbIrqEnable, kIrqAll, "enable all");
  env.check_irq("error cleared");

  // done
  env.setup_lbist(seeds, {2}, {}, lbist_length(b));
  env.write(kApbIrqEnable, 0, "disable");
  if (!env.start_run()) return b.fail("run refused");
  env.finish_run("run with interrupts disabled");
  env.check_irq("done while disabled");
  env.write(kApbIrqEnable, 1u << kIrqDone, "enable done");
  env.check_irq("done enabled");
  env.write(kApbIrqEnable, 1u << kIrqAbortDone, "enable abort done only");
  env.check_irq("done masked");
  env.clear_irq();

  // abort done with nothing to abort
  env.abort_run("abort with nothing to abort");
  env.check_irq("abort done");
  env.clear_irq();
  env.check_irq("abort done cleared");

  // alarm and error: a stuck chain fails the entry flush of a run
  const std::vector<unsigned> stuck{3};
  b.set_stuck(stuck);
  env.write(kApbIrqEnable, 1u << kIrqAlarm, "enable alarm");
  if (!env.start_run()) return b.fail("run refused");
  env.lbist.off();
  env.commit_pending = false;
  if (!b.run_until([&] { return bool(b.top->alarm_o); }, b.config.flush_length() + 4000))
    return b.fail("no alarm from the stuck chain");
  b.run(100);
  b.check(b.top->quiesce_req && (b.top->core_clock_enable & 0xF) == 0, "core not held after the failed flush");
  env.model.flush_failed(b.model.check_vector(stuck));
  env.model.block.mode = (env.access(false, kApbStatusLo).rdata >> 16) & 7;
  env.check_irq("alarm");
  env.check_status("after the failed flush");
  env.check_registers("after the failed flush");
  for (unsigned w = 0; w < b.config.mask_words(); w++) env.read(kApbBank + 4 * (kCfgCheckBase + w), "check vector");

  // a run with the chain repaired flushes the held core and releases it
  b.set_stuck({});
  env.clear_irq();
  env.write(kApbIrqEnable, kIrqAll, "enable all");
  if (!env.start_run()) return b.fail("run after the repair refused");
  env.finish_run("run after the repair");
  env.check_registers("after the repair");
}

// an event in the cycle of its clearing write is kept: with the abort-done
// event at a fixed distance from the abort, the clear is swept across it
void irq_clear_meets_event(Bench &b) {
  ApbEnv env(b);
  if (!env.boot(kLcManufacturing)) return;
  env.setup_lbist(random_seeds(b, 1), {2}, {}, lbist_length(b));
  env.write(kApbIrqEnable, 1u << kIrqAbortDone, "enable abort done");

  // the abort lands a fixed number of shifts into the entry flush
  auto run_and_abort = [&](long clear_offset, uint64_t &abort_end, uint64_t &rise) {
    env.clear_irq();
    if (!env.start_run()) return false;
    if (!b.run_until([&] { return env.lbist.entry_flush_shifts >= 100; }, 4000)) return false;
    const auto t = env.access(true, kApbCommand, kCommandAbort);
    abort_end = t.end;
    env.lbist.aborted();
    env.commit_pending = false;
    env.model.abort();
    const size_t rises = env.irq_rises.size();
    if (clear_offset >= 0) {
      // setup in the cycle before the target access phase
      b.run_until([&] { return b.cycle + 1 >= abort_end + uint64_t(clear_offset); }, 20000);
      env.master.queue.push_back(ApbMaster::Transfer{true, kApbIrqStatus, 1u << kIrqAbortDone});
    }
    b.run_until([&] { return b.pins.mission() && b.pins.mission_since > abort_end && env.master.idle(); }, 20000);
    b.run(10);
    rise = env.irq_rises.size() > rises ? env.irq_rises.back() : 0;
    env.model.block.flush_passed();
    return true;
  };

  uint64_t abort_end = 0, rise = 0;
  if (!run_and_abort(-1, abort_end, rise) || !rise) return b.fail("no abort-done interrupt to calibrate on");
  const long distance = long(rise - abort_end);
  std::printf("  [%s] abort-done interrupt %ld cycles after the abort\n", b.name.c_str(), distance);
  unsigned lost = 0;
  for (long offset = distance - 4; offset <= distance + 1; offset++) {
    uint64_t end = 0, seen = 0;
    if (!run_and_abort(offset, end, seen)) return b.fail("run for offset " + std::to_string(offset) + " failed");
    const auto &clear = env.master.finished.back();
    const long clear_at = long(clear.end - end);
    // the event must show on irq_o whatever the cycle of the clear
    if (!seen) {
      lost++;
      b.fail("abort-done event lost to a clear " + std::to_string(clear_at) + " cycles after the abort (event at " +
             std::to_string(distance) + ")");
    }
    const uint32_t status = env.access(false, kApbIrqStatus).rdata;
    std::printf("  [%s] clear at %ld: irq seen %d, status after %u\n", b.name.c_str(), clear_at, seen != 0, status);
    env.model.irq_status = status;
  }
  b.check(lost == 0, "events lost to clears");
}

// lifecycle advance

void lifecycle_advance_apb(Bench &b) {
  ApbEnv env(b);
  if (!env.boot(kLcManufacturing)) return;
  env.write(kApbLcAdvance, 0, "code 0");
  for (unsigned code : {1u, 2u, 3u}) {
    const size_t events = b.otp.events.size();
    env.write(kApbLcAdvance, code, "advance to " + std::to_string(code));
    // a second advance while the first programs
    env.write(kApbLcAdvance, 3, "advance while programming");
    if (!wait_otp_program(b, kOtpAdvance, 1u << (code - 1), events, 2000))
      return b.fail("advance word not programmed for code " + std::to_string(code));
    b.run(20);
    env.model.lc_programmed();
    env.check_status("after the advance to " + std::to_string(code));
    // the tap snapshot may trail by one crossing
    Status seen;
    b.wait_status([&](const Status &s) { return s.lifecycle == code; }, seen, 10);
    b.check_status("tap status after the advance to " + std::to_string(code));
    env.write(kApbLcAdvance, code, "same code again");
    if (code > 1) env.write(kApbLcAdvance, code - 1, "lower code");
  }
  b.check(b.otp.memory[kOtpAdvance] == 7, "advance word " + std::to_string(b.otp.memory[kOtpAdvance]));
  // the advance survives a reset
  env.assert_rst();
  b.run(5);
  b.release_rst();
  b.wait_boot();
  env.model.boot(b.otp.memory, false);
  env.check_status("after reset");
}

void lifecycle_advance_ends_grant(Bench &b) {
  ApbEnv env(b);
  if (!env.boot(kLcPersonalized)) return;
  if (!open_tap_session(env)) return;
  b.run(500);
  const size_t events = b.otp.events.size();
  b.pins.closing(~uint64_t(0));
  env.write(kApbLcAdvance, kLcField, "advance to field in a session");
  if (!wait_otp_program(b, kOtpAdvance, 2, events, 2000)) return b.fail("advance word not programmed");
  const uint64_t programmed = b.cycle;
  b.pins.closing(programmed + kCrossing);
  env.model.lc_programmed();
  if (!b.run_until([&] { return b.pins.mission() && b.pins.mission_since > programmed; }, env.abort_bound() + 4000))
    return b.fail("session did not end after the lifecycle change");
  const uint64_t took = b.pins.mission_since - programmed;
  std::printf("  [%s] mission %llu cycles after the advance program returned\n", b.name.c_str(),
              (unsigned long long)took);
  b.check(took <= env.abort_bound() + kCrossing, "lifecycle change to mission took " + std::to_string(took));
  b.pins.close();
  b.model.flush_passed();
  env.check_status("after the lifecycle change");
  check_tap_status(b, "tap status after the lifecycle change");
  // field allows level 1 only
  b.request_challenge(kLevelCompressed);
  b.run(400);
  StatusMask mask;
  mask.refusal = true;
  check_tap_status(b, "level 2 refused in the field", mask);
}

// a nonce drawn before a lifecycle change fails after it, and a new one passes
void advance_kills_nonce(Bench &b) {
  ApbEnv env(b);
  if (!env.boot(kLcManufacturing)) return;
  const Challenge before = b.request_challenge(kLevelCompressed);
  Challenge now;
  if (!b.poll_challenge(before.serial, now)) return b.fail("no nonce");
  const AesBlock tag = expected_response(b.model.personality().test_key, now.nonce, now.device_id,
                                         kLevelCompressed);
  const size_t events = b.otp.events.size();
  env.write(kApbLcAdvance, kLcPersonalized, "advance to personalized with a live nonce");
  if (!wait_otp_program(b, kOtpAdvance, 1, events, 2000)) return b.fail("advance word not programmed");
  env.model.lc_programmed();
  b.run(100);
  b.send_response(tag);
  b.check(!b.model.response(tag).pass, "model passes a nonce of the old lifecycle");
  b.run(800);
  b.check(b.pins.strobes == 0, "strobe after a response to a nonce of the old lifecycle");
  b.check_status("response to a nonce of the old lifecycle");
  if (!open_tap_session(env)) return;
  close_tap_session(env);
  b.check_status("end");
}

// concurrent requests

// a passing response to a new level-2 nonce, up to the cycle in which the
// pass bit of its attempt slot is programmed; before_grant runs on the models
// ahead of the grant
bool pass_level2_response(Bench &b, uint64_t &program, const std::function<void()> &before_grant = nullptr) {
  const Challenge before = b.request_challenge(kLevelCompressed);
  Challenge now;
  if (!b.poll_challenge(before.serial, now)) return false;
  const unsigned slot = parse_log(b.otp.memory, 64).next_slot;
  const AesBlock tag = expected_response(b.model.personality().test_key, now.nonce, now.device_id, kLevelCompressed);
  const size_t events = b.otp.events.size();
  b.send_response(tag);
  if (!b.run_until(
          [&] {
            for (size_t i = events; i < b.otp.events.size(); i++) {
              const auto &e = b.otp.events[i];
              if (!e.response && e.write && e.addr == log_word(slot) && (e.wdata & pass_bit(slot))) return true;
            }
            return false;
          },
          4000))
    return false;
  program = b.cycle;
  if (before_grant) before_grant();
  b.model.response(tag);
  b.pins.arm(kModeCompressed, b.model.tap_bank);
  return true;
}

// the run is swept over the cycles around the grant; the tap wins every time
void run_meets_grant(Bench &b) {
  ApbEnv env(b);
  if (!env.boot(kLcManufacturing)) return;
  b.otp.ready_probability = 1.0;
  env.setup_lbist(random_seeds(b, 1), {1}, {}, lbist_length(b));
  env.write(kApbIrqEnable, 1u << kIrqError, "enable error");
  b.configure_scan(kModeCompressed, lbist_length(b));

  // the grant comes a fixed distance after the pass-bit program returns
  uint64_t quiesce_rise = 0;
  auto grant = [&](long run_offset, long &grant_distance, const std::function<void()> &before_grant) {
    uint64_t program = 0;
    if (!pass_level2_response(b, program, before_grant)) return false;
    if (run_offset > -1000) {
      b.run_until([&] { return long(b.cycle + 1 - program) >= run_offset; }, 400);
      env.master.queue.push_back(ApbMaster::Transfer{true, kApbCommand, kCommandRun});
    }
    if (!b.run_until([&] { return bool(b.top->quiesce_req); }, 400)) return false;
    quiesce_rise = b.cycle;
    grant_distance = long(b.cycle - program);
    if (!b.wait_open(b.config.grant_to_open_limit() + 2000)) return false;
    b.model.opened(b.model.entry());
    return true;
  };

  long distance = 0;
  if (!grant(-1000, distance, nullptr)) return b.fail("calibration session did not open");
  std::printf("  [%s] quiesce_req %ld cycles after the pass-bit program was accepted\n", b.name.c_str(), distance);
  close_tap_session(env);
  for (long offset = distance - 6; offset <= distance + 1; offset++) {
    env.clear_irq();
    env.rises_at_run = env.irq_rises.size();
    // The run asks the mode controller in the cycle after the access phase of its write, two
    // cycles after the offset. The grant comes at most 2 cycles before quiesce_req rises, so a
    // run that asks 3 or more cycles before the rise finds the authenticator still checking the
    // RESPONSE (busy in the model), one that asks from the rise on finds the TAP as owner, and
    // the two cycles between may show either reason.
    const long ask = offset + 2 - distance;
    const bool run_first = ask <= -3;
    long seen = 0;
    if (!grant(offset, seen, [&] {
          if (run_first) env.model.run(true);
        }))
      return b.fail("session with the run at " + std::to_string(offset) + " did not open");
    const auto &run = env.master.finished.back();
    const std::string where = "run at offset " + std::to_string(offset);
    b.check(!run.error, "COMMAND run raised pslverr");
    b.check(long(run.end) + 1 - long(quiesce_rise) == ask, where + ": asks " +
                                                             std::to_string(long(run.end) + 1 - long(quiesce_rise)) +
                                                             " cycles from quiesce_req, planned " + std::to_string(ask));
    env.run_access = run.end;
    env.check_refused_run_bound(where, false);
    if (!run_first) env.model.run();
    const unsigned reason = (env.access(false, kApbResult).rdata & kResultRefusalMask) >> kResultRefusalShift;
    const bool either = ask == -2 || ask == -1;
    if (either && reason == ApbModel::refusal_code(ApbModel::Refuse::kBusy)) env.model.run_refusal_code = reason;
    std::printf("  [%s] %s: asks %ld cycles from quiesce_req, refusal %u\n", b.name.c_str(), where.c_str(), ask, reason);
    env.check_run_refusal(where);
    env.check_irq("run " + std::to_string(long(run.end) - long(b.cycle)) + " at offset " + std::to_string(offset));
    env.check_status("run at offset " + std::to_string(offset));
    b.check(b.pins.state() == PinChecker::kOpen && b.model.owner == kOwnerTap, "tap lost the resource");
    close_tap_session(env);
  }
}

void run_refusals(Bench &b) {
  ApbEnv env(b);
  if (!env.boot(kLcManufacturing)) return;
  // long enough for a challenge scan inside the run
  env.setup_lbist(random_seeds(b, 1), {30}, {}, lbist_length(b));
  env.write(kApbIrqEnable, 1u << kIrqError, "enable error");

  // challenge accepted, nonce not yet drawn
  b.entropy.stall_until = b.cycle + 40000;
  const Challenge before = b.request_challenge(kLevelCompressed);
  b.run(200);
  env.check_status("nonce pending");
  env.clear_irq();
  b.check(!env.start_run(false, ApbEnv::refusal_reads()), "model accepts a run with a nonce pending");
  env.check_refused_run_bound("run with a nonce pending", true);
  env.check_irq("run with a nonce pending");
  env.check_run_refusal("run with a nonce pending");
  b.check(b.pins.mission() && !b.top->quiesce_req, "run with a nonce pending left mission");

  // tap owns the resource
  b.entropy.stall_until = 0;
  Challenge now;
  if (!b.poll_challenge(before.serial, now)) return b.fail("no nonce");
  const AesBlock tag = expected_response(b.model.personality().test_key, now.nonce, now.device_id, kLevelCompressed);
  b.configure_scan(kModeCompressed, lbist_length(b));
  b.send_response(tag);
  b.model.response(tag);
  b.pins.arm(kModeCompressed, b.model.tap_bank);
  if (!b.wait_open(b.config.grant_to_open_limit() + 4000)) return b.fail("tap session did not open");
  b.model.opened(b.model.entry());
  env.clear_irq();
  // the reason changes in the cycle that sets the error bit
  b.check(!env.start_run(false, ApbEnv::refusal_reads(kApbResult)), "model accepts a run in a tap session");
  env.check_refused_run_bound("run in a tap session", true);
  env.check_irq("run in a tap session");
  env.check_status("run in a tap session");
  b.check(b.pins.state() == PinChecker::kOpen, "tap session ended by a refused run");
  close_tap_session(env);

  // a second run command and a challenge while the cpu owns the resource
  env.clear_irq();
  env.write(kApbIrqEnable, kIrqAll, "enable all");
  if (!env.start_run()) return b.fail("run refused");
  if (!b.run_until([&] { return env.lbist.entry_flush_shifts > 20; }, 4000)) return b.fail("run did not start");
  env.check_run_refusal("accepted run");
  env.access(true, kApbCommand, kCommandRun);
  b.check(!env.model.run(), "model accepts a second run command");
  env.read(kApbIrqStatus, "second run command");
  env.check_run_refusal("second run command");
  env.clear_irq();
  b.check(env.lbist.phase() == LbistMonitor::kEntryFlush, "second run command disturbed the flush");
  b.request_challenge(kLevelCompressed);
  b.run(100);
  b.check(!b.model.nonce_pending, "model accepts the challenge");
  b.read_status();
  const Status tap = b.read_status();
  b.check(tap.refusal == kRefuseOwned,
          "tap refusal " + std::to_string(tap.refusal) + " after a challenge in a cpu run");
  b.check(!tap.nonce_pending && !tap.granted, "challenge in a cpu run was served");
  // a level that the lifecycle does not allow either: ownership is the reason given
  b.request_challenge(kLevelAdvance);
  b.run(100);
  b.read_status();
  const Status advance = b.read_status();
  b.check(advance.refusal == kRefuseOwned,
          "tap refusal " + std::to_string(advance.refusal) + " after an advance challenge in a cpu run");
  env.finish_run("run with a refused run command and challenge");
  env.check_status("after the refused challenge");
  env.check_run_refusal("after the run");
}

// a run while a nonce waits for its response is accepted; the response in the
// run is refused without using a slot, and the same response opens the session
// after the run
void run_with_live_nonce(Bench &b) {
  ApbEnv env(b);
  if (!env.boot(kLcManufacturing)) return;
  // long enough for a response scan inside the run
  env.setup_lbist(random_seeds(b, 2), {40, 40}, {}, lbist_length(b));
  env.write(kApbIrqEnable, kIrqAll, "enable all");
  const Challenge before = b.request_challenge(kLevelCompressed);
  Challenge now;
  if (!b.poll_challenge(before.serial, now)) return b.fail("no nonce");
  env.clear_irq();
  if (!env.start_run()) return b.fail("model refuses a run with a live nonce");
  if (!b.run_until([&] { return env.lbist.committed(); }, b.config.flush_length() + 2000))
    return b.fail("run with a live nonce did not start");

  // response in the run
  const AesBlock tag = expected_response(b.model.personality().test_key, now.nonce, now.device_id, kLevelCompressed);
  b.configure_scan(kModeCompressed, lbist_length(b));
  const OtpImage log_before = b.otp.memory;
  b.send_response(tag);
  b.run(200);
  b.model.refusal = kRefuseOwned;
  b.check(env.lbist.phase() >= LbistMonitor::kShift && env.lbist.phase() <= LbistMonitor::kExitFlush,
          "response in the run ended it");
  StatusMask mask;
  mask.refusal = true;
  check_tap_status(b, "response in the run", mask);
  for (unsigned w = kOtpLog; w < kOtpLog + 4; w++)
    b.check(b.otp.memory[w] == log_before[w], "response in the run used an attempt slot");
  env.finish_run("run with a refused response");

  // the nonce is still live
  b.send_response(tag);
  b.model.response(tag);
  b.pins.arm(kModeCompressed, b.model.tap_bank);
  if (!b.wait_open(b.config.grant_to_open_limit() + 4000))
    return b.fail("response after the run did not open the session");
  b.model.opened(b.model.entry());
  check_tap_status(b, "tap session after the run");
  env.check_status("tap session after the run");
  close_tap_session(env);
}

// each side writes its own bank while the other side's transition runs
void bank_cross_writes(Bench &b) {
  ApbEnv env(b);
  if (!env.boot(kLcManufacturing)) return;
  const auto seeds = random_seeds(b, 2);
  env.setup_lbist(seeds, {2, 1}, {}, lbist_length(b));

  // apb writes during the tap's flush land in the cpu bank
  b.configure_scan(kModeCompressed, lbist_length(b) + 3);
  if (!b.authenticate(kLevelCompressed)) return;
  const uint64_t shifts = b.pins.shift_edges;
  if (!b.run_until([&] { return b.pins.shift_edges > shifts + 50; }, 4000)) return b.fail("tap flush did not start");
  env.bank_write(kCfgCountBase + 1, 2, "count during the tap flush");
  env.bank_write(kCfgScan, (lbist_length(b) + 1) | 12u << 16, "length during the tap flush");
  if (!b.wait_open(b.config.grant_to_open_limit() + 4000)) return b.fail("tap session did not open");
  b.model.opened(b.model.entry());
  env.read(kApbBank + 4 * kCfgScan, "cpu bank after the tap flush");
  b.run(2000);
  close_tap_session(env);

  // the locked cpu bank refuses writes from the run command to the commit,
  // also a write set up right after the command
  if (!env.start_run(false, {ApbMaster::Transfer{true, kApbBank + 4 * kCfgSeedBase, 0x12345678}}))
    return b.fail("run refused");
  const auto &next = env.master.finished.back();
  b.check(next.end == env.master.finished[env.master.finished.size() - 2].end + 2, "bank write not back to back");
  b.check(next.error, "bank write right after the run command landed");
  if (!b.run_until([&] { return env.lbist.entry_flush_shifts > 20; }, 4000)) return b.fail("cpu flush did not start");
  const uint32_t status = env.access(false, kApbStatusLo).rdata;
  if (!((status >> 14) & 1)) b.fail("cpu bank not locked in the entry flush");
  env.bank_write(kCfgSeedBase, 0x12345678, "write to the locked cpu bank");

  // config writes during the cpu's flush land in the tap bank
  b.config_write(kCfgScan, 20 | 12u << 16);
  b.model.config_write(kCfgScan, 20 | 12u << 16);
  b.config_write(kCfgSeedBase, 0x0BADC0DE);
  b.model.config_write(kCfgSeedBase, 0x0BADC0DE);
  b.check(env.lbist.phase() == LbistMonitor::kEntryFlush, "config writes came after the entry flush");
  env.finish_run("run with the cpu bank's settings");
  env.read(kApbBank + 4 * kCfgSeedBase, "seed after the refused write");
  uint32_t data = 0;
  if (b.config_read(kCfgScan, data))
    b.check(data == b.model.config_read(kCfgScan), "tap bank length written in the cpu flush");
  if (b.config_read(kCfgSeedBase, data))
    b.check(data == b.model.config_read(kCfgSeedBase), "tap bank seed written in the cpu flush");
  const Status tap = b.read_status();
  b.check(!tap.cfg_write_refused, "config write in the cpu flush refused");
  // the bank is writable again once the run has committed
  if (!env.start_run()) return b.fail("second run refused");
  if (!b.run_until([&] { return env.lbist.committed(); }, 4000)) return b.fail("second run did not commit");
  env.bank_write(kCfgSeedBase + 2, 0x55AA55AA, "write in the run after commit");
  env.finish_run("run with a bank write after its commit");
  env.read(kApbBank + 4 * (kCfgSeedBase + 2), "seed written after commit");
  env.check_status("end");
}

// cpu lbist is open with the tap locked by a key-store error
void run_tap_locked(Bench &b) {
  ApbEnv env(b);
  const unsigned t = b.config.rs_t;
  if (!env.boot(kLcField, [&](OtpImage &image) { corrupt_scan_key(image, t); })) return;
  env.check_registers("locked after boot");
  env.check_irq("alarm at boot");
  env.clear_irq();
  env.setup_lbist(random_seeds(b, 2), {2, 2}, {}, lbist_length(b));
  env.write(kApbIrqEnable, kIrqAll, "enable all");
  if (!env.start_run()) return b.fail("model refuses the run");
  if (!b.run_until([&] { return env.lbist.committed(); }, 4000)) return b.fail("run did not start");
  env.check_status("in the run with the tap locked");
  if (!b.run_until([&] { return env.lbist.phase() == LbistMonitor::kShift && env.lbist.seed() == 1; }, 4000))
    return b.fail("run did not reach seed 1");
  env.check_status("in the second seed with the tap locked");
  env.finish_run("run with the tap locked");
  env.check_registers("after the run");
}

// runs that the commit or the acknowledge refuses
void run_commit_refusals(Bench &b) {
  ApbEnv env(b);
  if (!env.boot(kLcReturned)) return;
  env.write(kApbIrqEnable, kIrqAll, "enable all");
  const auto seeds = random_seeds(b, 2);

  auto refused = [&](const std::string &name) {
    env.clear_irq();
    const uint64_t shifts = b.pins.shift_edges;
    const uint64_t start = b.cycle;
    if (!env.start_run()) return b.fail(name + ": run refused at the start");
    if (!b.run_until([&] { return b.pins.mission() && b.pins.mission_since > start; }, b.config.flush_length() + 2000))
      return b.fail(name + ": no mission after the refused commit");
    b.run(40);
    env.model.commit();
    b.check(b.pins.shift_edges >= shifts + b.config.flush_length(), name + ": no flush before the commit");
    env.check_irq(name);
    env.check_status(name);
    env.read(kApbResult, name);
  };

  // the cpu bank selects another mode
  env.setup_lbist(seeds, {2, 2}, {}, lbist_length(b));
  env.bank_write(kCfgMode, kModeCompressed, "compressed scan");
  refused("mode compressed scan");
  env.bank_write(kCfgMode, kModeLbist, "lbist");

  // seed-table rules
  env.bank_write(kCfgLbist, 0, "no seeds");
  refused("no seeds in use");
  env.bank_write(kCfgLbist, 17, "17 seeds");
  refused("17 seeds in use");
  env.bank_write(kCfgLbist, 2, "two seeds");
  env.bank_write(kCfgCountBase, 0, "count 0");
  env.bank_write(kCfgCountBase + 1, 0, "count 0");
  refused("no patterns");
  env.bank_write(kCfgCountBase, 1u << 20, "count 2^20");
  env.bank_write(kCfgCountBase + 1, 1, "count 1");
  refused("one pattern above 2^20");
  env.bank_write(kCfgCountBase, 2, "count 2");
  env.bank_write(kCfgSeedBase + 2, 0, "zero seed");
  env.bank_write(kCfgSeedBase + 3, 0, "zero seed");
  refused("zero seed");

  // the acknowledge never comes
  env.setup_lbist(seeds, {2, 2}, {}, lbist_length(b));
  b.top->quiesce_ack_block = 1;
  env.clear_irq();
  if (!env.start_run()) return b.fail("run refused");
  env.lbist.off();
  env.commit_pending = false;
  const uint64_t shifts = b.pins.shift_edges;
  b.run(400);
  b.top->quiesce_ack_block = 0;
  b.check(b.pins.mission(), "core not in mission after the timeout");
  b.check(b.pins.shift_edges == shifts, "flush after a quiesce timeout");
  env.model.quiesce_timed_out();
  env.check_irq("quiesce timeout");
  env.check_status("quiesce timeout");
  env.check_registers("quiesce timeout");

  // a valid table runs after the refusals
  env.clear_irq();
  if (!env.start_run()) return b.fail("valid run refused");
  env.finish_run("valid run after the refusals");
  env.check_registers("end");
}

// tap and apb aborts of one session a few cycles apart: one abort runs
void tap_and_apb_abort(Bench &b) {
  ApbEnv env(b);
  if (!env.boot(kLcManufacturing)) return;
  env.write(kApbIrqEnable, 1u << kIrqAbortDone, "enable abort done");
  for (int wait : {-1, 0, 8, 16}) {
    env.clear_irq();
    if (!open_tap_session(env)) return;
    b.run(300);
    b.config_op(kCfgOpAbort, 0, 0, false);
    // queued before the update, the apb access ends while the tap enters update-dr
    const size_t before = env.master.finished.size();
    if (wait < 0) env.master.queue.push_back(ApbMaster::Transfer{true, kApbCommand, kCommandAbort});
    b.dr_update();
    const uint64_t update = b.last_update;
    b.pins.closing(update + kCrossing);
    if (wait >= 0) {
      b.run(wait);
      env.master.queue.push_back(ApbMaster::Transfer{true, kApbCommand, kCommandAbort});
    }
    if (!b.run_until([&] { return env.master.finished.size() > before; }, 100))
      return b.fail("apb abort never completed");
    const auto &t = env.master.finished.back();
    const std::string where = "apb abort " + std::to_string(long(t.end) - long(update)) + " cycles after update-dr";
    if (t.error) b.fail(where + ": COMMAND abort raised pslverr");
    env.model.abort();
    if (!b.run_until([&] { return b.pins.mission() && b.pins.mission_since > update; }, env.abort_bound() + 4000))
      return b.fail(where + ": no mission");
    const uint64_t took = b.pins.mission_since - update;
    b.check(took <= env.abort_bound() + kCrossing, where + ": mission after " + std::to_string(took) + " cycles");
    b.pins.close();
    b.model.flush_passed();
    env.model.raise(kIrqAbortDone);
    // a second abort would quiesce and flush again
    const uint64_t shifts = b.pins.shift_edges;
    b.run(b.config.flush_length() + 400);
    b.check(b.pins.shift_edges == shifts && b.pins.mission(), where + ": a second abort ran");
    env.check_irq(where);
    env.check_status(where);
  }
}

// FAULT and the alarm interrupt for an OTP error at boot and an entropy repetition run
void fault_sources(Bench &b) {
  ApbEnv env(b);
  b.otp.error_request = 5;
  if (!env.boot(kLcManufacturing)) return;
  b.check(env.model.otp_error && !env.model.record_error, "the boot image has an uncorrectable record");
  env.check_registers("otp error at boot");
  env.check_irq("otp error at boot");

  b.otp.error_request = -1;
  b.otp.accepted = 0;
  // a word already raised is taken first, so the run repeats it
  const std::vector<uint32_t> raised = b.entropy.offer(b, {});
  const uint32_t word = raised.empty() ? 0x5A5A1234 : raised.front();
  std::vector<uint32_t> words(raised.empty() ? 6 : 5, word);
  words.push_back(0x11111111);
  b.entropy.offer(b, words);
  if (!env.boot(kLcManufacturing)) return;
  env.write(kApbIrqEnable, 1u << kIrqAlarm, "enable alarm");
  const Challenge before = b.request_challenge(kLevelCompressed);
  Challenge now;
  if (!b.poll_challenge(before.serial, now)) return b.fail("no nonce after the repetition run");
  b.check(b.model.entropy_alarm && b.top->alarm_o, "no entropy alarm");
  env.model.raise(kIrqAlarm);
  env.check_registers("entropy repetition run");
  env.check_irq("entropy repetition run");
}

// run and abort in one write, a second abort while one runs, and irq_o timing
void abort_commands(Bench &b) {
  ApbEnv env(b);
  if (!env.boot(kLcManufacturing)) return;
  env.setup_lbist(random_seeds(b, 1), {20}, {}, lbist_length(b));

  // irq_o follows an enable write by the time the next access is decoded
  env.abort_run("abort with nothing to abort");
  const auto enable = env.access(true, kApbIrqEnable, 1u << kIrqAbortDone);
  env.model.irq_enable = 1u << kIrqAbortDone;
  const uint64_t written = enable.end;
  b.run_until([&] { return bool(b.top->irq_o); }, 8);
  std::printf("  [%s] irq_o rose %llu cycles after the enable write\n", b.name.c_str(),
              (unsigned long long)(b.cycle - written));
  b.check(b.top->irq_o && b.cycle - written <= 1, "irq_o late after the enable write");
  env.clear_irq();
  b.run(1);
  b.check(!b.top->irq_o, "irq_o high after the clear");

  // run and abort in one write: the abort wins and no run starts
  env.access(true, kApbCommand, kCommandRun | kCommandAbort);
  env.model.raise(kIrqAbortDone);
  b.run(100);
  b.check(b.pins.mission() && !b.top->quiesce_req, "run and abort in one write started a run");
  env.check_irq("run and abort in one write");
  env.check_status("run and abort in one write");
  env.clear_irq();

  // a second abort while the first runs is ignored
  if (!env.start_run()) return b.fail("run refused");
  if (!b.run_until([&] { return env.lbist.committed() && env.lbist.pattern() == 2; }, 20000))
    return b.fail("run did not reach its third pattern");
  const size_t rises = env.irq_rises.size();
  env.abort_run("first abort");
  env.clear_irq();
  b.check(env.irq_rises.size() == rises + 1, "abort-done raised more than once");
  // an abort while the first one flushes
  if (!env.start_run()) return b.fail("second run refused");
  if (!b.run_until([&] { return env.lbist.committed(); }, 20000)) return b.fail("second run did not start");
  const auto first = env.access(true, kApbCommand, kCommandAbort);
  env.lbist.aborted();
  env.commit_pending = false;
  env.model.abort();
  b.run(200);
  const auto second = env.access(true, kApbCommand, kCommandAbort);
  b.check(!first.error && !second.error, "abort raised pslverr");
  if (!b.run_until([&] { return b.pins.mission() && b.pins.mission_since > first.end; }, env.abort_bound() + 2000))
    return b.fail("no mission after two aborts");
  b.check(b.pins.mission_since - first.end <= env.abort_bound(),
          "two aborts took " + std::to_string(b.pins.mission_since - first.end));
  b.model.flush_passed();
  env.model.raise(kIrqAbortDone);
  const uint64_t shifts = b.pins.shift_edges;
  b.run(b.config.flush_length() + 400);
  b.check(b.pins.shift_edges == shifts && b.pins.mission(), "the second abort ran a flush of its own");
  env.check_irq("two aborts");
  env.check_status("two aborts");
}

// an apb abort swept over the cycles around a tap grant: an abort that
// reaches the block once quiesce_req has risen ends the new session
void abort_meets_grant(Bench &b) {
  ApbEnv env(b);
  if (!env.boot(kLcManufacturing)) return;
  b.otp.ready_probability = 1.0;
  env.write(kApbIrqEnable, 1u << kIrqAbortDone, "enable abort done");
  b.configure_scan(kModeCompressed, lbist_length(b));
  long distance = -1;
  for (long offset = -1000; distance < 0 || offset <= distance + 3; offset = offset < 0 ? distance - 7 : offset + 1) {
    env.clear_irq();
    uint64_t program = 0;
    if (!pass_level2_response(b, program)) return b.fail("no nonce or no pass-bit program");
    const uint64_t rise_before = b.pins.last_quiesce_rise;
    if (offset < 0) {
      // calibration without an abort
      if (!b.run_until([&] { return b.pins.last_quiesce_rise != rise_before; }, 400)) return b.fail("no grant");
      distance = long(b.pins.last_quiesce_rise - program);
      std::printf("  [%s] quiesce_req rises %ld cycles after the pass-bit program\n", b.name.c_str(), distance);
      if (!b.wait_open(b.config.grant_to_open_limit() + 2000)) return b.fail("calibration session did not open");
      b.model.opened(b.model.entry());
      close_tap_session(env);
      continue;
    }
    b.run_until([&] { return long(b.cycle + 2 - program) >= offset; }, 400);
    const auto t = env.access(true, kApbCommand, kCommandAbort);
    const bool after_rise = b.pins.last_quiesce_rise != rise_before && b.pins.last_quiesce_rise <= t.end;
    b.run(b.config.grant_to_open_limit() + 600);
    const bool opened = b.pins.state() == PinChecker::kOpen;
    std::printf("  [%s] abort %ld cycles after the pass-bit program (quiesce_req %s): session %s\n", b.name.c_str(),
                long(t.end - program), after_rise ? "high" : "low", opened ? "open" : "aborted");
    if (after_rise && opened) b.fail("abort after quiesce_req rose left the session open");
    env.model.raise(kIrqAbortDone);
    env.check_irq("abort at " + std::to_string(offset));
    if (opened) {
      b.model.opened(b.model.entry());
      close_tap_session(env);
    } else {
      b.check(b.pins.mission(), "not in mission after the abort");
      b.pins.close();
      b.model.abort();
      b.model.flush_passed();
    }
    env.check_status("abort at " + std::to_string(offset));
  }
}

// an otp error on the advance program: no new lifecycle, key-store error,
// alarm and a locked tap, and the next advance goes through
void lifecycle_advance_otp_error(Bench &b) {
  ApbEnv env(b);
  if (!env.boot(kLcManufacturing)) return;
  env.write(kApbIrqEnable, 1u << kIrqAlarm, "enable alarm");
  b.otp.error_request = long(b.otp.accepted);
  const size_t events = b.otp.events.size();
  env.write(kApbLcAdvance, kLcPersonalized, "advance with an otp error");
  if (!wait_otp_program(b, kOtpAdvance, 1, events, 2000)) return b.fail("advance word not programmed");
  b.run(40);
  b.check(b.otp.memory[kOtpAdvance] == 0, "advance bit set by a failed program");
  env.model.lc_failed();
  env.check_registers("after the failed advance");
  env.check_irq("after the failed advance");
  check_tap_status(b, "tap status after the failed advance");

  const size_t again = b.otp.events.size();
  env.write(kApbLcAdvance, kLcPersonalized, "advance after the failed one");
  if (!wait_otp_program(b, kOtpAdvance, 1, again, 2000)) return b.fail("second advance not programmed");
  b.run(40);
  env.model.lc_programmed();
  env.check_status("after the second advance");
}

// accesses while the system boots after rst_n
void apb_during_boot(Bench &b) {
  ApbEnv env(b);
  if (!env.boot(kLcManufacturing)) return;
  env.assert_rst();
  b.run(5);
  b.release_rst();
  b.run(4);
  const uint32_t status = env.access(false, kApbStatusLo).rdata;
  b.check(!(status & 1) && (status & 2), "status during boot " + std::to_string(status & 3));
  if (status & 1) return b.fail("boot already over");
  env.write(kApbIrqEnable, 1u << kIrqError, "enable error in boot");
  b.check(!env.start_run(), "model accepts a run during boot");
  env.write(kApbLcAdvance, kLcPersonalized, "advance during boot");
  env.bank_write(kCfgSeedBase, 0xC0FFEE11, "bank write during boot");
  env.read(kApbIrqStatus, "run during boot");
  env.check_run_refusal("run during boot");
  b.wait_boot();
  env.model.boot(b.otp.memory, false);
  b.check(b.pins.mission(), "core not released after boot");
  env.check_registers("after boot");
  env.read(kApbBank + 4 * kCfgSeedBase, "bank word written during boot");
  env.check_irq("after boot");
}

// an apb abort ends a tap session and its grant
void apb_abort_tap_session(Bench &b) {
  ApbEnv env(b);
  if (!env.boot(kLcReturned)) return;
  env.write(kApbIrqEnable, 1u << kIrqAbortDone, "enable abort done");
  if (!open_tap_session(env)) return;
  const uint64_t patterns = b.pins.patterns;
  if (!b.run_until([&] { return b.pins.patterns > patterns && b.pins.phase() == 3; }, 40000))
    return b.fail("session did not reach a shift tick");
  env.abort_run("apb abort of a tap session");
  env.check_irq("apb abort of a tap session");
  env.check_status("apb abort of a tap session");
  check_tap_status(b, "tap status after the apb abort");
  // no grant is left to apply under
  b.config_op(kCfgOpApply, 0, 0);
  b.model.refusal = kRefuseNoGrant;
  b.run(200);
  StatusMask mask;
  mask.refusal = true;
  check_tap_status(b, "apply after the apb abort", mask);
  b.check(b.pins.mission(), "apply after the apb abort left mission");
}

// RESULT shows a tap-owned run, which raises no done interrupt; a tap abort
// leaves a cpu run alone
void result_of_tap_run(Bench &b) {
  ApbEnv env(b);
  if (!env.boot(kLcField)) return;
  env.write(kApbIrqEnable, kIrqAll, "enable all");
  const std::vector<uint64_t> seeds = random_seeds(b, 1);
  const unsigned length = lbist_length(b);
  for (auto [address, data] : std::vector<std::pair<unsigned, uint32_t>>{{kCfgScan, length | 12u << 16},
                                                                         {kCfgLbist, 1},
                                                                         {kCfgSeedBase, uint32_t(seeds[0])},
                                                                         {kCfgSeedBase + 1, uint32_t(seeds[0] >> 32)},
                                                                         {kCfgCountBase, 3},
                                                                         {kCfgMode, kModeLbist}}) {
    b.config_write(address, data);
    b.model.config_write(address, data);
  }
  env.lbist.arm(LbistPlan::from_bank(b.model.tap_bank, b.config.num_chains), b.config);
  if (!b.authenticate(kLevelLbist)) return;
  if (!b.run_until([&] { return env.lbist.phase() == LbistMonitor::kDone; }, 40000))
    return b.fail("tap run did not end, monitor in " + std::string(LbistMonitor::phase_name(env.lbist.phase())));
  b.run(40);
  b.pins.close();
  b.model.opened(b.model.entry());
  const LbistPlan plan = LbistPlan::from_bank(b.model.tap_bank, b.config.num_chains);
  b.model.lbist_finished(env.lbist.signatures.size() == 1 && env.lbist.signatures[0] == plan.signatures[0], 0,
                         plan.cores(0, b.config.num_cores));
  b.model.flush_passed();
  env.check_registers("after the tap run");
  env.check_irq("after the tap run");

  // the grant outlives the run until the tap aborts it
  b.config_op(kCfgOpAbort, 0, 0);
  b.model.abort();
  b.run(200);
  check_tap_status(b, "tap abort after the run");

  // config abort while the cpu owns the resource
  env.setup_lbist(seeds, {30}, {}, length);
  if (!env.start_run()) return b.fail("run refused");
  if (!b.run_until([&] { return env.lbist.committed(); }, 4000)) return b.fail("run did not start");
  b.config_op(kCfgOpAbort, 0, 0);
  b.run(100);
  b.check(env.lbist.phase() >= LbistMonitor::kShift && env.lbist.phase() <= LbistMonitor::kUnload,
          "a tap abort ended the cpu run");
  env.finish_run("run after a tap abort");
  env.check_registers("after the cpu run");
}

// a run command issued as soon as the done or abort-done interrupt rises is accepted
void run_from_interrupt(Bench &b) {
  ApbEnv env(b);
  if (!env.boot(kLcManufacturing)) return;
  env.setup_lbist(random_seeds(b, 2), {2, 1}, {}, lbist_length(b));
  write_signatures(env, model_signatures(env));
  env.write(kApbIrqEnable, kIrqAll, "enable all");

  // the run command set up in the cycle after irq_o rises
  auto run_on_rise = [&](const std::string &where) {
    const size_t rises = env.irq_rises.size();
    if (!b.run_until([&] { return env.irq_rises.size() > rises; }, env.run_budget())) {
      b.fail(where + ": no interrupt");
      return false;
    }
    const size_t before = env.master.finished.size();
    env.master.queue.push_back(ApbMaster::Transfer{true, kApbCommand, kCommandRun});
    env.master.queue.push_back(ApbMaster::Transfer{true, kApbIrqStatus, kIrqAll});
    b.run_until([&] { return env.master.finished.size() >= before + 2; }, 20);
    std::printf("  [%s] %s: run command %llu cycles after irq_o rose\n", b.name.c_str(), where.c_str(),
                (unsigned long long)(env.master.finished[before].end - env.irq_rises.back()));
    return true;
  };

  if (!env.start_run()) return b.fail("first run refused");
  if (!run_on_rise("after done")) return;
  // the first run ended with the done interrupt, and the second started
  if (env.lbist.phase() != LbistMonitor::kDone) return b.fail("first run not over at its interrupt");
  env.model.finished(env.lbist.signatures);
  env.model.reached_mission();
  env.model.irq_status = 0;
  const LbistPlan plan = LbistPlan::from_bank(env.model.cpu_bank, b.config.num_chains);
  b.check(env.model.run(), "model refuses the second run");
  env.lbist.arm(plan, b.config);
  env.commit_pending = true;
  env.rises_at_run = env.irq_rises.size();
  if (!b.run_until([&] { return env.lbist.committed(); }, 4000))
    return b.fail("run after the done interrupt did not start");

  // abort it and start again from the abort-done interrupt
  env.clear_irq();
  env.access(true, kApbCommand, kCommandAbort);
  env.lbist.aborted();
  env.commit_pending = false;
  env.model.abort();
  if (!run_on_rise("after abort done")) return;
  b.model.flush_passed();
  env.model.irq_status = 0;
  b.check(env.model.run(), "model refuses the third run");
  env.lbist.arm(plan, b.config);
  env.commit_pending = true;
  env.rises_at_run = env.irq_rises.size();
  env.finish_run("run after the abort-done interrupt");
  b.check(env.model.block.lbist_pass, "model expects a failure");
  env.check_registers("end");
}

// a cpu run with the slow-flush bit: both flushes at the shift rate, and an
// abort in the entry flush within the slow bound
void scheduler_slow_flush(Bench &b) {
  ApbEnv env(b);
  if (!env.boot(kLcManufacturing)) return;
  env.setup_lbist(random_seeds(b, 2), {2, 1}, {}, lbist_length(b));
  write_signatures(env, model_signatures(env));
  env.bank_write(kCfgMode, kModeLbist | 8, "lbist with the slow flush");
  env.write(kApbIrqEnable, kIrqAll, "enable all");
  const uint64_t slow = uint64_t(b.config.flush_length()) * b.config.shift_div;
  if (!env.start_run()) return b.fail("run refused");
  const uint64_t start = b.cycle;
  if (!b.run_until([&] { return env.lbist.committed(); }, slow + 2000)) return b.fail("slow run did not start");
  std::printf("  [%s] first run shift %llu cycles after the run command\n", b.name.c_str(),
              (unsigned long long)(b.cycle - start));
  b.check(b.cycle - start >= slow, "entry flush faster than the shift rate");
  env.finish_run("run with the slow flush");
  b.check(env.model.block.lbist_pass, "model expects a failure");

  // abort in the slow entry flush
  env.clear_irq();
  if (!env.start_run()) return b.fail("second run refused");
  if (!b.run_until([&] { return env.lbist.entry_flush_shifts > b.config.flush_length() / 2; }, slow + 2000))
    return b.fail("second run did not reach the middle of its flush");
  const auto t = env.access(true, kApbCommand, kCommandAbort);
  env.lbist.aborted();
  env.commit_pending = false;
  env.model.abort();
  if (!b.run_until([&] { return b.pins.mission() && b.pins.mission_since > t.end; }, slow + 2000))
    return b.fail("abort in the slow flush did not reach mission");
  const uint64_t took = b.pins.mission_since - t.end;
  std::printf("  [%s] abort in the slow flush: mission after %llu cycles\n", b.name.c_str(), (unsigned long long)took);
  b.check(took <= slow + 32, "abort in the slow flush took " + std::to_string(took));
  b.model.flush_passed();
  env.model.raise(kIrqAbortDone);
  b.run(20);
  env.check_irq("abort in the slow flush");
  env.check_status("abort in the slow flush");
}

// random register accesses, runs with valid and refused tables, aborts at
// random points and interrupt changes, on a fixed seed
void apb_random(Bench &b) {
  ApbEnv env(b);
  b.otp.ready_probability = 0.3 + 0.6 * b.uniform();
  const unsigned lifecycle = unsigned(b.rng() % 4);
  if (!env.boot(lifecycle)) return;
  env.write(kApbIrqEnable, uint32_t(b.rng()) & kIrqAll, "random enable");

  // the register and bank addresses, holes and unaligned ones included
  std::vector<unsigned> addresses{kApbId,    kApbStatusLo, kApbStatusHi, kApbIrqStatus, kApbIrqEnable, kApbResult,
                                  kApbFault, 0x024,        0x3FC,        0x7C0,         0x402,         0x011};
  std::vector<unsigned> mapped;
  for (unsigned w = 0; w < 0xF0; w++) {
    addresses.push_back(kApbBank + 4 * w);
    if (env.model.mapped(kApbBank + 4 * w)) mapped.push_back(kApbBank + 4 * w);
  }

  auto random_table = [&](bool valid) {
    const unsigned seeds = 1 + b.rng() % 3;
    std::vector<uint64_t> table = random_seeds(b, seeds);
    std::vector<uint32_t> counts;
    for (unsigned i = 0; i < seeds; i++) counts.push_back(b.rng() % 4);
    if (valid && counts[0] + (seeds > 1 ? counts[1] : 0) + (seeds > 2 ? counts[2] : 0) == 0) counts[0] = 1;
    if (!valid) {
      // one of the seed-table faults
      switch (b.rng() % 3) {
        case 0:
          std::fill(counts.begin(), counts.end(), 0);
          break;
        case 1:
          table[b.rng() % seeds] = 0;
          break;
        default:
          counts[0] = (1u << 20) + 1;
      }
    }
    env.setup_lbist(table, counts, {}, lbist_length(b) + b.rng() % 4, uint32_t(b.rng()));
    const uint32_t timing = unsigned(b.rng() % 7) | unsigned(b.rng() % 4) << 8 | 64u << 16;
    env.bank_write(kCfgTiming, timing, "random timing");
    if (valid && b.rng() % 2) write_signatures(env, model_signatures(env));
  };

  std::map<std::string, unsigned> done;
  for (int step = 0; step < 24 && b.errors == 0; step++) {
    const unsigned op = b.rng() % 7;
    if (op == 0 || op == 5) {
      for (int n = 0; n < 12; n++) {
        const unsigned addr = b.rng() % 2 ? mapped[b.rng() % mapped.size()] : addresses[b.rng() % addresses.size()];
        const unsigned prot = std::vector<unsigned>{0, 0, 0, 1, 4, 5, 2, 6}[b.rng() % 8];
        if (b.rng() % 2)
          env.write(addr, uint32_t(b.rng()), "random write", unsigned(b.rng() % 16), prot);
        else
          env.read(addr, "random read", prot);
        done[env.master.finished.back().error ? "refused accesses" : "accesses"]++;
      }
    } else if (op == 1 || op == 2) {
      const bool valid = b.rng() % 5 != 0;
      random_table(valid);
      const uint64_t start = b.cycle;
      if (!env.start_run()) {
        b.fail("random run refused");
        break;
      }
      if (!valid) {
        if (!b.run_until([&] { return b.pins.mission() && b.pins.mission_since > start; },
                         b.config.flush_length() + 2000))
          return b.fail("refused run did not return to mission");
        b.run(40);
        env.model.commit();
        done["refused tables"]++;
      } else if (op == 2) {
        // abort somewhere before the exit flush, or let the run end
        b.run(b.rng() % (b.config.flush_length() + 1500));
        const LbistMonitor::Phase phase = env.lbist.phase();
        if (phase >= LbistMonitor::kExitFlush) {
          env.finish_run("random run");
          done["runs"]++;
        } else {
          env.abort_run("random abort in " + std::string(LbistMonitor::phase_name(phase)));
          done[std::string("aborts in ") + LbistMonitor::phase_name(phase)]++;
        }
      } else {
        env.finish_run("random run");
        done["runs"]++;
      }
      env.check_status("after random run " + std::to_string(step));
      env.read(kApbResult, "after random run " + std::to_string(step));
    } else if (op == 6) {
      // a tap session, ended by the tap or by the apb
      if (lifecycle == kLcField) continue;
      if (!open_tap_session(env)) break;
      b.run(b.rng() % 3000);
      if (b.rng() % 2) {
        close_tap_session(env);
        done["tap sessions aborted by the tap"]++;
      } else {
        env.abort_run("random apb abort of a tap session");
        done["tap sessions aborted by the apb"]++;
      }
      env.check_status("after random tap session " + std::to_string(step));
    } else if (op == 3) {
      env.write(kApbIrqEnable, uint32_t(b.rng()), "random enable");
      env.write(kApbIrqStatus, uint32_t(b.rng()), "random clear");
      env.check_irq("random interrupt step " + std::to_string(step));
    } else {
      env.check_registers("random step " + std::to_string(step));
      env.check_irq("random step " + std::to_string(step));
    }
  }
  env.check_registers("end of the random run");
  std::string summary;
  for (const auto &[what, count] : done) summary += " " + std::to_string(count) + " " + what + ",";
  std::printf("  [%s]%s\n", b.name.c_str(), summary.c_str());
}

// a fresh part once the attempt log runs low: the testbench clears the log,
// which no program can do, and the block boots again with the same enables
bool refresh_attempt_log(ApbEnv &env) {
  Bench &b = env.b;
  if (parse_log(b.otp.memory, b.config.attempt_slots).next_slot + 4 < b.config.attempt_slots) return false;
  for (unsigned w = 0; w < 4; w++) b.otp.memory[kOtpLog + w] = 0;
  const uint32_t enable = env.model.irq_enable;
  env.assert_rst();
  b.run(5);
  b.release_rst();
  if (!b.wait_boot()) return true;
  env.model.boot(b.otp.memory, false);
  env.write(kApbIrqEnable, enable, "enables after the new log");
  return true;
}

void print_cover(Bench &b, const std::map<std::string, unsigned> &hit, const std::string &kind,
                 const std::vector<std::string> &wanted) {
  for (const std::string &phase : wanted) {
    const auto it = hit.find(phase);
    const unsigned count = it == hit.end() ? 0 : it->second;
    std::printf("  [%s] cover %s in %s: %u\n", b.name.c_str(), kind.c_str(), phase.c_str(), count);
    b.check(count > 0, "cover point " + kind + " in " + phase + " not hit");
  }
}

// APB aborts of a TAP compressed session in every phase and of a full-scan
// session in a shift tick and its capture phase, and a CONFIG abort in the
// flush check. The phase of an APB abort is the one in the cycle that ends its
// access, and a launch pulse that loses its capture pulse counts as well.
void abort_sources_compressed(Bench &b) {
  ApbEnv env(b);
  if (!env.boot(kLcReturned)) return;
  env.write(kApbIrqEnable, 1u << kIrqAbortDone, "enable abort done");
  auto watch = std::make_shared<SessionWatch>();
  auto log = std::make_shared<PhaseLog>();
  b.monitors.push_back([watch, log](Bench &bench) {
    watch->sample(bench);
    std::string label = watch->entry_label(bench);
    if (label.empty())
      label = watch->capturing ? (watch->pulses % 2 ? "launch-capture" : "capture") : bench.pins.phase_name();
    log->record(bench.cycle, label);
  });
  const unsigned length = lbist_length(b);
  const unsigned m = b.config.chains_per_channel();
  const unsigned fill = b.config.min_fill();
  std::map<std::string, unsigned> apb_hit, tap_hit;

  unsigned mode = kModeCompressed;
  std::map<std::string, unsigned> full_hit;

  auto apb_abort = [&](const std::string &aim, const std::function<bool()> &point, unsigned delay) {
    if (refresh_attempt_log(env) || b.model.tap_bank.chain_length() != length || b.model.tap_bank.mode() != mode)
      b.configure_scan(mode, length);
    env.clear_irq();
    if (!b.authenticate(scan_level(mode))) return false;
    if (!b.run_until(point, 60000)) {
      b.fail("apb abort aimed at " + aim + ": point not reached, " + b.read_status().describe());
      return false;
    }
    b.run(delay);
    if (b.pins.state() == PinChecker::kOpen) b.model.opened(b.model.entry());
    const uint64_t shifts = b.pins.shift_edges;
    watch->launch_cut = false;
    if (!env.abort_run("apb abort aimed at " + aim)) return false;
    const std::string landed = log->at(env.abort_end);
    const uint64_t took = b.pins.mission_since - env.abort_end;
    std::map<std::string, unsigned> &hit = mode == kModeFull ? full_hit : apb_hit;
    hit[landed]++;
    if (watch->launch_cut && landed != "launch-capture") hit["launch-capture"]++;
    std::printf("  [%s] apb abort aimed at %s landed in %s%s, mission after %llu cycles\n", b.name.c_str(),
                aim.c_str(), landed.c_str(),
                watch->launch_cut ? (", launch of group " + std::to_string(watch->launch_cut_group) +
                                     " without its capture").c_str()
                                  : "",
                (unsigned long long)took);
    if (landed == "acknowledge")
      b.check(b.pins.shift_edges == shifts, "flush ran after an apb abort before the acknowledge");
    env.check_irq("apb abort in " + landed);
    env.check_status("apb abort in " + landed);
    check_tap_status(b, "tap status after an apb abort in " + landed);
    return true;
  };

  // waiting for the acknowledge
  b.top->quiesce_ack_block = 1;
  apb_abort("acknowledge", [&] { return bool(b.top->quiesce_req); }, 2);
  b.top->quiesce_ack_block = 0;
  apb_abort("dead cycles", [&] { return b.top->quiesce_req && b.top->quiesce_ack && watch->flush_shifts == 0; }, 0);
  const uint64_t half = b.config.max_chain_len / 2;
  apb_abort("flush", [&] { return watch->flush_shifts > half; }, 0);
  apb_abort("verify", [&] { return watch->flush_shifts > b.config.max_chain_len + 16; }, 0);
  apb_abort("mask", [&] { return b.pins.state() == PinChecker::kOpen && b.pins.tick_in_pattern() == 2; }, 0);
  apb_abort("fill", [&] { return b.pins.state() == PinChecker::kOpen && b.pins.tick_in_pattern() == m + 2; }, 0);
  apb_abort("shift", [&] { return b.pins.state() == PinChecker::kOpen && b.pins.tick_in_pattern() == m + fill + 2; },
            0);
  // the access ends at points over the capture phase of the first pattern
  for (unsigned delay = 0; delay < 24 && !(apb_hit["capture"] && apb_hit["launch-capture"]); delay++)
    if (!apb_abort("capture",
                   [&] { return watch->capturing && b.cycle == watch->capture_start + 1; },
                   delay))
      return;

  // a CONFIG abort whose delivery window lies inside the flush check
  if (refresh_attempt_log(env)) b.configure_scan(kModeCompressed, length);
  const Challenge before = b.request_challenge(kLevelCompressed);
  Challenge now;
  if (!b.poll_challenge(before.serial, now)) return b.fail("no nonce");
  const AesBlock tag =
      expected_response(b.model.personality().test_key, now.nonce, now.device_id, kLevelCompressed);
  b.send_response(tag);
  b.model.response(tag);
  b.pins.arm(kModeCompressed, b.model.tap_bank);
  const double ready = b.otp.ready_probability;
  b.otp.ready_probability = 0;
  b.config_op(kCfgOpAbort, 0, 0, false);
  b.otp.ready_probability = ready;
  if (!b.run_until([&] { return watch->flush_shifts > b.config.max_chain_len + 4; }, 40000))
    return b.fail("flush check of the tap abort not reached");
  b.dr_update();
  const uint64_t update = b.last_update;
  b.pins.closing(update + kCrossing);
  b.model.abort();
  const uint64_t bound = b.config.abort_to_mission_limit() + kCrossing;
  if (!b.run_until([&] { return b.pins.mission() && b.pins.mission_since > update; }, bound + 4000))
    return b.fail("tap abort in the flush check did not reach mission");
  const std::string landed = log->over(update, update + kCrossing);
  tap_hit[landed]++;
  const uint64_t took = b.pins.mission_since - update;
  std::printf("  [%s] tap abort landed in %s, mission after %llu cycles\n", b.name.c_str(), landed.c_str(),
              (unsigned long long)took);
  b.check(took <= bound, "tap abort in the flush check took " + std::to_string(took) + " cycles");
  b.pins.close();
  b.model.flush_passed();
  check_tap_status(b, "after the tap abort in the flush check");

  // full scan: a shift tick and the capture phase
  mode = kModeFull;
  apb_abort("full scan shift", [&] { return b.pins.state() == PinChecker::kOpen && b.pins.tick_in_pattern() == 5; }, 0);
  for (unsigned delay = 0; delay < 24 && !(full_hit["capture"] && full_hit["launch-capture"]); delay++)
    if (!apb_abort("full scan capture", [&] { return watch->capturing && b.cycle == watch->capture_start + 1; }, delay))
      return;

  print_cover(b, apb_hit, "apb abort of a tap compressed session",
              {"acknowledge", "dead cycles", "flush", "verify", "mask", "fill", "shift", "capture",
               "launch-capture"});
  print_cover(b, tap_hit, "tap abort of a tap compressed session", {"verify"});
  print_cover(b, full_hit, "apb abort of a tap full-scan session", {"shift", "capture", "launch-capture"});
}

// APB aborts of a CPU run in the flush check and in the compare between two
// seeds, which scheduler_abort_phases does not aim at, then CONFIG aborts in
// every phase of one CPU run, which a TAP abort must leave alone
void abort_sources_cpu_run(Bench &b) {
  ApbEnv env(b);
  if (!env.boot(kLcField)) return;
  auto log = std::make_shared<PhaseLog>();
  b.monitors.push_back([&env, log](Bench &bench) {
    const LbistMonitor &run = env.lbist;
    std::string label = LbistMonitor::phase_name(run.phase());
    if (run.phase() == LbistMonitor::kQuiesce && bench.top->quiesce_req && !bench.top->quiesce_ack)
      label = "acknowledge";
    if (run.phase() == LbistMonitor::kEntryFlush && run.entry_flush_shifts > bench.config.max_chain_len)
      label = "verify";
    // after the last flush shift the check and the commit come before the first run shift
    if (run.phase() == LbistMonitor::kShift && run.seed() == 0 && run.pattern() == 0 && run.shift_in_pattern() == 0)
      label = "verify";
    if (run.phase() == LbistMonitor::kShift && run.seed() > 0 && run.pattern() == 0 && run.shift_in_pattern() == 0)
      label = "seed compare";
    if (run.launch_pending()) label = "launch-capture";
    log->record(bench.cycle, label);
  });
  const unsigned length = lbist_length(b);
  env.setup_lbist(random_seeds(b, 2), {2, 2}, {}, length);
  write_signatures(env, model_signatures(env));
  env.write(kApbIrqEnable, kIrqAll, "enable");
  std::map<std::string, unsigned> apb_hit, tap_seen;

  auto apb_abort = [&](const std::string &aim, const std::function<bool()> &point, unsigned delay) {
    env.clear_irq();
    if (!env.start_run()) {
      b.fail(aim + ": run refused");
      return false;
    }
    if (!b.run_until(point, env.run_budget())) {
      b.fail("apb abort aimed at " + aim + ": point not reached");
      return false;
    }
    b.run(delay);
    if (!env.abort_run("apb abort aimed at " + aim)) return false;
    const std::string landed = log->at(env.abort_end);
    apb_hit[landed]++;
    std::printf("  [%s] apb abort aimed at %s landed in %s, mission after %llu cycles\n", b.name.c_str(), aim.c_str(),
                landed.c_str(), (unsigned long long)(b.pins.mission_since - env.abort_end));
    env.check_irq("apb abort in " + landed);
    env.check_status("apb abort in " + landed);
    env.read(kApbResult, "apb abort in " + landed);
    return true;
  };
  // The block takes an APB abort a few cycles after its access, so the access
  // end is swept from six cycles before to two after the last flush shift, and
  // the same around the last unload shift of seed 0.
  const unsigned lead = 10;
  for (int offset = -6; offset <= 2; offset++)
    apb_abort("verify", [&] {
      return env.lbist.phase() == LbistMonitor::kEntryFlush &&
             env.lbist.entry_flush_shifts + lead == b.config.flush_length();
    }, unsigned(int(lead) + offset - 2));
  for (int offset = -6; offset <= 2; offset++)
    apb_abort("seed compare", [&] {
      return env.lbist.phase() == LbistMonitor::kUnload && env.lbist.seed() == 0 &&
             env.lbist.shift_in_pattern() + 2 == length;
    }, unsigned(int(2 * b.config.shift_div) + offset - 2));

  // CONFIG aborts staged in turn and updated in each phase of one longer run,
  // whose seeds each outlast three CONFIG scans
  env.setup_lbist(random_seeds(b, 2), {12, 12}, {}, length);
  write_signatures(env, model_signatures(env));
  env.clear_irq();
  // the first abort is staged before the run, because a short entry flush ends before a CONFIG scan
  b.config_op(kCfgOpAbort, 0, 0, false);
  if (!env.start_run()) return b.fail("run refused");
  const std::vector<std::pair<std::string, std::function<bool()>>> points{
      {"flush", [&] { return env.lbist.phase() == LbistMonitor::kEntryFlush; }},
      {"shift", [&] { return env.lbist.phase() == LbistMonitor::kShift && env.lbist.shift_in_pattern() > 2; }},
      {"capture", [&] { return env.lbist.phase() == LbistMonitor::kCapture; }},
      {"unload", [&] { return env.lbist.phase() == LbistMonitor::kUnload && env.lbist.seed() == 0; }},
      {"exit flush", [&] { return env.lbist.phase() == LbistMonitor::kExitFlush; }}};
  for (const auto &[aim, point] : points) {
    if (aim != points.front().first) b.config_op(kCfgOpAbort, 0, 0, false);
    if (!b.run_until(point, env.run_budget())) {
      b.fail("tap abort aimed at " + aim + " of a cpu run: point not reached");
      b.dr_update();
      break;
    }
    b.dr_update();
    const uint64_t update = b.last_update;
    b.run(kCrossing + 1);
    const std::string landed = log->over(update + 2, update + kCrossing);
    tap_seen[landed]++;
    std::printf("  [%s] tap abort in the %s of a cpu run, phase %s\n", b.name.c_str(), aim.c_str(), landed.c_str());
    b.check(env.lbist.phase() != LbistMonitor::kAborted && env.lbist.phase() != LbistMonitor::kOff,
            "a tap abort stopped the cpu run in " + landed);
  }
  env.finish_run("cpu run after tap aborts");
  b.check(env.model.block.lbist_pass, "cpu run after tap aborts failed");
  env.check_irq("after the cpu run");
  env.check_status("after the cpu run");
  check_tap_status(b, "tap status after the cpu run");

  print_cover(b, apb_hit, "apb abort of a cpu run", {"verify", "seed compare"});
  std::string phases;
  for (const auto &[phase, count] : tap_seen) phases += " " + phase;
  std::printf("  [%s] tap aborts left the cpu run alone in:%s\n", b.name.c_str(), phases.c_str());
}

// a chain that sticks after the last unload fails the exit flush check of a
// CPU run: error and alarm interrupts without done, the core held, the
// resource free, and a run with the chain repaired releases the core
void run_exit_flush_fails(Bench &b) {
  ApbEnv env(b);
  if (!env.boot(kLcManufacturing)) return;
  env.setup_lbist(random_seeds(b, 1), {2}, {}, lbist_length(b));
  write_signatures(env, model_signatures(env));
  env.write(kApbIrqEnable, kIrqAll, "enable");
  if (!env.start_run()) return b.fail("run refused");
  if (!b.run_until([&] { return env.lbist.phase() == LbistMonitor::kExitFlush; }, env.run_budget()))
    return b.fail("run did not reach its exit flush");
  const std::vector<unsigned> stuck{7};
  b.set_stuck(stuck);
  env.model.finished(env.lbist.signatures);
  env.lbist.off();
  if (!b.run_until([&] { return bool(b.top->alarm_o); }, b.config.flush_length() + 400))
    return b.fail("no alarm from the failed exit flush");
  b.run(100);
  b.check(b.top->quiesce_req && (b.top->core_clock_enable & 0xF) == 0, "core not held after the failed exit flush");
  env.model.flush_failed(b.model.check_vector(stuck));
  env.model.block.mode = (env.access(false, kApbStatusLo).rdata >> 16) & 7;
  b.check(!(env.model.irq_status & (1u << kIrqDone)), "model raises done for a failed exit flush");
  env.check_irq("after the failed exit flush");
  env.check_status("after the failed exit flush");
  env.check_registers("after the failed exit flush");
  for (unsigned w = 0; w < b.config.mask_words(); w++) env.read(kApbBank + 4 * (kCfgCheckBase + w), "check vector");
  check_tap_status(b, "tap status after the failed exit flush");

  b.set_stuck({});
  env.clear_irq();
  if (!env.start_run()) return b.fail("run after the repair refused");
  env.finish_run("run after the repair");
  env.check_registers("after the repair");
}

// every cause of pslverr once, each without effect and with zero read data
void pslverr_causes(Bench &b) {
  ApbEnv env(b);
  if (!env.boot(kLcPersonalized)) return;
  std::map<std::string, unsigned> hit;
  auto refused = [&](const std::string &cause, bool write, unsigned addr, uint32_t data = 0, unsigned prot = 0) {
    const uint32_t before = env.model.irq_enable;
    if (write)
      env.write(addr, data, cause, 0xF, prot);
    else
      env.read(addr, cause, prot);
    const ApbMaster::Transfer &t = env.master.finished.back();
    if (t.error && t.rdata == 0) hit[cause]++;
    b.check(env.model.irq_enable == before, cause + ": the model changed");
  };
  refused("non-secure read", false, kApbId, 0, 2);
  refused("non-secure write", true, kApbIrqEnable, 0xF, 6);
  refused("unmapped register", false, 0x02C);
  refused("unmapped bank word", true, kApbBank + 4 * 0x72, 1);
  refused("unaligned address", false, kApbStatusLo + 1);
  refused("write to a read-only register", true, kApbResult, 0xFF);
  refused("write to a check vector word", true, kApbBank + 4 * kCfgCheckBase, 1);
  env.read(kApbIrqEnable, "enables unchanged");

  // the cpu bank is locked from the COMMAND write that starts a run
  env.setup_lbist(random_seeds(b, 1), {1}, {}, lbist_length(b));
  write_signatures(env, model_signatures(env));
  const size_t before = env.master.finished.size();
  ApbMaster::Transfer locked;
  locked.write = true;
  locked.addr = kApbBank + 4 * kCfgScan;
  locked.data = 3;
  if (!env.start_run(false, {locked})) return b.fail("run refused");
  if (env.master.finished.size() > before + 1 && env.master.finished[before + 1].error) hit["write to the locked cpu bank"]++;
  env.finish_run("run with a locked bank write");
  env.read(kApbBank + 4 * kCfgScan, "bank word after the locked write");

  // refused lifecycle advances
  auto advance = [&](const std::string &cause, unsigned code) {
    b.check(env.model.lc_advance_refused(code), "model accepts " + cause);
    const ApbMaster::Transfer t = env.access(true, kApbLcAdvance, code);
    if (t.error) hit[cause]++;
  };
  advance("advance code zero", 0);
  advance("advance to the current lifecycle", kLcPersonalized);
  const size_t events = b.otp.events.size();
  const ApbMaster::Transfer first = env.access(true, kApbLcAdvance, kLcField);
  b.check(!first.error, "advance to field refused");
  env.model.lc_advance(kLcField);
  advance("advance while one programs", kLcReturned);
  if (!wait_otp_program(b, kOtpAdvance, 2, events, 2000)) return b.fail("advance word not programmed");
  b.run(20);
  env.model.lc_programmed();
  advance("advance to a lower lifecycle", kLcPersonalized);
  env.assert_rst();
  b.run(5);
  b.release_rst();
  b.run(4);
  advance("advance while the system boots", kLcReturned);
  b.wait_boot();
  env.model.boot(b.otp.memory, false);
  env.check_registers("after the refused advances");

  print_cover(b, hit, "pslverr",
              {"non-secure read", "non-secure write", "unmapped register", "unmapped bank word", "unaligned address",
               "write to a read-only register", "write to a check vector word", "write to the locked cpu bank",
               "advance code zero", "advance to the current lifecycle", "advance to a lower lifecycle",
               "advance while one programs", "advance while the system boots"});
}

// A run command right behind an APB abort, of a CPU run and of a TAP
// session, finds the abort still in progress: the error interrupt, no run,
// and the abort-done interrupt once mission is reached.
void run_during_abort(Bench &b) {
  ApbEnv env(b);
  if (!env.boot(kLcManufacturing)) return;
  env.setup_lbist(random_seeds(b, 1), {3}, {}, lbist_length(b));
  write_signatures(env, model_signatures(env));
  env.write(kApbIrqEnable, kIrqAll, "enable");
  for (const bool cpu : {true, false}) {
    const std::string where = cpu ? "run behind the abort of a cpu run" : "run behind the abort of a tap session";
    env.clear_irq();
    if (cpu) {
      if (!env.start_run()) return b.fail("run refused");
      if (!b.run_until([&] { return env.lbist.phase() == LbistMonitor::kShift && env.lbist.committed(); }, 40000))
        return b.fail("run did not start");
    } else {
      if (!open_tap_session(env)) return;
    }
    const size_t before = env.master.finished.size();
    env.master.queue.push_back(ApbMaster::Transfer{true, kApbCommand, kCommandAbort});
    env.master.queue.push_back(ApbMaster::Transfer{true, kApbCommand, kCommandRun});
    if (!b.run_until([&] { return env.master.finished.size() >= before + 2; }, 100))
      return b.fail(where + ": commands never completed");
    const uint64_t start = env.master.finished[before].end;
    b.check(!env.master.finished[before].error && !env.master.finished[before + 1].error, where + ": pslverr");
    env.lbist.aborted();
    env.commit_pending = false;
    env.model.abort();
    b.check(!env.model.run(true), where + ": the model accepts the run");
    b.pins.closing(start + 4);
    if (!b.run_until([&] { return b.pins.mission() && b.pins.mission_since > start; }, env.abort_bound() + 4000))
      return b.fail(where + ": no mission");
    b.check(b.pins.mission_since - start <= env.abort_bound(),
            where + ": mission after " + std::to_string(b.pins.mission_since - start) + " cycles");
    b.pins.close();
    env.model.block.flush_passed();
    env.model.raise(kIrqAbortDone);
    const uint64_t shifts = b.pins.shift_edges;
    b.run(b.config.flush_length() + 400);
    b.check(b.pins.shift_edges == shifts && b.pins.mission(), where + ": a run started");
    std::printf("  [%s] %s: mission after %llu cycles, the run refused\n", b.name.c_str(), where.c_str(),
                (unsigned long long)(b.pins.mission_since - start));
    env.check_irq(where);
    env.check_status(where);
    env.read(kApbResult, where);
    env.check_run_refusal(where);
  }
}

// a lifecycle advance programmed during a CPU run leaves the run to finish
void advance_during_run(Bench &b) {
  ApbEnv env(b);
  if (!env.boot(kLcPersonalized)) return;
  env.setup_lbist(random_seeds(b, 2), {3, 3}, {}, lbist_length(b));
  write_signatures(env, model_signatures(env));
  env.write(kApbIrqEnable, kIrqAll, "enable");
  if (!env.start_run()) return b.fail("run refused");
  if (!b.run_until([&] { return env.lbist.phase() == LbistMonitor::kShift && env.lbist.committed(); }, 40000))
    return b.fail("run did not start");
  const size_t events = b.otp.events.size();
  env.write(kApbLcAdvance, kLcField, "advance to field in the run");
  env.model.lc_advance(kLcField);
  if (!wait_otp_program(b, kOtpAdvance, 2, events, 2000)) return b.fail("advance word not programmed");
  b.run(20);
  env.model.lc_programmed();
  b.check(env.lbist.phase() != LbistMonitor::kAborted && env.lbist.phase() != LbistMonitor::kOff,
          "the advance stopped the run");
  env.check_status("in the run after the advance");
  env.finish_run("run across the advance");
  b.check(env.model.block.lbist_pass, "the run across the advance failed");
  env.check_irq("after the run");
  env.check_registers("after the run");
}

// APB reads of the check vector during a failing flush: zero before the
// check window, then only bits of the final vector, never one lost
void check_vector_in_flush(Bench &b) {
  ApbEnv env(b);
  if (!env.boot(kLcManufacturing)) return;
  const std::vector<unsigned> stuck{3};
  b.set_stuck(stuck);
  env.setup_lbist(random_seeds(b, 1), {1}, {}, lbist_length(b));
  if (!env.start_run()) return b.fail("run refused");
  env.lbist.off();
  env.commit_pending = false;
  auto watch = std::make_shared<SessionWatch>();
  b.monitors.push_back([watch](Bench &bench) { watch->sample(bench); });
  const uint32_t final_word = b.model.check_vector(stuck)[3] ? 1u << 3 : 0;
  uint32_t seen = 0;
  unsigned before_window = 0, in_window = 0;
  for (unsigned read = 0; read < 64 && !b.top->alarm_o; read++) {
    const uint64_t shifts = watch->flush_shifts;
    const ApbMaster::Transfer t = env.access(false, kApbBank + 4 * kCfgCheckBase);
    if (t.error) {
      b.fail("check vector read raised pslverr");
      break;
    }
    if (shifts + 8 < b.config.max_chain_len) {
      b.check(t.rdata == 0, "check vector " + std::to_string(t.rdata) + " before the check window");
      before_window++;
    } else if (shifts > b.config.max_chain_len + 4) {
      in_window++;
    }
    b.check((t.rdata & ~final_word) == 0, "check vector bit outside the final vector");
    b.check((seen & ~t.rdata) == 0, "check vector lost a bit during the flush");
    seen |= t.rdata;
    if (watch->flush_shifts >= b.config.flush_length()) break;
    b.run(watch->flush_shifts + 80 < b.config.max_chain_len ? b.config.max_chain_len / 8 : 8);
  }
  if (!b.run_until([&] { return bool(b.top->alarm_o); }, b.config.flush_length() + 2000))
    return b.fail("no alarm from the failed flush");
  b.run(100);
  const uint32_t last = env.access(false, kApbBank + 4 * kCfgCheckBase).rdata;
  std::printf("  [%s] %u reads before the check window and %u in it, final word %08x\n", b.name.c_str(),
              before_window, in_window, last);
  b.check(last == final_word, "final check vector word " + std::to_string(last));
  b.check(before_window > 0 && in_window > 0, "reads did not cover both sides of the check window");
  b.check(seen == final_word, "the stuck chain never showed in the check vector during the flush");
  env.model.flush_failed(b.model.check_vector(stuck));
  env.model.block.mode = (env.access(false, kApbStatusLo).rdata >> 16) & 7;
  env.check_status("after the failed flush");

  b.set_stuck({});
  env.setup_lbist(random_seeds(b, 1), {1}, {}, lbist_length(b));
  write_signatures(env, model_signatures(env));
  if (!env.start_run()) return b.fail("run after the repair refused");
  env.finish_run("run after the repair");
}

}  // namespace

std::vector<TestCase> apb_tests() {
  return {
      {"apb_protocol", seed_apb_protocol, apb_protocol},
      {"apb_rst_mid_transfer", seed_apb_rst_mid_transfer, apb_rst_mid_transfer},
      {"apb_rst_mid_run", seed_apb_rst_mid_run, apb_rst_mid_run},
      {"scheduler_pass", seed_scheduler_pass, scheduler_pass},
      {"scheduler_fail", seed_scheduler_fail, scheduler_fail},
      {"scheduler_abort_phases", seed_scheduler_abort_phases, scheduler_abort_phases},
      {"irq_causes", seed_irq_causes, irq_causes},
      {"irq_clear_meets_event", seed_irq_clear_meets_event, irq_clear_meets_event},
      {"lifecycle_advance_apb", seed_lifecycle_advance_apb, lifecycle_advance_apb},
      {"lifecycle_advance_ends_grant", seed_lifecycle_advance_ends_grant, lifecycle_advance_ends_grant},
      {"advance_kills_nonce", seed_advance_kills_nonce, advance_kills_nonce},
      {"run_meets_grant", seed_run_meets_grant, run_meets_grant},
      {"run_refusals", seed_run_refusals, run_refusals},
      {"run_with_live_nonce", seed_run_with_live_nonce, run_with_live_nonce},
      {"bank_cross_writes", seed_bank_cross_writes, bank_cross_writes},
      {"run_tap_locked", seed_run_tap_locked, run_tap_locked},
      {"run_commit_refusals", seed_run_commit_refusals, run_commit_refusals},
      {"tap_and_apb_abort", seed_tap_and_apb_abort, tap_and_apb_abort},
      {"fault_sources", seed_fault_sources, fault_sources},
      {"lifecycle_advance_otp_error", seed_lifecycle_advance_otp_error, lifecycle_advance_otp_error},
      {"apb_during_boot", seed_apb_during_boot, apb_during_boot},
      {"apb_abort_tap_session", seed_apb_abort_tap_session, apb_abort_tap_session},
      {"result_of_tap_run", seed_result_of_tap_run, result_of_tap_run},
      {"run_from_interrupt", seed_run_from_interrupt, run_from_interrupt},
      {"scheduler_slow_flush", seed_scheduler_slow_flush, scheduler_slow_flush},
      {"abort_commands", seed_abort_commands, abort_commands},
      {"abort_meets_grant", seed_abort_meets_grant, abort_meets_grant},
      {"abort_sources_compressed", seed_abort_sources_compressed, abort_sources_compressed},
      {"abort_sources_cpu_run", seed_abort_sources_cpu_run, abort_sources_cpu_run},
      {"run_exit_flush_fails", seed_run_exit_flush_fails, run_exit_flush_fails},
      {"pslverr_causes", seed_pslverr_causes, pslverr_causes},
      {"run_during_abort", seed_run_during_abort, run_during_abort},
      {"advance_during_run", seed_advance_during_run, advance_during_run},
      {"check_vector_in_flush", seed_check_vector_in_flush, check_vector_in_flush},
      {"apb_random_a", seed_apb_random_a, apb_random},
      {"apb_random_b", seed_apb_random_b, apb_random},
      {"apb_random_c", seed_apb_random_c, apb_random},
  };
}

}  // namespace bfs
