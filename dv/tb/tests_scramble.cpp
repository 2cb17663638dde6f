#include <algorithm>
#include <cstdio>
#include <functional>
#include <string>
#include <vector>

#include "bench.h"
#include "tests.h"

namespace bfs {

namespace {

constexpr uint64_t seed_scramble_random_a = 0x5C4A0001;
constexpr uint64_t seed_scramble_random_b = 0x5C4A0002;
constexpr uint64_t seed_keystream_stalls = 0x5C4A57A1;
constexpr uint64_t seed_trst_before_verdict = 0x5C4A0F01;
constexpr uint64_t seed_challenge_in_entry_flush = 0x5C4A0F02;

// cycles from update-dr until a command acts in the clk domain
constexpr uint64_t kCrossing = 16;

// slow-flush bit of the mode word
constexpr unsigned kCfgModeSlowFlush = 1u << 3;

// flush shifts after which a transition is stopped while the keystream fills
constexpr unsigned kFillStop = 60;

// a generous limit for one pattern of either mode, with the longest fill
uint64_t pattern_cycles(const Bench &b, unsigned length) {
  const TopConfig &c = b.config;
  return uint64_t(c.chains_per_channel() * (length + 1) + 255 + 64) * c.shift_div * 3 + 2000;
}

void write_scan(Bench &b, unsigned mode, unsigned length, unsigned fill) {
  if (fill == 0) fill = b.config.min_fill();
  b.config_write(kCfgScan, length | (fill << 16));
  b.model.config_write(kCfgScan, length | (fill << 16));
  b.config_write(kCfgMode, mode);
  b.model.config_write(kCfgMode, mode);
}

// waits for the pins of an armed session and checks grant to open
bool wait_session(Bench &b) {
  if (!b.wait_open(b.config.grant_to_open_limit() + 4000)) {
    b.fail("pins did not open: " + b.read_status().describe());
    return false;
  }
  const uint64_t grant_to_open = b.pins.first_strobe - b.pins.last_quiesce_rise;
  if (grant_to_open > b.config.grant_to_open_limit())
    b.fail("grant to open " + std::to_string(grant_to_open) + " cycles, limit " +
           std::to_string(b.config.grant_to_open_limit()));
  b.model.opened(b.model.entry());
  return true;
}

bool open_session(Bench &b, unsigned mode, unsigned length = 0, unsigned fill = 0, unsigned level = 0) {
  write_scan(b, mode, length ? length : session_length(b), fill);
  if (!b.authenticate(level ? level : scan_level(mode))) return false;
  return wait_session(b);
}

bool run_patterns(Bench &b, uint64_t count) {
  const uint64_t target = b.pins.patterns + count;
  const unsigned length = b.model.tap_bank.chain_length();
  if (!b.run_until([&] { return b.pins.patterns >= target; }, pattern_cycles(b, length) * count)) {
    b.fail("patterns stopped at " + std::to_string(b.pins.patterns));
    return false;
  }
  return true;
}

bool wait_mission_after(Bench &b, uint64_t start, uint64_t bound) {
  if (!b.run_until([&] { return b.pins.mission() && b.pins.mission_since > start; }, bound + 4000)) {
    b.fail("no mission after the session ended");
    return false;
  }
  if (b.pins.mission_since - start > bound)
    b.fail("session end to mission " + std::to_string(b.pins.mission_since - start) + " cycles, bound " +
           std::to_string(bound));
  b.pins.close();
  b.model.flush_passed();
  return true;
}

bool abort_session(Bench &b) {
  b.config_op(kCfgOpAbort, 0, 0);
  const uint64_t start = b.last_update;
  b.pins.closing(start + kCrossing);
  b.model.abort();
  return wait_mission_after(b, start, b.config.abort_to_mission_limit() + kCrossing);
}

// apply under the live grant: the session ends at its boundary and reopens
bool apply(Bench &b, unsigned mode, unsigned length, unsigned fill = 0) {
  const unsigned running = b.model.tap_bank.chain_length();
  write_scan(b, mode, length, fill);
  const uint64_t patterns = b.pins.patterns;
  const uint64_t shifts = b.pins.shift_edges;
  b.config_op(kCfgOpApply, 0, 0);
  b.pins.closing(~uint64_t(0));
  // Flush shifts come in consecutive cycles. A pattern tick can carry all-zero chain inputs
  // as well, and in full scan its shifts trail the strobes that count the pattern.
  uint64_t edges = b.pins.shift_edges;
  uint64_t last_zero_shift = 0;
  bool flushing = false;
  auto flush_started = [&] {
    if (b.pins.shift_edges != edges && b.pins.flush_count > 0) {
      flushing = flushing || (last_zero_shift && last_zero_shift + 1 == b.cycle);
      last_zero_shift = b.cycle;
    }
    edges = b.pins.shift_edges;
    return b.pins.patterns > patterns && flushing && b.pins.shift_edges > shifts;
  };
  if (!b.run_until(flush_started, pattern_cycles(b, std::max(running, length)) * 2)) {
    b.fail("apply did not reach the flush");
    return false;
  }
  b.pins.arm(mode, b.model.tap_bank);
  if (!b.wait_open(b.config.flush_length() + 4000)) {
    b.fail("no session after apply: " + b.read_status().describe());
    return false;
  }
  b.model.opened(b.model.entry());
  return true;
}

bool patterns_checked(Bench &b, uint64_t before, const std::string &where) {
  const bool ok = b.pins.shifts_checked > before;
  b.check(ok, where + ": no shift checked");
  return ok;
}

// tests

// compressed scan with the channel XOR and the butterfly checked bit for bit
void scramble_compressed(Bench &b) {
  if (!boot(b, kLcManufacturing)) return;
  if (!open_session(b, kModeCompressed)) return;
  run_patterns(b, 4);
  const uint64_t patterns = b.tester.session().patterns();
  b.check(patterns >= 4, "butterfly pattern counter " + std::to_string(patterns));
  unsigned moved = 0;
  for (uint64_t p = 0; p < patterns; p++) {
    const std::vector<unsigned> &map = b.tester.session().butterfly(p);
    for (unsigned i = 0; i < map.size(); i++) moved += map[i] != i;
  }
  std::printf("  [%s] %llu ticks under the key, %llu patterns, %u chain inputs moved by the butterfly\n",
              b.name.c_str(), (unsigned long long)b.tester.session().tick(), (unsigned long long)patterns, moved);
  b.check(moved > 0, "butterfly left every chain input in place");
  b.check(b.tester.session().tick() == b.pins.strobes, "tester tick count " +
                                                           std::to_string(b.tester.session().tick()) + " for " +
                                                           std::to_string(b.pins.strobes) + " strobes");
  b.check_status("in session");
  abort_session(b);
  b.check_status("after abort");
}

// full scan: the channel XOR in both directions on every tick, no butterfly
void scramble_full(Bench &b) {
  if (!boot(b, kLcReturned)) return;
  if (!open_session(b, kModeFull)) return;
  run_patterns(b, 2);
  b.check(b.tester.session().patterns() == 0, "full scan counted butterfly patterns");
  b.check(b.tester.session().tick() == b.pins.strobes, "tester tick count");
  abort_session(b);
  b.check_status("after abort");
}

// a tester with a wrong scan key sees mismatches on every pattern
void scramble_wrong_key(Bench &b) {
  if (!boot(b, kLcReturned)) return;
  b.tester.wrong_scan_key = true;
  b.tester.count_mismatches = true;
  for (unsigned mode : {unsigned(kModeCompressed), unsigned(kModeFull)}) {
    b.tester.mismatched_patterns.clear();
    b.tester.checked_patterns.clear();
    b.tester.mismatched_ticks = 0;
    if (!open_session(b, mode)) return;
    run_patterns(b, mode == kModeFull ? 2 : 4);
    abort_session(b);
    const std::string name = mode == kModeFull ? "full scan" : "compressed scan";
    std::printf("  [%s] %s: %zu of %zu patterns mismatched, %llu ticks\n", b.name.c_str(), name.c_str(),
                b.tester.mismatched_patterns.size(), b.tester.checked_patterns.size(),
                (unsigned long long)b.tester.mismatched_ticks);
    b.check(b.tester.checked_patterns.size() >= 2, name + ": too few patterns checked");
    b.check(b.tester.mismatched_patterns == b.tester.checked_patterns,
            name + ": a pattern matched under the wrong key");
  }
  b.check_status("after the sessions");
}

// AES blocks a compressed pattern needs at 20 cycles each, against the
// cycles of its ticks and capture phase at the reset timing
double keystream_load(const Bench &b, unsigned length) {
  const TopConfig &c = b.config;
  const unsigned ticks = c.chains_per_channel() + c.min_fill() + length;
  unsigned stages = 0;
  while ((1u << stages) < c.num_chains) stages++;
  const double blocks = double(ticks) * 2 * c.num_channels / 128 + double(c.num_chains / 2) * stages / 128;
  const double cycles = double(ticks) * c.shift_div + 4 + 8 + 3 * 2 + 4;
  return blocks * 20 / cycles;
}

// Short chains at which the keystream cannot keep up, and one long chain as
// the reference gap between patterns. Stalls withhold the strobe, shift
// nothing and leave scan_out at zero, inside a pattern or before its first
// tick.
void keystream_underrun(Bench &b) {
  if (!boot(b, kLcManufacturing)) return;
  std::vector<unsigned> lengths{1, 8, 24};
  if (b.config.num_channels > 12) lengths = {8, 40};
  unsigned reference = lengths.back();
  while (reference < b.config.max_chain_len && keystream_load(b, reference) > 0.9) reference++;
  lengths.push_back(reference);
  struct Run {
    unsigned length;
    uint64_t inside = 0;
    std::vector<uint64_t> gaps;
  };
  std::vector<Run> runs;
  uint64_t shortest = ~uint64_t(0);
  for (unsigned length : lengths) {
    const uint64_t before = b.pins.shifts_checked;
    if (!open_session(b, kModeCompressed, length)) return;
    run_patterns(b, 6);
    Run run{length};
    const std::vector<PatternTiming> &timing = b.tester.timing;
    for (size_t p = 1; p < timing.size(); p++) {
      run.gaps.push_back(timing[p].first_strobe - timing[p - 1].last_strobe);
      shortest = std::min(shortest, run.gaps.back());
    }
    for (const PatternTiming &pattern : timing) run.inside += pattern.stall_cycles;
    runs.push_back(run);
    abort_session(b);
    patterns_checked(b, before, "L " + std::to_string(length));
  }
  uint64_t inside_total = 0, boundary_total = 0;
  for (const Run &run : runs) {
    uint64_t boundary = 0;
    for (uint64_t gap : run.gaps) boundary += gap - shortest;
    inside_total += run.inside;
    boundary_total += boundary;
    const double load = keystream_load(b, run.length);
    std::printf("  [%s] L %u: keystream load %.2f, %llu stall cycles inside and %llu before the first tick in %zu patterns\n",
                b.name.c_str(), run.length, load, (unsigned long long)run.inside, (unsigned long long)boundary,
                run.gaps.size() + 1);
    if (load > 1.1)
      b.check(run.inside + boundary > 0, "cover point keystream stall not hit at L " + std::to_string(run.length));
  }
  std::printf("  [%s] cover keystream stall on a tick inside a pattern: %llu cycles, at a pattern boundary: %llu cycles\n",
              b.name.c_str(), (unsigned long long)inside_total, (unsigned long long)boundary_total);
  b.check_status("after the short sessions");
}

// the widest settings under one grant: the longest fill with L = 1, the
// longest chain, and full scan with L = 1
void scramble_extreme_settings(Bench &b) {
  if (!boot(b, kLcReturned)) return;
  if (!open_session(b, kModeCompressed, 1, 255, kLevelFull)) return;
  run_patterns(b, 3);
  if (!apply(b, kModeCompressed, b.config.max_chain_len)) return;
  run_patterns(b, 2);
  if (!apply(b, kModeFull, 1)) return;
  run_patterns(b, 4);
  if (!apply(b, kModeCompressed, 2, 255)) return;
  run_patterns(b, 2);
  b.check(b.tester.session().tick() == b.pins.strobes, "tick counter against the strobes");
  b.check_status("after the extreme settings");
  abort_session(b);
}

// a challenge in a session ends it at its boundary, and the next grant starts
// its keystream at zero under its own key
void challenge_rekeys(Bench &b) {
  if (!boot(b, kLcManufacturing)) return;
  if (!open_session(b, kModeCompressed)) return;
  run_patterns(b, 2);
  const AesKey first_key = b.tester.key();
  const uint64_t grants = b.tester.grants();
  // every entropy word at once, so the nonce follows the exit flush closely
  b.entropy.valid_probability = 1.0;
  const uint64_t start = b.cycle;
  const Challenge before = b.request_challenge(kLevelCompressed);
  b.pins.closing(~uint64_t(0));
  Challenge now;
  if (!b.poll_challenge(before.serial, now)) return b.fail("no nonce during the session");
  b.check(b.pins.mission() && b.pins.mission_since > start, "session still running after the nonce");
  b.check(b.pins.tick_in_pattern() == 0 && !b.pins.capture_cut, "session did not end at a pattern boundary");
  b.pins.close();
  b.model.flush_passed();
  write_scan(b, kModeCompressed, session_length(b) + 3, 0);
  const AesBlock tag = expected_response(b.model.personality().test_key, now.nonce, now.device_id, kLevelCompressed);
  b.send_response(tag);
  if (!b.model.response(tag).pass) return b.fail("model rejects");
  b.pins.arm(kModeCompressed, b.model.tap_bank);
  const uint64_t checked = b.pins.shifts_checked;
  if (!wait_session(b)) return;
  b.check(b.tester.grants() == grants + 1 && b.tester.key() != first_key, "tester did not take a new key");
  run_patterns(b, 3);
  patterns_checked(b, checked, "second session");
  b.check(b.tester.session().patterns() >= 3, "pattern counter of the new key");
  b.check_status("second session");
  abort_session(b);
}

// the session ends in the entry flush while the FIFO and the first butterfly
// control fill; the next grant starts from zero under its new key
enum class FlushStop { kAbort, kTrst, kTestLogicReset, kSystemReset };

void stop_in_entry_flush(Bench &b, FlushStop stop) {
  if (!boot(b, kLcManufacturing)) return;
  const unsigned point = std::min(kFillStop, b.config.flush_length() / 2);
  for (int round = 0; round < 2; round++) {
    write_scan(b, kModeCompressed, session_length(b), 0);
    const Challenge before = b.request_challenge(kLevelCompressed);
    Challenge now;
    if (!b.poll_challenge(before.serial, now)) return b.fail("no nonce");
    const AesBlock tag = expected_response(b.model.personality().test_key, now.nonce, now.device_id, kLevelCompressed);
    b.send_response(tag);
    b.model.response(tag);
    b.pins.arm(kModeCompressed, b.model.tap_bank);
    // The abort scan is staged up to exit1-dr while the otp holds the attempt.
    // Otherwise idle tck cycles close the handshake of the response, so that
    // rst_n finds no request to discard.
    const double ready = b.otp.ready_probability;
    b.otp.ready_probability = 0;
    if (stop == FlushStop::kAbort) {
      b.config_op(kCfgOpAbort, 0, 0, false);
    } else {
      for (int i = 0; i < 8; i++) b.tck_cycle(0, 0);
    }
    b.otp.ready_probability = ready;
    const uint64_t shifts = b.pins.shift_edges;
    if (!b.run_until([&] { return b.pins.shift_edges >= shifts + point; }, b.config.grant_to_open_limit() + 40000))
      return b.fail("entry flush not reached");
    b.check(b.pins.state() == PinChecker::kArmed && b.pins.strobes == 0, "pins opened before the stop");
    const uint64_t start = b.cycle;
    b.pins.closing(~uint64_t(0));
    if (stop == FlushStop::kAbort) {
      b.dr_update();
      b.model.abort();
    } else if (stop == FlushStop::kTrst) {
      b.trst();
    } else if (stop == FlushStop::kTestLogicReset) {
      b.tlr();
    } else {
      b.assert_rst();
      b.run(4);
      b.release_rst();
      if (!b.wait_boot()) return;
    }
    b.pins.closing(b.cycle + kCrossing);
    // boot after rst_n has no bound of its own
    const uint64_t bound = stop == FlushStop::kSystemReset ? b.cycle - start + 2 * b.config.flush_length()
                                                           : b.config.abort_to_mission_limit() + 2 * kCrossing + 40;
    if (!wait_mission_after(b, start, bound)) return;
    b.check(b.pins.strobes == 0, "a strobe after the stop in the flush");
    b.check_status("after the stop in the flush");
  }
  const uint64_t checked = b.pins.shifts_checked;
  if (!open_session(b, kModeCompressed)) return;
  run_patterns(b, 2);
  patterns_checked(b, checked, "session after the stops");
  b.check(b.tester.grants() == 3, "grants seen by the tester " + std::to_string(b.tester.grants()));
  abort_session(b);
  b.check_status("end");
}

// CONFIG aborts whose crossing lands around the commit of the entry
// transition: a session that opened first is checked from tick 0 and closed,
// and every later grant again starts its keystream at zero
void abort_at_entry_commit(Bench &b) {
  if (!boot(b, kLcManufacturing)) return;
  if (!open_session(b, kModeCompressed)) return;
  const uint64_t open_after = b.pins.first_strobe - b.pins.last_quiesce_rise;
  abort_session(b);
  unsigned opened = 0, closed = 0;
  for (int early = 44; early >= 0 && b.errors == 0; early -= 2) {
    write_scan(b, kModeCompressed, session_length(b), 0);
    const Challenge before = b.request_challenge(kLevelCompressed);
    Challenge now;
    if (!b.poll_challenge(before.serial, now)) return b.fail("no nonce");
    const AesBlock tag = expected_response(b.model.personality().test_key, now.nonce, now.device_id, kLevelCompressed);
    b.send_response(tag);
    b.model.response(tag);
    const uint64_t response = b.last_update;
    b.pins.arm(kModeCompressed, b.model.tap_bank);
    const double ready = b.otp.ready_probability;
    b.otp.ready_probability = 0;
    b.config_op(kCfgOpAbort, 0, 0, false);
    b.otp.ready_probability = ready;
    if (!b.run_until([&] { return b.pins.last_quiesce_rise > response &&
                                  b.cycle + unsigned(early) >= b.pins.last_quiesce_rise + open_after; }, 40000))
      return b.fail("entry transition not seen");
    const uint64_t strobes = b.pins.strobes;
    b.dr_update();
    const uint64_t start = b.last_update;
    b.model.abort();
    b.run(kCrossing);
    b.pins.closing(b.cycle);
    if (!wait_mission_after(b, start, b.config.abort_to_mission_limit() + kCrossing)) return;
    (b.pins.strobes > strobes ? opened : closed)++;
  }
  std::printf("  [%s] %u sessions opened before the abort arrived, %u did not\n", b.name.c_str(), opened, closed);
  b.check(opened > 0 && closed > 0, "cover points abort before and after the open not both hit");
  const uint64_t checked = b.pins.shifts_checked;
  if (!open_session(b, kModeCompressed)) return;
  run_patterns(b, 2);
  patterns_checked(b, checked, "session after the aborts");
  abort_session(b);
  b.check_status("end");
}

// rst_n in mid-session clears the key and the counters
void rst_mid_session_rekeys(Bench &b) {
  if (!boot(b, kLcReturned)) return;
  for (unsigned mode : {unsigned(kModeCompressed), unsigned(kModeFull)}) {
    if (!open_session(b, mode)) return;
    run_patterns(b, 1);
    b.run_until([&] { return b.pins.phase() == 3; }, 40000);
    b.run(5 + b.rng() % 8);
    for (int i = 0; i < 8; i++) b.tck_cycle(0, 0);
    b.assert_rst();
    b.run(4);
    b.release_rst();
    if (!b.wait_boot()) return;
    b.check_status("after rst_n in session");
  }
  const uint64_t checked = b.pins.shifts_checked;
  if (!open_session(b, kModeCompressed)) return;
  run_patterns(b, 2);
  patterns_checked(b, checked, "session after the resets");
  b.check(b.tester.session().patterns() == 2 || b.tester.session().patterns() == 3,
          "pattern counter after rst_n " + std::to_string(b.tester.session().patterns()));
  abort_session(b);
}

// apply within one grant continues t and p, through full scan and back
void apply_keeps_stream(Bench &b) {
  if (!boot(b, kLcReturned)) return;
  const unsigned length = session_length(b);
  if (!open_session(b, kModeCompressed, length, 0, kLevelFull)) return;
  run_patterns(b, 2);
  const uint64_t grants = b.tester.grants();
  struct Step {
    unsigned mode, length, fill_extra;
  };
  const Step steps[] = {{kModeCompressed, length + 5, 3}, {kModeFull, std::max(4u, length / 4), 0},
                        {kModeCompressed, std::max(4u, length - 7), 0}};
  for (const Step &step : steps) {
    const uint64_t ticks = b.tester.session().tick();
    if (!apply(b, step.mode, step.length, b.config.min_fill() + step.fill_extra)) return;
    run_patterns(b, 2);
    b.check(b.tester.session().tick() > ticks, "tick counter did not move on");
  }
  uint64_t started = 0;
  for (const PatternTiming &pattern : b.tester.timing) started += pattern.compressed;
  b.check(b.tester.grants() == grants, "apply made a new grant at the tester");
  b.check(b.tester.session().patterns() == started,
          "pattern counter " + std::to_string(b.tester.session().patterns()) + " for " + std::to_string(started) +
              " compressed patterns");
  b.check(b.tester.session().tick() == b.pins.strobes, "tick counter against the strobes");
  b.check_status("after the applies");
  abort_session(b);
}

// an apply whose flush fails leaves the grant and its keystream position,
// and the next apply under the grant continues both counters
void failed_flush_keeps_stream(Bench &b) {
  if (!boot(b, kLcManufacturing)) return;
  if (!open_session(b, kModeCompressed)) return;
  run_patterns(b, 2);
  const std::vector<unsigned> stuck{5};
  b.set_stuck(stuck);
  const uint64_t patterns = b.pins.patterns;
  b.config_op(kCfgOpApply, 0, 0);
  b.pins.closing(~uint64_t(0));
  if (!b.run_until([&] { return b.pins.patterns > patterns && b.pins.flush_count > 0; },
                   pattern_cycles(b, session_length(b)) * 2))
    return b.fail("apply did not reach the flush");
  b.pins.close();
  const uint64_t ticks = b.tester.session().tick();
  b.run(b.config.grant_to_open_limit() + 2000);
  b.check(b.top->quiesce_req && (b.top->core_clock_enable & 0xF) == 0, "core not held after the failed flush");
  b.model.flush_failed(b.model.check_vector(stuck));
  const Status s = b.read_status();
  b.model.mode = s.mode;
  b.check(s.granted && s.transition_failed, "after the failed flush: " + s.describe());
  b.check_status("after the failed flush");

  b.set_stuck({});
  b.config_op(kCfgOpApply, 0, 0);
  b.pins.arm(kModeCompressed, b.model.tap_bank);
  if (!b.wait_open(b.config.flush_length() + 4000)) return b.fail("no session after the repair: " + b.read_status().describe());
  b.model.flush_passed();
  b.model.opened(b.model.entry());
  const uint64_t checked = b.pins.shifts_checked;
  run_patterns(b, 2);
  patterns_checked(b, checked, "session after the failed flush");
  b.check(b.tester.session().tick() > ticks && b.tester.session().tick() == b.pins.strobes,
          "tick counter did not continue");
  b.check_status("after the repair");
  abort_session(b);
}

// a grant whose first commit refuses the mode keeps its key, and an apply of
// an allowed mode opens the session at tick 0 under that key
void refused_mode_then_apply(Bench &b) {
  if (!boot(b, kLcReturned)) return;
  write_scan(b, kModeFull, session_length(b), 0);
  if (!b.authenticate(kLevelCompressed)) return;
  b.run(b.config.flush_length() + 600);
  b.model.opened(b.model.entry());
  StatusMask mask;
  mask.refusal = true;
  b.check_status("refused mode", mask);
  b.check(b.pins.mission() && b.pins.strobes == 0, "pins opened for a refused mode");
  const uint64_t grants = b.tester.grants();
  write_scan(b, kModeCompressed, session_length(b), 0);
  b.config_op(kCfgOpApply, 0, 0);
  b.pins.arm(kModeCompressed, b.model.tap_bank);
  if (!wait_session(b)) return;
  run_patterns(b, 2);
  b.check(b.tester.grants() == grants, "apply made a new grant at the tester");
  b.check(b.tester.session().tick() == b.pins.strobes, "tick counter against the strobes");
  b.check_status("session after the refused mode");
  abort_session(b);
}

// an abort that lands while the first tick of a pattern waits for keystream
void abort_in_keystream_stall(Bench &b) {
  if (!boot(b, kLcManufacturing)) return;
  const unsigned length = 1;
  if (keystream_load(b, length) < 1.1)
    return b.fail("keystream load " + std::to_string(keystream_load(b, length)) + " at L 1, this point has no stall");
  unsigned hit = 0;
  for (int round = 0; round < 3; round++) {
    if (!open_session(b, kModeCompressed, length)) return;
    run_patterns(b, 1 + round);
    b.config_op(kCfgOpAbort, 0, 0, false);
    const uint64_t wait = 40 + 20 * round;
    if (!b.run_until([&] { return b.pins.tick_in_pattern() == 0 && !b.pins.in_capture() && b.pins.patterns > 0 &&
                                  b.cycle >= b.pins.last_strobe() + wait; },
                     pattern_cycles(b, length) * 4))
      return b.fail("no withheld first tick");
    const uint64_t waiting_since = b.pins.last_strobe();
    b.dr_update();
    const uint64_t start = b.last_update;
    b.pins.closing(start + kCrossing);
    b.model.abort();
    if (!wait_mission_after(b, start, b.config.abort_to_mission_limit() + kCrossing)) return;
    if (b.pins.last_strobe() == waiting_since) hit++;
  }
  std::printf("  [%s] %u of 3 aborts landed before the withheld tick\n", b.name.c_str(), hit);
  b.check(hit > 0, "cover point abort in a withheld first tick not hit");
  const uint64_t checked = b.pins.shifts_checked;
  if (!open_session(b, kModeCompressed, length)) return;
  run_patterns(b, 2);
  patterns_checked(b, checked, "session after the aborts");
  abort_session(b);
  b.check_status("end");
}

// an apply to mission keeps the grant, and the next apply into compressed
// scan takes the same key without restarting its counters
void mission_round_trip_keeps_stream(Bench &b) {
  if (!boot(b, kLcManufacturing)) return;
  if (!open_session(b, kModeCompressed)) return;
  run_patterns(b, 2);
  b.config_write(kCfgMode, kModeMission);
  b.model.config_write(kCfgMode, kModeMission);
  const uint64_t start = b.cycle;
  b.config_op(kCfgOpApply, 0, 0);
  b.pins.closing(~uint64_t(0));
  if (!b.run_until([&] { return b.pins.mission() && b.pins.mission_since > start; },
                   pattern_cycles(b, session_length(b)) + b.config.abort_to_mission_limit() + 2000))
    return b.fail("apply to mission did not reach mission");
  b.pins.close();
  b.model.opened(b.model.entry());
  b.check_status("in mission under the grant");
  const uint64_t ticks = b.tester.session().tick();
  const uint64_t butterfly = b.tester.session().patterns();
  b.run(2000);

  b.config_write(kCfgMode, kModeCompressed);
  b.model.config_write(kCfgMode, kModeCompressed);
  b.config_op(kCfgOpApply, 0, 0);
  b.pins.arm(kModeCompressed, b.model.tap_bank);
  if (!wait_session(b)) return;
  run_patterns(b, 2);
  b.check(b.tester.session().tick() > ticks && b.tester.session().tick() == b.pins.strobes,
          "tick counter did not continue across mission");
  b.check(b.tester.session().patterns() > butterfly, "pattern counter did not continue across mission");
  b.check_status("session after mission");
  abort_session(b);
}

// a move to LBIST and back under one grant continues t and p; LBIST uses no
// keystream, and its result is not checked here
constexpr uint32_t kRoundTripSeed = 0x0BADC0DE;
constexpr uint32_t kRoundTripPatterns = 4;

void lbist_round_trip_keeps_stream(Bench &b) {
  if (!boot(b, kLcManufacturing)) return;
  if (!open_session(b, kModeCompressed)) return;
  run_patterns(b, 2);
  for (auto [address, data] : {std::pair<unsigned, uint32_t>{kCfgSeedBase, kRoundTripSeed},
                               {kCfgCountBase, kRoundTripPatterns}, {kCfgMode, kModeLbist}}) {
    b.config_write(address, data);
    b.model.config_write(address, data);
  }
  const uint64_t patterns = b.pins.patterns;
  b.config_op(kCfgOpApply, 0, 0);
  b.pins.closing(~uint64_t(0));
  if (!b.run_until([&] { return b.pins.patterns > patterns && b.pins.flush_count > 0; },
                   pattern_cycles(b, session_length(b)) * 2))
    return b.fail("apply did not reach the flush");
  b.pins.close();
  const uint64_t ticks = b.tester.session().tick();
  const uint64_t butterfly = b.tester.session().patterns();

  // the run shows as capture pulses with the pins closed, then the exit flush releases the core
  unsigned pulses = 0;
  const uint64_t run_limit = uint64_t(session_length(b)) * (kRoundTripPatterns + 1) * b.config.shift_div * 4 +
                             3 * b.config.flush_length() + 4000;
  const uint64_t start = b.cycle;
  b.run_until([&] {
    const unsigned enables = b.top->core_clock_enable & 0xF;
    if (!b.top->core_scan_enable && enables != 0 && enables != 0xF) pulses++;
    return pulses > 0 && b.pins.mission() && b.pins.mission_since > start;
  }, run_limit);
  std::printf("  [%s] %u capture pulses with the pins closed\n", b.name.c_str(), pulses);
  if (pulses < 2 * 4 * kRoundTripPatterns || !b.pins.mission())
    return b.fail("LBIST did not run and return to mission: " + b.read_status().describe());
  b.model.opened(b.model.entry());
  b.model.mode = kModeMission;

  b.config_write(kCfgMode, kModeCompressed);
  b.model.config_write(kCfgMode, kModeCompressed);
  b.config_op(kCfgOpApply, 0, 0);
  b.pins.arm(kModeCompressed, b.model.tap_bank);
  if (!b.wait_open(b.config.grant_to_open_limit() + 4000))
    return b.fail("no session after LBIST: " + b.read_status().describe());
  b.model.opened(b.model.entry());
  run_patterns(b, 2);
  b.check(b.tester.session().tick() > ticks && b.tester.session().tick() == b.pins.strobes,
          "tick counter did not continue across LBIST");
  b.check(b.tester.session().patterns() > butterfly, "pattern counter did not continue across LBIST");
  abort_session(b);
}

// idle expiry ends the grant and clears its keystream, the next grant starts at tick 0
void idle_expiry_rekeys(Bench &b) {
  if (b.config.grant_idle_log2 > 16) return b.fail("the idle limit of this build is too long to simulate");
  if (!boot(b, kLcManufacturing)) return;
  if (!open_session(b, kModeCompressed)) return;
  const uint64_t limit = b.config.grant_idle_limit();
  if (!b.run_until([&] { return b.pins.mission() && b.pins.mission_since > b.last_update; },
                   limit + b.config.abort_to_mission_limit() + 4000))
    return b.fail("grant did not expire");
  b.pins.close();
  b.model.grant_expired();
  b.model.flush_passed();
  b.check_status("after idle expiry");
  const uint64_t checked = b.pins.shifts_checked;
  if (!open_session(b, kModeCompressed)) return;
  run_patterns(b, 2);
  patterns_checked(b, checked, "session after the expiry");
  b.check(b.tester.grants() == 2, "grants seen by the tester");
  abort_session(b);
}

// entropy stalled through a session and a challenge that ends it
void entropy_stall_in_session(Bench &b) {
  if (!boot(b, kLcManufacturing)) return;
  if (!open_session(b, kModeCompressed)) return;
  b.entropy.stall_until = b.cycle + 40000;
  run_patterns(b, 2);
  const uint64_t start = b.cycle;
  const Challenge before = b.request_challenge(kLevelCompressed);
  b.pins.closing(~uint64_t(0));
  if (!b.run_until([&] { return b.pins.mission() && b.pins.mission_since > start; },
                   pattern_cycles(b, session_length(b)) + b.config.abort_to_mission_limit()))
    return b.fail("session did not end for the challenge");
  b.pins.close();
  b.model.flush_passed();
  b.check(b.cycle < b.entropy.stall_until, "stall ended before the session");
  const Challenge during = b.read_challenge();
  b.check(!during.valid, "nonce valid during the stall");
  b.check_status("challenge pending in the stall");
  Challenge now;
  b.run_until([&] { return b.cycle >= b.entropy.stall_until; }, 60000);
  if (!b.poll_challenge(before.serial, now)) return b.fail("no nonce after the stall");
  write_scan(b, kModeCompressed, session_length(b), 0);
  const AesBlock tag = expected_response(b.model.personality().test_key, now.nonce, now.device_id, kLevelCompressed);
  b.send_response(tag);
  if (!b.model.response(tag).pass) return b.fail("model rejects");
  b.pins.arm(kModeCompressed, b.model.tap_bank);
  const uint64_t checked = b.pins.shifts_checked;
  if (!wait_session(b)) return;
  run_patterns(b, 2);
  patterns_checked(b, checked, "session after the stall");
  abort_session(b);
  b.check_status("end");
}

// a tap reset after a correct response, before its verdict: the attempt is
// logged, no grant is made and the pins stay closed; a later grant opens
void trst_before_verdict(Bench &b) {
  if (!boot(b, kLcManufacturing)) return;
  for (const unsigned delay : {0u, 20u, 40u, 60u, 80u}) {
    write_scan(b, kModeCompressed, session_length(b), 0);
    const Challenge before = b.request_challenge(kLevelCompressed);
    Challenge now;
    if (!b.poll_challenge(before.serial, now)) return b.fail("no nonce");
    const AesBlock tag = expected_response(b.model.personality().test_key, now.nonce, now.device_id,
                                           kLevelCompressed);
    b.send_response(tag);
    b.model.response(tag);
    b.run(delay);
    const uint64_t strobes = b.pins.strobes;
    b.trst();
    b.run(4 * b.config.flush_length() + 4000);
    const Status s = b.read_status();
    b.check(b.pins.strobes == strobes, "strobe after a tap reset that overtook the verdict, delay " +
                                           std::to_string(delay));
    b.check(!s.granted && s.owner == 0 && s.mode == kModeMission,
            "grant after a tap reset that overtook the verdict, delay " + std::to_string(delay) + ": " +
                s.describe());
    b.check(b.pins.mission(), "core not in mission after the tap reset");
    if (b.errors) return;
  }
  const uint64_t checked = b.pins.shifts_checked;
  if (!open_session(b, kModeCompressed)) return;
  run_patterns(b, 2);
  patterns_checked(b, checked, "session after the tap resets");
  abort_session(b);
}

// a challenge while the entry flush of a grant runs: the pins never open,
// the core returns to mission, and the new nonce is drawn and answered
void challenge_in_entry_flush(Bench &b) {
  if (!boot(b, kLcManufacturing)) return;
  write_scan(b, kModeCompressed | kCfgModeSlowFlush, session_length(b), 0);
  const Challenge before = b.request_challenge(kLevelCompressed);
  Challenge now;
  if (!b.poll_challenge(before.serial, now)) return b.fail("no nonce");
  const AesBlock tag = expected_response(b.model.personality().test_key, now.nonce, now.device_id,
                                         kLevelCompressed);
  b.send_response(tag);
  b.model.response(tag);
  const uint64_t response_update = b.last_update;
  b.request_challenge(kLevelCompressed);
  const uint64_t challenge_update = b.last_update;
  std::printf("  [%s] response update at %llu, challenge update at %llu\n", b.name.c_str(),
              (unsigned long long)response_update, (unsigned long long)challenge_update);
  const uint64_t slow_flush = uint64_t(b.config.flush_length()) * b.config.shift_div;
  b.check(challenge_update - response_update < slow_flush, "challenge landed after the entry flush");
  Challenge later;
  if (!b.poll_challenge(now.serial, later, 60))
    return b.fail("no nonce after a challenge in the entry flush: " + b.read_status().describe());
  b.check(b.pins.strobes == 0, "pins opened for a grant that the challenge ended");
  b.check(b.pins.mission(), "core not in mission when the nonce was drawn");
  const Status s = b.read_status();
  b.check(!s.granted && s.mode == kModeMission, "after the challenge: " + s.describe());
  write_scan(b, kModeCompressed, session_length(b), 0);
  const AesBlock second = expected_response(b.model.personality().test_key, later.nonce, later.device_id,
                                            kLevelCompressed);
  b.check(later.nonce == b.model.nonce(), "second nonce differs from the model");
  b.send_response(second);
  if (!b.model.response(second).pass) return b.fail("model rejects the second response");
  b.pins.arm(kModeCompressed, b.model.tap_bank);
  const uint64_t checked = b.pins.shifts_checked;
  if (!wait_session(b)) return;
  run_patterns(b, 2);
  patterns_checked(b, checked, "session of the second nonce");
  abort_session(b);
  b.check_status("end");
}

// random sessions, applies, aborts, challenges and tap resets on one part
void scramble_random(Bench &b) {
  b.otp.ready_probability = 0.3 + 0.6 * b.uniform();
  b.entropy.valid_probability = 0.2 + 0.7 * b.uniform();
  if (!boot(b, kLcReturned)) return;
  const unsigned longest = std::min(b.config.max_chain_len, 2 * session_length(b));
  auto random_length = [&] { return 1 + unsigned(b.rng() % longest); };
  auto random_mode = [&] { return b.rng() % 3 ? unsigned(kModeCompressed) : unsigned(kModeFull); };
  bool open = false;
  for (int step = 0; step < 12 && b.errors == 0; step++) {
    const unsigned op = b.rng() % 6;
    if (!open) {
      const uint32_t timing = unsigned(b.rng() % 7) | unsigned(b.rng() % 5) << 8 | 64u << 16;
      b.config_write(kCfgTiming, timing);
      b.model.config_write(kCfgTiming, timing);
      const unsigned mode = random_mode();
      open = open_session(b, mode, mode == kModeFull ? 1 + random_length() / 4 : random_length(),
                          b.config.min_fill() + unsigned(b.rng() % 6), kLevelFull);
    } else if (op <= 1) {
      run_patterns(b, 1 + b.rng() % 2);
    } else if (op == 2) {
      const unsigned mode = random_mode();
      open = apply(b, mode, mode == kModeFull ? 1 + random_length() / 4 : random_length(),
                   b.config.min_fill() + unsigned(b.rng() % 6));
    } else if (op == 3) {
      abort_session(b);
      open = false;
    } else if (op == 4) {
      const uint64_t start = b.cycle;
      b.pins.closing(~uint64_t(0));
      b.trst();
      b.pins.closing(b.cycle + kCrossing);
      open = false;
      if (!wait_mission_after(b, start, b.config.abort_to_mission_limit() + 2 * kCrossing + 40)) return;
    } else {
      // a challenge ends the session at its boundary, the response opens the next
      const uint64_t start = b.cycle;
      const Challenge before = b.request_challenge(kLevelFull);
      b.pins.closing(~uint64_t(0));
      Challenge now;
      if (!b.poll_challenge(before.serial, now)) return b.fail("no nonce during the session");
      if (!b.pins.mission() || b.pins.mission_since < start) return b.fail("session still running after the nonce");
      b.pins.close();
      b.model.flush_passed();
      const unsigned mode = random_mode();
      write_scan(b, mode, mode == kModeFull ? 1 + random_length() / 4 : random_length(), 0);
      const AesBlock tag = expected_response(b.model.personality().test_key, now.nonce, now.device_id, kLevelFull);
      b.send_response(tag);
      if (!b.model.response(tag).pass) return b.fail("model rejects");
      b.pins.arm(mode, b.model.tap_bank);
      open = wait_session(b);
    }
  }
  if (open) abort_session(b);
  b.check_status("end of the random run");
}

}  // namespace

std::vector<TestCase> scramble_tests() {
  std::vector<TestCase> t;
  t.push_back({"scramble_compressed", 0x2001, scramble_compressed});
  t.push_back({"scramble_full", 0x2002, scramble_full});
  t.push_back({"scramble_wrong_key", 0x2003, scramble_wrong_key});
  t.push_back({"scramble_extreme_settings", 0x2014, scramble_extreme_settings});
  t.push_back({"keystream_underrun", 0x2004, keystream_underrun});
  t.push_back({"challenge_rekeys", 0x2005, challenge_rekeys});
  t.push_back({"abort_in_entry_flush", 0x2006, [](Bench &b) { stop_in_entry_flush(b, FlushStop::kAbort); }});
  t.push_back({"trst_in_entry_flush", 0x2007, [](Bench &b) { stop_in_entry_flush(b, FlushStop::kTrst); }});
  t.push_back({"tlr_in_entry_flush", 0x2008, [](Bench &b) { stop_in_entry_flush(b, FlushStop::kTestLogicReset); }});
  t.push_back({"rst_in_entry_flush", 0x2013, [](Bench &b) { stop_in_entry_flush(b, FlushStop::kSystemReset); }});
  t.push_back({"rst_mid_session_rekeys", 0x2009, rst_mid_session_rekeys});
  t.push_back({"abort_at_entry_commit", 0x2011, abort_at_entry_commit});
  t.push_back({"apply_keeps_stream", 0x200A, apply_keeps_stream});
  t.push_back({"entropy_stall_in_session", 0x200B, entropy_stall_in_session});
  t.push_back({"failed_flush_keeps_stream", 0x200C, failed_flush_keeps_stream});
  t.push_back({"refused_mode_then_apply", 0x200D, refused_mode_then_apply});
  t.push_back({"abort_in_keystream_stall", 0x200E, abort_in_keystream_stall});
  t.push_back({"idle_expiry_rekeys", 0x200F, idle_expiry_rekeys, false});
  t.push_back({"lbist_round_trip_keeps_stream", 0x2010, lbist_round_trip_keeps_stream});
  t.push_back({"mission_round_trip_keeps_stream", 0x2012, mission_round_trip_keeps_stream});
  t.push_back({"trst_before_verdict", seed_trst_before_verdict, trst_before_verdict});
  t.push_back({"challenge_in_entry_flush", seed_challenge_in_entry_flush, challenge_in_entry_flush});
  t.push_back({"scramble_random_a", seed_scramble_random_a, scramble_random});
  t.push_back({"scramble_random_b", seed_scramble_random_b, scramble_random});
  return t;
}

// Stall cycles per pattern against the chain length, after the first two
// patterns of each length. A withheld tick inside a pattern counts one cycle
// for each cycle past its due time, and a first tick withheld for the
// butterfly counts the cycles its boundary gap exceeds the shortest one seen.
int measure_keystream_stalls(const BenchOptions &options) {
  BenchOptions run = options;
  run.seed = seed_keystream_stalls;
  Bench b("measure", run, default_personality());
  const TopConfig &c = b.config;
  std::vector<unsigned> lengths{1, 8, 16, 24, 32, 40, 48, 56, 64, 72, 80, 96, 128, 160, 200};
  if (c.num_channels > 12) lengths = {8, 40, 100, 200, 250, 300, 350, 400, 450, 500, 600, 800, 1200, 2000, 4000};
  struct Row {
    unsigned length;
    double inside;
    double boundary;
  };
  std::vector<Row> rows;
  const unsigned counted = 4;
  try {
    if (!boot(b, kLcManufacturing)) throw Abort("boot");
    if (!open_session(b, kModeCompressed, lengths.front())) throw Abort("no session");
    for (size_t i = 0; i < lengths.size() && b.errors == 0; i++) {
      if (i > 0 && !apply(b, kModeCompressed, lengths[i])) break;
      const size_t first = b.tester.timing.size() + 2;
      run_patterns(b, 2 + counted + 1);
      if (b.tester.timing.size() < first + counted) {
        b.fail("too few patterns at L " + std::to_string(lengths[i]));
        break;
      }
      Row row{lengths[i], 0, 0};
      for (size_t p = first; p < first + counted; p++) {
        row.inside += double(b.tester.timing[p].stall_cycles) / counted;
        row.boundary += double(b.tester.timing[p].first_strobe - b.tester.timing[p - 1].last_strobe) / counted;
      }
      rows.push_back(row);
    }
    abort_session(b);
  } catch (const Abort &) {
  } catch (const std::exception &e) {
    b.fail(e.what());
  }
  if (rows.size() != lengths.size() || b.errors) {
    std::printf("keystream-stalls channels %u shift-div %u: measurement failed\n0 passed, 1 failed\n",
                c.num_channels, c.shift_div);
    return 1;
  }
  double shortest = rows.front().boundary;
  for (const Row &row : rows) shortest = std::min(shortest, row.boundary);
  unsigned free_from = 0;
  for (size_t i = rows.size(); i-- > 0;) {
    const double total = rows[i].inside + rows[i].boundary - shortest;
    if (total > 0.5) break;
    free_from = rows[i].length;
  }
  const unsigned overhead = c.chains_per_channel() + c.min_fill();
  for (const Row &row : rows)
    std::printf("keystream-stalls channels %u shift-div %u L %u ticks %u inside %.1f boundary %.1f per-pattern %.1f\n",
                c.num_channels, c.shift_div, row.length, row.length + overhead, row.inside, row.boundary,
                row.inside + row.boundary - shortest);
  if (free_from)
    std::printf("keystream-stalls channels %u shift-div %u no stall from L %u (%u ticks a pattern)\n", c.num_channels,
                c.shift_div, free_from, free_from + overhead);
  else
    std::printf("keystream-stalls channels %u shift-div %u stalls at every measured L\n", c.num_channels, c.shift_div);
  std::printf("1 passed, 0 failed\n");
  return 0;
}

}  // namespace bfs
