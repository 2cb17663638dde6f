#include <algorithm>
#include <cstdio>
#include <functional>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "apb_bench.h"
#include "bench.h"
#include "tests.h"

namespace bfs {

namespace {

constexpr uint64_t seed_mbist_algorithms = 0x3B157001;
constexpr uint64_t seed_mbist_march_c_budget = 0x3B157002;
constexpr uint64_t seed_mbist_fault_classes = 0x3B157003;
constexpr uint64_t seed_mbist_repair = 0x3B157004;
constexpr uint64_t seed_mbist_mission_data = 0x3B157005;
constexpr uint64_t seed_mbist_table_refused = 0x3B157006;
constexpr uint64_t seed_mbist_tap_session = 0x3B157007;
constexpr uint64_t seed_mbist_refusals = 0x3B157008;
constexpr uint64_t seed_mbist_challenge_in_run = 0x3B157009;
constexpr uint64_t seed_mbist_apb_abort_phases = 0x3B15700A;
constexpr uint64_t seed_mbist_tap_abort_phases = 0x3B15700B;
constexpr uint64_t seed_mbist_trst_phases = 0x3B15700C;
constexpr uint64_t seed_mbist_idle_expiry_phases = 0x3B15700D;
constexpr uint64_t seed_mbist_rst_mid_run = 0x3B15700E;
constexpr uint64_t seed_mbist_sweep = 0x3B15700F;
constexpr uint64_t seed_mbist_boot_repair = 0x3B157010;
constexpr uint64_t seed_gate_level_mbist = 0x3B157011;
constexpr uint64_t seed_mbist_fail_count_saturates = 0x3B157012;
constexpr uint64_t seed_mbist_trst_at_command = 0x3B157013;
// cycles from the setup of the COMMAND run write to trst_n, and how long trst_n stays low
constexpr unsigned kTrstOffsetFirst = 0;
constexpr unsigned kTrstOffsetLast = 4;
constexpr uint64_t kTrstCycles = 14;
// mission data written before entry
constexpr uint64_t seed_mission_words = 0x3B15D474;

// cycles from update-dr until a command acts in the clk domain
constexpr uint64_t kCrossing = 16;
// start of an aimed abort, in picoseconds after a clk rising edge
constexpr uint64_t kAbortClkOffset = 555;

const char *const kPhaseNames[] = {"entry flush", "first element", "mid-element", "between elements", "exit flush"};
enum Phase : unsigned { kEntryFlush, kFirstElement, kMidElement, kBetweenElements, kExitFlush, kPhases };

MbistSettings make_settings(unsigned algorithm, unsigned backgrounds, unsigned memories, bool repair = false) {
  MbistSettings s;
  s.algorithm = algorithm;
  s.backgrounds = backgrounds;
  s.memories = memories;
  s.repair = repair;
  return s;
}

// the smallest memory of the point, or the two smallest
unsigned smallest_memories(const Bench &b, unsigned count) {
  const MbistConfig &c = b.config.mbist;
  std::vector<unsigned> order(c.num_mems);
  for (unsigned m = 0; m < c.num_mems; m++) order[m] = m;
  std::stable_sort(order.begin(), order.end(),
                   [&](unsigned x, unsigned y) { return c.memories[x].addr_bits < c.memories[y].addr_bits; });
  unsigned mask = 0;
  for (unsigned i = 0; i < count && i < order.size(); i++) mask |= 1u << order[i];
  return mask;
}

// bank words of the settings, in the tap bank over CONFIG
void write_tap_settings(Bench &b, const MbistSettings &s) {
  auto put = [&](unsigned address, uint32_t data) {
    b.config_write(address, data);
    b.model.config_write(address, data);
  };
  put(kCfgMbist, s.word());
  if (s.algorithm == kProgrammed)
    for (unsigned e = 0; e < kMbistElements; e++) put(kCfgElementBase + e, s.table[e]);
  put(kCfgMode, kModeMbist);
}

void write_cpu_settings(ApbEnv &env, const MbistSettings &s) {
  env.bank_write(kCfgMbist, s.word(), "mbist word");
  if (s.algorithm == kProgrammed)
    for (unsigned e = 0; e < kMbistElements; e++) env.bank_write(kCfgElementBase + e, s.table[e], "element");
  env.bank_write(kCfgMode, kModeMbist, "mbist mode");
}

void program_fault(Bench &b, unsigned memory, unsigned index, const SramFault &fault) {
  b.memories.faults.push_back({memory, index, false, fault});
  b.model.mbist.set_fault(memory, index, fault);
}

void clear_faults(Bench &b) {
  for (unsigned m = 0; m < b.config.mbist.num_mems; m++) {
    b.memories.faults.push_back({m, 0, true, SramFault{}});
    b.model.mbist.clear_faults(m);
  }
}

void mission_write(Bench &b, unsigned memory, unsigned address, uint64_t data) {
  b.memories.accesses.push_back({true, memory, address, data});
  b.model.mbist.func_write(memory, address, data);
}

bool settle(Bench &b) {
  if (!b.run_until([&] { return b.memories.idle(); }, 100000)) {
    b.fail("memory port did not drain");
    return false;
  }
  b.run(2);
  return true;
}

// functional reads against the model's memories
void mission_reads(Bench &b, const std::vector<std::pair<unsigned, unsigned>> &places, const std::string &where) {
  const size_t before = b.memories.read_data.size();
  for (auto [memory, address] : places) b.memories.accesses.push_back({false, memory, address, 0});
  settle(b);
  for (size_t i = 0; i < places.size(); i++) {
    const auto [memory, address] = places[i];
    const uint64_t expected = b.model.mbist.func_read(memory, address);
    const uint64_t seen = before + i < b.memories.read_data.size() ? b.memories.read_data[before + i] : ~uint64_t{0};
    if (seen != expected)
      b.fail(where + ": memory " + std::to_string(memory) + " address " + std::to_string(address) + " reads " +
             std::to_string(seen) + ", expected " + std::to_string(expected));
  }
}

uint64_t run_budget(const Bench &b, const MbistModel::Session &session) {
  return session.commands.size() + 64 * session.element_ends.size() + 4 * b.config.flush_length() + 6000;
}

// the commands seen from index from on, against the model's session
void compare_commands(Bench &b, size_t from, const MbistModel::Session &expected, const std::string &where,
                      size_t count = SIZE_MAX) {
  const auto &seen = b.memories.commands;
  const size_t n = std::min(expected.commands.size(), count);
  if (seen.size() - from != n)
    b.fail(where + ": " + std::to_string(seen.size() - from) + " commands, expected " + std::to_string(n));
  size_t element = 0;
  unsigned reported = 0;
  for (size_t i = 0; i < n && from + i < seen.size(); i++) {
    const MbistCommand &e = expected.commands[i];
    const MbistCommand &s = seen[from + i].command;
    if (!s.same_bus(e) && reported++ < 3)
      b.fail(where + ": command " + std::to_string(i) + " is " + s.describe() + ", expected " + e.describe());
    while (element < expected.element_ends.size() && expected.element_ends[element] <= i) element++;
    if (i == 0) continue;
    const uint64_t gap = seen[from + i].cycle - seen[from + i - 1].cycle;
    const bool element_start = element > 0 && expected.element_ends[element - 1] == i;
    const bool run_start = expected.commands[i - 1].run != e.run || expected.commands[i - 1].round != e.round;
    if (run_start) continue;
    if (element_start && gap > 3 && reported++ < 3)
      b.fail(where + ": " + std::to_string(gap - 1) + " idle cycles before element command " + std::to_string(i));
    if (!element_start && gap != 1 && reported++ < 3)
      b.fail(where + ": " + std::to_string(gap - 1) + " idle cycles inside an element at command " +
             std::to_string(i));
  }
}

void check_repair_view(Bench &b, const std::string &where) {
  const std::vector<RepairRegister> seen = b.repair_view();
  for (unsigned m = 0; m < b.config.mbist.num_mems; m++)
    for (unsigned k = 0; k < b.config.mbist.spare_rows; k++) {
      const RepairEntry &e = b.model.mbist.live(m)[k];
      const RepairEntry &s = seen[m][k];
      // a free entry is compared on its flags only
      const bool same = e.valid == s.valid && e.retired == s.retired && ((!e.valid && !e.retired) || e.row == s.row);
      if (!same)
        b.fail(where + ": repair register of memory " + std::to_string(m) + " spare " + std::to_string(k) +
               " holds " + std::to_string(s.encode()) + ", expected " + std::to_string(e.encode()));
    }
}

std::vector<unsigned> result_words(const Bench &b, bool full_log) {
  std::vector<unsigned> words{kCfgMbistResult, kCfgMbistOutcome, kCfgMbistFailCount};
  const size_t held = full_log ? kMbistLogEntries : b.model.mbist.results().log.size();
  for (unsigned w = 0; w < 2 * held; w++) words.push_back(kCfgFailLogBase + w);
  return words;
}

void check_results_tap(Bench &b, const std::string &where, bool full_log = false) {
  for (unsigned address : result_words(b, full_log)) {
    uint32_t data = 0;
    if (b.config_read(address, data) && data != b.model.config_read(address))
      b.fail(where + ": config word " + std::to_string(address) + " reads " + std::to_string(data) + ", expected " +
             std::to_string(b.model.config_read(address)));
  }
  uint32_t repair = 0;
  if (b.config_read(kCfgRepairStatus, repair) && ((repair ^ b.model.config_read(kCfgRepairStatus)) & 0xF0))
    b.fail(where + ": repair status " + std::to_string(repair));
}

void check_results_apb(ApbEnv &env, const std::string &where, bool full_log = false) {
  for (unsigned address : result_words(env.b, full_log)) env.read(kApbBank + 4 * address, where);
  const uint32_t repair = env.access(false, kApbBank + 4 * kCfgRepairStatus).rdata;
  if ((repair ^ env.b.model.config_read(kCfgRepairStatus)) & 0xF0)
    env.b.fail(where + ": repair status " + std::to_string(repair));
}

void print_session(Bench &b, const std::string &where, const MbistModel::Session &session) {
  const MbistResults &r = b.model.mbist.results();
  std::printf("  [%s] %s: %zu commands, %u fails, %zu logged, outcomes 0x%04x, %s\n", b.name.c_str(), where.c_str(),
              session.commands.size(), r.fail_count, r.log.size(), r.outcome_word(), r.pass ? "pass" : "fail");
}

// A CPU run from COMMAND to the done interrupt, with its commands against the model.
// The model runs the session when the commit has been seen.
bool cpu_session(ApbEnv &env, const MbistSettings &s, const std::string &where, MbistModel::Session *out = nullptr) {
  Bench &b = env.b;
  write_cpu_settings(env, s);
  env.clear_irq();
  const size_t from = b.memories.commands.size();
  if (!env.start_run()) {
    b.fail(where + ": the model refuses the run");
    return false;
  }
  if (!env.model.commit()) {
    if (!b.run_until([&] { return b.pins.mission() && !b.top->quiesce_req; }, 4 * b.config.flush_length() + 4000))
      b.fail(where + ": refused run did not return to mission");
    b.run(200);
    b.check(b.memories.commands.size() == from, where + ": refused run issued commands");
    return false;
  }
  const MbistModel::Session session = b.model.mbist.run(s);
  if (!b.run_until([&] { return b.memories.commands.size() >= from + session.commands.size(); },
                   run_budget(b, session)))
    b.fail(where + ": run stopped after " + std::to_string(b.memories.commands.size() - from) + " commands");
  const uint64_t last = b.memories.commands.empty() ? 0 : b.memories.commands.back().cycle;
  if (!b.run_until([&] { return b.pins.mission() && b.pins.mission_since > last; }, 4 * b.config.flush_length() + 4000))
    b.fail(where + ": no return to mission after the run");
  bool done = false;
  for (int poll = 0; poll < 40 && !done; poll++) {
    done = env.access(false, kApbIrqStatus).rdata & (1u << kIrqDone);
    if (!done) b.run(20);
  }
  b.check(done, where + ": no done interrupt");
  env.model.reached_mission();
  b.model.mbist_finished();
  compare_commands(b, from, session, where);
  b.check(b.memories.select == 0, where + ": test select still high");
  check_results_apb(env, where);
  check_repair_view(b, where);
  env.check_status(where);
  print_session(b, where, session);
  if (out) *out = session;
  return true;
}

// A TAP grant of level 1 with MBIST in the tap bank, up to the end of the run
bool tap_session(Bench &b, const MbistSettings &s, const std::string &where, MbistModel::Session *out = nullptr) {
  write_tap_settings(b, s);
  const size_t from = b.memories.commands.size();
  if (!b.authenticate(kLevelLbist)) return false;
  const BfsModel::Entry entry = b.model.entry();
  if (!entry.opens) {
    b.fail(where + ": the model refuses the MBIST entry");
    return false;
  }
  b.model.opened(entry);
  const MbistModel::Session session = b.model.mbist.run(s);
  if (!b.run_until([&] { return b.memories.commands.size() >= from + session.commands.size(); },
                   run_budget(b, session) + b.config.grant_to_open_limit()))
    b.fail(where + ": run stopped after " + std::to_string(b.memories.commands.size() - from) + " commands");
  const uint64_t last = b.memories.commands.empty() ? 0 : b.memories.commands.back().cycle;
  if (!b.run_until([&] { return b.pins.mission() && b.pins.mission_since > last; }, 4 * b.config.flush_length() + 4000))
    b.fail(where + ": no return to mission after the run");
  b.model.mbist_finished();
  b.model.flush_passed();
  compare_commands(b, from, session, where);
  b.check(b.memories.select == 0, where + ": test select still high");
  check_repair_view(b, where);
  // tck was idle during the run, so the first capture may hold an older snapshot
  b.read_status();
  b.check_status(where);
  print_session(b, where, session);
  if (out) *out = session;
  return true;
}

// every built-in algorithm and a programmed one, with each background, on fault-free memories
void algorithms(Bench &b) {
  ApbEnv env(b);
  if (!env.boot(kLcField)) return;
  const unsigned small = smallest_memories(b, 2);
  for (unsigned algorithm : {kMatsPlus, kMarchCMinus, kMarchSs}) {
    cpu_session(env, make_settings(algorithm, 0xF, small), "algorithm " + std::to_string(algorithm));
  }
  MbistSettings programmed = make_settings(kProgrammed, 0xF, small);
  programmed.set_table({{true, {kW1}},
                        {false, {kR1, kW0, kR0, kW1, kR1, kW0}},
                        {true, {kR0, kR0}},
                        {false, {kW1, kR1}},
                        {true, {kR1}}});
  cpu_session(env, programmed, "programmed");
  mission_reads(b, {{0, 0}, {0, 5}}, "after the runs");
}

// March C- with one background over the 4,096-word memory, from the first command to the last return
void march_c_budget(Bench &b) {
  ApbEnv env(b);
  if (!env.boot(kLcManufacturing)) return;
  const size_t from = b.memories.commands.size();
  MbistModel::Session session;
  if (!cpu_session(env, make_settings(kMarchCMinus, 1, b.config.mbist.memory_mask()), "March C-", &session)) return;
  if (b.memories.commands.size() <= from) return;
  const unsigned words = 1u << b.config.mbist.addr_bits(b.config.mbist.memory_mask());
  const uint64_t took = b.memories.commands.back().cycle + b.config.mbist.fail_latency() -
                        b.memories.commands[from].cycle + 1;
  const uint64_t limit = 10ull * words + 64;
  std::printf("  [%s] march-c-cycles words %u cycles %llu limit %llu %s\n", b.name.c_str(), words,
              (unsigned long long)took, (unsigned long long)limit, took <= limit ? "met" : "missed");
  b.check(took <= limit, "March C- took " + std::to_string(took) + " cycles, limit " + std::to_string(limit));
}

// a fault of each class alone, then mixed over several memories, with the log filled
void fault_classes(Bench &b) {
  ApbEnv env(b);
  if (!env.boot(kLcManufacturing)) return;
  const MbistConfig &c = b.config.mbist;
  const unsigned memories = smallest_memories(b, 3);
  std::vector<unsigned> used;
  for (unsigned m = 0; m < c.num_mems; m++)
    if ((memories >> m) & 1) used.push_back(m);
  const unsigned m0 = used[0];
  const MemoryShape &shape = c.memories[m0];
  const unsigned top = shape.depth() - 1;
  const MbistSettings march = make_settings(kMarchCMinus, 0x3, memories);

  const std::vector<std::pair<std::string, SramFault>> alone = {
      {"stuck-at-0", SramFault::stuck(cell_of(shape, 3, 1), 0)},
      {"stuck-at-1", SramFault::stuck(cell_of(shape, top, shape.width - 1), 1)},
      {"rising transition", SramFault::transition(cell_of(shape, 17, 2), true)},
      {"falling transition", SramFault::transition(cell_of(shape, top - 9, 0), false)},
      {"inversion coupling", SramFault::inversion(cell_of(shape, 21, 4), true, cell_of(shape, 20, 4))},
      {"inversion coupling downward", SramFault::inversion(cell_of(shape, 8, 0), false, cell_of(shape, 40, 3))},
      {"idempotent coupling", SramFault::idempotent(cell_of(shape, 9, 7 % shape.width), true, cell_of(shape, 8, 7 % shape.width), 0)},
      {"idempotent coupling in the word", SramFault::idempotent(cell_of(shape, 30, 0), true, cell_of(shape, 30, 1), 1)},
      {"address decoder", SramFault::decoder(12, 44)},
  };
  for (const auto &[name, fault] : alone) {
    clear_faults(b);
    program_fault(b, m0, 0, fault);
    settle(b);
    cpu_session(env, march, name);
  }

  // mixed, in every memory of the set at once
  clear_faults(b);
  for (size_t i = 0; i < used.size(); i++) {
    const unsigned m = used[i];
    const MemoryShape &s = c.memories[m];
    program_fault(b, m, 0, SramFault::stuck(cell_of(s, 5 + i, i % s.width), 1));
    program_fault(b, m, 1, SramFault::transition(cell_of(s, 33, 3), i % 2));
    program_fault(b, m, 2, SramFault::inversion(cell_of(s, 50, 1), true, cell_of(s, 6, 2)));
    program_fault(b, m, 3, SramFault::decoder(s.depth() - 2, 1));
  }
  settle(b);
  cpu_session(env, march, "mixed faults");

  // the same address fails in every memory, so one read fills several log entries in memory order
  clear_faults(b);
  for (unsigned m : used)
    for (unsigned i = 0; i < 6; i++) program_fault(b, m, i, SramFault::stuck(cell_of(c.memories[m], 2 + i, 0), 1));
  settle(b);
  cpu_session(env, make_settings(kMatsPlus, 0xF, memories), "log filled");
  check_results_apb(env, "log filled", true);
  clear_faults(b);
  settle(b);
}

// spares taken, a faulty spare replaced in a later round, and an unrepairable memory beside a repaired one
void repair(Bench &b) {
  ApbEnv env(b);
  if (!env.boot(kLcManufacturing)) return;
  const MbistConfig &c = b.config.mbist;
  const unsigned memories = smallest_memories(b, 2);
  std::vector<unsigned> used;
  for (unsigned m = 0; m < c.num_mems; m++)
    if ((memories >> m) & 1) used.push_back(m);
  const unsigned m0 = used[0];
  const MemoryShape &shape = c.memories[m0];
  const MbistSettings settings = make_settings(kMarchCMinus, 1, memories, true);

  // one faulty row in each memory
  for (unsigned m : used) program_fault(b, m, 0, SramFault::stuck(cell_of(c.memories[m], 3 * c.memories[m].col_mux + 1, 2), 1));
  settle(b);
  cpu_session(env, settings, "one row each");
  b.check(b.model.mbist.dirty, "dirty not set by the commit");

  // a second session keeps the repair and passes
  cpu_session(env, settings, "repaired memories again");

  // the spare now in use fails, so a later round retires it
  clear_faults(b);
  program_fault(b, m0, 0, SramFault::stuck(cell_of(shape, 3 * shape.col_mux + 1, 2), 1));
  program_fault(b, m0, 1, SramFault::stuck(Cell{true, 0, 1, 0}, 1));
  program_fault(b, m0, 2, SramFault::stuck(cell_of(shape, 7 * shape.col_mux, 0), 0));
  settle(b);
  cpu_session(env, settings, "faulty spare");

  // more faulty rows than spares in the first memory
  clear_faults(b);
  for (unsigned r = 0; r <= c.spare_rows + 1; r++)
    program_fault(b, m0, r, SramFault::stuck(cell_of(shape, (10 + 2 * r) * shape.col_mux, 1), 1));
  if (used.size() > 1) program_fault(b, used[1], 0, SramFault::transition(cell_of(c.memories[used[1]], 9, 0), true));
  settle(b);
  cpu_session(env, settings, "unrepairable");
  clear_faults(b);
  settle(b);
}

// mission data in the memories before entry; the first element overwrites it before any read
void mission_data(Bench &b) {
  ApbEnv env(b);
  if (!env.boot(kLcManufacturing)) return;
  const MbistConfig &c = b.config.mbist;
  std::mt19937_64 rng(seed_mission_words);
  const unsigned memories = smallest_memories(b, 2);
  for (unsigned m = 0; m < c.num_mems; m++) {
    if (!((memories >> m) & 1)) continue;
    for (unsigned a = 0; a < c.memories[m].depth(); a += 1 + rng() % 3) mission_write(b, m, a, rng());
  }
  settle(b);
  mission_reads(b, {{0, 1}, {0, 2}}, "mission data");
  MbistSettings down_first = make_settings(kProgrammed, 0x5, memories);
  down_first.set_table({{true, {kW1, kW0}}, {false, {kR0, kW1}}, {true, {kR1}}});
  cpu_session(env, down_first, "programmed, writing downwards first");
  cpu_session(env, make_settings(kMarchSs, 0x2, memories), "March SS");
  b.check(b.top->read_before_write == 0, "read before write");
  mission_reads(b, {{0, 0}, {0, 3}}, "after the runs");
}

// a table whose element 0 reads is refused at commit, for the CPU and for the TAP
void table_refused(Bench &b) {
  ApbEnv env(b);
  if (!env.boot(kLcManufacturing)) return;
  MbistSettings bad = make_settings(kProgrammed, 1, 1);
  bad.set_table({{false, {kR0, kW1}}, {false, {kR1}}});
  write_cpu_settings(env, bad);
  env.clear_irq();
  const size_t from = b.memories.commands.size();
  if (!env.start_run()) return b.fail("the model refuses the run");
  b.check(!env.model.commit(), "the model commits the table");
  b.run(4 * b.config.flush_length() + 2000);
  b.check(b.memories.commands.size() == from, "a refused table issued commands");
  const uint32_t irq = env.access(false, kApbIrqStatus).rdata;
  b.check(irq & (1u << kIrqError), "no error interrupt for the refused table");
  env.model.irq_status = irq;
  check_results_apb(env, "cpu table refused");
  env.check_status("cpu table refused");
  env.clear_irq();

  // the tap sees REFUSE_NOT_ALLOWED
  write_tap_settings(b, bad);
  if (!b.authenticate(kLevelLbist)) return;
  const BfsModel::Entry entry = b.model.entry();
  b.check(!entry.opens && entry.refusal == kRefuseNotAllowed, "the model opens the refused table");
  b.run(4 * b.config.flush_length() + 2000);
  b.model.opened(entry);
  b.check(b.memories.commands.size() == from, "a refused table issued commands over the tap");
  StatusMask mask;
  mask.refusal = true;
  b.check_status("tap table refused", mask);
  check_results_tap(b, "tap table refused");

  // a good table clears the error
  MbistSettings good = bad;
  good.set_table({{false, {kW0}}, {true, {kR0, kW1}}, {false, {kR1}}});
  write_tap_settings(b, good);
  b.config_op(kCfgOpApply, 0, 0);
  const BfsModel::Entry again = b.model.entry();
  b.model.opened(again);
  const MbistModel::Session session = b.model.mbist.run(good);
  if (!b.run_until([&] { return b.memories.commands.size() >= from + session.commands.size(); }, run_budget(b, session)))
    b.fail("apply of a good table did not run");
  b.run(4 * b.config.flush_length() + 2000);
  b.model.mbist_finished();
  compare_commands(b, from, session, "apply of a good table");
  check_results_tap(b, "apply of a good table");
}

// a tap session end to end, results over CONFIG, then a second session by apply under the grant
void tap_session_end_to_end(Bench &b) {
  if (!boot(b, kLcField)) return;
  const MbistConfig &c = b.config.mbist;
  const unsigned memories = smallest_memories(b, 2);
  unsigned m0 = 0;
  while (!((memories >> m0) & 1)) m0++;
  program_fault(b, m0, 0, SramFault::stuck(cell_of(c.memories[m0], 6, 0), 1));
  program_fault(b, m0, 1, SramFault::inversion(cell_of(c.memories[m0], 11, 1), false, cell_of(c.memories[m0], 10, 1)));
  settle(b);
  tap_session(b, make_settings(kMarchCMinus, 0x9, memories, true), "tap session with repair");
  check_results_tap(b, "tap session with repair");

  // apply under the live grant runs again
  const MbistSettings again = make_settings(kMatsPlus, 0x2, memories);
  write_tap_settings(b, again);
  const size_t from = b.memories.commands.size();
  b.config_op(kCfgOpApply, 0, 0);
  const BfsModel::Entry entry = b.model.entry();
  b.check(entry.opens, "the model refuses the apply");
  b.model.opened(entry);
  const MbistModel::Session session = b.model.mbist.run(again);
  if (!b.run_until([&] { return b.memories.commands.size() >= from + session.commands.size(); }, run_budget(b, session)))
    b.fail("apply did not run");
  b.run(4 * b.config.flush_length() + 2000);
  b.model.mbist_finished();
  compare_commands(b, from, session, "apply");
  check_results_tap(b, "apply");
  b.read_status();
  b.check_status("after the apply");
  clear_faults(b);
  settle(b);
}

// refused when owned, at a wrong level and for the tap while locked; the cpu still runs while the tap is locked
void refusals(Bench &b) {
  ApbEnv env(b);
  if (!env.boot(kLcField)) return;
  const unsigned memories = smallest_memories(b, 1);
  const MbistSettings s = make_settings(kMatsPlus, 1, memories);

  // a level the lifecycle does not allow
  write_tap_settings(b, s);
  write_cpu_settings(env, s);
  b.request_challenge(kLevelCompressed);
  b.run(400);
  StatusMask mask;
  mask.refusal = true;
  b.check_status("level 2 in the field", mask);

  // the cpu owns the resource: a tap challenge is refused. The run takes every
  // background, so that it outlasts the challenge scan, and the status is read once
  // the run has ended and the model has caught up with it.
  const MbistSettings long_run = make_settings(kMarchCMinus, 0xF, memories);
  write_cpu_settings(env, long_run);
  env.clear_irq();
  const size_t from = b.memories.commands.size();
  if (!env.start_run()) return b.fail("the model refuses the cpu run");
  if (!b.run_until([&] { return b.memories.commands.size() > from; }, 4 * b.config.flush_length() + 4000))
    return b.fail("cpu run did not start");
  b.check(env.model.commit(), "the model refuses the commit");
  MbistModel preview = b.model.mbist;
  const MbistModel::Session expected = preview.run(long_run);
  b.request_challenge(kLevelLbist);
  b.run(kCrossing);
  b.check(b.memories.commands.size() < from + expected.commands.size(), "cpu run ended before the challenge arrived");
  if (!b.run_until([&] { return b.memories.commands.size() >= from + expected.commands.size() && b.pins.mission(); },
                   run_budget(b, expected)))
    b.fail("cpu run did not finish");
  b.model.mbist.run(long_run);
  b.run(200);
  env.model.reached_mission();
  b.model.mbist_finished();
  b.read_status();
  b.check_status("challenge while the cpu owns the resource", mask);
  env.clear_irq();
  write_cpu_settings(env, s);

  // the tap owns the resource: a cpu run is refused with the error interrupt
  if (!b.authenticate(kLevelLbist)) return;
  const BfsModel::Entry entry = b.model.entry();
  b.model.opened(entry);
  const size_t tap_from = b.memories.commands.size();
  if (!b.run_until([&] { return b.memories.commands.size() > tap_from; }, b.config.grant_to_open_limit() + 4000))
    return b.fail("tap run did not start");
  b.check(!env.start_run(), "the model accepts the cpu run");
  // only a refusal for a run of the cpu still in progress is read back at the next access
  b.run(50);
  const uint32_t irq = env.access(false, kApbIrqStatus).rdata;
  b.check(irq & (1u << kIrqError), "no error interrupt for the run refused while the tap owns");
  env.model.irq_status = irq;
  const MbistModel::Session tap_run = b.model.mbist.run(s);
  if (!b.run_until([&] { return b.memories.commands.size() >= tap_from + tap_run.commands.size() && b.pins.mission(); },
                   run_budget(b, tap_run)))
    b.fail("tap run did not finish");
  b.model.mbist_finished();
  b.config_op(kCfgOpAbort, 0, 0);
  b.model.abort();
  b.run(400);
  env.clear_irq();

  // three failed responses lock the tap
  for (int i = 0; i < 3; i++) {
    AesBlock wrong{};
    wrong[0] = uint8_t(i + 1);
    b.authenticate(kLevelLbist, false, &wrong);
    b.run(600);
  }
  b.request_challenge(kLevelLbist);
  b.run(400);
  b.check_status("challenge while locked", mask);
  // the cpu runs while the tap is locked
  cpu_session(env, s, "cpu run while the tap is locked");
}

// a challenge during a tap run ends it at the end of the current element
void challenge_in_run(Bench &b) {
  if (!boot(b, kLcManufacturing)) return;
  const unsigned memories = smallest_memories(b, 1);
  const MbistSettings s = make_settings(kMarchCMinus, 1, memories);
  write_tap_settings(b, s);
  const size_t from = b.memories.commands.size();
  if (!b.authenticate(kLevelLbist)) return;
  const BfsModel::Entry entry = b.model.entry();
  b.model.opened(entry);
  MbistModel preview = b.model.mbist;
  const MbistModel::Session full = preview.run(s);
  // the challenge lands in the middle of element 2
  const size_t aim = (full.element_ends[1] + full.element_ends[2]) / 2;
  b.read_challenge(true, kLevelLbist, false);
  if (!b.run_until([&] { return b.memories.commands.size() >= from + aim; }, run_budget(b, full)))
    return b.fail("run did not reach element 2");
  b.dr_update();
  b.model.challenge(kLevelLbist);
  if (!b.run_until([&] { return b.pins.mission(); }, run_budget(b, full)))
    return b.fail("no mission after the challenge");
  // the boundary pulse comes from a flop, so the first command of the next element still leaves
  const size_t seen = b.memories.commands.size() - from;
  const auto end = std::find(full.element_ends.begin(), full.element_ends.end(), seen - 1);
  b.check(end != full.element_ends.end(),
          "run stopped after " + std::to_string(seen) + " commands, not one past an element end");
  b.check(seen < full.commands.size(), "run did not stop early");
  const MbistModel::Session stopped = b.model.mbist.run(s, seen);
  compare_commands(b, from, stopped, "stopped run", seen);
  b.check(!b.model.mbist.results().done, "model done after the stop");
  std::printf("  [%s] challenge at command %zu, run ended after %zu of %zu commands\n", b.name.c_str(), aim, seen,
              full.commands.size());
  b.check(b.memories.select == 0, "test select high after the challenge");
  Challenge now;
  if (!b.poll_challenge(b.last_challenge.serial, now)) b.fail("no nonce after the run ended");
}

// phases of a run, from the bus and the core enables, for the abort tests
struct Aim {
  size_t from = 0;
  MbistModel::Session full;
};

// waits until the run reaches the phase, leaving the abort to the caller; false when it is missed
bool reach(Bench &b, const Aim &aim, unsigned phase, uint64_t lead) {
  const size_t from = aim.from;
  const auto &ends = aim.full.element_ends;
  const uint64_t budget = run_budget(b, aim.full);
  switch (phase) {
    case kEntryFlush:
      return b.run_until([&] { return b.top->quiesce_req && b.top->core_scan_enable && (b.top->core_clock_enable & 0xF) == 0xF; },
                         b.config.grant_to_open_limit() + 4000) &&
             (b.run(b.config.max_chain_len / 2 > lead ? b.config.max_chain_len / 2 - lead : 0), true);
    case kFirstElement:
      return b.run_until([&] { return b.memories.commands.size() + lead / 2 >= from + ends[0] / 2; }, budget);
    case kMidElement:
      return b.run_until([&] { return b.memories.commands.size() + lead >= from + (ends[1] + ends[2]) / 2; }, budget);
    case kBetweenElements:
      return b.run_until([&] { return b.memories.commands.size() + lead >= from + ends[1]; }, budget);
    default: {
      const size_t all = aim.full.commands.size();
      return b.run_until([&] { return b.memories.commands.size() >= from + all; }, budget) &&
             (b.run(b.config.mbist.fail_latency() + 16 + b.config.max_chain_len / 2 > lead
                        ? b.config.mbist.fail_latency() + 16 + b.config.max_chain_len / 2 - lead
                        : 0),
              true);
    }
  }
}

// mission within the abort bound from the cycle the abort reached the block, select low, repairs reverted
void after_abort(Bench &b, const Aim &aim, const MbistSettings &s, uint64_t start, unsigned phase,
                 const std::string &source) {
  const uint64_t bound = b.config.abort_to_mission_limit();
  const bool reached = b.run_until([&] { return b.pins.mission() && b.pins.mission_since > start; }, bound + 4000);
  const uint64_t took = reached ? b.pins.mission_since - start : 0;
  const size_t seen = b.memories.commands.size() - aim.from;
  std::printf("  [%s] %s in the %s at cycle %llu after %zu of %zu commands, mission after %llu cycles\n",
              b.name.c_str(), source.c_str(), kPhaseNames[phase], (unsigned long long)start, seen,
              aim.full.commands.size(), (unsigned long long)took);
  if (!reached) return b.fail(source + " in the " + kPhaseNames[phase] + ": no mission");
  b.check(took <= bound, source + " in the " + kPhaseNames[phase] + " took " + std::to_string(took) +
                             " cycles, bound " + std::to_string(bound));
  b.check(b.memories.select == 0, source + ": test select high in mission");
  const bool finished = seen >= aim.full.commands.size();
  // an abort before the commit starts no run, so the results of the last one stay
  if (seen > 0) b.model.mbist.run(s, finished ? SIZE_MAX : seen);
  const bool between = std::find(aim.full.element_ends.begin(), aim.full.element_ends.end(), seen) !=
                       aim.full.element_ends.end();
  if (phase == kBetweenElements) std::printf("  [%s] %s %s an element end\n", b.name.c_str(), source.c_str(),
                                             between ? "landed on" : "missed");
  compare_commands(b, aim.from, aim.full, source + " in the " + kPhaseNames[phase], seen);
  b.run(b.config.mbist.settle_latency() + 40);
  check_repair_view(b, source + " in the " + kPhaseNames[phase]);
  b.model.mbist_finished();
  b.model.flush_passed();
}

// faults in one memory with repair enabled, so that an abort has spares to revert
MbistSettings abort_settings(Bench &b) {
  const unsigned memories = smallest_memories(b, 1);
  unsigned m = 0;
  while (!((memories >> m) & 1)) m++;
  const MemoryShape &shape = b.config.mbist.memories[m];
  clear_faults(b);
  program_fault(b, m, 0, SramFault::stuck(cell_of(shape, 2 * shape.col_mux, 0), 1));
  settle(b);
  return make_settings(kMatsPlus, 1, memories, true);
}

void apb_abort_phases(Bench &b) {
  ApbEnv env(b);
  if (!env.boot(kLcManufacturing)) return;
  // The abort between elements is aimed by the commands that still left after the
  // count was reached in the first element, where one command leaves per cycle.
  uint64_t lead = 2;
  for (unsigned phase = 0; phase < kPhases; phase++) {
    const MbistSettings s = abort_settings(b);
    write_cpu_settings(env, s);
    env.clear_irq();
    Aim aim;
    aim.from = b.memories.commands.size();
    MbistModel preview = b.model.mbist;
    aim.full = preview.run(s);
    if (!env.start_run()) return b.fail("the model refuses the run");
    if (!reach(b, aim, phase, lead)) return b.fail(std::string("run did not reach the ") + kPhaseNames[phase]);
    const size_t reached = b.memories.commands.size();
    if (phase != kEntryFlush) env.model.commit();
    const ApbMaster::Transfer t = env.access(true, kApbCommand, kCommandAbort);
    env.model.abort();
    after_abort(b, aim, s, t.setup, phase, "apb abort");
    const size_t seen = b.memories.commands.size() - aim.from;
    if (phase == kFirstElement) lead = b.memories.commands.size() - reached;
    if (phase == kBetweenElements)
      b.check(std::find(aim.full.element_ends.begin(), aim.full.element_ends.end(), seen) != aim.full.element_ends.end(),
              "apb abort between elements stopped the run after " + std::to_string(seen) + " commands");
    env.model.raise(kIrqAbortDone);
    b.run(40);
    env.model.irq_status = env.access(false, kApbIrqStatus).rdata;
    b.check(env.model.irq_status & (1u << kIrqAbortDone), "no abort-done interrupt");
    env.check_status(std::string("after the apb abort in the ") + kPhaseNames[phase]);
  }
}

// tap abort or trst_n in each phase of a tap run
void tap_phases(Bench &b, bool trst) {
  const std::string source = trst ? "trst_n" : "tap abort";
  if (!boot(b, kLcManufacturing)) return;
  // the lead between elements is measured in the first element, as for the apb abort
  uint64_t lead = trst ? 4 : 40;
  for (unsigned phase = 0; phase < kPhases; phase++) {
    const MbistSettings s = abort_settings(b);
    write_tap_settings(b, s);
    Aim aim;
    aim.from = b.memories.commands.size();
    MbistModel preview = b.model.mbist;
    aim.full = preview.run(s);
    if (!b.authenticate(kLevelLbist)) return;
    b.model.opened(b.model.entry());
    uint64_t start = 0;
    size_t reached = 0;
    // The cycle in which a tck edge is synchronized into clk depends on where it falls
    // in the clk period, so the abort leaves at the same clk phase and without tck
    // jitter in every phase, and the lead measured in the first element holds.
    if (!trst) {
      // the update waits in Exit1-DR, so the abort leaves with two tck cycles
      b.config_op(kCfgOpAbort, 0, 0, false);
      b.align_to_clk(kAbortClkOffset);
      if (!reach(b, aim, phase, lead)) return b.fail(std::string("run did not reach the ") + kPhaseNames[phase]);
      reached = b.memories.commands.size();
      b.tck_jitter = false;
      b.dr_update();
      b.tck_jitter = true;
      start = b.last_update + kCrossing;
      b.model.abort();
    } else {
      b.align_to_clk(kAbortClkOffset);
      if (!reach(b, aim, phase, lead)) return b.fail(std::string("run did not reach the ") + kPhaseNames[phase]);
      reached = b.memories.commands.size();
      start = b.cycle + 3;
      b.trst();
    }
    after_abort(b, aim, s, start, phase, source);
    if (phase == kFirstElement) lead = b.memories.commands.size() - reached;
    if (phase == kBetweenElements) {
      const size_t seen = b.memories.commands.size() - aim.from;
      b.check(std::find(aim.full.element_ends.begin(), aim.full.element_ends.end(), seen) != aim.full.element_ends.end(),
              source + " between elements stopped the run after " + std::to_string(seen) + " commands");
    }
    b.read_status();
    b.check_status("after the " + source + " in the " + kPhaseNames[phase]);
  }
}

// the idle limit of the grant ends a run: keep-alive reads stop, and the expiry lands mid-run
void idle_expiry(Bench &b) {
  if (!boot(b, kLcManufacturing)) return;
  const MbistConfig &c = b.config.mbist;
  // a run longer than the idle limit, on the largest memory
  unsigned largest = 0;
  for (unsigned m = 1; m < c.num_mems; m++)
    if (c.memories[m].addr_bits > c.memories[largest].addr_bits) largest = m;
  const MbistSettings s = make_settings(kMarchSs, 0xF, 1u << largest);
  write_tap_settings(b, s);
  Aim aim;
  aim.from = b.memories.commands.size();
  MbistModel preview = b.model.mbist;
  aim.full = preview.run(s);
  const uint64_t limit = b.config.grant_idle_limit();
  if (aim.full.commands.size() < 2 * limit) return b.fail("run shorter than the idle limit at this point");
  if (!b.authenticate(kLevelLbist)) return;
  const uint64_t last = b.last_update + kCrossing;
  b.model.opened(b.model.entry());
  if (!b.run_until([&] { return b.pins.mission() && b.cycle > last + limit; }, 2 * limit + 4000))
    return b.fail("idle expiry did not end the run");
  b.model.grant_expired();
  // the engine stops at once, so its last command bounds the arrival of the expiry from below
  const uint64_t stop = b.memories.commands.empty() ? last + limit : b.memories.commands.back().cycle;
  std::printf("  [%s] last command %llu cycles after the response\n", b.name.c_str(),
              (unsigned long long)(stop - last));
  after_abort(b, aim, s, stop, kMidElement, "idle expiry");
  b.read_status();
  b.check_status("after the idle expiry");
}

// rst_n alone in mid-run clears every test select and repair register; accesses in the first cycle after it
void rst_mid_run(Bench &b) {
  ApbEnv env(b);
  if (!env.boot(kLcManufacturing)) return;
  const MbistSettings s = abort_settings(b);
  cpu_session(env, s, "repair before the reset");
  write_cpu_settings(env, s);
  Aim aim;
  aim.from = b.memories.commands.size();
  MbistModel preview = b.model.mbist;
  aim.full = preview.run(s);
  if (!env.start_run()) return b.fail("the model refuses the run");
  if (!reach(b, aim, kMidElement, 0)) return b.fail("run did not reach mid-element");
  env.model.commit();
  b.model.mbist.run(s, b.memories.commands.size() - aim.from);
  env.assert_rst();
  b.run(8);
  b.check(b.memories.select == 0, "test select high in reset");
  check_repair_view(b, "in reset");

  // first cycle after the release: an apb read and a memory access wait for nothing but the synchronizer
  const size_t reads = b.memories.read_data.size();
  mission_write(b, 0, 3, 0x5A5A5A5A5A5A5A5Aull);
  b.memories.accesses.push_back({false, 0, 3, 0});
  ApbMaster::Transfer t;
  t.addr = kApbBank + 4 * kCfgMbistResult;
  env.master.queue.push_back(t);
  b.release_rst();
  b.run(20);
  b.check(b.memories.read_data.size() == reads + 1 &&
              b.memories.read_data.back() == b.model.mbist.func_read(0, 3),
          "memory access in the first cycle after rst_n");
  b.check(!env.master.finished.empty() && env.master.finished.back().rdata == 0,
          "apb read in the first cycle after rst_n");
  if (!b.wait_boot()) return;
  env.model.boot(b.otp.memory, false);
  check_repair_view(b, "after boot");
  env.check_status("after the reset");
  cpu_session(env, make_settings(kMatsPlus, 1, s.memories), "run after the reset");
}

// every memory of the point with faults, memories smaller than the range under up and down elements
void sweep(Bench &b) {
  ApbEnv env(b);
  if (!env.boot(kLcManufacturing)) return;
  const MbistConfig &c = b.config.mbist;
  unsigned largest = 0;
  for (unsigned m = 1; m < c.num_mems; m++)
    if (c.memories[m].addr_bits > c.memories[largest].addr_bits) largest = m;
  // faults near the top of every smaller memory, seen by the down elements
  for (unsigned m = 0; m < c.num_mems; m++) {
    const MemoryShape &shape = c.memories[m];
    program_fault(b, m, 0, SramFault::stuck(cell_of(shape, shape.depth() - 1, shape.width - 1), 1));
    program_fault(b, m, 1, SramFault::transition(cell_of(shape, shape.depth() / 2, 0), m % 2));
    program_fault(b, m, 2, SramFault::inversion(cell_of(shape, shape.depth() - 2, 1), true, cell_of(shape, 1, 1)));
  }
  settle(b);
  cpu_session(env, make_settings(kMarchCMinus, 0x6, c.memory_mask()), "every memory");
  cpu_session(env, make_settings(kMatsPlus, 0x1, c.memory_mask(), true), "every memory with repair");
  check_results_apb(env, "every memory with repair", true);
  if (c.num_mems > 1)
    cpu_session(env, make_settings(kMarchSs, 0x8, c.memory_mask() & ~(1u << largest)), "without the largest");
  clear_faults(b);
  settle(b);
}

// Element 0 writes the background and the next elements read its complement, so every
// read of every memory fails and the count passes 0xFFFF before the run ends
void fail_count_saturates(Bench &b) {
  ApbEnv env(b);
  if (!env.boot(kLcManufacturing)) return;
  const MbistConfig &c = b.config.mbist;
  MbistSettings s = make_settings(kProgrammed, 1u << kSolid, c.memory_mask());
  s.set_table({{false, {kW0}}, {false, {kR1, kR1, kR1, kR1, kR1, kR1}}, {false, {kR1, kR1, kR1}}});
  MbistModel preview = b.model.mbist;
  preview.run(s);
  if (preview.results().fail_count != 0xFFFF) return b.fail("the table does not saturate the model's count");
  if (!cpu_session(env, s, "every read failing")) return;
  check_results_apb(env, "every read failing", true);
  const uint32_t count = env.access(false, kApbBank + 4 * kCfgMbistFailCount).rdata;
  b.check(count == 0xFFFF, "fail count " + std::to_string(count) + ", expected 0xffff");
}

// A TAP reset makes the snapshot crossing busy two clk edges after trst_n falls, without a
// handshake, so trst_n is swept around the COMMAND run write until the status change of the
// run is offered in that cycle. The snapshot then waits, and STATUS over the TAP must show it
// once tck runs again.
void trst_at_command(Bench &b) {
  ApbEnv env(b);
  if (!env.boot(kLcManufacturing)) return;
  const MbistSettings s = make_settings(kMatsPlus, 1, smallest_memories(b, 1));
  for (unsigned offset = kTrstOffsetFirst; offset <= kTrstOffsetLast; offset++) {
    const std::string where = "trst_n " + std::to_string(offset) + " cycles after the run command";
    // the crossing is idle before the command
    for (int i = 0; i < 10; i++) b.tck_cycle(0, 0);
    b.run(40);

    uint64_t trst_at = 0;
    b.drivers.push_back([&b, &trst_at, offset] {
      auto &t = *b.top;
      if (!trst_at && t.psel && !t.penable && t.pwrite && t.paddr == kApbCommand) trst_at = b.cycle + offset;
      if (trst_at && b.cycle == trst_at) {
        t.tms = 1;
        t.trst_n = 0;
        b.model.tap_reset();
      }
      if (trst_at && b.cycle == trst_at + kTrstCycles) {
        t.trst_n = 1;
        b.tap_state = TapState::kReset;
        b.current_ir = kIrIdcode;
      }
    });
    const bool ran = cpu_session(env, s, where);
    b.drivers.pop_back();
    if (!ran) return;
    b.check(trst_at != 0 && b.cycle > trst_at + kTrstCycles, where + ": trst_n was not applied");
    b.tck_cycle(0, 0);
    b.read_status();
    b.check_status(where);
  }
}

// a sealed repair record in OTP is loaded at boot; a torn record beside it is skipped
void boot_repair(Bench &b) {
  const MbistConfig &c = b.config.mbist;
  std::vector<RepairRegister> live(c.num_mems, RepairRegister(c.spare_rows));
  for (unsigned m = 0; m < c.num_mems; m++) live[m][0] = {true, false, (3 * m + 1) % c.memories[m].rows()};
  const std::vector<uint8_t> data = repair_record_data(c, live);
  const unsigned rs_t = b.config.rs_t;
  auto edit = [&](OtpImage &image) {
    put_record(image, kOtpRepairBase + kRepairSlotWords, rs_encode(data, rs_t));
    image[kOtpRepairBase + 2 * kRepairSlotWords - 1] = 0xFFFFFFFF;
    image[kOtpRepairBase + 2 * kRepairSlotWords] = 0x00010000;
  };
  ApbEnv env(b);
  if (!env.boot(kLcManufacturing, edit)) return;
  check_repair_view(b, "after boot");
  check_results_apb(env, "after boot");
  const uint32_t status = env.access(false, kApbBank + 4 * kCfgRepairStatus).rdata;
  const uint32_t expected = b.model.config_read(kCfgRepairStatus);
  b.check((status & 0xFFFF03F0) == (expected & 0xFFFF03F0),
          "repair status " + std::to_string(status) + ", expected " + std::to_string(expected));
  cpu_session(env, make_settings(kMatsPlus, 1, c.memory_mask(), true), "with the boot repair");
}

}  // namespace

// A CPU run of MATS+ over every memory with the solid background, through the top's ports only, so
// that it also runs on the synthesized netlist. Result bit 1 is the pass flag.
void gate_level_mbist(Bench &b) {
  ApbEnv env(b);
  if (!env.boot(kLcField)) return;
  if (!cpu_session(env, make_settings(kMatsPlus, 1, b.config.mbist.memory_mask()), "MATS+")) return;
  const uint32_t result = env.access(false, kApbBank + 4 * kCfgMbistResult).rdata;
  b.check((result & 0x3) == 0x3, "MATS+ result word " + std::to_string(result) + ", done and pass expected");
}

void add_mbist_tests(std::vector<TestCase> &t) {
  t.push_back({"mbist_algorithms", seed_mbist_algorithms, algorithms});
  t.push_back({"mbist_march_c_budget", seed_mbist_march_c_budget, march_c_budget});
  t.push_back({"mbist_fault_classes", seed_mbist_fault_classes, fault_classes});
  t.push_back({"mbist_repair", seed_mbist_repair, repair});
  t.push_back({"mbist_mission_data", seed_mbist_mission_data, mission_data});
  t.push_back({"mbist_table_refused", seed_mbist_table_refused, table_refused});
  t.push_back({"mbist_tap_session", seed_mbist_tap_session, tap_session_end_to_end});
  t.push_back({"mbist_refusals", seed_mbist_refusals, refusals});
  t.push_back({"mbist_challenge_in_run", seed_mbist_challenge_in_run, challenge_in_run});
  t.push_back({"mbist_apb_abort_phases", seed_mbist_apb_abort_phases, apb_abort_phases});
  t.push_back({"mbist_tap_abort_phases", seed_mbist_tap_abort_phases, [](Bench &b) { tap_phases(b, false); }});
  t.push_back({"mbist_trst_phases", seed_mbist_trst_phases, [](Bench &b) { tap_phases(b, true); }});
  t.push_back({"mbist_idle_expiry", seed_mbist_idle_expiry_phases, idle_expiry, false});
  t.push_back({"mbist_rst_mid_run", seed_mbist_rst_mid_run, rst_mid_run});
  t.push_back({"mbist_sweep", seed_mbist_sweep, sweep, false});
  t.push_back({"mbist_boot_repair", seed_mbist_boot_repair, boot_repair});
  t.push_back({"mbist_fail_count_saturates", seed_mbist_fail_count_saturates, fail_count_saturates});
  t.push_back({"mbist_trst_at_command", seed_mbist_trst_at_command, trst_at_command});
  t.push_back({"gate_level_mbist", seed_gate_level_mbist, gate_level_mbist});
}

}  // namespace bfs
