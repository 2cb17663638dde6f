#include <algorithm>
#include <cstdio>
#include <functional>
#include <memory>
#include <string>
#include <vector>

#include "apb_bench.h"
#include "tests.h"

namespace bfs {

namespace {

constexpr uint64_t seed_challenge_in_apply = 0xC0A2E001;
constexpr uint64_t seed_abort_with_challenge_pending = 0xC0A2E002;
constexpr uint64_t seed_advance_meets_grant = 0xC0A2E003;
constexpr uint64_t seed_lbist_exit_challenge = 0xC0A2E004;
constexpr uint64_t seed_lbist_exit_trst = 0xC0A2E005;
constexpr uint64_t seed_lbist_exit_abort = 0xC0A2E006;
constexpr uint64_t seed_run_meets_challenge = 0xC0A2E007;
constexpr uint64_t seed_trst_in_cpu_run = 0xC0A2E008;
constexpr uint64_t seed_trst_in_apply = 0xC0A2E009;
constexpr uint64_t seed_abort_in_apply = 0xC0A2E00A;
constexpr uint64_t seed_advance_to_returned = 0xC0A2E00B;
constexpr uint64_t seed_idle_expiry_meets_apply = 0xC0A2E00C;
constexpr uint64_t seed_lbist_exit_rst = 0xC0A2E00D;
constexpr uint64_t seed_run_meets_tap_exit = 0xC0A2E00E;
constexpr uint64_t seed_requests_on_held_core = 0xC0A2E00F;
constexpr uint64_t seed_challenge_in_lbist_entry = 0xC0A2E010;
constexpr uint64_t seed_challenge_behind_response = 0xC0A2E011;
constexpr uint64_t seed_advance_meets_level7 = 0xC0A2E012;
constexpr uint64_t seed_abort_meets_advance = 0xC0A2E013;
constexpr uint64_t seed_idle_expiry_meets_challenge = 0xC0A2E014;
constexpr uint64_t seed_entropy_repeat_ends_session = 0xC0A2E015;
constexpr uint64_t seed_bank_unlocked_after_stops = 0xC0A2E017;
constexpr uint64_t seed_refusal_until_challenge = 0xC0A2E018;
constexpr uint64_t lbist_seed_value = 0x0123456789ABCDEFull;
constexpr uint32_t refusal_probe_word = 0x5EED0A11;
constexpr uint8_t stray_tag_byte = 0xA5;

// cycles from update-dr until a tap command acts in the clk domain
constexpr uint64_t kCrossing = 16;

constexpr unsigned kCfgModeSlowFlush = 1u << 3;

bool any_set(const Bits &bits) {
  return std::any_of(bits.begin(), bits.end(), [](auto bit) { return bit != 0; });
}

uint64_t pattern_cycles(const Bench &b, unsigned length) {
  const TopConfig &c = b.config;
  return uint64_t(c.chains_per_channel() * (length + 1) + 255 + 64) * c.shift_div * 3 + 2000;
}

AesBlock tag_for(const Bench &b, const Challenge &c, unsigned level) {
  return expected_response(b.model.personality().test_key, c.nonce, c.device_id, level);
}

void write_bank(Bench &b, unsigned address, uint32_t data) {
  b.config_write(address, data);
  b.model.config_write(address, data);
}

bool open_session(Bench &b, unsigned length, unsigned mode = kModeCompressed) {
  b.configure_scan(mode, length);
  if (!b.authenticate(kLevelCompressed)) return false;
  if (!b.wait_open(b.config.grant_to_open_limit() + 4000)) {
    b.fail("pins did not open: " + b.read_status().describe());
    return false;
  }
  b.model.opened(b.model.entry());
  return true;
}

bool run_patterns(Bench &b, uint64_t count) {
  const uint64_t target = b.pins.patterns + count;
  if (!b.run_until([&] { return b.pins.patterns >= target; },
                   pattern_cycles(b, b.model.tap_bank.chain_length()) * count)) {
    b.fail("patterns stopped at " + std::to_string(b.pins.patterns));
    return false;
  }
  return true;
}

bool abort_session(Bench &b) {
  b.config_op(kCfgOpAbort, 0, 0);
  const uint64_t start = b.last_update;
  b.pins.closing(start + kCrossing);
  b.model.abort();
  const uint64_t bound = b.config.abort_to_mission_limit() + kCrossing;
  if (!b.run_until([&] { return b.pins.mission() && b.pins.mission_since > start; }, bound + 4000)) {
    b.fail("abort did not reach mission");
    return false;
  }
  b.check(b.pins.mission_since - start <= bound, "abort took " + std::to_string(b.pins.mission_since - start));
  b.pins.close();
  b.model.flush_passed();
  return true;
}

// a new grant after the corner opens a session that follows the tester's keystream
bool session_works(Bench &b, const std::string &where) {
  const uint64_t checked = b.pins.shifts_checked;
  if (!open_session(b, session_length(b))) {
    b.fail(where + ": no session afterwards");
    return false;
  }
  run_patterns(b, 2);
  b.check(b.pins.shifts_checked > checked, where + ": no shift checked afterwards");
  return abort_session(b);
}

bool otp_response_seen(const Bench &b, size_t from, unsigned addr, uint64_t &cycle) {
  for (size_t i = from; i < b.otp.events.size(); i++) {
    const auto &e = b.otp.events[i];
    if (e.response && e.write && e.addr == addr) {
      cycle = e.cycle;
      return true;
    }
  }
  return false;
}

enum class ApplyEvent { kChallenge, kTrst, kApbAbort };

// an event swept over an apply with the slow flush. A challenge that reaches
// the block before the pins reopen keeps them closed and gets its nonce. A tap
// reset or an apb abort closes the pins within the abort bound. The next grant
// runs under its own keystream.
void apply_meets(Bench &b, ApplyEvent event) {
  ApbEnv env(b);
  if (!env.boot(kLcManufacturing)) return;
  b.otp.ready_probability = 1.0;
  const unsigned lengths[2] = {session_length(b), session_length(b) - 4};
  if (!open_session(b, lengths[0])) return;

  struct Watch {
    bool pending = false;
    uint64_t patterns = 0;
    uint64_t flush_start = 0;
    bool close_on_open = false;
  };
  auto watch = std::make_shared<Watch>();
  b.monitors.push_back([watch](Bench &bb) {
    if (watch->pending && bb.pins.patterns > watch->patterns && bb.pins.flush_count > 0) {
      watch->pending = false;
      watch->flush_start = bb.cycle;
      bb.pins.arm(bb.model.tap_bank.mode(), bb.model.tap_bank);
    }
    if (watch->close_on_open && bb.pins.state() == PinChecker::kOpen) {
      watch->close_on_open = false;
      bb.pins.closing(~uint64_t(0));
    }
  });

  // the apply on its own, from the start of its flush to the first strobe
  auto start_apply = [&](unsigned length) {
    write_bank(b, kCfgScan, length | (b.config.min_fill() << 16));
    write_bank(b, kCfgMode, kModeCompressed | kCfgModeSlowFlush);
    watch->pending = true;
    watch->patterns = b.pins.patterns;
    b.config_op(kCfgOpApply, 0, 0);
    b.pins.closing(~uint64_t(0));
  };
  start_apply(lengths[1]);
  const uint64_t slow = uint64_t(b.config.flush_length()) * b.config.shift_div;
  if (!b.run_until([&] { return !watch->pending && b.pins.state() == PinChecker::kOpen; },
                   pattern_cycles(b, lengths[0]) + slow + 4000))
    return b.fail("calibration apply did not reopen: " + b.read_status().describe());
  const uint64_t to_open = b.pins.first_strobe - watch->flush_start;
  std::printf("  [%s] slow apply: flush start to first strobe %llu cycles\n", b.name.c_str(),
              (unsigned long long)to_open);
  b.model.opened(b.model.entry());
  run_patterns(b, 1);

  const long open = long(to_open);
  const std::vector<long> offsets{2500, open - 40, open - 12, open - 4, open + 4};
  unsigned index = 1;
  for (const long offset : offsets) {
    index ^= 1;
    start_apply(lengths[index]);
    const Challenge before = event == ApplyEvent::kChallenge ? b.read_challenge(true, kLevelCompressed, false)
                                                             : b.last_challenge;
    b.run_until([&] { return !watch->pending && long(b.cycle - watch->flush_start) >= offset; },
                pattern_cycles(b, lengths[index ^ 1]) + slow + 4000);
    if (event != ApplyEvent::kChallenge) {
      const bool was_open = b.pins.state() == PinChecker::kOpen;
      uint64_t at = b.cycle;
      if (event == ApplyEvent::kTrst) {
        b.trst();
      } else {
        at = env.access(true, kApbCommand, kCommandAbort).setup;
        b.model.abort();
      }
      const std::string where = std::string(event == ApplyEvent::kTrst ? "trst " : "apb abort ") +
                                std::to_string(long(at - watch->flush_start)) + " cycles after the flush start";
      if (b.pins.state() == PinChecker::kOpen) b.pins.closing(~uint64_t(0));
      if (b.pins.state() == PinChecker::kArmed) watch->close_on_open = true;
      const uint64_t bound = uint64_t(b.config.flush_length()) * b.config.shift_div + 32 + 2 * kCrossing + 40;
      if (!b.run_until([&] { return b.pins.mission() && b.pins.mission_since > at; }, bound + 4000))
        return b.fail(where + ": no mission: " + b.read_status().describe());
      b.check(b.pins.mission_since - at <= bound,
              where + ": mission after " + std::to_string(b.pins.mission_since - at) + " cycles");
      const bool opened_after = !was_open && b.pins.first_strobe > at + kCrossing + 4 &&
                                b.pins.first_strobe > watch->flush_start;
      b.check(!opened_after, where + ": pins opened after the event");
      const uint64_t strobes = b.pins.strobes;
      b.run(400);
      b.check(b.pins.strobes == strobes, where + ": strobes after mission");
      const Status s = b.read_status();
      std::printf("  [%s] %s: pins %s, mission after %llu cycles\n", b.name.c_str(), where.c_str(),
                  was_open ? "open before" : opened_after ? "opened after" : "closed",
                  (unsigned long long)(b.pins.mission_since - at));
      b.check(!s.granted && s.mode == kModeMission && s.owner == kOwnerNone && !s.transition_busy,
              where + ": " + s.describe());
      watch->close_on_open = false;
      b.pins.close();
      b.model.flush_passed();
      if (b.errors) return;
      write_bank(b, kCfgMode, kModeCompressed);
      const uint64_t checked = b.pins.shifts_checked;
      if (!open_session(b, lengths[index])) return b.fail(where + ": next session did not open");
      run_patterns(b, 2);
      b.check(b.pins.shifts_checked > checked, where + ": no shift checked in the next session");
      continue;
    }
    const bool open_before = b.pins.state() == PinChecker::kOpen;
    const uint64_t opened_at = b.pins.first_strobe;
    b.dr_update();
    const uint64_t delivered = b.last_update;
    b.model.challenge(kLevelCompressed);
    // a session that opens in the crossing of the challenge is still checked with its own start
    if (b.pins.state() == PinChecker::kOpen) b.pins.closing(~uint64_t(0));
    if (b.pins.state() == PinChecker::kArmed) watch->close_on_open = true;
    const std::string where = "challenge " + std::to_string(long(delivered - watch->flush_start)) +
                              " cycles after the flush start";
    Challenge now;
    if (!b.poll_challenge(before.serial, now)) return b.fail(where + ": no nonce: " + b.read_status().describe());
    const bool opened_later = !open_before && b.pins.first_strobe > delivered + kCrossing + 4 &&
                              b.pins.first_strobe != opened_at;
    const bool crossed = !open_before && b.pins.first_strobe > delivered && !opened_later;
    std::printf("  [%s] %s: pins %s\n", b.name.c_str(), where.c_str(),
                open_before ? "open before" : opened_later ? "opened after the challenge"
                                              : crossed    ? "opened in the crossing"
                                                           : "stayed closed");
    b.check(!opened_later, where + ": pins opened after the challenge reached the block");
    b.check(b.pins.mission(), where + ": core not in mission when the nonce was issued");
    const uint64_t strobes = b.pins.strobes;
    b.run(400);
    b.check(b.pins.strobes == strobes, where + ": strobes after the nonce");
    const Status s = b.read_status();
    b.check(!s.granted && s.mode == kModeMission && s.owner == kOwnerNone && !s.transition_busy,
            where + ": " + s.describe());
    watch->close_on_open = false;
    b.pins.close();
    b.model.flush_passed();
    if (b.errors) return;

    // the new nonce opens the next session, which must follow the tester's keystream
    write_bank(b, kCfgMode, kModeCompressed);
    b.check(now.nonce == b.model.nonce(), where + ": nonce differs from the model");
    const AesBlock tag = tag_for(b, now, kLevelCompressed);
    b.send_response(tag);
    if (!b.model.response(tag).pass) return b.fail(where + ": model rejects the response");
    b.pins.arm(kModeCompressed, b.model.tap_bank);
    const uint64_t checked = b.pins.shifts_checked;
    if (!b.wait_open(b.config.grant_to_open_limit() + 4000))
      return b.fail(where + ": next session did not open: " + b.read_status().describe());
    b.model.opened(b.model.entry());
    run_patterns(b, 2);
    b.check(b.pins.shifts_checked > checked, where + ": no shift checked in the next session");
  }
  abort_session(b);
  b.check_status("end");
}

// an apb abort swept from the delivery of a challenge that ends an open
// session to the draw of its nonce: mission within the abort bound, the
// abort-done interrupt, and the nonce still drawn
void abort_with_challenge_pending(Bench &b) {
  ApbEnv env(b);
  if (!env.boot(kLcManufacturing)) return;
  b.otp.ready_probability = 1.0;
  env.access(true, kApbIrqEnable, 1u << kIrqAbortDone);
  env.model.irq_enable = 1u << kIrqAbortDone;
  const unsigned length = session_length(b);
  const uint64_t pattern = uint64_t(b.config.chains_per_channel() + b.config.min_fill() + length) *
                           b.config.shift_div;
  struct Point {
    long delay;
    bool stall;
  };
  std::vector<Point> points;
  for (long d : {0L, 12L, 24L, long(pattern / 2), long(pattern + 600)}) points.push_back({d, false});
  points.push_back({long(pattern + 1300), true});

  for (const Point &p : points) {
    if (!open_session(b, length)) return;
    run_patterns(b, 1);
    env.access(true, kApbIrqStatus, kIrqAll);
    if (p.stall) b.entropy.stall_until = b.cycle + 6000;
    const Challenge before = b.request_challenge(kLevelCompressed);
    const uint64_t delivered = b.last_update;
    b.pins.closing(~uint64_t(0));
    b.run_until([&] { return long(b.cycle - delivered) >= p.delay; }, 20000);
    const ApbMaster::Transfer t = env.access(true, kApbCommand, kCommandAbort);
    b.model.abort();
    const std::string where = "abort " + std::to_string(long(t.setup - delivered)) + " cycles after the challenge" +
                              (p.stall ? " with entropy stalled" : "");
    const uint64_t bound = b.config.abort_to_mission_limit() + 8;
    if (!b.run_until([&] { return b.pins.mission() && b.pins.mission_since > delivered; }, bound + 4000)) {
      b.fail(where + ": no mission");
      return;
    }
    if (b.pins.mission_since > t.setup && b.pins.mission_since - t.setup > bound)
      b.fail(where + ": mission " + std::to_string(b.pins.mission_since - t.setup) + " cycles after the abort");
    const uint64_t strobes = b.pins.strobes;
    bool abort_done = false;
    for (int poll = 0; poll < 20 && !abort_done; poll++) {
      abort_done = env.access(false, kApbIrqStatus).rdata & (1u << kIrqAbortDone);
      if (!abort_done) b.run(100);
    }
    b.check(abort_done, where + ": no abort-done interrupt");
    Challenge now;
    if (!b.poll_challenge(before.serial, now)) {
      b.fail(where + ": no nonce after the abort: " + b.read_status().describe());
      return;
    }
    b.check(b.pins.strobes == strobes, where + ": strobes after the abort");
    const Status s = b.read_status();
    std::printf("  [%s] %s: mission after %lld cycles, nonce serial %u\n", b.name.c_str(), where.c_str(),
                (long long)(b.pins.mission_since - t.setup), now.serial);
    b.check(!s.granted && s.mode == kModeMission && s.owner == kOwnerNone && !s.nonce_pending,
            where + ": " + s.describe());
    b.pins.close();
    b.model.flush_passed();
    if (b.errors) return;

    // answer the nonce, so that the next point starts from a live grant
    b.configure_scan(kModeCompressed, length);
    const AesBlock tag = tag_for(b, now, kLevelCompressed);
    b.check(now.nonce == b.model.nonce(), where + ": nonce differs from the model");
    b.send_response(tag);
    if (!b.model.response(tag).pass) return b.fail(where + ": model rejects");
    b.pins.arm(kModeCompressed, b.model.tap_bank);
    const uint64_t checked = b.pins.shifts_checked;
    if (!b.wait_open(b.config.grant_to_open_limit() + 4000))
      return b.fail(where + ": next session did not open: " + b.read_status().describe());
    b.model.opened(b.model.entry());
    run_patterns(b, 2);
    b.check(b.pins.shifts_checked > checked, where + ": no shift checked in the next session");
    abort_session(b);
  }
}

// an advance over APB swept around a level-2 grant. A change before the
// grant kills the nonce, so no grant is made. From manufacturing to field no
// compressed-scan strobe follows the change. From personalized to returned
// the next grant runs under its own keystream. Both reach mission within the
// abort bound of the change.
void advance_meets_grant(Bench &b, unsigned target) {
  ApbEnv env(b);
  const unsigned base = target == kLcField ? kLcManufacturing : kLcPersonalized;
  long distance = -1;
  const std::vector<long> offsets{-1, -30, -10, 0, 10, 400, 1150};
  for (const long offset : offsets) {
    if (!env.boot(base)) return;
    b.otp.ready_probability = 1.0;
    b.configure_scan(kModeCompressed, session_length(b));
    const Challenge before = b.request_challenge(kLevelCompressed);
    Challenge now;
    if (!b.poll_challenge(before.serial, now)) return b.fail("no nonce");
    const AesBlock tag = tag_for(b, now, kLevelCompressed);

    // the advance is queued so that its write lands at the offset from the quiesce rise of the grant
    struct Shot {
      uint64_t at = ~uint64_t(0);
      bool done = false;
      unsigned code = 0;
    };
    auto shot = std::make_shared<Shot>();
    shot->code = target;
    const size_t events = b.otp.events.size();
    b.send_response(tag);
    const uint64_t response = b.last_update;
    if (distance >= 0) shot->at = uint64_t(long(response) + distance + offset);
    b.drivers.push_back([&b, &env, shot] {
      if (!shot->done && b.cycle + 1 >= shot->at) {
        shot->done = true;
        env.master.queue.push_back(ApbMaster::Transfer{true, kApbLcAdvance, shot->code});
      }
    });
    b.model.response(tag);
    b.pins.arm(kModeCompressed, b.model.tap_bank);
    const uint64_t rise_before = b.pins.last_quiesce_rise;

    if (distance < 0) {
      if (!b.run_until([&] { return b.pins.last_quiesce_rise != rise_before; }, 4000)) return b.fail("no grant");
      distance = long(b.pins.last_quiesce_rise - response);
      std::printf("  [%s] quiesce_req rises %ld cycles after the response update\n", b.name.c_str(), distance);
      b.drivers.pop_back();
      continue;
    }

    uint64_t changed = 0;
    if (!b.run_until([&] { return otp_response_seen(b, events, kOtpAdvance, changed); }, 6000)) {
      b.drivers.pop_back();
      return b.fail("advance at " + std::to_string(offset) + " never programmed");
    }
    b.drivers.pop_back();
    env.model.lc_advance(target);
    env.model.lc_programmed();
    const bool before_grant = b.pins.last_quiesce_rise == rise_before || b.pins.last_quiesce_rise > changed;
    if (!before_grant) b.pins.closing(changed + 64);
    const uint64_t strobes_before = b.pins.strobes;
    const uint64_t bound = b.config.abort_to_mission_limit() + 64;
    b.run(bound + 200);
    const Status s = b.read_status();
    const std::string where = std::string(target == kLcField ? "advance to field " : "advance to returned ") +
                              std::to_string(long(changed) - long(response) - distance) + " cycles after the grant";
    std::printf("  [%s] %s: %llu strobes before, granted %d level %u mode %u\n", b.name.c_str(), where.c_str(),
                (unsigned long long)strobes_before, s.granted, s.level, s.mode);
    b.check(s.lifecycle == target, where + ": lifecycle " + std::to_string(s.lifecycle));
    if (!before_grant) {
      b.check(!s.granted, where + ": grant live after the change");
      b.check(b.pins.mission() && (b.pins.mission_since <= changed || b.pins.mission_since - changed <= bound),
              where + ": not in mission within the abort bound of the change");
      b.check(b.pins.strobes == strobes_before || b.pins.last_strobe() <= changed + 64,
              where + ": strobes after the change");
    } else {
      // the change kills the nonce, so a pass still in its check makes no grant
      b.check(!s.granted, where + ": grant made after the change");
      b.check(b.pins.strobes == strobes_before, where + ": strobes after the change");
    }
    if (target == kLcField) {
      b.check(s.mode != kModeCompressed && s.mode != kModeFull, where + ": scan mode in the field lifecycle");
      b.run(2 * b.config.flush_length());
      b.check(b.pins.last_strobe() <= changed + 64, where + ": strobes in the field lifecycle");
    } else if (!b.errors) {
      if (s.granted) {
        if (b.pins.state() != PinChecker::kOpen) b.wait_open(b.config.grant_to_open_limit() + 2000);
        if (b.pins.state() == PinChecker::kOpen) abort_session(b);
      }
      b.pins.close();
      b.model.flush_passed();
      session_works(b, where);
    }
    if (b.errors) return;
  }
}

// events swept around the exit flush of a tap-owned lbist run
enum class ExitEvent { kChallenge, kTrst, kApbAbort, kRst };

void lbist_exit_event(Bench &b, ExitEvent event) {
  ApbEnv env(b);
  if (!env.boot(kLcManufacturing)) return;
  b.otp.ready_probability = 1.0;
  env.access(true, kApbIrqEnable, 1u << kIrqAbortDone);
  env.model.irq_enable = 1u << kIrqAbortDone;
  const unsigned length = session_length(b);
  auto load_run = [&] {
    write_bank(b, kCfgLbist, 1);
    write_bank(b, kCfgSeedBase, uint32_t(lbist_seed_value));
    write_bank(b, kCfgSeedBase + 1, uint32_t(lbist_seed_value >> 32));
    write_bank(b, kCfgCountBase, 12);
    write_bank(b, kCfgScan, length | (b.config.min_fill() << 16));
    write_bank(b, kCfgMode, kModeLbist);
  };
  // a grant that starts the run, up to the rise of quiesce_req
  auto start_run = [&](uint64_t &rise) {
    load_run();
    const uint64_t rise_before = b.pins.last_quiesce_rise;
    if (!b.authenticate(kLevelLbist)) return false;
    b.pins.close();
    if (!b.run_until([&] { return b.pins.last_quiesce_rise != rise_before; }, 4000)) return false;
    rise = b.pins.last_quiesce_rise;
    b.model.opened(b.model.entry());
    return true;
  };

  uint64_t rise = 0;
  if (!start_run(rise)) return b.fail("calibration run did not start");
  if (!b.run_until([&] { return b.pins.last_quiesce_fall > rise; }, 400000)) return b.fail("calibration run did not end");
  const long run_cycles = long(b.pins.last_quiesce_fall - rise);
  std::printf("  [%s] run from quiesce rise to release: %ld cycles\n", b.name.c_str(), run_cycles);
  b.model.lbist_finished(false, 0);
  b.model.flush_passed();
  // the grant of the calibration run ends here
  b.config_op(kCfgOpAbort, 0, 0);
  b.model.abort();
  b.run(b.config.abort_to_mission_limit() + 100);

  const long exit_flush = long(b.config.flush_length());
  const std::vector<long> offsets{-exit_flush - 20, -exit_flush / 2, -2, 2};
  for (const long offset : offsets) {
    if (!start_run(rise)) return b.fail("run did not start");
    const uint64_t target = uint64_t(long(rise) + run_cycles + offset);
    if (event == ExitEvent::kChallenge) b.read_challenge(true, kLevelLbist, false);
    if (b.cycle >= target) return b.fail("event point already passed");
    const Challenge before = b.last_challenge;
    b.run_until([&] { return b.cycle + 1 >= target; }, 400000);
    const uint64_t release_before = b.pins.last_quiesce_fall;
    uint64_t at = 0;
    if (event == ExitEvent::kChallenge) {
      b.dr_update();
      at = b.last_update;
      b.model.challenge(kLevelLbist);
    } else if (event == ExitEvent::kTrst) {
      at = b.cycle;
      b.trst();
    } else if (event == ExitEvent::kApbAbort) {
      env.access(true, kApbIrqStatus, kIrqAll);
      at = env.access(true, kApbCommand, kCommandAbort).setup;
      b.model.abort();
    } else {
      at = b.cycle;
      env.assert_rst();
      b.run(5);
      b.release_rst();
      if (!b.wait_boot()) return;
      env.model.boot(b.otp.memory, false);
      env.access(true, kApbIrqEnable, 1u << kIrqAbortDone);
      env.model.irq_enable = 1u << kIrqAbortDone;
    }
    const long relative = long(at) - long(rise) - run_cycles;
    const std::string where = std::string(event == ExitEvent::kChallenge  ? "challenge"
                                          : event == ExitEvent::kTrst     ? "trst"
                                          : event == ExitEvent::kApbAbort ? "apb abort"
                                                                          : "rst_n") +
                              " " + std::to_string(relative) + " cycles from the release";
    const uint64_t limit = uint64_t(std::max(0L, -relative)) + b.config.abort_to_mission_limit() + 4000;
    if (!b.run_until([&] { return b.pins.mission() && b.pins.last_quiesce_fall > rise; }, limit)) {
      b.fail(where + ": no mission: " + b.read_status().describe());
      return;
    }
    if ((event == ExitEvent::kTrst || event == ExitEvent::kApbAbort) && b.pins.last_quiesce_fall > at + kCrossing) {
      const uint64_t took = b.pins.last_quiesce_fall - at;
      b.check(took <= b.config.abort_to_mission_limit() + 2 * kCrossing + 40,
              where + ": release " + std::to_string(took) + " cycles after the event");
    }
    bool answered = true;
    if (event == ExitEvent::kChallenge) {
      Challenge now;
      answered = b.poll_challenge(before.serial, now);
      if (!answered) b.fail(where + ": no nonce: " + b.read_status().describe());
    } else if (event == ExitEvent::kApbAbort) {
      answered = false;
      for (int poll = 0; poll < 20 && !answered; poll++) {
        answered = env.access(false, kApbIrqStatus).rdata & (1u << kIrqAbortDone);
        if (!answered) b.run(100);
      }
      if (!answered) b.fail(where + ": no abort-done interrupt");
    }
    const Status s = b.read_status();
    std::printf("  [%s] %s: released %s, %s\n", b.name.c_str(), where.c_str(),
                release_before > rise ? "before" : "after", s.describe().c_str());
    b.check(!s.granted && s.owner == kOwnerNone && s.mode == kModeMission && !s.transition_busy &&
                !s.lbist_running,
            where + ": " + s.describe());
    b.check(b.pins.mission(), where + ": core not in mission");
    if (!answered || b.errors) return;
    b.model.flush_passed();
    if (!session_works(b, where)) return;
  }
}

// an apb run swept around the delivery of a tap challenge: the challenge wins
// in the cycle of the run, and every request is answered either way
void run_meets_challenge(Bench &b) {
  ApbEnv env(b);
  if (!env.boot(kLcManufacturing)) return;
  b.otp.ready_probability = 1.0;
  env.setup_lbist({lbist_seed_value}, {2}, {}, session_length(b));
  env.access(true, kApbIrqEnable, (1u << kIrqDone) | (1u << kIrqError));
  env.model.irq_enable = (1u << kIrqDone) | (1u << kIrqError);
  unsigned taps = 0, runs = 0;
  for (long lead = -12; lead <= 30; lead += 2) {
    env.access(true, kApbIrqStatus, kIrqAll);
    const Challenge before = b.read_challenge(true, kLevelCompressed, false);
    struct Shot {
      uint64_t at = 0;
      bool sent = false;
      bool decided = false;
      bool run_won = false;
    };
    auto shot = std::make_shared<Shot>();
    // the update-dr of dr_update comes about one tck after it starts
    shot->at = uint64_t(long(b.cycle) + 9 + lead);
    // the models learn the order from the first draw of entropy or the rise of quiesce_req, before
    // the next entropy word is sampled
    b.drivers.push_back([&b, &env, shot] {
      if (!shot->sent && b.cycle + 1 >= shot->at) {
        shot->sent = true;
        env.master.queue.push_back(ApbMaster::Transfer{true, kApbCommand, kCommandRun});
      }
      if (shot->decided) return;
      if (b.top->entropy_ready) {
        shot->decided = true;
        b.model.challenge(kLevelCompressed);
        env.model.run();
      } else if (b.top->quiesce_req) {
        shot->decided = true;
        shot->run_won = true;
        env.model.run();
        b.model.challenge(kLevelCompressed);
      }
    });
    b.dr_update();
    const uint64_t delivered = b.last_update;
    b.run_until([&] { return shot->decided; }, 200);
    b.run(40);
    b.drivers.pop_back();
    if (!shot->decided) return b.fail("neither the run nor the challenge was taken: " + b.read_status().describe());
    const ApbMaster::Transfer run = env.master.finished.back();
    const bool run_won = shot->run_won;
    const std::string where = "run setup " + std::to_string(long(run.setup) - long(delivered)) +
                              " cycles from the challenge update";
    if (run_won)
      runs++;
    else
      taps++;
    std::printf("  [%s] %s: %s wins\n", b.name.c_str(), where.c_str(), run_won ? "the run" : "the challenge");

    if (run_won) {
      // the run ends with the done interrupt, the challenge was refused
      uint32_t irq = 0;
      for (int poll = 0; poll < 100 && !(irq & 3); poll++) {
        irq = env.access(false, kApbIrqStatus).rdata;
        if (!(irq & 3)) b.run(200);
      }
      b.check(irq & 3, where + ": the run never ended");
      b.run_until([&] { return b.pins.mission(); }, 20000);
      const Challenge after = b.read_challenge();
      b.check(!(after.valid && after.serial != before.serial), where + ": nonce issued for a challenge in a cpu run");
      const Status s = b.read_status();
      b.check(s.refusal == kRefuseOwned && !s.nonce_pending && s.owner == kOwnerNone,
              where + ": challenge in the run not refused as owned: " + s.describe());
      env.model.commit();
      env.model.finished({});
      env.model.reached_mission();
    } else {
      Challenge now;
      if (!b.poll_challenge(before.serial, now)) return b.fail(where + ": no nonce: " + b.read_status().describe());
      const uint32_t irq = env.access(false, kApbIrqStatus).rdata;
      b.check(irq & (1u << kIrqError), where + ": run not refused with the error interrupt");
      b.check(!(irq & (1u << kIrqDone)), where + ": done interrupt for a refused run");
      b.check(b.pins.mission() && !b.top->quiesce_req, where + ": core left mission");
    }
    if (b.errors) return;
  }
  std::printf("  [%s] the challenge won %u points, the run %u\n", b.name.c_str(), taps, runs);
  b.check(taps > 0 && runs > 0, "the sweep did not cross the meeting point");
  b.run(2000);
  session_works(b, "after the sweep");
}

// trst_n alone at points of a cpu run: the run goes on and ends with the done interrupt
void trst_in_cpu_run(Bench &b) {
  ApbEnv env(b);
  if (!env.boot(kLcManufacturing)) return;
  env.setup_lbist({lbist_seed_value}, {6}, {}, session_length(b));
  env.access(true, kApbIrqEnable, (1u << kIrqDone) | (1u << kIrqError));
  env.model.irq_enable = (1u << kIrqDone) | (1u << kIrqError);
  // calibration run
  env.access(true, kApbIrqStatus, kIrqAll);
  const uint64_t rise_before = b.pins.last_quiesce_rise;
  env.access(true, kApbCommand, kCommandRun);
  if (!b.run_until([&] { return b.pins.last_quiesce_rise != rise_before; }, 400)) return b.fail("run did not start");
  const uint64_t rise = b.pins.last_quiesce_rise;
  if (!b.run_until([&] { return b.pins.last_quiesce_fall > rise; }, 400000)) return b.fail("run did not end");
  const long run_cycles = long(b.pins.last_quiesce_fall - rise);
  std::printf("  [%s] cpu run of %ld cycles\n", b.name.c_str(), run_cycles);
  const long flush = long(b.config.flush_length());
  for (const long at : {4L, flush / 2, flush + 40, run_cycles / 2, run_cycles - flush - 10, run_cycles - flush / 2,
                        run_cycles - 6}) {
    env.access(true, kApbIrqStatus, kIrqAll);
    const uint64_t before = b.pins.last_quiesce_rise;
    env.access(true, kApbCommand, kCommandRun);
    if (!b.run_until([&] { return b.pins.last_quiesce_rise != before; }, 400)) return b.fail("run did not start");
    const uint64_t start = b.pins.last_quiesce_rise;
    b.run_until([&] { return long(b.cycle - start) >= at; }, 400000);
    b.trst();
    const std::string where = "trst " + std::to_string(at) + " cycles into a cpu run";
    uint32_t irq = 0;
    for (int poll = 0; poll < 100 && !(irq & 3); poll++) {
      irq = env.access(false, kApbIrqStatus).rdata;
      if (!(irq & 3)) b.run(200);
    }
    std::printf("  [%s] %s: irq status %u\n", b.name.c_str(), where.c_str(), irq);
    b.check(irq == (1u << kIrqDone), where + ": run did not end with the done interrupt alone");
    b.check(b.pins.mission(), where + ": core not in mission");
    const uint32_t result = env.access(false, kApbResult).rdata;
    b.check(result & 1, where + ": RESULT shows no finished run");
    if (b.errors) return;
  }
}

// an apply swept over the cycle in which the grant's idle limit runs out: it
// either opens a session under the grant's own keystream or is refused, and
// the pins never open without the grant
void idle_expiry_meets_apply(Bench &b) {
  if (b.config.grant_idle_log2 > 16) return b.fail("the idle limit of this build is too long to simulate");
  if (!boot(b, kLcManufacturing)) return;
  const unsigned length = session_length(b);
  const uint64_t limit = b.config.grant_idle_limit();
  unsigned opened = 0, refused = 0;
  bool live = false;
  for (long d = -18; d <= -6; d += 2) {
    if (!live) {
      if (!open_session(b, length)) return;
      run_patterns(b, 1);
      write_bank(b, kCfgMode, kModeMission);
      const uint64_t start = b.cycle;
      b.config_op(kCfgOpApply, 0, 0);
      b.pins.closing(~uint64_t(0));
      if (!b.run_until([&] { return b.pins.mission() && b.pins.mission_since > start; },
                       pattern_cycles(b, length) + b.config.abort_to_mission_limit() + 2000))
        return b.fail("apply to mission did not reach mission");
      b.pins.close();
      b.model.opened(b.model.entry());
      live = true;
    }
    write_bank(b, kCfgMode, kModeCompressed);
    const uint64_t last_command = b.last_update;
    b.config_op(kCfgOpApply, 0, 0, false);
    b.run_until([&] { return long(b.cycle) + 1 >= long(last_command + limit) + d; }, limit + 100);
    b.pins.arm(kModeCompressed, b.model.tap_bank);
    b.dr_update();
    const uint64_t apply_update = b.last_update;
    const long at = long(apply_update) - long(last_command + limit);
    b.run(b.config.grant_to_open_limit() + 600);
    const Status s = b.read_status();
    const bool open = b.pins.state() == PinChecker::kOpen;
    std::printf("  [%s] apply %ld cycles from the idle limit: %s, %s\n", b.name.c_str(), at,
                open ? "session open" : "no session", s.describe().c_str());
    const std::string where = "apply " + std::to_string(at) + " cycles from the idle limit";
    if (open) {
      opened++;
      b.model.opened(b.model.entry());
      const uint64_t checked = b.pins.shifts_checked;
      run_patterns(b, 2);
      b.check(b.pins.shifts_checked > checked, where + ": no shift checked");
      abort_session(b);
    } else {
      refused++;
      b.check(!s.granted && s.mode == kModeMission && s.owner == kOwnerNone, where + ": " + s.describe());
      b.check(b.pins.mission(), where + ": core not in mission");
      b.check(b.pins.last_strobe() < apply_update, where + ": strobes after the apply");
      b.pins.close();
      b.model.grant_expired();
    }
    live = false;
    if (b.errors) return;
  }
  std::printf("  [%s] %u applies opened a session, %u found the grant expired\n", b.name.c_str(), opened, refused);
  b.check(opened > 0 && refused > 0, "the sweep did not cross the idle limit");
}

// an apb run swept around the end of a tap abort, the run of either side
// never overlapping the other's transition: each run either ends with the
// done interrupt after its own flushes or is refused with the error interrupt
void run_meets_tap_exit(Bench &b) {
  ApbEnv env(b);
  if (!env.boot(kLcManufacturing)) return;
  b.otp.ready_probability = 1.0;
  env.setup_lbist({lbist_seed_value}, {2}, {}, session_length(b));
  env.access(true, kApbIrqEnable, (1u << kIrqDone) | (1u << kIrqError));
  env.model.irq_enable = (1u << kIrqDone) | (1u << kIrqError);
  long to_mission = -1;
  unsigned accepted = 0, refused = 0;
  std::vector<long> offsets{-1000};
  for (long o = -6; o <= 2; o++) offsets.push_back(o);
  for (const long offset : offsets) {
    if (!open_session(b, session_length(b))) return;
    run_patterns(b, 1);
    env.access(true, kApbIrqStatus, kIrqAll);
    b.config_op(kCfgOpAbort, 0, 0, false);
    struct Shot {
      uint64_t at = ~uint64_t(0);
      bool sent = false;
    };
    auto shot = std::make_shared<Shot>();
    b.drivers.push_back([&b, &env, shot] {
      if (!shot->sent && b.cycle + 1 >= shot->at) {
        shot->sent = true;
        env.master.queue.push_back(ApbMaster::Transfer{true, kApbCommand, kCommandRun});
      }
    });
    if (to_mission >= 0) shot->at = uint64_t(long(b.cycle) + 9 + to_mission + offset);
    const size_t finished = env.master.finished.size();
    b.dr_update();
    const uint64_t update = b.last_update;
    b.pins.closing(update + kCrossing);
    b.model.abort();
    if (!b.run_until([&] { return b.pins.mission() && b.pins.mission_since > update; },
                     b.config.abort_to_mission_limit() + 4000))
      return b.fail("tap abort did not reach mission");
    b.model.flush_passed();
    if (to_mission < 0) {
      to_mission = long(b.pins.mission_since - update);
      std::printf("  [%s] mission %ld cycles after the abort update\n", b.name.c_str(), to_mission);
      b.drivers.pop_back();
      b.pins.close();
      continue;
    }
    b.run_until([&] { return env.master.finished.size() > finished; }, 400);
    b.drivers.pop_back();
    b.pins.close();
    const ApbMaster::Transfer run = env.master.finished.back();
    const std::string where = "run setup " + std::to_string(long(run.setup) - long(b.pins.mission_since)) +
                              " cycles from mission";
    uint32_t irq = 0;
    for (int poll = 0; poll < 100 && !(irq & 3); poll++) {
      irq = env.access(false, kApbIrqStatus).rdata;
      if (!(irq & 3)) b.run(200);
    }
    const bool ran = irq & (1u << kIrqDone);
    std::printf("  [%s] %s: irq status %u\n", b.name.c_str(), where.c_str(), irq);
    b.check(irq == (1u << kIrqDone) || irq == (1u << kIrqError), where + ": irq status " + std::to_string(irq));
    b.run_until([&] { return b.pins.mission() && !b.top->quiesce_req; }, 20000);
    b.check(b.pins.mission(), where + ": core not in mission");
    if (ran) {
      accepted++;
      env.model.run();
      env.model.commit();
      env.model.finished({});
      env.model.reached_mission();
    } else {
      refused++;
    }
    const Status s = b.read_status();
    b.check(!s.granted && s.owner == kOwnerNone && s.mode == kModeMission && !s.transition_busy,
            where + ": " + s.describe());
    if (b.errors) return;
  }
  std::printf("  [%s] %u runs accepted, %u refused\n", b.name.c_str(), accepted, refused);
  b.check(accepted > 0 && refused > 0, "the sweep did not cross the end of the abort");
}

// requests that meet a core held after a failed flush: a challenge gets its
// nonce, a cpu run with the chain still stuck ends with the error interrupt,
// a run after the repair passes and releases the core
void requests_on_held_core(Bench &b) {
  ApbEnv env(b);
  if (!env.boot(kLcManufacturing)) return;
  env.setup_lbist({lbist_seed_value}, {2}, {}, session_length(b));
  env.access(true, kApbIrqEnable, (1u << kIrqDone) | (1u << kIrqError));
  env.model.irq_enable = (1u << kIrqDone) | (1u << kIrqError);
  if (!open_session(b, session_length(b))) return;
  run_patterns(b, 2);
  b.set_stuck({5});
  const uint64_t patterns = b.pins.patterns;
  b.config_op(kCfgOpApply, 0, 0);
  b.pins.closing(~uint64_t(0));
  if (!b.run_until([&] { return b.pins.patterns > patterns && b.pins.flush_count > 0; },
                   pattern_cycles(b, session_length(b)) * 2))
    return b.fail("apply did not reach the flush");
  b.pins.close();
  b.run(b.config.grant_to_open_limit() + 2000);
  Status s = b.read_status();
  b.check(s.granted && s.transition_failed && s.core_held, "after the failed flush: " + s.describe());

  // challenge with the grant live and the core held
  const Challenge before = b.request_challenge(kLevelCompressed);
  Challenge now;
  if (!b.poll_challenge(before.serial, now)) return b.fail("no nonce with the core held: " + b.read_status().describe());
  s = b.read_status();
  b.check(!s.granted && s.core_held && !s.transition_busy, "after the challenge on the held core: " + s.describe());

  // cpu run with the chain still stuck
  env.access(true, kApbIrqStatus, kIrqAll);
  env.access(true, kApbCommand, kCommandRun);
  uint32_t irq = 0;
  for (int poll = 0; poll < 100 && !(irq & 3); poll++) {
    irq = env.access(false, kApbIrqStatus).rdata;
    if (!(irq & 3)) b.run(200);
  }
  b.check(irq == (1u << kIrqError), "run on the held core: irq status " + std::to_string(irq));
  s = b.read_status();
  b.check(s.owner == kOwnerNone && s.core_held && !s.transition_busy, "after the run on the held core: " + s.describe());

  // trst with a live nonce and the core held
  b.trst();
  b.run(2000);
  s = b.read_status();
  b.check(s.owner == kOwnerNone && !s.transition_busy && !s.granted, "after trst on the held core: " + s.describe());

  // repaired: a cpu run flushes, runs and releases the core
  b.set_stuck({});
  env.access(true, kApbIrqStatus, kIrqAll);
  env.access(true, kApbCommand, kCommandRun);
  irq = 0;
  for (int poll = 0; poll < 100 && !(irq & 3); poll++) {
    irq = env.access(false, kApbIrqStatus).rdata;
    if (!(irq & 3)) b.run(200);
  }
  b.check(irq == (1u << kIrqDone), "run after the repair: irq status " + std::to_string(irq));
  b.run_until([&] { return b.pins.mission(); }, 20000);
  b.check(b.pins.mission(), "core not released after the repair");
  const uint32_t status = env.access(false, kApbStatusLo).rdata;
  b.check(!(status & (1u << 11)) && !(status & (1u << 12)),
          "after the repair: transition_failed or core_held still set, STATUS_LO " + std::to_string(status));
  if (b.errors) return;
  b.model = BfsModel(b.config, b.model.personality());
  b.assert_rst();
  b.run(5);
  b.release_rst();
  if (!b.wait_boot()) return;
  session_works(b, "after the held core");
}

// a challenge swept over the slow entry flush of a tap lbist grant and its
// first pattern: the run never starts or stops at a boundary, and the nonce is drawn
void challenge_in_lbist_entry(Bench &b) {
  if (!boot(b, kLcManufacturing)) return;
  b.otp.ready_probability = 1.0;
  const unsigned length = session_length(b);
  auto load_run = [&] {
    write_bank(b, kCfgLbist, 1);
    write_bank(b, kCfgSeedBase, uint32_t(lbist_seed_value));
    write_bank(b, kCfgSeedBase + 1, uint32_t(lbist_seed_value >> 32));
    write_bank(b, kCfgCountBase, 6);
    write_bank(b, kCfgScan, length | (b.config.min_fill() << 16));
    write_bank(b, kCfgMode, kModeLbist | kCfgModeSlowFlush);
  };
  struct Watch {
    uint64_t rise = 0;
    uint64_t first_shift = 0;
  };
  auto watch = std::make_shared<Watch>();
  b.monitors.push_back([watch](Bench &bb) {
    const bool shift = bb.top->core_scan_enable && (bb.top->core_clock_enable & 0xF) == 0xF;
    if (watch->rise && !watch->first_shift && shift && any_set(bb.chain_in())) watch->first_shift = bb.cycle;
  });
  long to_first = -1;
  const std::vector<long> offsets{-1, -200, -20, -12, -8, -4, 4, 100};
  Challenge last = b.last_challenge;
  for (const long offset : offsets) {
    load_run();
    const Challenge before = b.request_challenge(kLevelLbist);
    Challenge now;
    if (!b.poll_challenge(before.serial, now)) return b.fail("no nonce for the run");
    const AesBlock tag = tag_for(b, now, kLevelLbist);
    const uint64_t rise_before = b.pins.last_quiesce_rise;
    b.send_response(tag);
    b.model.response(tag);
    if (!b.run_until([&] { return b.pins.last_quiesce_rise != rise_before; }, 4000)) return b.fail("no grant");
    watch->rise = b.pins.last_quiesce_rise;
    watch->first_shift = 0;
    b.model.opened(b.model.entry());
    if (to_first < 0) {
      if (!b.run_until([&] { return watch->first_shift != 0; }, 20000)) return b.fail("run did not start");
      to_first = long(watch->first_shift - watch->rise);
      std::printf("  [%s] first run shift %ld cycles after quiesce_req rose\n", b.name.c_str(), to_first);
    }
    b.read_challenge(true, kLevelLbist, false);
    const uint64_t target = uint64_t(long(watch->rise) + to_first + offset);
    if (b.cycle >= target && offset != -1) return b.fail("point already passed");
    b.run_until([&] { return b.cycle + 1 >= target; }, 20000);
    b.dr_update();
    const uint64_t delivered = b.last_update;
    b.model.challenge(kLevelLbist);
    const std::string where = "challenge " + std::to_string(long(delivered) - long(watch->rise) - to_first) +
                              " cycles from the first run shift";
    if (!b.poll_challenge(now.serial, last)) return b.fail(where + ": no nonce: " + b.read_status().describe());
    const Status s = b.read_status();
    std::printf("  [%s] %s: run %s\n", b.name.c_str(), where.c_str(),
                watch->first_shift == 0 ? "never started" : "started");
    // the calibration point lets the run finish, and a run that never started keeps the last results
    b.check(b.pins.mission() && !s.granted && s.owner == kOwnerNone && !s.lbist_running &&
                (offset == -1 || watch->first_shift == 0 || !s.lbist_done),
            where + ": " + s.describe());
    b.model.flush_passed();
    if (b.errors) return;
    // the nonce of this point is dropped by the next challenge
  }
  session_works(b, "after the sweep");
}

// a challenge right behind a correct response while the otp holds the
// attempt: either the challenge is taken and the pass makes no grant, or the
// challenge is discarded and the grant opens under its own keystream, never both
void challenge_behind_response(Bench &b) {
  if (!boot(b, kLcManufacturing)) return;
  const unsigned length = session_length(b);
  for (const uint64_t stall : {1ull, 400ull, 3000ull}) {
    b.configure_scan(kModeCompressed, length);
    const Challenge before = b.request_challenge(kLevelCompressed);
    Challenge now;
    if (!b.poll_challenge(before.serial, now)) return b.fail("no nonce");
    const AesBlock tag = tag_for(b, now, kLevelCompressed);
    const unsigned slot = parse_log(b.otp.memory, 64).next_slot;
    b.otp.ready_probability = 0.0;
    // the models follow the order seen at the ports: a grant raises quiesce_req, a taken challenge draws entropy
    struct Seen {
      bool granted = false;
      bool drawn = false;
    };
    auto seen = std::make_shared<Seen>();
    b.drivers.push_back([&b, seen, tag] {
      if (!seen->granted && !seen->drawn && b.top->quiesce_req) {
        seen->granted = true;
        b.model.response(tag);
      }
      if (!seen->drawn && b.top->entropy_ready) {
        if (!seen->granted) b.model.response(tag);
        seen->drawn = true;
        b.model.challenge(kLevelCompressed);
      }
    });
    const uint64_t strobes = b.pins.strobes;
    b.send_response(tag);
    b.pins.arm(kModeCompressed, b.model.tap_bank);
    b.read_challenge(true, kLevelCompressed);
    b.run(stall);
    b.otp.ready_probability = 1.0;
    b.run(b.config.grant_to_open_limit() + 3000);
    const Status s = b.read_status();
    const Challenge after = b.read_challenge();
    b.drivers.pop_back();
    if (!seen->granted && !seen->drawn) b.model.response(tag);
    const bool new_nonce = after.valid && after.serial != now.serial;
    const bool opened = b.pins.strobes > strobes;
    const unsigned used = parse_log(b.otp.memory, 64).next_slot - slot;
    const std::string where = "otp stalled " + std::to_string(stall) + " cycles after the challenge";
    std::printf("  [%s] %s: %s%s, attempts %u, %s\n", b.name.c_str(), where.c_str(), opened ? "session opened" : "no session",
                new_nonce ? ", new nonce" : "", used, s.describe().c_str());
    b.check(used == 1, where + ": attempts " + std::to_string(used));
    b.check(!(new_nonce && (opened || s.granted)), where + ": a grant and a new nonce for one challenge");
    b.check(new_nonce || s.granted, where + ": neither a grant nor a new nonce");
    if (s.granted && b.pins.state() == PinChecker::kOpen) {
      b.model.opened(b.model.entry());
      const uint64_t checked = b.pins.shifts_checked;
      run_patterns(b, 2);
      b.check(b.pins.shifts_checked > checked, where + ": no shift checked");
      abort_session(b);
    } else {
      b.check(!s.granted, where + ": granted without a session");
      b.check(b.pins.mission(), where + ": core not in mission");
      b.pins.close();
      b.model.flush_passed();
    }
    if (b.errors) return;
  }
  session_works(b, "after the sweep");
}

// an apb advance to returned swept around the programs of a passing level-7
// response: the lifecycle becomes returned with lc_advanced set, an apb write
// accepted before that is still programmed, and a refused one comes after it
void advance_meets_level7(Bench &b) {
  ApbEnv env(b);
  for (const long delay : {0L, 60L, 90L, 100L, 110L, 120L, 130L, 150L, 250L}) {
    if (!env.boot(kLcField)) return;
    b.otp.ready_probability = 1.0;
    const Challenge before = b.request_challenge(kLevelAdvance);
    Challenge now;
    if (!b.poll_challenge(before.serial, now)) return b.fail("no level-7 nonce");
    const AesBlock tag = tag_for(b, now, kLevelAdvance);
    struct Shot {
      uint64_t at = 0;
      bool sent = false;
    };
    auto shot = std::make_shared<Shot>();
    const size_t events = b.otp.events.size();
    const size_t finished = env.master.finished.size();
    b.drivers.push_back([&b, &env, shot] {
      if (!shot->sent && shot->at && b.cycle + 1 >= shot->at) {
        shot->sent = true;
        env.master.queue.push_back(ApbMaster::Transfer{true, kApbLcAdvance, kLcReturned});
      }
    });
    b.send_response(tag, false);
    shot->at = b.cycle + 9 + uint64_t(delay);
    b.dr_update();
    const uint64_t update = b.last_update;
    b.model.response(tag);
    b.run(2000);
    b.drivers.pop_back();
    if (env.master.finished.size() <= finished) return b.fail("advance write never completed");
    const ApbMaster::Transfer write = env.master.finished.back();
    unsigned programs = 0;
    uint64_t first_program = 0;
    for (size_t i = events; i < b.otp.events.size(); i++) {
      const auto &e = b.otp.events[i];
      if (e.response && e.write && e.addr == kOtpAdvance) {
        if (!programs) first_program = e.cycle;
        programs++;
      }
    }
    const Status s = b.read_status();
    const std::string where = "apb advance " + std::to_string(long(write.setup) - long(update)) +
                              " cycles after the level-7 response";
    std::printf("  [%s] %s: pslverr %d, %u advance programs, lifecycle %u, lc_advanced %d\n", b.name.c_str(),
                where.c_str(), write.error, programs, s.lifecycle, s.lc_advanced);
    b.check(b.otp.memory[kOtpAdvance] & 4, where + ": returned bit not programmed");
    b.check(s.lifecycle == kLcReturned && s.lc_advanced && !s.alarm && !s.keystore_error,
            where + ": " + s.describe());
    b.check(programs == (write.error ? 1u : 2u), where + ": " + std::to_string(programs) + " advance programs");
    if (write.error) b.check(first_program < write.setup, where + ": apb write refused before the lifecycle changed");
    if (b.errors) return;
  }
}

// an apb abort swept around the lifecycle change that ends an open session:
// one abort runs, the abort-done interrupt follows it, and the next grant runs
// under its own keystream
void abort_meets_advance(Bench &b) {
  ApbEnv env(b);
  for (const long delay : {0L, 20L, 34L, 38L, 42L, 46L, 60L}) {
    if (!env.boot(kLcPersonalized)) return;
    b.otp.ready_probability = 1.0;
    env.access(true, kApbIrqEnable, 1u << kIrqAbortDone);
    env.model.irq_enable = 1u << kIrqAbortDone;
    if (!open_session(b, session_length(b))) return;
    run_patterns(b, 1);
    const size_t events = b.otp.events.size();
    const ApbMaster::Transfer advance = env.access(true, kApbLcAdvance, kLcReturned);
    b.run_until([&] { return long(b.cycle - advance.setup) + 1 >= delay; }, 200);
    const ApbMaster::Transfer abort = env.access(true, kApbCommand, kCommandAbort);
    b.pins.closing(abort.setup + 8);
    b.model.abort();
    uint64_t changed = 0;
    if (!b.run_until([&] { return otp_response_seen(b, events, kOtpAdvance, changed); }, 2000))
      return b.fail("advance never programmed");
    env.model.lc_advance(kLcReturned);
    env.model.lc_programmed();
    const uint64_t first = std::min(changed, abort.setup);
    const std::string where = "abort " + std::to_string(long(abort.setup) - long(changed)) +
                              " cycles from the lifecycle change";
    if (!b.run_until([&] { return b.pins.mission() && b.pins.mission_since > advance.setup; },
                     b.config.abort_to_mission_limit() + 4000))
      return b.fail(where + ": no mission");
    b.check(b.pins.mission_since - first <= b.config.abort_to_mission_limit() + 8,
            where + ": mission " + std::to_string(b.pins.mission_since - first) + " cycles after the first end");
    bool abort_done = false;
    for (int poll = 0; poll < 20 && !abort_done; poll++) {
      abort_done = env.access(false, kApbIrqStatus).rdata & (1u << kIrqAbortDone);
      if (!abort_done) b.run(100);
    }
    b.check(abort_done, where + ": no abort-done interrupt");
    const Status s = b.read_status();
    std::printf("  [%s] %s: mission after %llu cycles, %s\n", b.name.c_str(), where.c_str(),
                (unsigned long long)(b.pins.mission_since - first), s.describe().c_str());
    b.check(!s.granted && s.owner == kOwnerNone && s.mode == kModeMission && !s.transition_busy &&
                s.lifecycle == kLcReturned,
            where + ": " + s.describe());
    b.pins.close();
    b.model.flush_passed();
    if (b.errors) return;
    session_works(b, where);
    if (b.errors) return;
  }
}

// a challenge swept over the cycle in which the idle limit of an open
// session's grant runs out: the session ends, and the nonce is drawn
void idle_expiry_meets_challenge(Bench &b) {
  if (b.config.grant_idle_log2 > 16) return b.fail("the idle limit of this build is too long to simulate");
  if (!boot(b, kLcManufacturing)) return;
  const unsigned length = session_length(b);
  const uint64_t limit = b.config.grant_idle_limit();
  for (long d = -18; d <= -6; d += 2) {
    if (!open_session(b, length)) return;
    const uint64_t last_command = b.last_update;
    const Challenge before = b.read_challenge(true, kLevelCompressed, false);
    b.run_until([&] { return long(b.cycle) + 1 >= long(last_command + limit) + d; }, limit + 100);
    b.dr_update();
    const uint64_t delivered = b.last_update;
    b.model.challenge(kLevelCompressed);
    b.pins.closing(~uint64_t(0));
    const std::string where = "challenge " + std::to_string(long(delivered) - long(last_command + limit)) +
                              " cycles from the idle limit";
    Challenge now;
    if (!b.poll_challenge(before.serial, now)) return b.fail(where + ": no nonce: " + b.read_status().describe());
    const Status s = b.read_status();
    std::printf("  [%s] %s: %s\n", b.name.c_str(), where.c_str(), s.describe().c_str());
    b.check(b.pins.mission() && !s.granted && s.owner == kOwnerNone && !s.transition_busy,
            where + ": " + s.describe());
    const uint64_t strobes = b.pins.strobes;
    b.run(400);
    b.check(b.pins.strobes == strobes, where + ": strobes after the nonce");
    b.pins.close();
    b.model.flush_passed();
    if (b.errors) return;
  }
  session_works(b, "after the sweep");
}

// a repetition run in the draw of a challenge that ends an open session: the
// alarm rises, the draw goes on, and the nonce opens the next session
void entropy_repeat_ends_session(Bench &b) {
  if (!boot(b, kLcManufacturing)) return;
  if (!open_session(b, session_length(b))) return;
  run_patterns(b, 1);
  // a word already raised is taken first, so the run repeats it
  const std::vector<uint32_t> raised = b.entropy.offer(b, {});
  const uint32_t repeated = raised.empty() ? 0x5A5A1234 : raised.front();
  std::vector<uint32_t> words(raised.empty() ? 5 : 4, repeated);
  words.insert(words.end(), {0x11112222, 0x33334444, 0x55556666});
  b.entropy.offer(b, words);
  b.entropy.valid_probability = 1.0;
  const Challenge before = b.request_challenge(kLevelCompressed);
  b.pins.closing(~uint64_t(0));
  Challenge now;
  if (!b.poll_challenge(before.serial, now)) return b.fail("no nonce after the repetition run: " + b.read_status().describe());
  b.check(b.pins.mission(), "core not in mission when the nonce was issued");
  b.pins.close();
  b.model.flush_passed();
  b.check(now.nonce == b.model.nonce(), "nonce differs from the model");
  b.check(b.top->alarm_o, "no alarm after the repetition run");
  b.check_status("after the repetition run");
  b.configure_scan(kModeCompressed, session_length(b));
  const AesBlock tag = tag_for(b, now, kLevelCompressed);
  b.send_response(tag);
  if (!b.model.response(tag).pass) return b.fail("model rejects");
  b.pins.arm(kModeCompressed, b.model.tap_bank);
  const uint64_t checked = b.pins.shifts_checked;
  if (!b.wait_open(b.config.grant_to_open_limit() + 4000)) return b.fail("no session: " + b.read_status().describe());
  b.model.opened(b.model.entry());
  run_patterns(b, 2);
  b.check(b.pins.shifts_checked > checked, "no shift checked after the repetition run");
  abort_session(b);
  b.check_status("end");
}

// every way of stopping the entry flush of a tap grant unlocks the tap bank:
// a CONFIG write after the stop lands and reads back, and nothing is refused
void bank_unlocked_after_stops(Bench &b) {
  ApbEnv env(b);
  if (!env.boot(kLcPersonalized)) return;
  b.otp.ready_probability = 1.0;
  enum Stop { kTrst, kApbAbort, kConfigAbort, kChallenge, kAdvance };
  const char *names[] = {"trst", "apb abort", "config abort", "challenge", "lifecycle advance"};
  uint32_t value = 0xB0A4D000;
  for (const Stop stop : {kTrst, kApbAbort, kConfigAbort, kChallenge, kAdvance}) {
    const std::string where = std::string(names[stop]) + " in the entry flush";
    b.configure_scan(kModeCompressed | kCfgModeSlowFlush, session_length(b));
    if (!b.authenticate(kLevelCompressed)) return;
    const uint64_t rise_before = b.pins.last_quiesce_rise;
    if (!b.run_until([&] { return b.pins.last_quiesce_rise != rise_before; }, 4000)) return b.fail(where + ": no grant");
    const uint64_t rise = b.pins.last_quiesce_rise;
    if (stop == kChallenge || stop == kConfigAbort) {
      if (stop == kChallenge)
        b.read_challenge(true, kLevelCompressed, false);
      else
        b.config_op(kCfgOpAbort, 0, 0, false);
    }
    b.run_until([&] { return b.cycle >= rise + 2500; }, 4000);
    b.check(b.pins.state() == PinChecker::kArmed && b.pins.strobes == 0, where + ": pins open before the stop");
    const Challenge before = b.last_challenge;
    if (stop == kTrst) {
      b.trst();
    } else if (stop == kApbAbort) {
      env.access(true, kApbCommand, kCommandAbort);
      b.model.abort();
    } else if (stop == kConfigAbort) {
      b.dr_update();
      b.model.abort();
    } else if (stop == kChallenge) {
      b.dr_update();
      b.model.challenge(kLevelCompressed);
    } else {
      env.access(true, kApbLcAdvance, kLcReturned);
      env.model.lc_advance(kLcReturned);
    }
    const uint64_t stopped = b.cycle;
    if (!b.run_until([&] { return b.pins.mission() && b.pins.mission_since > stopped; },
                     uint64_t(b.config.flush_length()) * b.config.shift_div + 4000))
      return b.fail(where + ": no mission");
    if (stop == kAdvance) env.model.lc_programmed();
    if (stop == kChallenge) {
      Challenge now;
      if (!b.poll_challenge(before.serial, now)) return b.fail(where + ": no nonce");
    }
    b.pins.close();
    b.model.flush_passed();
    value++;
    b.config_write(kCfgSeedBase, value);
    b.model.config_write(kCfgSeedBase, value);
    uint32_t seen = 0;
    if (!b.config_read(kCfgSeedBase, seen)) return;
    b.read_status();
    const Status s = b.read_status();
    std::printf("  [%s] %s: seed word reads %08x, %s\n", b.name.c_str(), where.c_str(), seen, s.describe().c_str());
    b.check(seen == value, where + ": CONFIG write after the stop did not land");
    b.check(!s.tap_bank_locked && !s.cfg_write_refused && !s.granted && !s.transition_busy, where + ": " + s.describe());
    if (b.errors) return;
  }
  session_works(b, "after the stops");
}

// STATUS refusal keeps the reason of the last refused TAP request through the
// other requests, both TAP resets, a grant and a whole session, and the next
// accepted challenge clears it
void refusal_until_challenge(Bench &b) {
  if (!boot(b, kLcManufacturing)) return;
  StatusMask mask;
  mask.refusal = true;
  const auto refusal_is = [&](unsigned code, const std::string &where) {
    b.run(600);
    const Status s = b.read_status();
    std::printf("  [%s] %s: refusal %u\n", b.name.c_str(), where.c_str(), s.refusal);
    b.check(b.model.refusal == code, where + ": model refusal " + std::to_string(b.model.refusal));
    b.check_status(where, mask);
  };

  // full scan is not allowed in manufacturing
  b.request_challenge(kLevelFull);
  refusal_is(kRefuseNotAllowed, "refused challenge");

  b.configure_scan(kModeCompressed, session_length(b));
  write_bank(b, kCfgSeedBase, refusal_probe_word);
  refusal_is(kRefuseNotAllowed, "CONFIG writes");
  uint32_t seen = 0;
  if (!b.config_read(kCfgSeedBase, seen)) return;
  b.check(seen == refusal_probe_word, "seed word reads " + std::to_string(seen));
  refusal_is(kRefuseNotAllowed, "CONFIG reads");

  AesBlock stray{};
  stray.fill(stray_tag_byte);
  b.send_response(stray);
  if (b.model.response(stray).pass) return b.fail("model passes a response without a nonce");
  refusal_is(kRefuseNotAllowed, "failed response");
  b.tlr();
  refusal_is(kRefuseNotAllowed, "Test-Logic-Reset");
  b.trst();
  refusal_is(kRefuseNotAllowed, "trst_n");

  const Challenge before = b.request_challenge(kLevelCompressed);
  Challenge nonce;
  if (!b.poll_challenge(before.serial, nonce)) return b.fail("no nonce: " + b.read_status().describe());
  refusal_is(kRefuseNone, "accepted challenge");

  // a new refusal, then a grant and a session that leave it
  b.config_op(kCfgOpApply, 0, 0);
  b.model.opened(b.model.entry());
  refusal_is(kRefuseNoGrant, "apply before the response");

  const AesBlock tag = tag_for(b, nonce, kLevelCompressed);
  b.send_response(tag);
  if (!b.model.response(tag).pass) return b.fail("model rejects the response");
  const BfsModel::Entry entry = b.model.entry();
  if (!entry.opens) return b.fail("the TAP bank opens no session");
  b.pins.arm(entry.mode, b.model.tap_bank);
  if (!b.wait_open(b.config.grant_to_open_limit() + 4000)) return b.fail("no session: " + b.read_status().describe());
  b.model.opened(entry);
  refusal_is(kRefuseNoGrant, "open session");
  run_patterns(b, 1);
  if (!abort_session(b)) return;
  refusal_is(kRefuseNoGrant, "ended session");

  const Challenge last = b.request_challenge(kLevelCompressed);
  Challenge again;
  if (!b.poll_challenge(last.serial, again)) return b.fail("no second nonce: " + b.read_status().describe());
  refusal_is(kRefuseNone, "second accepted challenge");
}

}  // namespace

void add_corner_tests(std::vector<TestCase> &t) {
  t.push_back({"challenge_in_apply", seed_challenge_in_apply, [](Bench &b) { apply_meets(b, ApplyEvent::kChallenge); }});
  t.push_back({"trst_in_apply", seed_trst_in_apply, [](Bench &b) { apply_meets(b, ApplyEvent::kTrst); }});
  t.push_back({"abort_in_apply", seed_abort_in_apply, [](Bench &b) { apply_meets(b, ApplyEvent::kApbAbort); }});
  t.push_back({"abort_with_challenge_pending", seed_abort_with_challenge_pending, abort_with_challenge_pending});
  t.push_back({"advance_meets_grant", seed_advance_meets_grant, [](Bench &b) { advance_meets_grant(b, kLcField); }});
  t.push_back({"advance_to_returned", seed_advance_to_returned,
               [](Bench &b) { advance_meets_grant(b, kLcReturned); }});
  t.push_back({"lbist_exit_challenge", seed_lbist_exit_challenge,
               [](Bench &b) { lbist_exit_event(b, ExitEvent::kChallenge); }});
  t.push_back({"lbist_exit_trst", seed_lbist_exit_trst, [](Bench &b) { lbist_exit_event(b, ExitEvent::kTrst); }});
  t.push_back(
      {"lbist_exit_abort", seed_lbist_exit_abort, [](Bench &b) { lbist_exit_event(b, ExitEvent::kApbAbort); }});
  t.push_back({"lbist_exit_rst", seed_lbist_exit_rst, [](Bench &b) { lbist_exit_event(b, ExitEvent::kRst); }});
  t.push_back({"run_meets_challenge", seed_run_meets_challenge, run_meets_challenge});
  t.push_back({"trst_in_cpu_run", seed_trst_in_cpu_run, trst_in_cpu_run});
  t.push_back({"bank_unlocked_after_stops", seed_bank_unlocked_after_stops, bank_unlocked_after_stops});
  t.push_back({"refusal_until_challenge", seed_refusal_until_challenge, refusal_until_challenge});
  t.push_back({"entropy_repeat_ends_session", seed_entropy_repeat_ends_session, entropy_repeat_ends_session});
  t.push_back({"abort_meets_advance", seed_abort_meets_advance, abort_meets_advance});
  t.push_back({"advance_meets_level7", seed_advance_meets_level7, advance_meets_level7});
  t.push_back({"challenge_behind_response", seed_challenge_behind_response, challenge_behind_response});
  t.push_back({"requests_on_held_core", seed_requests_on_held_core, requests_on_held_core});
  t.push_back({"challenge_in_lbist_entry", seed_challenge_in_lbist_entry, challenge_in_lbist_entry});
  t.push_back({"run_meets_tap_exit", seed_run_meets_tap_exit, run_meets_tap_exit});
  t.push_back({"idle_expiry_meets_apply", seed_idle_expiry_meets_apply, idle_expiry_meets_apply, false});
  t.push_back({"idle_expiry_meets_challenge", seed_idle_expiry_meets_challenge, idle_expiry_meets_challenge, false});
}

}  // namespace bfs
