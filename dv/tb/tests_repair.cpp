#include <algorithm>
#include <cstdio>
#include <fstream>
#include <functional>
#include <map>
#include <memory>
#include <sstream>

#include "apb_model.h"
#include "bench.h"
#include "mbist_model.h"
#include "repair_env.h"
#include "tests.h"

namespace bfs {

std::string repair_vector_path;

namespace {

constexpr uint64_t seed_repair_one_row_each = 0x4E9A0001;
constexpr uint64_t seed_repair_spare_retired = 0x4E9A0002;
constexpr uint64_t seed_repair_committed_spare_fails = 0x4E9A0003;
constexpr uint64_t seed_repair_both_spares_bad = 0x4E9A0004;
constexpr uint64_t seed_repair_rows_beyond_spares = 0x4E9A0005;
constexpr uint64_t seed_repair_one_unrepairable = 0x4E9A0006;
constexpr uint64_t seed_repair_hard = 0x4E9A0007;
constexpr uint64_t seed_repair_hard_record_full = 0x4E9A0008;
constexpr uint64_t seed_repair_boot_slots = 0x4E9A0009;
constexpr uint64_t seed_repair_four_slots = 0x4E9A000A;
constexpr uint64_t seed_repair_dirty_after_abort = 0x4E9A000B;
constexpr uint64_t seed_repair_dirty_without_program = 0x4E9A000C;
constexpr uint64_t seed_repair_nothing_to_program = 0x4E9A000D;
constexpr uint64_t seed_repair_torn_points = 0x4E9A000E;
constexpr uint64_t seed_repair_abort_chain_shift = 0x4E9A000F;
constexpr uint64_t seed_repair_kept_across_sessions = 0x4E9A0010;
constexpr uint64_t seed_repair_refused_returned = 0x4E9A0011;
constexpr uint64_t seed_repair_refused_after_advance = 0x4E9A0012;
constexpr uint64_t seed_repair_program_time = 0x4E9A0013;
constexpr uint64_t seed_repair_trst_in_program = 0x4E9A0014;
constexpr uint64_t seed_repair_abort_held_program = 0x4E9A0015;
constexpr uint64_t seed_repair_program_after_drain = 0x4E9A0016;
constexpr uint64_t seed_repair_program_error = 0x4E9A0017;

// bad rows of the tests, as the vector generator places them
constexpr unsigned kRowSingle[kMaxMems] = {5, 0, 3, 6, 1, 4, 7, 2};
constexpr unsigned kRowPairs[kMaxMems][2] = {{1, 5}, {0, 6}, {2, 7}, {3, 4}, {1, 6}, {0, 5}, {2, 4}, {3, 7}};
constexpr unsigned kRowSpareTest = 3;
constexpr unsigned kRowOldRepair = 5;

// requirement of the repair record program with the 32-cycle OTP model
constexpr uint64_t kProgramTimeLimit = 2000;

// an OTP program slower than an abort, the exit flush and a whole new session
constexpr unsigned kSlowProgramLatency = 8000;

SramFault bad_row(unsigned row) { return SramFault::stuck(Cell{false, row, 0, 0}, 1); }
SramFault bad_spare(unsigned spare) { return SramFault::stuck(Cell{true, spare, 0, 0}, 1); }

MbistSettings settings(unsigned memories, bool repair, bool program) {
  MbistSettings s;
  s.algorithm = kMatsPlus;
  s.backgrounds = 1u << kSolid;
  s.memories = memories;
  s.repair = repair;
  s.program = program;
  return s;
}

// the smallest memory of the point, and the next smallest, to keep single-memory runs short
std::vector<unsigned> by_size(const MbistConfig &config) {
  std::vector<unsigned> order(config.num_mems);
  for (unsigned m = 0; m < config.num_mems; m++) order[m] = m;
  std::stable_sort(order.begin(), order.end(), [&](unsigned a, unsigned b) {
    return config.memories[a].addr_bits < config.memories[b].addr_bits;
  });
  return order;
}

bool needs_spares(RepairEnv &env, unsigned spares) {
  if (env.point.spare_rows >= spares) return true;
  env.b.fail("the test needs " + std::to_string(spares) + " spare rows, the point has " +
             std::to_string(env.point.spare_rows));
  return false;
}

// one bad row per memory: repaired and committed, then a run without repair passes
void one_row_each(Bench &b) {
  RepairEnv env(b);
  if (!env.boot(kLcManufacturing)) return;
  for (unsigned m = 0; m < env.point.num_mems; m++) env.inject(m, 0, bad_row(kRowSingle[m]));
  const unsigned all = env.point.memory_mask();
  if (!env.cpu_run(settings(all, true, false), "repair run")) return;
  env.check_live("after repair", env.vectors_entries("record_one_row_each"));
  env.check_repair_status("after repair", kProgramNone, true);
  for (unsigned m = 0; m < env.point.num_mems; m++)
    b.check(env.model().results().outcomes[m] == kOutcomeRepaired, "model outcome of memory " + std::to_string(m));

  if (!env.cpu_run(settings(all, false, false), "run without repair")) return;
  b.check(env.last.fail_count == 0, "fails after the repair");
  b.check((env.last.result & 3) == 3, "run without repair did not pass");
}

// spare 0 bad: retired in verify, the row moves to spare 1, and the record keeps both
void spare_retired(Bench &b) {
  RepairEnv env(b);
  if (!needs_spares(env, 2) || !env.boot(kLcManufacturing)) return;
  const unsigned m = by_size(env.point)[0];
  env.inject(m, 0, bad_row(kRowSpareTest));
  env.inject(m, 1, bad_spare(0));
  if (!env.cpu_run(settings(1u << m, true, true), "repair and program")) return;
  std::vector<uint16_t> expected(env.point.entries(), 0);
  expected[m * env.point.spare_rows] = 0x4000 | kRowSpareTest;
  expected[m * env.point.spare_rows + 1] = 0x8000 | kRowSpareTest;
  env.check_live("after repair", expected);
  b.check(env.outcome(m) == kOutcomeRepaired, "outcome " + std::to_string(env.outcome(m)) + ", expected repaired");
  env.check_repair_status("after programming", kProgramDone, false);
  env.check_slot_record("programmed slot", 0);

  if (!env.power_cycle(kLcManufacturing)) return;
  env.check_live("after boot", expected);
  env.check_live_model("after boot");
  if (!env.cpu_run(settings(1u << m, false, false), "run without repair")) return;
  b.check((env.last.result & 3) == 3 && env.last.fail_count == 0, "run without repair did not pass");
}

// a committed spare that fails in a later session is retired and replaced
void committed_spare_fails(Bench &b) {
  RepairEnv env(b);
  if (!needs_spares(env, 2) || !env.boot(kLcManufacturing)) return;
  const unsigned m = by_size(env.point)[0];
  env.inject(m, 0, bad_row(kRowSpareTest));
  if (!env.cpu_run(settings(1u << m, true, false), "first repair")) return;
  std::vector<uint16_t> expected(env.point.entries(), 0);
  expected[m * env.point.spare_rows] = 0x8000 | kRowSpareTest;
  env.check_live("after the first repair", expected);

  env.inject(m, 1, bad_spare(0));
  if (!env.cpu_run(settings(1u << m, true, true), "second repair and program")) return;
  expected[m * env.point.spare_rows] = 0x4000 | kRowSpareTest;
  expected[m * env.point.spare_rows + 1] = 0x8000 | kRowSpareTest;
  env.check_live("after the second repair", expected);
  b.check(env.outcome(m) == kOutcomeRepaired, "second session outcome " + std::to_string(env.outcome(m)));
  env.check_repair_status("after programming", kProgramDone, false);
  env.check_slot_record("programmed slot", 0);

  if (!env.cpu_run(settings(1u << m, false, false), "run without repair")) return;
  b.check((env.last.result & 3) == 3 && env.last.fail_count == 0, "run without repair did not pass");
}

// both spares bad: one memory keeps its old repair, one without a repair stays unrepaired
void both_spares_bad(Bench &b) {
  RepairEnv env(b);
  if (!needs_spares(env, 2) || !env.boot(kLcManufacturing)) return;
  if (env.point.num_mems < 2) {
    b.fail("the test needs two memories");
    return;
  }
  const unsigned old_memory = by_size(env.point)[0];
  const unsigned new_memory = by_size(env.point)[1];
  const unsigned both = 1u << old_memory | 1u << new_memory;
  env.inject(old_memory, 0, bad_row(kRowOldRepair));
  if (!env.cpu_run(settings(1u << old_memory, true, false), "old repair")) return;
  const std::vector<uint16_t> old_live = env.live();

  env.inject(old_memory, 1, bad_spare(0));
  env.inject(old_memory, 2, bad_spare(1));
  env.inject(new_memory, 0, bad_row(kRowSpareTest));
  env.inject(new_memory, 1, bad_spare(0));
  env.inject(new_memory, 2, bad_spare(1));
  if (!env.cpu_run(settings(both, true, false), "repair with bad spares")) return;
  env.check_live("after the failed repair", old_live);
  b.check(env.outcome(old_memory) == kOutcomeFail, "memory with the old repair not unrepairable");
  b.check(env.outcome(new_memory) == kOutcomeFail, "memory without a repair not unrepairable");
  b.check((env.last.result & 2) == 0, "pass set with unrepairable memories");
}

// more bad rows than spares: unrepairable, nothing changes
void rows_beyond_spares(Bench &b) {
  RepairEnv env(b);
  if (!env.boot(kLcManufacturing)) return;
  const unsigned m = by_size(env.point)[0];
  for (unsigned r = 0; r <= env.point.spare_rows; r++) env.inject(m, r, bad_row(2 * r + 1));
  if (!env.cpu_run(settings(1u << m, true, false), "repair run")) return;
  env.check_live("after the repair run", std::vector<uint16_t>(env.point.entries(), 0));
  b.check(env.outcome(m) == kOutcomeFail, "outcome " + std::to_string(env.outcome(m)) + ", expected fail");
  env.check_repair_status("after the repair run", kProgramNone, false);
}

// one unrepairable memory beside repairable ones, then the record of the others
void one_unrepairable(Bench &b) {
  RepairEnv env(b);
  if (!env.boot(kLcManufacturing)) return;
  if (env.point.num_mems < 2) {
    b.fail("the test needs two memories");
    return;
  }
  const OtpImage before = b.otp.memory;
  for (unsigned m = 0; m < env.point.num_mems; m++) {
    if (m == 1) {
      for (unsigned r = 0; r <= env.point.spare_rows; r++) env.inject(m, r, bad_row(2 * r + 1));
    } else {
      env.inject(m, 0, bad_row(kRowSingle[m]));
    }
  }
  if (!env.cpu_run(settings(env.point.memory_mask(), true, true), "repair and program")) return;
  b.check(env.outcome(1) == kOutcomeFail, "memory 1 not unrepairable");
  for (unsigned m = 0; m < env.point.num_mems; m++)
    if (m != 1) b.check(env.outcome(m) == kOutcomeRepaired, "memory " + std::to_string(m) + " not repaired");
  env.check_live("after repair", env.vectors_entries("record_one_row_each_but_1"));
  env.check_repair_status("after programming", kProgramDone, false);
  env.check_slot_words("programmed slot", 0, "record_one_row_each_but_1");
  env.check_otp_outside_slots("after programming", before);
}

// program, reset, boot load and a run without repair; reports program and boot time
void hard_repair_flow(Bench &b, const std::string &set, bool by_tap) {
  RepairEnv env(b);
  const unsigned lifecycle = by_tap ? kLcField : kLcManufacturing;
  if (!env.boot(lifecycle)) return;
  const std::vector<uint16_t> entries = env.vectors_entries("record_" + set);
  if (entries.empty()) return;
  env.inject_rows(entries);
  const OtpImage before = b.otp.memory;
  const unsigned all = env.point.memory_mask();
  const bool ran = by_tap ? env.tap_run(settings(all, true, true), kLevelLbist, "repair and program")
                          : env.cpu_run(settings(all, true, true), "repair and program");
  if (!ran) return;
  env.check_live("after repair", entries);
  env.check_repair_status("after programming", kProgramDone, false);
  env.check_slot_words("programmed slot", 0, "record_" + set);
  env.check_otp_outside_slots("after programming", before);
  for (unsigned s = 1; s < kRepairSlots; s++) env.check_slot_blank("after programming", s);
  const uint64_t program_cycles = env.program_cycles();
  std::printf("repair-program RS_T %u entries %u words %u cycles %llu limit %llu %s\n", b.config.rs_t,
              env.point.entries(), b.config.record_words() + 1, (unsigned long long)program_cycles,
              (unsigned long long)kProgramTimeLimit, program_cycles <= kProgramTimeLimit ? "met" : "missed");
  b.check(program_cycles > 0 && program_cycles <= kProgramTimeLimit,
          "record program took " + std::to_string(program_cycles) + " cycles");

  const uint64_t boot_cycles = env.power_cycle(lifecycle);
  if (!boot_cycles) return;
  std::printf("repair-boot RS_T %u with slot 0 sealed: %llu cycles from rst_n release to quiesce_req low\n",
              b.config.rs_t, (unsigned long long)boot_cycles);
  env.check_live("after boot", entries);
  env.check_boot("after boot", {kSlotSealed, kSlotBlank, kSlotBlank, kSlotBlank}, true, 0, false);
  if (!env.cpu_run(settings(all, false, false), "run without repair after boot")) return;
  b.check((env.last.result & 3) == 3 && env.last.fail_count == 0, "run without repair after boot did not pass");
}

// boot time without any sealed slot, beside the one of hard_repair_flow
void program_time(Bench &b) {
  RepairEnv env(b);
  if (!env.boot(kLcManufacturing)) return;
  const uint64_t blank_boot = env.power_cycle(kLcManufacturing);
  std::printf("repair-boot RS_T %u with every slot blank: %llu cycles from rst_n release to quiesce_req low\n",
              b.config.rs_t, (unsigned long long)blank_boot);
  hard_repair_flow(b, "one_row_each", false);
}

// slot images at boot
void boot_slots(Bench &b) {
  RepairEnv env(b);
  struct Case {
    std::vector<std::string> slots;
    std::array<unsigned, kRepairSlots> states;
    bool loaded;
    unsigned slot;
    bool fault;
  };
  const unsigned t = b.config.rs_t;
  const unsigned B = kSlotBlank, S = kSlotSealed, T = kSlotTorn;
  std::vector<Case> cases = {
      {{"blank", "blank", "blank", "blank"}, {B, B, B, B}, false, 0, false},
      {{"record_one_row_each", "blank", "blank", "blank"}, {S, B, B, B}, true, 0, false},
      {{"record_slot0_marker", "record_slot1_marker", "blank", "blank"}, {S, S, B, B}, true, 1, false},
      {{"blank", "blank", "record_slot2_marker", "blank"}, {B, B, S, B}, true, 2, false},
      {{"record_bit_pattern", "blank", "blank", "blank"}, {S, B, B, B}, true, 0, false},
      {{"seal_only", "blank", "blank", "blank"}, {S, B, B, B}, true, 0, false},
      {{"seal_clear_8", "blank", "blank", "blank"}, {S, B, B, B}, true, 0, false},
      {{"seal_clear_9", "blank", "blank", "blank"}, {T, B, B, B}, false, 0, false},
      {{"record_slot0_marker", "seal_clear_9", "blank", "blank"}, {S, T, B, B}, true, 0, false},
      {{"record_slot0_marker", "torn_one_bit", "blank", "blank"}, {S, T, B, B}, true, 0, false},
      {{"record_slot0_marker", "blank", "blank", "uncorrectable_" + std::to_string(t + 1)}, {S, B, B, S}, true, 0, true},
      {{"uncorrectable_" + std::to_string(2 * t + 2), "blank", "blank", "blank"}, {S, B, B, B}, false, 0, true},
  };
  for (const std::string &name : env.vectors_names("torn_after_"))
    cases.push_back({{"record_slot0_marker", name, "blank", "blank"}, {S, T, B, B}, true, 0, false});
  for (unsigned cleared = 1; cleared < 8; cleared++)
    cases.push_back({{"blank", "seal_clear_" + std::to_string(cleared), "blank", "blank"}, {B, S, B, B}, true, 1, false});
  for (unsigned errors = 1; errors <= t; errors++)
    cases.push_back({{"blank", "blank", "errors_" + std::to_string(errors), "blank"}, {B, B, S, B}, true, 2, false});

  for (const Case &c : cases) {
    std::string where = "slots";
    for (const auto &name : c.slots) where += " " + name;
    std::array<std::array<uint32_t, kRepairSlotWords>, kRepairSlots> images;
    std::vector<uint16_t> expected(env.point.entries(), 0);
    bool known = true;
    for (unsigned s = 0; s < kRepairSlots; s++) {
      const SlotImage *image = env.vectors.find(t, env.point.num_mems, env.point.spare_rows, c.slots[s]);
      if (!image) {
        b.fail(where + ": no vector " + c.slots[s]);
        known = false;
        break;
      }
      images[s] = image->words;
      if (c.loaded && s == c.slot) expected = image->entries;
    }
    if (!known) continue;
    if (!env.boot(kLcManufacturing, images)) return;
    env.check_boot(where, c.states, c.loaded, c.slot, c.fault);
    env.check_live(where, expected);
    if (c.fault) env.check_tap_open(where);
  }
}

// every slot sealed: boot loads slot 3, and a new repair finds no blank slot
void four_slots(Bench &b) {
  RepairEnv env(b);
  std::array<std::array<uint32_t, kRepairSlotWords>, kRepairSlots> images;
  for (unsigned s = 0; s < kRepairSlots; s++) {
    const SlotImage *image = env.vectors.find(b.config.rs_t, env.point.num_mems, env.point.spare_rows,
                                              "record_slot" + std::to_string(s) + "_marker");
    if (!image) {
      b.fail("no vector for slot " + std::to_string(s));
      return;
    }
    images[s] = image->words;
  }
  if (!env.boot(kLcManufacturing, images)) return;
  env.check_boot("after boot", {kSlotSealed, kSlotSealed, kSlotSealed, kSlotSealed}, true, 3, false);
  env.check_live("after boot", env.vectors_entries("record_slot3_marker"));
  const OtpImage before = b.otp.memory;
  // the marker holds spare 0 of memory 0, so the new row goes to a free spare
  const unsigned m = env.point.num_mems > 1 ? 1 : 0;
  const unsigned spare = m == 0 ? 1 : 0;
  if (!needs_spares(env, spare + 1)) return;
  env.inject(m, spare, bad_row(kRowPairs[m][1]));
  if (!env.cpu_run(settings(1u << m, true, true), "repair and program")) return;
  b.check(env.outcome(m) == kOutcomeRepaired, "memory not repaired");
  b.check((env.live()[m * env.point.spare_rows + spare] & 0x8000) != 0, "new spare not live");
  env.check_repair_status("after programming", kProgramNoSlot, true);
  b.check(env.repair_programs() == 0, "an OTP program was issued without a blank slot");
  b.check(b.otp.memory == before, "OTP changed without a blank slot");
}

// abort after the first record word, then a session with the program bit only
void dirty_after_abort(Bench &b) {
  RepairEnv env(b);
  if (!env.boot(kLcManufacturing)) return;
  const std::vector<uint16_t> entries = env.vectors_entries("record_one_row_each");
  env.inject_rows(entries);
  const unsigned all = env.point.memory_mask();
  env.abort_at_program = 1;
  if (!env.cpu_run(settings(all, true, true), "aborted program")) return;
  env.check_repair_status("after the abort", kProgramAborted, true);
  env.check_slot_states("after the abort", {kSlotTorn, kSlotBlank, kSlotBlank, kSlotBlank});
  env.check_live("after the abort", entries);

  env.abort_at_program = 0;
  const unsigned small = 1u << by_size(env.point)[0];
  if (!env.cpu_run(settings(small, false, true), "program only")) return;
  env.check_repair_status("after programming", kProgramDone, false);
  env.check_slot_states("after programming", {kSlotTorn, kSlotSealed, kSlotBlank, kSlotBlank});
  env.check_slot_words("programmed slot", 1, "record_one_row_each");

  if (!env.power_cycle(kLcManufacturing)) return;
  env.check_boot("after boot", {kSlotTorn, kSlotSealed, kSlotBlank, kSlotBlank}, true, 1, false);
  env.check_live("after boot", entries);
}

// A slow OTP macro still owes the responses of an aborted program when the next session ends its
// run. That session programs once the drain has ended, into the next blank slot.
void program_after_drain(Bench &b) {
  RepairEnv env(b);
  if (!env.boot(kLcManufacturing)) return;
  b.otp.program_latency = kSlowProgramLatency;
  const std::vector<uint16_t> entries = env.vectors_entries("record_one_row_each");
  env.inject_rows(entries);
  env.abort_at_program = 1;
  if (!env.cpu_run(settings(env.point.memory_mask(), true, true), "aborted program")) return;
  env.abort_at_program = 0;
  b.check(!b.otp.pending.empty(), "no OTP response of the aborted program outstanding after its abort");

  const uint64_t second = b.cycle;
  const size_t events = b.otp.events.size();
  const size_t commands = b.memories.commands.size();
  const unsigned small = 1u << by_size(env.point)[0];
  if (!env.cpu_run(settings(small, false, true), "program after the drain")) return;
  env.check_repair_status("after programming", kProgramDone, false);
  env.check_slot_states("after programming", {kSlotTorn, kSlotSealed, kSlotBlank, kSlotBlank});
  env.check_slot_words("programmed slot", 1, "record_one_row_each");

  // the run ended while the drain went on, and no program left before the drain ended
  uint64_t drained = 0, first_program = 0;
  for (size_t i = events; i < b.otp.events.size(); i++) {
    const OtpAgent::Event &e = b.otp.events[i];
    if (e.response && !first_program) drained = e.cycle;
    if (!e.response && e.write && !first_program) first_program = e.cycle;
  }
  uint64_t last_operation = 0;
  for (size_t i = commands; i < b.memories.commands.size(); i++)
    last_operation = std::max(last_operation, b.memories.commands[i].cycle);
  std::printf("program-after-drain: run from %llu to %llu, drain ended %llu, first program %llu\n",
              (unsigned long long)second, (unsigned long long)last_operation, (unsigned long long)drained,
              (unsigned long long)first_program);
  b.check(last_operation > second && drained > last_operation, "the second run did not end before the drain");
  b.check(first_program > drained, "a program of the second session left before the drain ended");

  if (!env.power_cycle(kLcManufacturing)) return;
  env.check_boot("after boot", {kSlotTorn, kSlotSealed, kSlotBlank, kSlotBlank}, true, 1, false);
  env.check_live("after boot", entries);
}

// An OTP error on the first record word, which still sets the upper half of its bits, leaves
// slot 0 torn, so the next session programs slot 1.
void program_error(Bench &b) {
  RepairEnv env(b);
  if (!env.boot(kLcManufacturing)) return;
  const std::vector<uint16_t> entries = env.vectors_entries("record_one_row_each");
  env.inject_rows(entries);
  b.otp.error_request = long(b.otp.accepted);
  b.otp.error_program_bits = 0xFFFF0000u;
  if (!env.cpu_run(settings(env.point.memory_mask(), true, true), "program with an OTP error")) return;
  b.otp.error_request = -1;
  env.check_repair_status("after the OTP error", kProgramOtpError, true);
  env.check_slot_states("after the OTP error", {kSlotTorn, kSlotBlank, kSlotBlank, kSlotBlank});
  b.check(env.repair_programs() == 1, "programs after the OTP error: " + std::to_string(env.repair_programs()));
  const uint32_t torn_word = b.otp.memory[kOtpRepairBase];
  b.check(torn_word != 0, "the failed program set no bit of slot 0");

  const unsigned small = 1u << by_size(env.point)[0];
  if (!env.cpu_run(settings(small, false, true), "program after the OTP error")) return;
  env.check_repair_status("after programming", kProgramDone, false);
  env.check_slot_states("after programming", {kSlotTorn, kSlotSealed, kSlotBlank, kSlotBlank});
  env.check_slot_words("programmed slot", 1, "record_one_row_each");
  b.check(b.otp.memory[kOtpRepairBase] == torn_word, "slot 0 programmed again");

  if (!env.power_cycle(kLcManufacturing)) return;
  env.check_boot("after boot", {kSlotTorn, kSlotSealed, kSlotBlank, kSlotBlank}, true, 1, false);
  env.check_live("after boot", entries);
}

// a repair without the program bit stays dirty, and a later session programs it
void dirty_without_program(Bench &b) {
  RepairEnv env(b);
  if (!env.boot(kLcManufacturing)) return;
  const std::vector<uint16_t> entries = env.vectors_entries("record_one_row_each");
  env.inject_rows(entries);
  const unsigned all = env.point.memory_mask();
  if (!env.cpu_run(settings(all, true, false), "repair without program")) return;
  env.check_repair_status("after repair", kProgramNone, true);
  b.check(env.repair_programs() == 0, "OTP programmed without the program bit");
  const unsigned small = 1u << by_size(env.point)[0];
  if (!env.cpu_run(settings(small, false, true), "program only")) return;
  env.check_repair_status("after programming", kProgramDone, false);
  env.check_slot_words("programmed slot", 0, "record_one_row_each");
  // a second program finds the flag clear
  if (!env.cpu_run(settings(small, false, true), "program again")) return;
  env.check_repair_status("after the second program", kProgramNothing, false);
  env.check_slot_states("after the second program", {kSlotSealed, kSlotBlank, kSlotBlank, kSlotBlank});
}

// nothing to program: no fails, no commit, no OTP program
void nothing_to_program(Bench &b) {
  RepairEnv env(b);
  if (!env.boot(kLcManufacturing)) return;
  const OtpImage before = b.otp.memory;
  const unsigned m = by_size(env.point)[0];
  if (!env.cpu_run(settings(1u << m, true, true), "repair and program")) return;
  b.check(env.outcome(m) == kOutcomePass, "outcome " + std::to_string(env.outcome(m)) + ", expected pass");
  env.check_repair_status("after the session", kProgramNothing, false);
  b.check(env.repair_programs() == 0, "OTP programmed with nothing to program");
  b.check(b.otp.memory == before, "OTP changed with nothing to program");
}

// aborts after several record words leave one torn slot each, and boot skips them
void torn_points(Bench &b) {
  RepairEnv env(b);
  if (!env.boot(kLcManufacturing)) return;
  const std::vector<uint16_t> entries = env.vectors_entries("record_one_row_each");
  env.inject_rows(entries);
  if (!env.cpu_run(settings(env.point.memory_mask(), true, false), "repair")) return;
  const unsigned small = 1u << by_size(env.point)[0];
  const unsigned words = b.config.record_words();
  const std::vector<unsigned> points = {1, (words + 1) / 2, words};
  std::array<unsigned, kRepairSlots> states = {kSlotBlank, kSlotBlank, kSlotBlank, kSlotBlank};
  for (unsigned i = 0; i < points.size(); i++) {
    const std::string where = "abort after program " + std::to_string(points[i]);
    env.abort_at_program = points[i];
    if (!env.cpu_run(settings(small, false, true), where)) return;
    env.abort_at_program = 0;
    states[i] = kSlotTorn;
    env.check_repair_status(where, kProgramAborted, true);
    env.check_slot_states(where, states);
    b.check(env.repair_programs() == points[i],
            where + ": " + std::to_string(env.repair_programs()) + " programs issued");
  }
  if (!env.cpu_run(settings(small, false, true), "program into the last slot")) return;
  states[3] = kSlotSealed;
  env.check_repair_status("after programming", kProgramDone, false);
  env.check_slot_states("after programming", states);
  env.check_slot_words("programmed slot", 3, "record_one_row_each");

  if (!env.power_cycle(kLcManufacturing)) return;
  env.check_boot("after boot", states, true, 3, false);
  env.check_live("after boot", entries);
}

// aborts while the chain is shifted out for programming; the old repair stays and passes
void abort_chain_shift(Bench &b) {
  RepairEnv env(b);
  if (!env.boot(kLcManufacturing)) return;
  const std::vector<uint16_t> entries = env.vectors_entries("record_one_row_each");
  env.inject_rows(entries);
  if (!env.cpu_run(settings(env.point.memory_mask(), true, false), "repair")) return;
  const unsigned small = 1u << by_size(env.point)[0];
  const unsigned chain = 16 * env.point.entries();
  for (unsigned shift : {1u, chain / 4, chain / 2, 3 * chain / 4, chain - 4}) {
    const std::string where = "abort at chain shift " + std::to_string(shift);
    env.abort_at_shift = shift;
    if (!env.cpu_run(settings(small, false, true), where)) return;
    env.abort_at_shift = 0;
    env.check_live(where, entries);
    env.check_repair_status(where, kProgramAborted, true);
    b.check(env.repair_programs() == 0, where + ": a program was issued");
    env.check_slot_states(where, {kSlotBlank, kSlotBlank, kSlotBlank, kSlotBlank});
    if (!env.cpu_run(settings(env.point.memory_mask(), false, false), where + ", run without repair")) return;
    b.check((env.last.result & 3) == 3 && env.last.fail_count == 0, where + ": run on the old repair did not pass");
  }
  if (!env.cpu_run(settings(small, false, true), "program after the aborts")) return;
  env.check_repair_status("after programming", kProgramDone, false);
  env.check_slot_words("programmed slot", 0, "record_one_row_each");
}

// trst_n during the program of a TAP session leaves a torn slot and the repair dirty
void trst_in_program(Bench &b) {
  RepairEnv env(b);
  if (!env.boot(kLcField)) return;
  const std::vector<uint16_t> entries = env.vectors_entries("record_one_row_each");
  env.inject_rows(entries);
  env.abort_at_program = 1;
  env.abort_by_trst = true;
  const bool ran = env.tap_run(settings(env.point.memory_mask(), true, true), kLevelLbist, "trst_n in the program");
  env.abort_at_program = 0;
  env.abort_by_trst = false;
  if (!ran) return;
  env.check_repair_status("after trst_n", kProgramAborted, true);
  env.check_slot_states("after trst_n", {kSlotTorn, kSlotBlank, kSlotBlank, kSlotBlank});
  env.check_live("after trst_n", entries);
}

// An APB abort while a record program waits for the OTP port. The held program is still
// taken, and nothing of a later word is offered. The port stops after the programs of the
// words before the first entry of the memory, so that the held word is not zero.
void abort_held_program(Bench &b) {
  RepairEnv env(b);
  if (!env.boot(kLcManufacturing)) return;
  const unsigned m = by_size(env.point)[0];
  const unsigned held = m * env.point.spare_rows / 2;
  env.inject(m, 0, bad_row(kRowSpareTest));
  env.hold_program = true;
  env.hold_after = held;
  const size_t events = b.otp.events.size();
  const bool ran = env.cpu_run(settings(1u << m, true, true), "abort with a held program");
  env.hold_program = false;
  if (!ran) return;
  b.check(env.outcome(m) == kOutcomeRepaired, "outcome " + std::to_string(env.outcome(m)) + ", expected repaired");
  env.check_repair_status("after the abort", kProgramAborted, true);
  env.check_slot_states("after the abort", {kSlotTorn, kSlotBlank, kSlotBlank, kSlotBlank});
  b.check(env.repair_programs() == held + 1,
          std::to_string(env.repair_programs()) + " programs issued, expected " + std::to_string(held + 1));
  env.check_slot_record("torn slot", 0, held + 1);
  for (size_t i = events; i < b.otp.events.size(); i++) {
    const OtpAgent::Event &e = b.otp.events[i];
    if (!e.response && e.addr > kOtpRepairBase + held && e.addr < kOtpRepairBase + kRepairSlots * kRepairSlotWords)
      b.fail("request to OTP word " + std::to_string(e.addr) + " after the abort");
  }
}

// a flush, an LBIST run and a compressed scan session leave the committed repair in place
void kept_across_sessions(Bench &b) {
  RepairEnv env(b);
  if (!env.boot(kLcManufacturing)) return;
  const std::vector<uint16_t> entries = env.vectors_entries("record_one_row_each");
  env.inject_rows(entries);
  const unsigned all = env.point.memory_mask();
  if (!env.cpu_run(settings(all, true, false), "repair")) return;
  env.check_live("after repair", entries);

  env.cpu_lbist("CPU LBIST run");
  env.check_live("after the LBIST run", entries);

  env.compressed_session("compressed scan session");
  env.check_live("after the compressed scan session", entries);

  env.aborted_run("aborted LBIST run");
  env.check_live("after the aborted run", entries);

  if (!env.cpu_run(settings(all, false, false), "run without repair")) return;
  b.check((env.last.result & 3) == 3 && env.last.fail_count == 0, "run after the sessions did not pass");
}

// programming is refused in the returned state
void refused_returned(Bench &b) {
  RepairEnv env(b);
  if (!env.boot(kLcReturned)) return;
  const unsigned m = by_size(env.point)[0];
  env.inject(m, 0, bad_row(kRowSpareTest));
  if (!env.cpu_run(settings(1u << m, true, true), "repair and program")) return;
  b.check(env.outcome(m) == kOutcomeRepaired, "memory not repaired");
  env.check_repair_status("after the session", kProgramRefused, true);
  b.check(env.repair_programs() == 0, "OTP programmed in the returned state");
}

// an APB advance to returned during a CPU run refuses the program that follows
void refused_after_advance(Bench &b) {
  RepairEnv env(b);
  if (!env.boot(kLcManufacturing)) return;
  const unsigned m = by_size(env.point)[0];
  env.inject(m, 0, bad_row(kRowSpareTest));
  env.advance_in_run = kLcReturned;
  if (!env.cpu_run(settings(1u << m, true, true), "repair and program")) return;
  env.advance_in_run = 0;
  b.check(env.outcome(m) == kOutcomeRepaired, "memory not repaired");
  env.check_repair_status("after the session", kProgramRefused, true);
  b.check(env.repair_programs() == 0, "OTP repair words programmed after the advance to returned");
  const uint32_t status = env.apb_read(kApbStatusLo);
  b.check(((status >> 24) & 3) == kLcReturned, "lifecycle " + std::to_string((status >> 24) & 3) + " after the advance");
}

}  // namespace

void add_repair_tests(std::vector<TestCase> &tests) {
  tests.push_back({"repair_one_row_each", seed_repair_one_row_each, one_row_each});
  tests.push_back({"repair_spare_retired", seed_repair_spare_retired, spare_retired});
  tests.push_back({"repair_committed_spare_fails", seed_repair_committed_spare_fails, committed_spare_fails});
  tests.push_back({"repair_both_spares_bad", seed_repair_both_spares_bad, both_spares_bad});
  tests.push_back({"repair_rows_beyond_spares", seed_repair_rows_beyond_spares, rows_beyond_spares});
  tests.push_back({"repair_one_unrepairable", seed_repair_one_unrepairable, one_unrepairable});
  tests.push_back({"repair_hard_tap", seed_repair_hard, [](Bench &b) { hard_repair_flow(b, "one_row_each", true); }});
  tests.push_back({"repair_hard_record_full", seed_repair_hard_record_full,
                   [](Bench &b) { hard_repair_flow(b, "two_rows_each", false); }, false});
  tests.push_back({"repair_boot_slots", seed_repair_boot_slots, boot_slots});
  tests.push_back({"repair_four_slots", seed_repair_four_slots, four_slots});
  tests.push_back({"repair_dirty_after_abort", seed_repair_dirty_after_abort, dirty_after_abort});
  tests.push_back({"repair_dirty_without_program", seed_repair_dirty_without_program, dirty_without_program});
  tests.push_back({"repair_nothing_to_program", seed_repair_nothing_to_program, nothing_to_program});
  tests.push_back({"repair_torn_points", seed_repair_torn_points, torn_points});
  tests.push_back({"repair_abort_chain_shift", seed_repair_abort_chain_shift, abort_chain_shift});
  tests.push_back({"repair_trst_in_program", seed_repair_trst_in_program, trst_in_program});
  tests.push_back({"repair_abort_held_program", seed_repair_abort_held_program, abort_held_program});
  tests.push_back({"repair_program_after_drain", seed_repair_program_after_drain, program_after_drain});
  tests.push_back({"repair_program_error", seed_repair_program_error, program_error});
  tests.push_back({"repair_kept_across_sessions", seed_repair_kept_across_sessions, kept_across_sessions});
  tests.push_back({"repair_refused_returned", seed_repair_refused_returned, refused_returned});
  tests.push_back({"repair_refused_after_advance", seed_repair_refused_after_advance, refused_after_advance});
  tests.push_back({"repair_program_time", seed_repair_program_time, program_time, false});
}

}  // namespace bfs
