#include <cstdio>
#include <functional>
#include <string>
#include <vector>

#include "mbist_model.h"

using namespace bfs;

namespace {

unsigned failures = 0;
unsigned checks = 0;

void expect(bool condition, const std::string &what) {
  checks++;
  if (condition) return;
  failures++;
  std::printf("  FAIL %s\n", what.c_str());
}

void expect_equal(uint64_t seen, uint64_t expected, const std::string &what) {
  expect(seen == expected, what + ": " + std::to_string(seen) + ", expected " + std::to_string(expected));
}

// one or two small memories of 64 words of 8 bits, four words per row
MbistConfig small_config(unsigned mems, unsigned spare_rows) {
  MbistConfig c;
  c.num_mems = mems;
  c.spare_rows = spare_rows;
  c.bus_stages = 0;
  for (unsigned m = 0; m < mems; m++) c.memories[m] = {6, 8, 4};
  return c;
}

MbistSettings settings(unsigned algorithm, unsigned backgrounds, unsigned memories, bool repair = false) {
  MbistSettings s;
  s.algorithm = algorithm;
  s.backgrounds = backgrounds;
  s.memories = memories;
  s.repair = repair;
  return s;
}

void backgrounds() {
  const MemoryShape shape{6, 8, 4};
  expect_equal(background_word(shape, kSolid, false, 5), 0x00, "solid");
  expect_equal(background_word(shape, kSolid, true, 5), 0xFF, "solid inverted");
  expect_equal(background_word(shape, kChecker, false, 0), 0x00, "checker row 0 column 0");
  expect_equal(background_word(shape, kChecker, false, 1), 0xFF, "checker row 0 column 1");
  expect_equal(background_word(shape, kChecker, false, 4), 0xFF, "checker row 1 column 0");
  expect_equal(background_word(shape, kChecker, false, 5), 0x00, "checker row 1 column 1");
  expect_equal(background_word(shape, kRowStripe, false, 3), 0x00, "row stripe row 0");
  expect_equal(background_word(shape, kRowStripe, false, 6), 0xFF, "row stripe row 1");
  expect_equal(background_word(shape, kColumnStripe, false, 2), 0x00, "column stripe column 2");
  expect_equal(background_word(shape, kColumnStripe, false, 3), 0xFF, "column stripe column 3");
  // with eight words per row, bit b of word column w sits in physical column 8b + w
  const MemoryShape wide{6, 4, 8};
  expect_equal(background_word(wide, kChecker, true, 9), 0xF, "checker inverted row 1 column 1");
}

void fault_free() {
  for (unsigned algorithm : {kMatsPlus, kMarchCMinus, kMarchSs}) {
    MbistModel model(small_config(1, 2));
    const auto session = model.run(settings(algorithm, 0xF, 1));
    const unsigned per_word[] = {5, 10, 22};
    expect_equal(session.commands.size(), 4 * 64 * per_word[algorithm], "commands of algorithm " + std::to_string(algorithm));
    expect(model.results().done && model.results().pass, "fault-free run passes");
    expect_equal(model.results().fail_count, 0, "fault-free fail count");
    expect_equal(model.results().outcome_word(), kOutcomePass, "fault-free outcome");
    expect_equal(model.results().result_word(), 0x3, "fault-free result word");
  }
  // down elements run from the top address, and March C- ends with u(r0)
  MbistModel model(small_config(1, 2));
  const auto session = model.run(settings(kMatsPlus, 1, 1));
  expect_equal(session.commands[64].address, 0, "second element starts at 0");
  expect_equal(session.commands[192].address, 63, "down element starts at the top");
  expect(session.commands[192].op == 2 && session.commands[192].invert, "down element opens with r1");
  expect_equal(session.element_ends.size(), 3, "element ends");
  expect_equal(session.element_ends[1], 192, "end of the second element");
}

void single_faults() {
  {
    // stuck-at-1 at address 5 bit 3: only r0 sees it
    MbistModel model(small_config(1, 2));
    model.set_fault(0, 0, SramFault::stuck(cell_of({6, 8, 4}, 5, 3), 1));
    model.run(settings(kMatsPlus, 1, 1));
    const auto &r = model.results();
    expect_equal(r.fail_count, 1, "stuck-at-1 fails");
    expect_equal(r.log_word(0), 0x00100005, "stuck-at-1 log word 0");
    expect_equal(r.log_word(1), 3, "stuck-at-1 log word 1");
    expect_equal(r.outcome_word(), kOutcomeFail, "stuck-at-1 outcome");
    expect_equal(r.result_word(), 0x101, "stuck-at-1 result word");
  }
  {
    // rising transition fails at address 2 bit 0: the r1 of the down element
    MbistModel model(small_config(1, 2));
    model.set_fault(0, 0, SramFault::transition(cell_of({6, 8, 4}, 2, 0), true));
    model.run(settings(kMatsPlus, 1, 1));
    const auto &r = model.results();
    expect_equal(r.fail_count, 1, "transition fails");
    expect_equal(r.log_word(0), 0x08200002, "transition log word 0");
    expect_equal(r.log_word(1), 0, "transition log word 1");
  }
  {
    // the w1 of address 1 inverts bit 0 of address 0, seen by the final r1 at address 0
    MbistModel model(small_config(1, 2));
    model.set_fault(0, 0, SramFault::inversion(cell_of({6, 8, 4}, 1, 0), true, cell_of({6, 8, 4}, 0, 0)));
    model.run(settings(kMatsPlus, 1, 1));
    const auto &r = model.results();
    expect_equal(r.fail_count, 1, "inversion coupling fails");
    expect_equal(r.log_word(0), 0x08200000, "inversion coupling log word 0");
  }
  {
    // idempotent coupling to 0: the falling w0 of address 9 in the down element clears bit 7 of
    // address 8 before its r1
    MbistModel model(small_config(1, 2));
    model.set_fault(0, 0, SramFault::idempotent(cell_of({6, 8, 4}, 9, 7), false, cell_of({6, 8, 4}, 8, 7), 0));
    model.run(settings(kMatsPlus, 1, 1));
    expect_equal(model.results().fail_count, 1, "falling idempotent coupling in MATS+");
    expect_equal(model.results().log_word(0), 0x08200008, "falling idempotent coupling log word 0");
    MbistModel march(small_config(1, 2));
    march.set_fault(0, 0, SramFault::idempotent(cell_of({6, 8, 4}, 9, 7), true, cell_of({6, 8, 4}, 8, 7), 0));
    march.run(settings(kMarchCMinus, 1, 1));
    // rising w1 of address 9 in u(r0,w1) clears address 8 after its w1: seen by u(r1,w0);
    // in d(r0,w1) address 9 rises before address 8 is written, so no second fail
    expect_equal(march.results().fail_count, 1, "idempotent coupling in March C-");
    expect_equal(march.results().log_word(0), 0x08200008, "idempotent coupling log word 0");
    expect_equal(march.results().log_word(1), 7, "idempotent coupling log word 1");
  }
  {
    // address 3 decodes to 7: two multi-bit fails, in order of return
    MbistModel model(small_config(1, 2));
    model.set_fault(0, 0, SramFault::decoder(3, 7));
    model.run(settings(kMatsPlus, 1, 1));
    const auto &r = model.results();
    expect_equal(r.fail_count, 2, "decoder fault fails");
    expect_equal(r.log_word(0), 0x00100007, "decoder fault first entry");
    expect_equal(r.log_word(1), 0x100, "decoder fault first entry multi");
    expect_equal(r.log_word(2), 0x08200003, "decoder fault second entry");
  }
}

void log_order_and_saturation() {
  // the same address fails in both memories: memory 0 first; the log keeps 8 entries
  MbistModel model(small_config(2, 2));
  for (unsigned m = 0; m < 2; m++)
    for (unsigned a = 0; a < 8; a++) model.set_fault(m, a, SramFault::stuck(cell_of({6, 8, 4}, 10 + a, m), 1));
  model.run(settings(kMatsPlus, 1, 3));
  const auto &r = model.results();
  expect_equal(r.fail_count, 16, "two memories, eight fails each");
  expect_equal(r.log.size(), 8, "log holds eight");
  expect_equal(r.log_word(0), 0x0010000A, "first entry memory 0");
  expect_equal(r.log_word(2), 0x0011000A, "second entry memory 1, same address");
  expect_equal(r.log_word(14), 0x0011000D, "last entry");
  expect_equal(r.log_word(16), 0, "beyond the entries held");
  expect_equal(r.result_word(), 0x801, "result word with a full log");

  // six reads of ones against zero on 65,536 words pass 0xFFFF
  MbistConfig big = small_config(1, 1);
  big.memories[0] = {16, 8, 8};
  MbistModel wide(big);
  std::vector<MarchElement> reads{{false, {kW1}}, {false, {kR0, kR0, kR0, kR0, kR0, kR0}}};
  MbistSettings s = settings(kProgrammed, 1, 1);
  s.set_table(reads);
  wide.run(s);
  expect_equal(wide.results().fail_count, 0xFFFF, "fail count saturates");
  expect_equal(wide.results().log.size(), 8, "log full");
}

void smaller_memory() {
  // memory 1 has 16 words, memory 0 64: memory 1 skips the addresses at and above 16
  MbistConfig c = small_config(2, 2);
  c.memories[1] = {4, 8, 4};
  MbistModel model(c);
  model.set_fault(1, 0, SramFault::stuck(cell_of(c.memories[1], 15, 0), 1));
  const auto session = model.run(settings(kMatsPlus, 1, 3));
  expect_equal(session.commands.size(), 5 * 64, "range of the largest memory");
  expect_equal(model.results().fail_count, 1, "the small memory fails once");
  expect_equal(model.results().log_word(0), 0x0011000F, "fail of the small memory");
  expect_equal(model.results().outcome_word(), kOutcomePass | kOutcomeFail << 2, "outcomes");
}

void repair_loop() {
  const MemoryShape shape{6, 8, 4};
  {
    // one faulty row, repaired in round 0
    MbistModel model(small_config(1, 2));
    model.set_fault(0, 0, SramFault::stuck(cell_of(shape, 8, 1), 1));
    const auto session = model.run(settings(kMatsPlus, 1, 1, true));
    expect_equal(session.commands.size(), 2 * 5 * 64, "analysis and verify run");
    expect_equal(model.results().outcome_word(), kOutcomeRepaired, "repaired");
    expect(model.results().pass && model.dirty, "pass and dirty");
    expect(model.live(0)[0] == RepairEntry{true, false, 2}, "spare 0 takes row 2");
    expect(model.live(0)[1] == RepairEntry{}, "spare 1 free");
    expect_equal(session.commands[320].run, kRunVerify, "verify run follows");
    // a second session sees the committed spare and passes without a change
    const auto again = model.run(settings(kMatsPlus, 1, 1, true));
    expect_equal(again.commands.size(), 5 * 64, "analysis run only");
    expect_equal(model.results().outcome_word(), kOutcomePass, "repaired memory passes");
  }
  {
    // the spare that takes row 2 is faulty: verify fails, round 1 takes spare 1
    MbistModel model(small_config(1, 2));
    model.set_fault(0, 0, SramFault::stuck(cell_of(shape, 8, 0), 1));
    model.set_fault(0, 1, SramFault::stuck(Cell{true, 0, 0, 0}, 1));
    const auto session = model.run(settings(kMatsPlus, 1, 1, true));
    expect_equal(session.commands.size(), 4 * 5 * 64, "two rounds");
    const auto &r = model.results();
    expect_equal(r.fail_count, 3, "fails of both rounds");
    expect_equal(r.log_word(1), 0, "round 0 analysis");
    expect_equal(r.log_word(3), 0x4000, "round 0 verify");
    expect_equal(r.log_word(5), 0x1000, "round 1 analysis");
    expect_equal(r.outcome_word(), kOutcomeRepaired, "repaired in round 1");
    expect(model.live(0)[0] == RepairEntry{false, true, 2}, "spare 0 retired");
    expect(model.live(0)[1] == RepairEntry{true, false, 2}, "spare 1 takes row 2");
  }
  {
    // two faulty rows and one spare: unrepairable, reverted
    MbistModel model(small_config(2, 1));
    model.set_fault(0, 0, SramFault::stuck(cell_of(shape, 8, 0), 1));
    model.set_fault(0, 1, SramFault::stuck(cell_of(shape, 20, 0), 1));
    model.set_fault(1, 0, SramFault::stuck(cell_of(shape, 33, 5), 0));
    model.run(settings(kMatsPlus, 1, 3, true));
    expect_equal(model.results().outcome_word(), kOutcomeFail | kOutcomeRepaired << 2, "unrepairable beside repaired");
    expect(model.live(0)[0] == RepairEntry{}, "unrepairable memory reverted");
    expect(model.live(1)[0] == RepairEntry{true, false, 8}, "the other memory repaired");
    expect(!model.results().pass, "no pass");
  }
  {
    // an abort in the verify run reverts the applied spare
    MbistModel model(small_config(1, 2));
    model.set_fault(0, 0, SramFault::stuck(cell_of(shape, 8, 1), 1));
    const auto session = model.run(settings(kMatsPlus, 1, 1, true), 400);
    expect(session.stopped && !model.results().done, "stopped");
    expect(model.live(0)[0] == RepairEntry{}, "abort reverts");
    expect(!model.dirty, "nothing committed");
  }
}

void commit_check() {
  const MbistConfig c = small_config(2, 2);
  expect(!settings(kMatsPlus, 0, 1).valid(c), "no background refused");
  expect(!settings(kMatsPlus, 1, 0x4).valid(c), "memory mask beyond NUM_MEMS refused");
  MbistSettings s = settings(kProgrammed, 1, 1);
  s.set_table({{false, {kW0}}, {false, {kR0}}});
  expect(s.valid(c), "programmed table accepted");
  s.set_table({{false, {kR0, kW1}}, {false, {kR1}}});
  expect(!s.valid(c), "table opening with a read refused");
  s.set_table({{false, {kW0}}});
  s.table[1] = 0x7;
  s.element_count = 2;
  expect(!s.valid(c), "seven operations refused");
  s.element_count = 0;
  expect(!s.valid(c), "no element refused");
  s.element_count = 9;
  expect(!s.valid(c), "nine elements refused");
  expect_equal(MbistSettings::element_word({true, {kR1, kW0}}), 0x3A, "element word");
}

void record() {
  MbistConfig c = small_config(8, 2);
  std::vector<RepairRegister> live(8, RepairRegister(2));
  live[0][1] = {true, false, 5};
  live[7][1] = {false, true, 0x3FFF};
  const std::vector<uint8_t> data = repair_record_data(c, live);
  expect_equal(data.size(), 32, "record data bytes");
  expect(data[2] == 0x80 && data[3] == 0x05, "entry 1 is spare 1 of memory 0");
  expect(data[30] == 0x7F && data[31] == 0xFF, "entry 15 is spare 1 of memory 7");
  const auto entries = repair_record_entries(c, data);
  expect(entries[1] == live[0][1] && entries[15] == live[7][1], "entries read back");
  const SramFault f = SramFault::idempotent({true, 1, 2, 3}, true, {false, 0x1234, 5, 63}, 1);
  const auto w = f.pack();
  expect_equal(w[2] >> 18, 4, "fault kind in bits 84:82");
  expect_equal((w[2] >> 3) & 0x3FFF, 0x1234, "victim row in bits 80:67");
  expect_equal((w[1] >> 26) & 0x3F, 63, "victim bit in bits 63:58");
  expect_equal((w[1] >> 24) & 1, 1, "aggressor spare in bit 56");
}

}  // namespace

int main() {
  const std::vector<std::pair<const char *, std::function<void()>>> groups = {
      {"backgrounds", backgrounds},   {"fault_free", fault_free},         {"single_faults", single_faults},
      {"log_order", log_order_and_saturation}, {"smaller_memory", smaller_memory}, {"repair_loop", repair_loop},
      {"commit_check", commit_check}, {"record", record}};
  for (const auto &group : groups) {
    const unsigned before = failures;
    group.second();
    std::printf("%s %s\n", failures == before ? "PASS" : "FAIL", group.first);
  }
  std::printf("%u checks, %u failed\n", checks, failures);
  return failures == 0 ? 0 : 1;
}
