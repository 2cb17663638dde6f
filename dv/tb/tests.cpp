#include <algorithm>
#include <cstdio>
#include <functional>
#include <map>
#include <memory>
#include <ostream>
#include <random>

#include "apb_model.h"
#include "bench.h"
#include "tests.h"

namespace bfs {

// boots with the lifecycle in the device record and checks the status
bool boot(Bench &b, unsigned lifecycle, const std::function<void(OtpImage &)> &edit) {
  Personality p = b.model.personality();
  p.base_lifecycle = lifecycle;
  b.model = BfsModel(b.config, p);
  OtpImage image = build_otp(p, b.config.rs_t);
  if (edit) edit(image);
  b.power_on(image);
  if (!b.wait_boot()) return false;
  return b.check_status("after boot");
}

unsigned session_length(const Bench &b) {
  return std::min(b.config.max_chain_len, b.core_chain_length + 8);
}

unsigned scan_level(unsigned mode) { return mode == kModeFull ? kLevelFull : kLevelCompressed; }

namespace {

constexpr uint64_t seed_random_sessions_a = 0x5EED0001;
constexpr uint64_t seed_random_sessions_b = 0x5EED0002;
constexpr uint64_t seed_random_sessions_c = 0x5EED0003;
constexpr uint64_t seed_lifecycle_at_boot = 0x1C5B0075;
constexpr uint64_t seed_otp_four_outstanding = 0x07B40004;
constexpr uint64_t seed_crossing_reset_drops = 0xC505D409;
constexpr uint64_t seed_device_record_errors = 0xDE71CE05;
constexpr uint64_t seed_lock_in_session = 0x10C4D003;
constexpr uint64_t seed_permanent_lock_in_session = 0x10C4D016;
constexpr uint64_t seed_responses_behind_nonce_draw = 0x4E5B0006;
constexpr uint64_t seed_challenge_behind_response = 0xC4A1BE11;
constexpr uint64_t seed_advance_meets_level7 = 0xAD7A0007;
constexpr uint64_t seed_tap_pause_states = 0x7A950001;
constexpr uint64_t seed_overrun_back_to_back = 0x0E4A0002;
constexpr uint64_t seed_config_unmapped_reads = 0xC0F60003;
constexpr uint64_t seed_apply_during_transition = 0xA9914004;
constexpr uint64_t seed_otp_error_on_readback = 0x07BE0005;
constexpr uint64_t seed_otp_error_on_pass = 0x07BE0006;
constexpr uint64_t seed_lifetime_lock_missing = 0x1F1E0007;
constexpr uint64_t seed_response_while_refusing = 0x4E5F0008;
constexpr uint64_t seed_trst_during_cmac = 0x7C4A0009;

// error patterns of the record tests
constexpr uint64_t seed_parity_error_pattern = 0x9A417E55;
constexpr uint64_t seed_correctable_error_pattern = 0xC0DE0A44;
constexpr uint64_t seed_five_error_pattern = 0xF1FE0005;

// cycles from update-dr until a command acts in the clk domain
constexpr uint64_t kCrossing = 16;

OtpImage image_for(const Bench &b, unsigned lifecycle) {
  Personality p = b.model.personality();
  p.base_lifecycle = lifecycle;
  return build_otp(p, b.config.rs_t);
}

// authenticates and waits for the pins to open, checking grant to open
bool open_session(Bench &b, unsigned level, unsigned mode, unsigned length = 0) {
  b.configure_scan(mode, length ? length : session_length(b));
  if (!b.authenticate(level)) return false;
  const uint64_t limit = b.config.grant_to_open_limit() + 4000;
  if (!b.wait_open(limit)) {
    b.fail("pins did not open, state " + std::to_string(b.pins.state()) + ", " +
           b.read_status().describe());
    return false;
  }
  const uint64_t grant_to_open = b.pins.first_strobe - b.pins.last_quiesce_rise;
  if (grant_to_open > b.config.grant_to_open_limit())
    b.fail("grant to open " + std::to_string(grant_to_open) + " cycles, limit " +
           std::to_string(b.config.grant_to_open_limit()));
  b.model.opened(b.model.entry());
  return true;
}

bool run_patterns(Bench &b, uint64_t count) {
  const uint64_t target = b.pins.patterns + count;
  const uint64_t per = (b.config.chains_per_channel() * (b.pins.state() ? 1 : 1) + 64 +
                        b.config.chains_per_channel() * session_length(b)) *
                           b.config.shift_div +
                       200;
  if (!b.run_until([&] { return b.pins.patterns >= target; }, per * count + 1000)) {
    b.fail("patterns stopped at " + std::to_string(b.pins.patterns));
    return false;
  }
  return true;
}

// abort over config, checking the bound from the update to mission
bool abort_session(Bench &b, bool update = true) {
  b.config_op(kCfgOpAbort, 0, 0, update);
  if (!update) return true;
  const uint64_t start = b.last_update;
  b.pins.closing(start + kCrossing);
  b.model.abort();
  const uint64_t bound = b.config.abort_to_mission_limit() + kCrossing;
  if (!b.run_until([&] { return b.pins.mission() && b.pins.mission_since > start; }, bound + 2000)) {
    b.fail("abort did not reach mission");
    return false;
  }
  const uint64_t took = b.pins.mission_since - start;
  if (took > bound)
    b.fail("abort to mission " + std::to_string(took) + " cycles, bound " + std::to_string(bound));
  b.pins.close();
  b.model.flush_passed();
  return true;
}

AesBlock wrong_tag(Bench &b) {
  AesBlock tag{};
  for (auto &byte : tag) byte = uint8_t(b.rng());
  return tag;
}

// tests

void idcode_and_reset_values(Bench &b) {
  boot(b, kLcManufacturing);
  b.check(b.read_idcode() == kIdcode, "idcode");
  b.select(0x55);
  Bits out = b.dr_scan(Bits{1, 0, 1, 1}, true);
  b.check(out[0] == 0 && out[1] == 1 && out[2] == 0, "bypass is one bit");
  b.select(kIrBypass);
  for (unsigned a : {kCfgMode, kCfgScan, kCfgTiming, kCfgLbist, kCfgSeedBase, kCfgMaskBase, 0x08u,
                     kCfgCheckBase}) {
    uint32_t data = 0;
    if (b.config_read(a, data))
      b.check(data == b.model.config_read(a), "config word " + std::to_string(a) + " reads " +
                                                  std::to_string(data));
  }
  for (int i = 0; i < 8; i++) {
    const unsigned a = std::vector<unsigned>{kCfgMode, kCfgScan, kCfgTiming, kCfgLbist, 0x11, 0x33, 0x45, 0x61}[i];
    const uint32_t data = uint32_t(b.rng());
    b.config_write(a, data);
    b.model.config_write(a, data);
    uint32_t seen = 0;
    if (b.config_read(a, seen))
      b.check(seen == b.model.config_read(a), "config word " + std::to_string(a) + " wrote " +
                                                  std::to_string(data) + " reads " + std::to_string(seen));
  }
  b.check_status("end");
}

void enter_scan(Bench &b, unsigned lifecycle, unsigned level, unsigned mode, bool opens) {
  if (!boot(b, lifecycle)) return;
  if (!opens) {
    b.configure_scan(mode, session_length(b));
    if (!level_allowed(level, lifecycle)) {
      b.request_challenge(level);
      b.run(400);
      StatusMask mask;
      mask.refusal = true;
      b.check_status("refused challenge", mask);
      return;
    }
    b.authenticate(level);
    b.run(b.config.flush_length() + 600);
    const BfsModel::Entry entry = b.model.entry();
    b.model.opened(entry);
    StatusMask mask;
    mask.refusal = true;
    b.check_status("refused mode", mask);
    b.check(b.pins.mission(), "not back in mission after the refused mode");
    return;
  }
  if (!open_session(b, level, mode)) return;
  run_patterns(b, 3);
  b.check_status("in session");
  abort_session(b);
  b.check_status("after abort");
  b.check(b.pins.shifts_checked > 0 && b.pins.captures_checked >= 2, "too few checked shifts");
}

void trst_in_challenge_window(Bench &b) {
  if (!boot(b, kLcManufacturing)) return;
  const Challenge before = b.request_challenge(kLevelCompressed);
  Challenge now;
  if (!b.poll_challenge(before.serial, now)) return b.fail("no nonce");
  const AesBlock stale = expected_response(b.model.personality().test_key, now.nonce, now.device_id, kLevelCompressed);
  b.trst();
  b.run(200);
  b.check_status("after trst");
  b.send_response(stale);
  const BfsModel::Attempt attempt = b.model.response(stale);
  b.check(!attempt.pass, "model passes a killed nonce");
  b.run(600);
  b.check_status("after the stale response");
  open_session(b, kLevelCompressed, kModeCompressed);
  run_patterns(b, 1);
  abort_session(b);
  b.check_status("end");
}

void stale_nonce(Bench &b) {
  if (!boot(b, kLcPersonalized)) return;
  Challenge before = b.request_challenge(kLevelCompressed);
  Challenge first;
  if (!b.poll_challenge(before.serial, first)) return b.fail("no nonce");
  const AesBlock stale = expected_response(b.model.personality().test_key, first.nonce, first.device_id, kLevelCompressed);
  before = b.request_challenge(kLevelCompressed);
  Challenge second;
  if (!b.poll_challenge(first.serial, second)) return b.fail("no second nonce");
  b.check(second.nonce != first.nonce, "nonce reused");
  b.send_response(stale);
  b.model.response(stale);
  b.run(600);
  b.check_status("after the stale response");
}

void third_attempt(Bench &b) {
  if (!boot(b, kLcManufacturing)) return;
  for (int i = 0; i < 2; i++) {
    AesBlock tag = wrong_tag(b);
    b.authenticate(kLevelCompressed, false, &tag);
    b.run(600);
    b.check_status("after failure " + std::to_string(i + 1));
  }
  if (!open_session(b, kLevelCompressed, kModeCompressed)) return;
  run_patterns(b, 2);
  b.check_status("granted on the third attempt");
  abort_session(b);
}

void entropy_stall(Bench &b) {
  if (!boot(b, kLcManufacturing)) return;
  b.entropy.stall_until = b.cycle + 30000;
  const Challenge before = b.request_challenge(kLevelCompressed);
  b.run(2000);
  const Challenge during = b.read_challenge();
  b.check(!during.valid, "nonce valid during the stall");
  b.check_status("stalled");
  Challenge now;
  if (!b.poll_challenge(before.serial, now)) return b.fail("no nonce after the stall");
  b.check(b.cycle >= b.entropy.stall_until, "nonce issued during the stall");
  b.check(now.nonce == b.model.nonce(), "nonce after the stall");
  const AesBlock tag = expected_response(b.model.personality().test_key, now.nonce, now.device_id, kLevelCompressed);
  b.configure_scan(kModeCompressed, session_length(b));
  b.send_response(tag);
  b.check(b.model.response(tag).pass, "model rejects");
  b.pins.arm(kModeCompressed, b.model.tap_bank);
  b.wait_open(b.config.grant_to_open_limit() + 4000);
  b.model.opened(b.model.entry());
  run_patterns(b, 1);
  b.check_status("session after the stall");
}

void entropy_repeat(Bench &b) {
  const uint32_t word = 0x5A5A1234;
  for (int i = 0; i < 6; i++) b.entropy.script.push_back(word);
  b.entropy.script.push_back(0x11111111);
  if (!boot(b, kLcManufacturing)) return;
  if (!open_session(b, kLevelCompressed, kModeCompressed)) return;
  b.check(b.model.entropy_alarm, "model saw no repetition run");
  b.check(b.top->alarm_o, "alarm_o low after a repetition run");
  b.check_status("after a repetition run");
}

void three_strikes(Bench &b) {
  if (!boot(b, kLcManufacturing)) return;
  for (int i = 0; i < 3; i++) {
    AesBlock tag = wrong_tag(b);
    b.authenticate(kLevelCompressed, false, &tag);
    b.run(600);
  }
  b.check_status("after three failures");
  b.request_challenge(kLevelCompressed);
  b.run(400);
  StatusMask mask;
  mask.refusal = true;
  b.check_status("challenge while locked", mask);
  b.trst();
  b.run(400);
  b.check_status("trst keeps the lock");
  b.request_challenge(kLevelCompressed);
  b.run(400);
  b.check_status("challenge after trst", mask);
  b.assert_rst();
  b.run(20);
  b.release_rst();
  b.wait_boot();
  b.check_status("rst_n clears the lock");
  open_session(b, kLevelCompressed, kModeCompressed);
}

void lifetime_lock(Bench &b) {
  const unsigned used = 20;
  auto edit = [&](OtpImage &image) {
    // fifteen failures and five passes
    for (unsigned s = 0; s < used; s++) {
      image[log_word(s)] |= attempt_bit(s);
      if (s >= 15) image[log_word(s)] |= pass_bit(s);
    }
  };
  if (!boot(b, kLcManufacturing, edit)) return;
  AesBlock tag = wrong_tag(b);
  b.authenticate(kLevelCompressed, false, &tag);
  b.run(800);
  b.check(b.otp.memory[kOtpLock] == 0xFFFFFFFF, "permanent lock not programmed");
  b.check(b.otp.memory[log_word(used)] & attempt_bit(used), "attempt bit not programmed");
  StatusMask mask;
  b.check_status("after the sixteenth failure", mask);
  b.assert_rst();
  b.run(20);
  b.release_rst();
  b.wait_boot();
  b.check_status("permanent lock after boot");
  b.request_challenge(kLevelCompressed);
  b.run(400);
  mask.refusal = true;
  b.check_status("challenge refused", mask);
}

void log_full_at_boot(Bench &b) {
  auto edit = [&](OtpImage &image) {
    for (unsigned s = 0; s < 63; s++) image[log_word(s)] |= attempt_bit(s) | pass_bit(s);
  };
  if (!boot(b, kLcManufacturing, edit)) return;
  AesBlock tag = wrong_tag(b);
  b.authenticate(kLevelCompressed, false, &tag);
  b.run(800);
  b.check_status("last slot used");
  b.request_challenge(kLevelCompressed);
  b.run(400);
  StatusMask mask;
  mask.refusal = true;
  b.check_status("log full", mask);
  b.assert_rst();
  b.run(20);
  b.release_rst();
  b.wait_boot();
  b.check_status("full log at boot");
}

// power cuts between the response update and the end of the pass write
void attempt_log_cut(Bench &b) {
  if (!boot(b, kLcManufacturing)) return;
  b.configure_scan(kModeCompressed, session_length(b));
  const Challenge before = b.request_challenge(kLevelCompressed);
  Challenge now;
  if (!b.poll_challenge(before.serial, now)) return b.fail("no nonce");
  const AesBlock tag = expected_response(b.model.personality().test_key, now.nonce, now.device_id, kLevelCompressed);
  const size_t first_event = b.otp.events.size();
  b.send_response(tag);
  const uint64_t update = b.last_update;
  b.model.response(tag);
  b.pins.arm(kModeCompressed, b.model.tap_bank);
  if (!b.wait_open(b.config.grant_to_open_limit() + 4000)) return b.fail("reference session did not open");
  b.model.opened(b.model.entry());
  abort_session(b);
  // every cycle from the update to the cycle after the pass write ends
  uint64_t last = 0;
  for (size_t i = first_event; i < b.otp.events.size(); i++)
    if (b.otp.events[i].cycle < b.pins.first_strobe) last = std::max(last, b.otp.events[i].cycle - update);
  std::vector<uint64_t> offsets;
  for (uint64_t offset = 0; offset <= last + 1; offset++) offsets.push_back(offset);
  std::sort(offsets.begin(), offsets.end());
  offsets.erase(std::unique(offsets.begin(), offsets.end()), offsets.end());
  std::printf("  [%s] %zu otp events after the response, %zu cut points\n", b.name.c_str(),
              b.otp.events.size() - first_event, offsets.size());
  unsigned slot = parse_log(b.otp.memory, 64).next_slot;
  for (uint64_t offset : offsets) {
    if (slot >= b.config.attempt_slots - 2 ||
        parse_log(b.otp.memory, 64).lifetime_fails + 2 >= b.config.lifetime_fail_limit) {
      // a fresh part: the testbench clears the log, which no program can do
      for (unsigned w = 0; w < 4; w++) b.otp.memory[kOtpLog + w] = 0;
      b.otp.memory[kOtpLock] = 0;
      for (int i = 0; i < 8; i++) b.tck_cycle(0, 0);
      b.assert_rst();
      b.run(5);
      b.release_rst();
      b.wait_boot();
      slot = 0;
    }
    b.pins.close();
    b.configure_scan(kModeCompressed, session_length(b));
    const OtpImage before_attempt = b.otp.memory;
    const Challenge prior = b.request_challenge(kLevelCompressed);
    Challenge fresh;
    if (!b.poll_challenge(prior.serial, fresh))
      return b.fail("no nonce at cut " + std::to_string(offset) + ", slot " + std::to_string(slot) + ": " +
                    b.read_status().describe());
    const AesBlock good = expected_response(b.model.personality().test_key, fresh.nonce, fresh.device_id, kLevelCompressed);
    b.send_response(good);
    b.pins.arm(kModeCompressed, b.model.tap_bank);
    const uint64_t at = b.last_update;
    b.run_until([&] { return b.cycle >= at + offset; }, offset + 10);
    b.assert_rst();
    b.run(5);
    b.release_rst();
    b.wait_boot();
    const OtpImage &after = b.otp.memory;
    const LogState log = parse_log(after, 64);
    unsigned new_slot = slot;
    const bool attempt = after[log_word(new_slot)] & attempt_bit(new_slot);
    const bool pass = after[log_word(new_slot)] & pass_bit(new_slot);
    b.check(!pass || attempt, "pass bit without its attempt bit");
    for (unsigned w = 0; w < kOtpWords; w++) {
      const uint32_t added = after[w] & ~before_attempt[w];
      const uint32_t allowed = w == log_word(new_slot) ? (attempt_bit(new_slot) | pass_bit(new_slot)) : 0;
      if (added & ~allowed) b.fail("cut at " + std::to_string(offset) + " programmed word " + std::to_string(w));
    }
    // tck is stopped from the RESPONSE to the cut, so its request line is still high at rst_n
    // and the system side discards it after the reset
    b.model.dropped = true;
    b.check_status("cut at " + std::to_string(offset) + " lifetime " + std::to_string(log.lifetime_fails));
    if (attempt) slot++;
  }
}

void grant_expiry_tap_reset(Bench &b, bool use_trst) {
  if (!boot(b, kLcReturned)) return;
  if (!open_session(b, kLevelCompressed, kModeCompressed)) return;
  run_patterns(b, 1);
  const uint64_t start = b.cycle;
  b.pins.closing(~uint64_t(0));
  if (use_trst) {
    b.trst();
  } else {
    b.tlr();
  }
  b.pins.closing(b.cycle + kCrossing);
  const uint64_t bound = b.config.abort_to_mission_limit() + 2 * kCrossing + 40;
  if (!b.run_until([&] { return b.pins.mission() && b.pins.mission_since > start; }, bound + 4000))
    return b.fail("tap reset did not end the session");
  b.check(b.pins.mission_since - start <= bound + 200, "tap reset to mission took " +
                                                          std::to_string(b.pins.mission_since - start));
  b.pins.close();
  b.model.flush_passed();
  b.check_status("after tap reset");
}

void grant_expiry_idle(Bench &b) {
  if (b.config.grant_idle_log2 > 16) return b.fail("the idle limit of this build is too long to simulate");
  if (!boot(b, kLcManufacturing)) return;
  if (!open_session(b, kLevelCompressed, kModeCompressed)) return;
  const uint64_t last_command = b.last_update;
  const uint64_t limit = b.config.grant_idle_limit();
  // the tester stays silent with tck stopped
  b.run_until([&] { return !b.pins.mission() && b.cycle > last_command + limit / 2; }, limit);
  b.check(b.pins.state() == PinChecker::kOpen, "session ended before the idle limit");
  const bool ended = b.run_until([&] { return b.pins.mission(); },
                                 limit + b.config.abort_to_mission_limit() + 400);
  if (!ended) return b.fail("grant did not expire");
  const uint64_t idle = b.pins.mission_since - last_command;
  std::printf("  [%s] last command at %llu, quiesce_req rose at %llu, session stopped after %llu idle cycles, mission after %llu\n",
              b.name.c_str(), (unsigned long long)last_command, (unsigned long long)b.pins.last_quiesce_rise,
              (unsigned long long)(b.pins.last_strobe() - last_command), (unsigned long long)idle);
  b.check(idle >= limit, "grant expired after " + std::to_string(idle) + " idle cycles");
  b.check(idle <= limit + b.config.abort_to_mission_limit() + kCrossing,
          "grant expiry to mission took " + std::to_string(idle));
  // the idle time counts from the delivery of the last command, not from the grant that followed it
  const uint64_t stopped = b.pins.last_strobe() - last_command;
  b.check(stopped <= limit + kCrossing + 2 * b.config.shift_div,
          "strobes went on " + std::to_string(stopped) + " cycles after the last command");
  b.pins.close();
  b.model.grant_expired();
  b.model.flush_passed();
  b.check_status("after idle expiry");
}

// grants a session, stages the abort up to exit1-dr while the otp holds the
// attempt, then updates it once the condition holds
void stage_abort(Bench &b, const std::function<bool()> &condition, unsigned delay) {
  b.configure_scan(kModeCompressed, session_length(b));
  const Challenge before = b.request_challenge(kLevelCompressed);
  Challenge now;
  if (!b.poll_challenge(before.serial, now)) return b.fail("no nonce");
  const AesBlock tag = expected_response(b.model.personality().test_key, now.nonce, now.device_id, kLevelCompressed);
  b.send_response(tag);
  b.model.response(tag);
  b.pins.arm(kModeCompressed, b.model.tap_bank);
  const double ready = b.otp.ready_probability;
  b.otp.ready_probability = 0;
  b.config_op(kCfgOpAbort, 0, 0, false);
  b.otp.ready_probability = ready;
  if (!b.run_until(condition, 40000)) return b.fail("abort point not reached");
  b.run(delay);
  b.dr_update();
  const uint64_t start = b.last_update;
  b.pins.closing(start + kCrossing);
  b.model.abort();
  const uint64_t bound = b.config.abort_to_mission_limit() + kCrossing;
  if (!b.run_until([&] { return b.pins.mission() && b.pins.mission_since > start; }, bound + 2000))
    return b.fail("abort did not reach mission");
  b.check(b.pins.mission_since - start <= bound, "abort took " + std::to_string(b.pins.mission_since - start));
  b.pins.close();
  b.model.flush_passed();
}

// abort in each phase of the sequencer
void abort_phases(Bench &b) {
  if (!boot(b, kLcManufacturing)) return;
  std::map<std::string, unsigned> hit;

  // waiting for the acknowledge: the otp is stalled while the abort is staged
  const uint32_t long_limit = 4 | (2 << 8) | (255 << 16);
  b.config_write(kCfgTiming, long_limit);
  b.model.config_write(kCfgTiming, long_limit);
  b.top->quiesce_ack_block = 1;
  const uint64_t shifts_before = b.pins.shift_edges;
  stage_abort(b, [&] { return bool(b.top->quiesce_req); }, 3);
  hit["acknowledge"]++;
  b.check(b.pins.shift_edges == shifts_before, "flush ran after an abort before the acknowledge");
  b.top->quiesce_ack_block = 0;
  b.check_status("abort before the acknowledge");

  // in the flush
  const uint64_t shifts_at_start = b.pins.shift_edges;
  stage_abort(b, [&] { return b.pins.shift_edges > shifts_at_start + b.config.max_chain_len / 2; }, 0);
  hit["flush"]++;
  b.check_status("abort in the flush");

  // mask, fill and shift, then a sweep of update points before the capture
  const unsigned m = b.config.chains_per_channel();
  const unsigned fill = b.config.min_fill();
  const unsigned ticks = m + fill + session_length(b);
  std::vector<std::pair<unsigned, unsigned>> points{{1, 0}, {m + 1, 0}, {m + fill + 1, 0}};
  for (unsigned remaining = 1; remaining <= 10; remaining++)
    for (unsigned delay : {0u, 2u, 1u, 3u}) points.push_back({ticks - remaining, delay});
  unsigned done = 0;
  for (auto [tick, delay] : points) {
    // the sweep stops once an abort has fallen between a launch and its capture
    if (done++ >= 12 && hit["launch-capture"] > 0 && hit["capture"] > 0) break;
    if (!open_session(b, kLevelCompressed, kModeCompressed)) return;
    b.config_op(kCfgOpAbort, 0, 0, false);
    if (!b.run_until([&] { return b.pins.tick_in_pattern() == tick; }, 40000)) return b.fail("tick not reached");
    b.run(delay);
    b.dr_update();
    const uint64_t start = b.last_update;
    b.pins.closing(start + kCrossing);
    b.pins.capture_cut = false;
    b.model.abort();
    const uint64_t bound = b.config.abort_to_mission_limit() + kCrossing;
    if (!b.run_until([&] { return b.pins.mission() && b.pins.mission_since > start; }, bound + 2000))
      return b.fail("abort did not reach mission");
    b.check(b.pins.mission_since - start <= bound,
            "abort at tick " + std::to_string(tick) + " took " + std::to_string(b.pins.mission_since - start));
    b.pins.close();
    b.model.flush_passed();
    static const char *names[] = {"idle", "mask", "fill", "shift", "capture"};
    hit[b.pins.capture_cut ? "capture" : names[b.pins.last_tick_phase]]++;
    if (b.pins.launch_without_capture) hit["launch-capture"]++;
    b.pins.launch_without_capture = false;
  }
  b.check_status("after the aborts");
  for (const char *phase : {"acknowledge", "flush", "mask", "fill", "shift", "capture", "launch-capture"}) {
    std::printf("  [%s] cover abort in %s: %u\n", b.name.c_str(), phase, hit[phase]);
    b.check(hit[phase] > 0, std::string("cover point abort in ") + phase + " not hit");
  }
}

void quiesce_timeout(Bench &b) {
  if (!boot(b, kLcManufacturing)) return;
  b.top->quiesce_ack_block = 1;
  b.configure_scan(kModeCompressed, session_length(b));
  b.authenticate(kLevelCompressed);
  b.run(400);
  b.check(b.pins.mission(), "quiesce_req held after the limit");
  b.top->quiesce_ack_block = 0;
  Status s = b.read_status();
  b.check(s.quiesce_timeout, "quiesce_timeout not set");
  b.check(b.pins.strobes == 0, "pins opened without an acknowledge");
}

// rst_n alone in the middle of a shift, then an access on every port at release
void rst_mid_shift(Bench &b, unsigned mode) {
  if (!boot(b, kLcReturned)) return;
  if (!open_session(b, scan_level(mode), mode)) return;
  b.run_until([&] { return b.pins.phase() == 3; }, 40000);
  b.run(7);
  b.assert_rst();
  b.run(3);
  b.check(b.top->quiesce_req, "quiesce_req low in reset");
  // every port busy in the first cycle after release
  b.read_challenge(true, kLevelCompressed, false);
  b.entropy.valid_probability = 1.0;
  b.release_rst();
  b.apb_start(false, 0x000, 0, 0, 0xF);
  b.dr_update();
  b.run_until([&] { return !b.apb.busy(); }, 64);
  b.check(b.apb.result.done, "apb access after reset never completed");
  b.check(b.apb.result.error || b.apb.result.data == kApbIdValue, "apb id read");
  b.entropy.valid_probability = 0.6;
  b.wait_boot();
  b.check(b.pins.last_quiesce_fall > b.pins.last_quiesce_rise || b.pins.mission(), "core not released after boot");
  StatusMask mask;
  Status s = b.read_status();
  b.model.dropped = s.dropped;
  b.model.refusal = s.refusal;
  b.check_status("after rst_n mid shift", mask);
  b.check(!s.nonce_pending, "a challenge sent during boot was kept");
  open_session(b, scan_level(mode), mode);
  run_patterns(b, 1);
  abort_session(b);
}

void trst_alone(Bench &b) {
  if (!boot(b, kLcManufacturing)) return;
  if (!open_session(b, kLevelCompressed, kModeCompressed)) return;
  // trst in the middle of a config scan
  b.select(kIrConfig);
  b.tck_cycle(1, 0);
  b.tck_cycle(0, 0);
  b.tck_cycle(0, 0);
  for (int i = 0; i < 20; i++) b.tck_cycle(0, i & 1);
  const uint64_t start = b.cycle;
  b.pins.closing(~uint64_t(0));
  b.trst();
  b.pins.closing(b.cycle + kCrossing);
  b.check(b.read_idcode() == kIdcode, "ir not idcode after trst");
  if (!b.run_until([&] { return b.pins.mission() && b.pins.mission_since > start; }, 10000))
    return b.fail("trst did not end the session");
  b.pins.close();
  b.model.flush_passed();
  b.check_status("after trst");
}

// rst_n while tck is stopped right after a response update
void rst_tck_stopped(Bench &b) {
  if (!boot(b, kLcManufacturing)) return;
  for (uint64_t delay : {0, 1, 2, 3, 5, 8, 13, 40}) {
    const Challenge before = b.request_challenge(kLevelCompressed);
    Challenge now;
    if (!b.poll_challenge(before.serial, now)) return b.fail("no nonce");
    AesBlock tag = wrong_tag(b);
    const unsigned used_before = parse_log(b.otp.memory, 64).next_slot;
    b.send_response(tag, false);
    b.tck_cycle(1, 0);  // update-dr, tck then stops
    b.run(delay);
    b.assert_rst();
    b.run(6);
    b.release_rst();
    b.run(b.config.flush_length() + 800);
    const OtpImage at_boot = b.otp.memory;
    b.tck_cycle(0, 0);
    b.wait_boot();
    b.run(600);
    const unsigned used_after = parse_log(b.otp.memory, 64).next_slot;
    b.check(used_after <= used_before + 1, "one response used " + std::to_string(used_after - used_before) + " slots");
    // a response delivered after boot is the one attempt, never a second
    const bool after_boot = parse_log(at_boot, 64).next_slot != used_after;
    Status s = b.read_status();
    b.check(s.power_fails == (after_boot ? 1u : 0u),
            "power_fails " + std::to_string(s.power_fails) + " after the cut at " + std::to_string(delay));
    b.model.otp = b.otp.memory;
    b.model.log = parse_log(b.otp.memory, 64);
    b.model.power_fails = after_boot ? 1 : 0;
    b.model.dropped = s.dropped;
    b.check_status("after the cut at " + std::to_string(delay));
  }
}

void reauthenticate(Bench &b) {
  if (!boot(b, kLcManufacturing)) return;
  if (!open_session(b, kLevelCompressed, kModeCompressed)) return;
  run_patterns(b, 2);
  const uint64_t start = b.cycle;
  // the new challenge ends the session at its boundary
  const Challenge before = b.request_challenge(kLevelCompressed);
  b.pins.closing(b.cycle + 20000);
  Challenge now;
  if (!b.poll_challenge(before.serial, now)) return b.fail("no nonce during the session");
  b.check(b.pins.mission() && b.pins.mission_since > start, "session still running after the nonce");
  b.check(b.pins.tick_in_pattern() == 0 && !b.pins.capture_cut, "session did not end at a pattern boundary");
  b.pins.close();
  b.model.flush_passed();
  b.configure_scan(kModeCompressed, session_length(b) + 3);
  const AesBlock tag = expected_response(b.model.personality().test_key, now.nonce, now.device_id, kLevelCompressed);
  b.send_response(tag);
  b.check(b.model.response(tag).pass, "model rejects");
  b.pins.arm(kModeCompressed, b.model.tap_bank);
  if (!b.wait_open(b.config.grant_to_open_limit() + 4000)) return b.fail("second session did not open");
  b.model.opened(b.model.entry());
  run_patterns(b, 2);
  b.check_status("second session");
  abort_session(b);
}

void flush_stuck(Bench &b, std::vector<unsigned> stuck) {
  if (!boot(b, kLcManufacturing)) return;
  b.set_stuck(stuck);
  b.configure_scan(kModeCompressed, session_length(b));
  b.authenticate(kLevelCompressed);
  b.pins.close();
  b.run(b.config.grant_to_open_limit() + 2000);
  b.check(b.pins.strobes == 0, "pins opened with a stuck chain");
  b.check(b.top->quiesce_req, "quiesce_req released with a stuck chain");
  b.check((b.top->core_clock_enable & 0xF) == 0, "core not held after the failed flush");
  b.model.flush_failed(b.model.check_vector(stuck));
  StatusMask mask;
  Status s = b.read_status();
  b.model.mode = s.mode;
  b.model.granted = s.granted;
  b.model.owner = s.owner;
  b.model.grant_level = s.level;
  b.check_status("after the failed flush", mask);
  for (unsigned w = 0; w < b.config.mask_words() + 1; w++) {
    uint32_t data = 0;
    if (b.config_read(kCfgCheckBase + w, data))
      b.check(data == b.model.check_word(w), "check vector word " + std::to_string(w) + " reads " +
                                                 std::to_string(data) + " expected " +
                                                 std::to_string(b.model.check_word(w)));
  }
  // repaired chain: the abort flush passes and the core returns to mission
  b.set_stuck({});
  b.config_op(kCfgOpAbort, 0, 0);
  b.model.abort();
  if (!b.wait_mission(b.config.abort_to_mission_limit() + 2000)) return b.fail("no mission after repair");
  b.model.flush_passed();
  b.check_status("after the repair");
}

void challenge_no_gap(Bench &b) {
  if (!boot(b, kLcManufacturing)) return;
  b.select(kIrChallenge);
  Bits in(kChallengeBits, 0);
  in[0] = 1;
  in[2] = 1;
  // request, then the next capture straight from update-dr
  b.tck_cycle(1, 0);
  b.tck_cycle(0, 0);
  b.tck_cycle(0, 0);
  for (size_t i = 0; i < in.size(); i++) b.tck_cycle(i + 1 == in.size(), in[i]);
  b.tck_cycle(1, 0);
  b.model.challenge(kLevelCompressed);
  b.tck_cycle(1, 0);
  b.tck_cycle(0, 0);
  b.tck_cycle(0, 0);
  Bits out(kChallengeBits);
  for (size_t i = 0; i < out.size(); i++) out[i] = b.tck_cycle(i + 1 == out.size(), 0);
  b.dr_update();
  b.check(out[0] == 0, "capture right after the request shows valid");
  Challenge now;
  if (!b.poll_challenge(0, now)) return b.fail("no nonce");
  b.check(now.nonce == b.model.nonce(), "nonce");
}

void config_interleave(Bench &b) {
  if (!boot(b, kLcManufacturing)) return;
  const Challenge before = b.request_challenge(kLevelCompressed);
  b.configure_scan(kModeCompressed, session_length(b) + 1, b.config.min_fill() + 2);
  b.config_write(kCfgTiming, 3 | (1 << 8) | (64 << 16));
  b.model.config_write(kCfgTiming, 3 | (1 << 8) | (64 << 16));
  Challenge now;
  if (!b.poll_challenge(before.serial, now)) return b.fail("no nonce");
  uint32_t data = 0;
  if (b.config_read(kCfgScan, data)) b.check(data == b.model.config_read(kCfgScan), "scan word");
  b.config_write(kCfgSeedBase, 0x12345678);
  b.model.config_write(kCfgSeedBase, 0x12345678);
  const AesBlock tag = expected_response(b.model.personality().test_key, now.nonce, now.device_id, kLevelCompressed);
  b.send_response(tag);
  b.model.response(tag);
  b.pins.arm(kModeCompressed, b.model.tap_bank);
  // a write while the bank is locked for the commit
  const bool long_flush = b.config.max_chain_len >= 1024;
  if (long_flush) {
    b.config_op(kCfgOpWrite, kCfgScan, 5);
    b.model.config_write(kCfgScan, 5);
  }
  if (!b.wait_open(b.config.grant_to_open_limit() + 4000)) return b.fail("no session");
  b.model.opened(b.model.entry());
  run_patterns(b, 2);
  StatusMask mask;
  mask.refusal = long_flush;
  b.check_status("interleaved writes", mask);
  if (b.config_read(kCfgScan, data)) b.check(data == b.model.config_read(kCfgScan), "scan word after the refused write");
  abort_session(b);
  b.trst();
  b.run(300);
  b.check_status("trst clears the sticky flags");
}

void mission_compare(Bench &b) {
  std::vector<uint32_t> stimulus;
  for (int i = 0; i < 64; i++) stimulus.push_back(uint32_t(b.rng()));
  // reference from reset
  if (!boot(b, kLcManufacturing)) return;
  b.mission.stimulus = stimulus;
  b.mission.enabled = true;
  b.run_until([&] { return b.mission.next >= stimulus.size(); }, 20000);
  b.run(200);
  const std::vector<uint32_t> reference = b.mission.results;
  b.mission.enabled = false;
  // after a session
  b.top->core_rst_n = 0;
  b.run(2);
  b.top->core_rst_n = 1;
  if (!boot(b, kLcManufacturing)) return;
  b.mission.results.clear();
  b.mission.next = 0;
  if (!open_session(b, kLevelCompressed, kModeCompressed)) return;
  run_patterns(b, 3);
  abort_session(b);
  b.mission.enabled = true;
  b.run_until([&] { return b.mission.next >= stimulus.size(); }, 20000);
  b.run(200);
  b.check(!reference.empty(), "no mission results");
  b.check(b.mission.results == reference, "mission results after a session differ from a run from reset (" +
                                              std::to_string(b.mission.results.size()) + " vs " +
                                              std::to_string(reference.size()) + ")");
}

void lifecycle_advance(Bench &b) {
  if (!boot(b, kLcField)) return;
  b.request_challenge(kLevelCompressed);
  b.run(400);
  StatusMask mask;
  mask.refusal = true;
  b.check_status("level 2 refused in the field", mask);
  b.authenticate(kLevelAdvance);
  b.run(800);
  b.check(b.otp.memory[kOtpAdvance] & 4, "returned bit not programmed");
  b.check_status("after the advance");
  if (!open_session(b, kLevelFull, kModeFull)) return;
  run_patterns(b, 1);
  b.check_status("full scan after the advance");
  abort_session(b);
}

void keystore_error(Bench &b) {
  auto edit = [&](OtpImage &image) { corrupt_scan_key(image, b.config.rs_t); };
  if (!boot(b, kLcManufacturing, edit)) return;
  b.request_challenge(kLevelCompressed);
  b.run(400);
  StatusMask mask;
  mask.refusal = true;
  b.check_status("challenge with a key store error", mask);
}

// record faults

enum class RecordFault { kParity, kCorrectable, kBeyond };

constexpr unsigned kLifecycleByte = 8;

// bytes of a record that a wrong correction would show at a port or in a key
unsigned used_bytes(unsigned record) { return record == 2 ? 9 : 16; }

Personality record_personality() {
  Personality p = default_personality();
  p.base_lifecycle = kLcPersonalized;
  return p;
}

// The correctable patterns put their first errors in the key bytes, or in the
// lifecycle byte and the device ID, so that a wrong correction shows in the
// CMAC, the challenge or the status.
std::vector<unsigned> error_positions(RecordFault fault, unsigned record, unsigned rs_t, std::mt19937_64 &rng) {
  const unsigned bytes = 32 + 2 * rs_t;
  const unsigned count = fault == RecordFault::kBeyond ? rs_t + 1 : rs_t;
  std::vector<unsigned> positions;
  while (positions.size() < count) {
    unsigned position = unsigned(rng() % bytes);
    if (fault == RecordFault::kParity) position = 32 + unsigned(rng() % (2 * rs_t));
    if (fault == RecordFault::kCorrectable && positions.empty())
      position = record == 2 ? kLifecycleByte : unsigned(rng() % used_bytes(record));
    if (fault == RecordFault::kCorrectable && positions.size() == 1 && record == 2) position = unsigned(rng() % 8);
    if (std::find(positions.begin(), positions.end(), position) == positions.end()) positions.push_back(position);
  }
  return positions;
}

struct RecordImage {
  OtpImage clean{};
  OtpImage corrupted{};
  // records with errors
  std::vector<unsigned> records;
};

RecordImage record_fault_image(RecordFault fault, unsigned rs_t) {
  const uint64_t seeds[] = {seed_parity_error_pattern, seed_correctable_error_pattern, seed_five_error_pattern};
  std::mt19937_64 rng(seeds[unsigned(fault)]);
  RecordImage image;
  image.clean = build_otp(record_personality(), rs_t);
  image.corrupted = image.clean;
  image.records = fault == RecordFault::kBeyond ? std::vector<unsigned>{0} : std::vector<unsigned>{0, 1, 2};
  const unsigned bases[3] = {kOtpTestKey, kOtpScanKey, kOtpDevice};
  for (unsigned record : image.records)
    for (unsigned position : error_positions(fault, record, rs_t, rng)) {
      uint32_t error = 1 + unsigned(rng() % 255);
      if (record == 2 && position == kLifecycleByte) error |= 2;
      image.corrupted[bases[record] + position / 4] ^= error << (24 - 8 * (position % 4));
    }
  return image;
}

std::string record_hex(const OtpImage &image, unsigned record, unsigned rs_t) {
  static const char digits[] = "0123456789abcdef";
  const unsigned bases[3] = {kOtpTestKey, kOtpScanKey, kOtpDevice};
  std::string text;
  for (unsigned b = 0; b < 32 + 2 * rs_t; b++) {
    const unsigned byte = (image[bases[record] + b / 4] >> (24 - 8 * (b % 4))) & 0xFF;
    text += digits[byte >> 4];
    text += digits[byte & 15];
  }
  return text;
}

// boot, one session and the challenge fields on records that the decoder corrects
void correctable_records(Bench &b, RecordFault fault) {
  const RecordImage image = record_fault_image(fault, b.config.rs_t);
  const Personality p = record_personality();
  b.model = BfsModel(b.config, p);
  b.power_on(image.corrupted);
  if (!b.wait_boot()) return;
  const Status s = b.read_status();
  b.check(s.sys_ready && !s.keystore_error && !s.alarm && !b.top->alarm_o,
          "corrected records not accepted: " + s.describe());
  b.check(s.lifecycle == p.base_lifecycle, "lifecycle " + std::to_string(s.lifecycle));
  b.check(s.mode == kModeMission, "mode " + std::to_string(s.mode) + " after boot");
  b.check_status("after boot with corrected records");

  b.configure_scan(kModeCompressed, session_length(b));
  const Challenge before = b.request_challenge(kLevelCompressed);
  Challenge now;
  if (!b.poll_challenge(before.serial, now)) return b.fail("no nonce: " + b.read_status().describe());
  b.check(now.device_id == p.device_id, "device id " + std::to_string(now.device_id) + " in the challenge");
  b.check(now.nonce == b.model.nonce(), "nonce " + hex(now.nonce));
  const AesBlock tag = expected_response(p.test_key, now.nonce, p.device_id, kLevelCompressed);
  b.send_response(tag);
  const BfsModel::Attempt attempt = b.model.response(tag);
  b.check(attempt.pass, "model rejects the response");
  b.pins.arm(kModeCompressed, b.model.tap_bank);
  if (!b.wait_open(b.config.grant_to_open_limit() + 4000))
    return b.fail("session did not open with corrected keys: " + b.read_status().describe());
  b.model.opened(b.model.entry());

  // the scan checker follows the session key of the original scan key
  run_patterns(b, 2);
  b.check_status("session with corrected keys");
  abort_session(b);
  b.check_status("after the session");
}

void record_parity_errors(Bench &b) { correctable_records(b, RecordFault::kParity); }

void record_correctable_errors(Bench &b) { correctable_records(b, RecordFault::kCorrectable); }

// RS_T + 1 errors in the test key record that reedsolo and galois fail to decode
void record_five_errors(Bench &b) {
  const RecordImage image = record_fault_image(RecordFault::kBeyond, b.config.rs_t);
  b.model = BfsModel(b.config, record_personality());
  b.power_on(image.corrupted);
  if (!b.wait_boot()) return;
  Status s = b.read_status();
  b.check(s.keystore_error && s.alarm && b.top->alarm_o, "uncorrectable test key record accepted: " + s.describe());
  b.check(s.mode == kModeLocked, "mode " + std::to_string(s.mode) + " with an uncorrectable record");
  b.check_status("after boot with an uncorrectable record");

  b.request_challenge(kLevelCompressed);
  b.run(400);
  s = b.read_status();
  b.check(s.refusal == kRefuseLocked, "refusal " + std::to_string(s.refusal) + " with an uncorrectable record");
  b.check(!b.read_challenge().valid, "nonce issued with an uncorrectable record");
  StatusMask mask;
  mask.refusal = true;
  b.check_status("challenge with an uncorrectable record", mask);
}

// RS_T + 1 errors in the device record that put it within RS_T of the
// codeword of another device ID, which a bounded-distance decoder loads
constexpr uint64_t kNeighbourIdChange = 0x5A;

RecordImage neighbour_image(unsigned rs_t) {
  RecordImage image;
  image.clean = build_otp(record_personality(), rs_t);
  image.corrupted = image.clean;
  image.records = {2};
  Personality other = record_personality();
  other.device_id ^= kNeighbourIdChange;
  const std::vector<uint8_t> neighbour = rs_encode(record_data(other, 2), rs_t);
  std::vector<uint8_t> word = get_record(image.clean, kOtpDevice, rs_t);
  unsigned changed = 0;
  for (unsigned b = 0; b < word.size() && changed <= rs_t; b++)
    if (word[b] != neighbour[b]) {
      word[b] = neighbour[b];
      changed++;
    }
  put_record(image.corrupted, kOtpDevice, word);
  return image;
}

void record_miscorrection(Bench &b) {
  const RecordImage image = neighbour_image(b.config.rs_t);
  const uint64_t neighbour_id = record_personality().device_id ^ kNeighbourIdChange;
  b.model = BfsModel(b.config, record_personality());
  b.power_on(image.corrupted);
  if (!b.wait_boot()) return;
  b.check(b.model.loaded().device_id == neighbour_id, "model did not decode to the neighbour");
  b.check_status("after boot with a miscorrected device record");
  if (!open_session(b, kLevelCompressed, kModeCompressed)) return;
  run_patterns(b, 1);
  b.check_status("session under the neighbour device ID");
  abort_session(b);
}

void otp_error_on_attempt(Bench &b) {
  if (!boot(b, kLcManufacturing)) return;
  b.otp.error_request = long(b.otp.accepted);
  AesBlock tag = wrong_tag(b);
  b.authenticate(kLevelCompressed, false, &tag);
  b.run(800);
  Status s = b.read_status();
  b.check(s.alarm && b.top->alarm_o, "no alarm after an otp error on the attempt");
  b.request_challenge(kLevelCompressed);
  b.run(400);
  s = b.read_status();
  b.check(s.refusal == kRefuseLocked, "tap not locked after an otp error");
}

// the enables reach mission no later than quiesce_req falls
void quiesce_release_order(Bench &b) {
  b.pins.strict_release = true;
  if (!boot(b, kLcManufacturing)) return;
  if (!open_session(b, kLevelCompressed, kModeCompressed)) return;
  run_patterns(b, 1);
  abort_session(b);
  std::printf("  [%s] releases before the enables reached mission: %llu\n", b.name.c_str(),
              (unsigned long long)b.pins.release_early);
}

// apply under a live grant: the session ends at its boundary and reopens with the new length
void apply_new_settings(Bench &b) {
  if (!boot(b, kLcPersonalized)) return;
  if (!open_session(b, kLevelCompressed, kModeCompressed)) return;
  run_patterns(b, 1);
  b.configure_scan(kModeCompressed, session_length(b) + 5);
  const uint64_t patterns = b.pins.patterns;
  b.config_op(kCfgOpApply, 0, 0);
  b.pins.closing(~uint64_t(0));
  const uint64_t shifts = b.pins.shift_edges;
  if (!b.run_until([&] { return b.pins.patterns > patterns && b.pins.flush_count > 0 && b.pins.shift_edges > shifts; },
                   40000))
    return b.fail("apply did not reach the flush");
  b.pins.arm(kModeCompressed, b.model.tap_bank);
  if (!b.wait_open(b.config.flush_length() + 2000)) return b.fail("no session after apply");
  b.check(b.pins.last_quiesce_fall < b.pins.last_quiesce_rise || b.pins.last_quiesce_fall == 0,
          "quiesce_req fell between the sessions");
  b.model.opened(b.model.entry());
  run_patterns(b, 2);
  b.check_status("after apply");
  abort_session(b);
}

void apply_without_grant(Bench &b) {
  if (!boot(b, kLcManufacturing)) return;
  b.config_op(kCfgOpApply, 0, 0);
  b.model.refusal = kRefuseNoGrant;
  b.run(200);
  StatusMask mask;
  mask.refusal = true;
  b.check_status("apply without a grant", mask);
  b.check(b.pins.strobes == 0 && b.pins.mission(), "apply without a grant left mission");
}

// the same two entropy words drawn for two challenges make two nonces that differ in their number
void nonce_repeat(Bench &b) {
  const uint32_t words[2] = {0x01020304, 0x05060708};
  for (int pass = 0; pass < 2; pass++)
    for (uint32_t w : words) b.entropy.script.push_back(w);
  if (!boot(b, kLcManufacturing)) return;
  const unsigned slot = b.model.log.next_slot;
  Challenge before = b.request_challenge(kLevelCompressed);
  Challenge first;
  if (!b.poll_challenge(before.serial, first)) return b.fail("no first nonce");
  before = b.request_challenge(kLevelCompressed);
  Challenge second;
  if (!b.poll_challenge(first.serial, second)) return b.fail("no second nonce");
  b.check(first.nonce == make_nonce(words[0], words[1], slot, 1), "first nonce " + hex(first.nonce));
  b.check(second.nonce != first.nonce, "nonce repeated");
  b.check(second.nonce == make_nonce(words[0], words[1], slot, 2), "second nonce " + hex(second.nonce));
  b.check(second.nonce == b.model.nonce(), "second nonce " + hex(second.nonce) + " expected " + hex(b.model.nonce()));
  b.check(b.entropy.taken.size() == 4, std::to_string(b.entropy.taken.size()) + " entropy words for two nonces");
}

// random operations on fixed seeds with otp and entropy backpressure
void random_sessions(Bench &b) {
  b.otp.read_latency = b.rng() % 2 ? 8 : 23;
  b.otp.ready_probability = 0.3 + 0.6 * b.uniform();
  b.entropy.valid_probability = 0.2 + 0.7 * b.uniform();
  const unsigned lifecycle = b.rng() % 2 ? kLcReturned : kLcPersonalized;
  if (!boot(b, lifecycle)) return;
  bool open = false;
  for (int step = 0; step < 14 && b.errors == 0; step++) {
    const unsigned op = b.rng() % 6;
    if (op == 0 && !open) {
      const unsigned mode = lifecycle == kLcReturned && b.rng() % 2 ? kModeFull : kModeCompressed;
      const uint32_t timing = unsigned(b.rng() % 7) | unsigned(b.rng() % 5) << 8 | 64u << 16;
      b.config_write(kCfgTiming, timing);
      b.model.config_write(kCfgTiming, timing);
      open = open_session(b, scan_level(mode), mode, session_length(b) + b.rng() % 8);
    } else if (op == 1 && open) {
      run_patterns(b, 1 + b.rng() % 2);
    } else if (op == 2 && open) {
      abort_session(b);
      open = false;
    } else if (op == 3 && !open && b.model.power_fails + 1 < b.config.power_fail_limit) {
      AesBlock tag = wrong_tag(b);
      b.authenticate(kLevelCompressed, false, &tag);
      b.run(400);
    } else if (op == 4) {
      const unsigned address = std::vector<unsigned>{0x10, 0x1F, 0x30, 0x3F, 0x40, 0x60, 0x61, 0x03}[b.rng() % 8];
      const uint32_t data = uint32_t(b.rng());
      b.config_write(address, data);
      b.model.config_write(address, data);
      uint32_t seen = 0;
      if (b.config_read(address, seen))
        b.check(seen == b.model.config_read(address), "config word " + std::to_string(address) + " wrote " + std::to_string(data) + " reads " + std::to_string(seen) + " expected " + std::to_string(b.model.config_read(address)));
    } else {
      b.check_status("random step " + std::to_string(step));
    }
  }
  if (open) abort_session(b);
  b.check_status("end of the random run");
}

// a stuck chain at boot keeps the core held until a later flush passes
void boot_stuck_chain(Bench &b) {
  const std::vector<unsigned> stuck{7};
  b.set_stuck(stuck);
  Personality p = b.model.personality();
  b.power_on(build_otp(p, b.config.rs_t));
  if (!b.wait_boot()) return;
  b.check(b.top->quiesce_req, "quiesce_req released after a failed boot flush");
  b.check((b.top->core_clock_enable & 0xF) == 0, "core not held after a failed boot flush");
  b.check(b.pins.strobes == 0, "pins opened at boot");
  b.model.flush_failed(b.model.check_vector(stuck));
  Status s = b.read_status();
  b.model.mode = s.mode;
  b.check_status("after the failed boot flush");
  uint32_t data = 0;
  if (b.config_read(kCfgCheckBase, data)) b.check(data == b.model.check_word(0), "check vector word 0 reads " + std::to_string(data));
  b.set_stuck({});
  // idle tck cycles let the last command finish its handshake before the reset
  for (int i = 0; i < 8; i++) b.tck_cycle(0, 0);
  b.assert_rst();
  b.run(5);
  b.release_rst();
  b.wait_boot();
  b.check(b.pins.mission(), "no mission after a clean boot flush");
  b.check_status("after the repaired boot");
}

void otp_error_at_boot(Bench &b) {
  b.otp.error_request = 5;
  if (!boot(b, kLcManufacturing)) return;
  b.check(b.model.keystore_error && b.top->alarm_o, "otp error at boot not reported");
  b.request_challenge(kLevelCompressed);
  b.run(400);
  StatusMask mask;
  mask.refusal = true;
  b.check_status("challenge after an otp error at boot", mask);
}

// one APB access, completed in exactly two cycles
ApbAgent::Result apb_access_once(Bench &b, bool write, unsigned addr, uint32_t data = 0,
                                 unsigned prot = 0, unsigned strobe = 0xF) {
  b.apb_start(write, addr, data, prot, strobe);
  b.run_until([&] { return !b.apb.busy(); }, 80);
  const std::string what = "apb " + std::string(write ? "write " : "read ") + std::to_string(addr);
  b.check(b.apb.result.done && b.apb.result.cycles == 2,
          what + " took " + std::to_string(b.apb.result.cycles) + " cycles");
  return b.apb.result;
}

// the register map as specified: errors, strobes, read-only and unmapped words
void apb_access(Bench &b) {
  if (!boot(b, kLcManufacturing)) return;
  struct Access {
    bool write;
    unsigned addr, prot, strobe;
    bool must_error;
  };
  const Access refused[] = {{false, 0x000, 2, 0xF, true},  {true, 0x000, 0, 0xF, true},
                            {true, 0x004, 0, 0xF, true},   {true, 0x018, 0, 0xF, true},
                            {true, 0x020, 0, 0xF, true},   {false, 0x02C, 0, 0xF, true},
                            {true, 0x024, 0, 0xF, true},   {true, 0x028, 0, 0xF, true},
                            {false, 0xFFC, 0, 0xF, true},  {false, 0x001, 0, 0xF, true},
                            {false, 0x5C8, 0, 0xF, true},  {true, 0x780, 0, 0xF, true},
                            {false, 0x7C0, 0, 0xF, true},  {true, 0x014, 2, 0xF, true},
                            {false, 0x00C, 0, 0xF, false}, {false, 0x01C, 0, 0xF, false},
                            {false, 0x780, 0, 0xF, false}, {true, 0x010, 0, 0x0, false}};
  for (const Access &a : refused) {
    ApbAgent::Result r = apb_access_once(b, a.write, a.addr, 0, a.prot, a.strobe);
    const std::string what = "apb " + std::string(a.write ? "write " : "read ") + std::to_string(a.addr);
    b.check(r.error == a.must_error, what + (a.must_error ? " not refused" : " refused"));
    if (!a.write) b.check(r.data == 0, what + " returned data");
  }

  ApbAgent::Result id = apb_access_once(b, false, 0x000);
  b.check(!id.error && id.data == kApbIdValue, "id read");
  ApbAgent::Result lo = apb_access_once(b, false, 0x004);
  ApbAgent::Result hi = apb_access_once(b, false, 0x008);
  const uint64_t word = (uint64_t(hi.data) << 32) | lo.data;
  b.check((word & 1) && !(word & 2), "status over apb shows the system ready");
  b.check(((word >> 24) & 3) == kLcManufacturing, "status over apb shows the lifecycle");
  b.check(!((word >> 39) & 1), "overrun reads zero over apb");

  // strobes keep the bytes they leave out
  b.check(!apb_access_once(b, true, 0x014, 0xFFFFFFFF, 0, 0x2).error, "enable write with byte 1 only");
  b.check(apb_access_once(b, false, 0x014).data == 0, "enable bits sit in byte 0");
  b.check(!apb_access_once(b, true, 0x014, 0x0000000A, 0, 0x1).error, "enable write");
  b.check(apb_access_once(b, false, 0x014).data == 0xA, "enable read back");
  b.check(!apb_access_once(b, true, 0x014, 0, 0, 0xF).error, "enable cleared");
  const unsigned scan_word = 0x400 + 4 * 0x01;
  b.check(!apb_access_once(b, true, scan_word, 0x00AB0123, 0, 0xF).error, "bank write");
  b.check(!apb_access_once(b, true, scan_word, 0x00CD0456, 0, 0x4).error, "bank write of byte 2");
  b.check(apb_access_once(b, false, scan_word).data == 0x00CD0123, "bank byte merge");
  b.check(!apb_access_once(b, true, scan_word, 0xFFFFFFFF, 0, 0x0).error, "bank write without strobes");
  b.check(apb_access_once(b, false, scan_word).data == 0x00CD0123, "no strobe, no change");
  b.check(!apb_access_once(b, true, 0x400 + 4 * 0x4F, 0x12345678, 0, 0xF).error, "last signature word");
  b.check(apb_access_once(b, false, 0x400 + 4 * 0x4F).data == 0x12345678, "signature read back");
  // the TAP bank keeps its own value
  uint32_t tap_value = 0;
  b.check(b.config_read(0x01, tap_value) && tap_value != 0x00CD0123, "TAP bank untouched");
  b.check_status("after apb accesses");
}

// a lifecycle advance over APB programs the advance word and ends a live TAP grant
void apb_lifecycle_advance(Bench &b) {
  if (!boot(b, kLcPersonalized)) return;
  b.check(apb_access_once(b, true, 0x01C, kLcPersonalized).error, "advance to the current lifecycle refused");
  b.check(apb_access_once(b, true, 0x01C, 0).error, "code zero refused");
  if (!open_session(b, kLevelCompressed, kModeCompressed)) return;
  run_patterns(b, 1);
  const uint64_t start = b.cycle;
  b.check(!apb_access_once(b, true, 0x01C, kLcField).error, "advance to field");
  b.check(apb_access_once(b, true, 0x01C, kLcReturned).error, "second advance while the first programs");
  // the program, its response and the new lifecycle come before the abort bound starts
  const uint64_t settle = b.otp.program_latency + 64;
  b.pins.closing(start + settle);
  if (!b.run_until([&] { return b.pins.mission() && b.pins.mission_since > start; },
                   settle + b.config.abort_to_mission_limit() + 2000)) {
    b.fail("the advance did not end the session");
    return;
  }
  const uint64_t took = b.pins.mission_since - start;
  if (took > settle + b.config.abort_to_mission_limit())
    b.fail("advance to mission " + std::to_string(took) + " cycles");
  b.pins.close();
  b.check((b.otp.memory[kOtpAdvance] & 7) == 2, "advance bit 1 programmed alone");
  b.model.otp[kOtpAdvance] |= 2;
  b.model.lifecycle = kLcField;
  b.model.grant_expired();
  b.model.flush_passed();
  b.check_status("after the advance over apb");
  ApbAgent::Result lo = apb_access_once(b, false, 0x004);
  b.check(((lo.data >> 24) & 3) == kLcField && !((lo.data >> 9) & 1), "apb status shows field and no grant");
  b.check(!apb_access_once(b, true, 0x01C, kLcReturned).error, "advance to returned");
  b.run(b.otp.program_latency + 64);
  b.check((b.otp.memory[kOtpAdvance] & 7) == 6, "advance bit 2 programmed");
  b.check(((apb_access_once(b, false, 0x004).data >> 24) & 3) == kLcReturned, "apb status shows returned");
  b.model.otp[kOtpAdvance] |= 4;
  b.model.lifecycle = kLcReturned;
  // the TAP copy of the status trails by one crossing
  Status seen;
  b.wait_status([](const Status &s) { return s.lifecycle == kLcReturned; }, seen, 4);
  b.check_status("returned over apb");
}

// a CPU run whose bank does not select LBIST ends in mission with the error interrupt,
// a run against a TAP session is refused, and an APB abort ends the TAP session
void apb_run_and_abort(Bench &b) {
  if (!boot(b, kLcManufacturing)) return;
  const ApbModel registers(b.model);
  auto refusal_field = [&] { return (apb_access_once(b, false, 0x018).data & kResultRefusalMask) >> kResultRefusalShift; };
  b.check(!apb_access_once(b, true, 0x014, 0xF).error, "enable every interrupt");
  const unsigned accepted_reason = ApbModel::refusal_code(registers.run_refusal(false));
  const uint64_t start = b.cycle;
  b.check(!apb_access_once(b, true, 0x00C, 1).error, "run command");
  b.check(apb_access_once(b, true, 0x400 + 4 * kCfgScan, 0).error, "cpu bank locked after the run command");
  if (!b.run_until([&] { return bool(b.top->irq_o); }, b.config.grant_to_open_limit() + 2000)) {
    b.fail("no interrupt after the run");
    return;
  }
  b.check(b.cycle - start > b.config.max_chain_len, "the run flushed before its commit");
  b.check(b.pins.strobes == 0, "no scan pins for a cpu run");
  b.check(apb_access_once(b, false, 0x010).data == 2, "error interrupt for a run in mission mode");
  b.check(refusal_field() == accepted_reason, "refusal of an accepted run that failed at its commit");
  ApbAgent::Result hi = apb_access_once(b, false, 0x008);
  ApbAgent::Result lo = apb_access_once(b, false, 0x004);
  b.check(((lo.data >> 19) & 3) == kOwnerNone && ((lo.data >> 16) & 7) == kModeMission && !((lo.data >> 12) & 1),
          "resource free, mission, core not held");
  b.check(!((hi.data >> (41 - 32)) & 1), "flush check clean");
  b.check(!apb_access_once(b, true, 0x010, 0xF).error && !b.top->irq_o, "interrupt cleared");
  b.check(!apb_access_once(b, true, 0x400 + 4 * kCfgScan, 0x000C0100).error, "cpu bank open again");

  if (!open_session(b, kLevelCompressed, kModeCompressed)) return;
  run_patterns(b, 1);
  // the error bit and its reason land exactly at their bound after the access phase
  const unsigned owned_reason = ApbModel::refusal_code(registers.run_refusal(false));
  uint64_t rise = 0;
  b.monitors.push_back([&rise](Bench &bench) {
    if (bench.top->irq_o && !rise) rise = bench.cycle;
  });
  const ApbAgent::Result run = apb_access_once(b, true, 0x00C, 1);
  b.check(!run.error, "run command against a TAP session");
  const uint64_t due = run.end + kRefusedRunErrorCycles;
  const ApbAgent::Result early = apb_access_once(b, false, 0x010);
  b.check(bool(early.data & 2) == (early.setup >= due),
          "error bit " + std::to_string(early.data & 2) + " in the read set up " +
              std::to_string(early.setup - run.end) + " cycles after the access phase");
  b.run_until([&] { return rise != 0; }, 20);
  b.monitors.pop_back();
  b.check(rise == due, "irq_o rose " + std::to_string(long(rise) - long(run.end)) +
                           " cycles after the access phase of the run command, expected " +
                           std::to_string(kRefusedRunErrorCycles));
  b.check(apb_access_once(b, false, 0x010).data == 2, "run refused with the error interrupt");
  const unsigned seen = refusal_field();
  b.check(seen == owned_reason, "refusal " + std::to_string(seen) + " for a run against a TAP session, model " +
                                    std::to_string(owned_reason));
  b.check(!apb_access_once(b, true, 0x010, 0xF).error, "clear");
  b.check(!apb_access_once(b, true, 0x00C, 2).error, "abort command");
  const uint64_t abort_at = b.cycle;
  b.pins.closing(abort_at + 8);
  b.model.abort();
  const uint64_t bound = b.config.abort_to_mission_limit() + 8;
  if (!b.run_until([&] { return bool(b.top->irq_o); }, bound + 2000)) {
    b.fail("no abort-done interrupt");
    return;
  }
  b.check(b.pins.mission(), "mission at the abort-done interrupt");
  b.check(b.cycle - abort_at <= bound, "abort done after " + std::to_string(b.cycle - abort_at) + " cycles");
  b.check(apb_access_once(b, false, 0x010).data == 8, "abort-done interrupt alone");
  b.pins.close();
  b.model.flush_passed();
  b.check_status("after the apb abort");
  b.check(!apb_access_once(b, true, 0x00C, 2).error, "abort with nothing to abort");
  b.run(20);
  b.check(apb_access_once(b, false, 0x010).data == 8, "abort done again");
  b.check(refusal_field() == owned_reason, "refusal kept through the aborts");
}

// a second response while the first waits on a stalled otp is either dropped
// with overrun or processed after the first
void response_overrun(Bench &b) {
  if (!boot(b, kLcManufacturing)) return;
  const unsigned slot = parse_log(b.otp.memory, 64).next_slot;
  b.otp.ready_probability = 0;
  const AesBlock first = wrong_tag(b), second = wrong_tag(b);
  b.send_response(first);
  b.send_response(second);
  b.run(200);
  b.otp.ready_probability = 0.75;
  b.run(1500);
  const Status s = b.read_status();
  const unsigned used = parse_log(b.otp.memory, 64).next_slot - slot;
  std::printf("  [%s] overrun %d, attempts %u\n", b.name.c_str(), s.overrun, used);
  b.check(used == (s.overrun ? 1u : 2u), "attempts " + std::to_string(used) + " with overrun " + std::to_string(s.overrun));
  b.check(s.power_fails == used, "power_fails " + std::to_string(s.power_fails));
  for (unsigned i = 0; i < used; i++) b.model.response(wrong_tag(b));
  b.model.overrun = s.overrun;
  b.check_status("after two responses");
}

// the slow-flush bit shifts once per SHIFT_DIV cycles
void slow_flush(Bench &b) {
  if (!boot(b, kLcManufacturing)) return;
  b.configure_scan(kModeCompressed | 8, session_length(b));
  if (!b.authenticate(kLevelCompressed)) return;
  const uint64_t slow = uint64_t(b.config.flush_length()) * b.config.shift_div;
  if (!b.wait_open(slow + 4000)) return b.fail("no session after a slow flush");
  const uint64_t grant_to_open = b.pins.first_strobe - b.pins.last_quiesce_rise;
  std::printf("  [%s] grant to open %llu cycles with the slow flush\n", b.name.c_str(), (unsigned long long)grant_to_open);
  b.check(grant_to_open >= slow && grant_to_open <= slow + 200,
          "grant to open " + std::to_string(grant_to_open) + " with the slow flush");
  b.model.opened(b.model.entry());
  run_patterns(b, 1);

  // the abort flush also runs at the slow rate, so only the slow bound applies
  b.config_op(kCfgOpAbort, 0, 0);
  const uint64_t start = b.last_update;
  b.pins.closing(start + kCrossing);
  b.model.abort();
  if (!b.run_until([&] { return b.pins.mission() && b.pins.mission_since > start; }, slow + 2000))
    return b.fail("abort with the slow flush did not reach mission");
  const uint64_t took = b.pins.mission_since - start;
  std::printf("  [%s] abort to mission %llu cycles with the slow flush\n", b.name.c_str(), (unsigned long long)took);
  b.check(took <= slow + 32 + kCrossing, "abort with the slow flush took " + std::to_string(took));
  b.pins.close();
  b.model.flush_passed();
  b.check_status("after the slow session");
}

// every lifecycle at boot, from the base state of the device record and from
// the advance word, the larger of the two taking effect
void lifecycle_at_boot(Bench &b) {
  struct Point {
    unsigned base;
    uint32_t advance;
  };
  const Point points[] = {{kLcManufacturing, 0}, {kLcPersonalized, 0}, {kLcField, 0}, {kLcReturned, 0},
                          {kLcManufacturing, 1}, {kLcManufacturing, 2}, {kLcManufacturing, 4},
                          {kLcManufacturing, 3}, {kLcPersonalized, 4}, {kLcField, 1},
                          {kLcReturned, 2}};
  std::map<std::string, unsigned> hit;
  static const char *names[] = {"manufacturing", "personalized", "field", "returned"};
  for (const Point &point : points) {
    const std::string where = std::string("base ") + names[point.base] + ", advance word " +
                              std::to_string(point.advance);
    if (!boot(b, point.base, [&](OtpImage &image) { image[kOtpAdvance] = point.advance; })) return;
    const unsigned expected = effective_lifecycle(point.base, point.advance);
    const Status s = b.read_status();
    b.check(s.lifecycle == expected, where + ": lifecycle " + std::to_string(s.lifecycle));
    const uint32_t apb_status = apb_access_once(b, false, 0x004).data;
    b.check(((apb_status >> 24) & 3) == expected, where + ": apb lifecycle " + std::to_string((apb_status >> 24) & 3));
    const bool from_advance = effective_lifecycle(kLcManufacturing, point.advance) > point.base;
    hit[std::string(names[expected]) + (from_advance ? " from the advance word" : " from the base state")]++;
    // the level above the highest of the lifecycle is refused
    const unsigned refused = highest_level(expected) + 1;
    if (refused <= kLevelFull) {
      b.request_challenge(refused);
      b.run(400);
      StatusMask mask;
      mask.refusal = true;
      b.check_status(where + ": level " + std::to_string(refused) + " refused", mask);
    }
    std::printf("  [%s] %s: lifecycle %s\n", b.name.c_str(), where.c_str(), names[s.lifecycle & 3]);
  }

  // an uncorrectable device record loads base manufacturing, and the advance word still counts
  std::mt19937_64 rng(seed_device_record_errors);
  auto corrupt = [&](OtpImage &image) {
    image[kOtpAdvance] = 2;
    std::vector<uint8_t> word = get_record(image, kOtpDevice, b.config.rs_t);
    std::vector<unsigned> positions(word.size());
    for (unsigned i = 0; i < positions.size(); i++) positions[i] = i;
    do {
      word = get_record(image, kOtpDevice, b.config.rs_t);
      std::shuffle(positions.begin(), positions.end(), rng);
      for (unsigned e = 0; e <= b.config.rs_t; e++) word[positions[e]] ^= uint8_t(1 + rng() % 255);
    } while (rs_decode(word, b.config.rs_t).correctable);
    put_record(image, kOtpDevice, word);
  };
  if (!boot(b, kLcReturned, corrupt)) return;
  const Status s = b.read_status();
  b.check(s.keystore_error && s.lifecycle == kLcField, "uncorrectable device record: " + s.describe());
  hit[std::string("field from the advance word with an uncorrectable device record")]++;
  for (const char *name : names)
    for (const char *source : {" from the base state", " from the advance word"}) {
      const std::string point = std::string(name) + source;
      if (point == "manufacturing from the advance word") continue;
      std::printf("  [%s] cover lifecycle %s: %u\n", b.name.c_str(), point.c_str(), hit[point]);
      b.check(hit[point] > 0, "cover point lifecycle " + point + " not hit");
    }
}

// the otp answers late and never holds a request back, so the key store keeps
// four reads in flight at boot
void otp_four_outstanding(Bench &b) {
  b.otp.read_latency = 23;
  b.otp.ready_probability = 1.0;
  auto most = std::make_shared<size_t>(0);
  b.monitors.push_back([most](Bench &bench) {
    if (!bench.model.sys_ready) *most = std::max(*most, bench.otp.pending.size());
  });
  if (!boot(b, kLcPersonalized)) return;
  std::printf("  [%s] at most %zu otp reads outstanding at boot\n", b.name.c_str(), *most);
  b.check(*most == 4, "cover point four otp reads outstanding at boot not hit, at most " + std::to_string(*most));
  // the keys loaded through the full pipe open a session
  b.otp.ready_probability = 0.75;
  if (!open_session(b, kLevelCompressed, kModeCompressed)) return;
  run_patterns(b, 1);
  abort_session(b);
  b.check_status("after the session");
}

// The CONFIG write is issued by the tck edge that leaves Update-DR. The test
// raises that edge itself and then holds tck, so that a reset can fall a
// chosen number of clk cycles later, while the transfer crosses.
void issue_held(Bench &b, uint32_t value) {
  b.config_op(kCfgOpWrite, kCfgSeedBase, value, false);
  b.tck_cycle(1, 0);
  b.top->tms = 0;
  b.run(2);
  b.top->tck = 1;
  b.run(1);
  b.tap_state = TapState::kIdle;
}

// a CONFIG write whose transfer is still crossing when trst_n or rst_n falls
void crossing_reset_drops(Bench &b) {
  if (!boot(b, kLcManufacturing)) return;
  unsigned lost = 0, landed = 0, dropped = 0;
  uint32_t previous = b.model.config_read(kCfgSeedBase);
  for (unsigned delay : {0u, 1u, 2u, 4u, 8u}) {
    const uint32_t value = 0xC0DE0000u | delay;
    issue_held(b, value);
    b.run(delay);
    b.top->tck = 0;
    b.trst();
    b.run(40);
    uint32_t seen = 0;
    if (!b.config_read(kCfgSeedBase, seen)) return;
    const bool arrived = seen == value;
    b.check(arrived || seen == previous, "trst " + std::to_string(delay) + " cycles after the tck edge: word reads " +
                                             std::to_string(seen));
    std::printf("  [%s] trst_n %u cycles after the tck edge: write %s\n", b.name.c_str(), delay,
                arrived ? "landed" : "lost");
    (arrived ? landed : lost)++;
    if (arrived) {
      b.model.config_write(kCfgSeedBase, value);
      previous = value;
    }
    b.check_status("trst " + std::to_string(delay) + " cycles after the tck edge");
  }
  for (unsigned delay : {0u, 1u, 4u}) {
    const uint32_t value = 0xBEEF0000u | delay;
    issue_held(b, value);
    b.run(delay);
    b.assert_rst();
    b.top->tck = 0;
    b.run(6);
    b.release_rst();
    b.run(b.config.flush_length() + 600);
    if (!b.wait_boot()) return;
    uint32_t seen = 0;
    if (!b.config_read(kCfgSeedBase, seen)) return;
    // the bank resets with rst_n, so a write that came through after it was replayed
    b.check(seen == 0, "rst_n " + std::to_string(delay) + " cycles after the tck edge: word reads " +
                           std::to_string(seen));
    // tck was held since the command's edge, so its handshake was still open at rst_n
    // and the system side discards it after the reset
    const Status s = b.read_status();
    b.model.dropped = true;
    dropped += s.dropped;
    std::printf("  [%s] rst_n %u cycles after the tck edge: %s\n", b.name.c_str(), delay,
                s.dropped ? "transfer discarded, dropped set" : "no transfer left to discard");
    b.check_status("rst_n " + std::to_string(delay) + " cycles after the tck edge");
    b.trst();
    b.run(40);
  }
  std::printf("  [%s] cover transfer lost to trst_n: %u, landed before trst_n: %u, discarded after rst_n: %u\n",
              b.name.c_str(), lost, landed, dropped);
  b.check(lost > 0, "cover point transfer lost to trst_n not hit");
  b.check(landed > 0, "no write landed before trst_n");
  b.check(dropped > 0, "cover point transfer discarded after rst_n not hit");
}

// The third failure of the power cycle is a wrong RESPONSE during a
// compressed session. The lock ends the grant, so the pins close and the
// block returns to mission within the abort bound once the attempt is logged.
// With fifteen failures in the log the same RESPONSE is the sixteenth
// lifetime failure and programs the permanent lock instead.
void lock_in_session(Bench &b, bool permanent) {
  auto fifteen = [](OtpImage &image) {
    for (unsigned s = 0; s < 15; s++) image[log_word(s)] |= attempt_bit(s);
  };
  if (!boot(b, kLcManufacturing, permanent ? std::function<void(OtpImage &)>(fifteen) : nullptr)) return;
  for (int i = 0; i < 2 && !permanent; i++) {
    AesBlock tag = wrong_tag(b);
    b.authenticate(kLevelCompressed, false, &tag);
    b.run(600);
  }
  if (!open_session(b, kLevelCompressed, kModeCompressed)) return;
  run_patterns(b, 1);
  const AesBlock tag = wrong_tag(b);
  b.send_response(tag);
  const uint64_t start = b.last_update;
  b.model.response(tag);
  // the attempt program and its read-back come before the lock
  const uint64_t settle = kCrossing + 2 * (b.otp.program_latency + b.otp.read_latency) + 64;
  b.pins.closing(start + settle);
  const uint64_t bound = settle + b.config.abort_to_mission_limit();
  if (!b.run_until([&] { return b.pins.mission() && b.pins.mission_since > start; }, bound + 4000))
    return b.fail("the lock did not end the session: " + b.read_status().describe());
  const uint64_t took = b.pins.mission_since - start;
  std::printf("  [%s] %s failure in a session: mission after %llu cycles\n", b.name.c_str(),
              permanent ? "sixteenth lifetime" : "third", (unsigned long long)took);
  if (permanent) b.check(b.otp.memory[kOtpLock] == 0xFFFFFFFF, "permanent lock not programmed");
  b.check(took <= bound, "lock to mission took " + std::to_string(took) + " cycles");
  b.pins.close();
  b.model.grant_expired();
  b.model.flush_passed();
  b.check_status("after the lock in a session");
}

// Four RESPONSEs while the nonce of a challenge waits for stalled entropy.
// Each is either processed in order as one attempt after the nonce, the
// first against the new nonce, which it kills, or dropped with overrun at
// the TCK side, or discarded with REFUSE_BUSY behind one that waits. No
// attempt is made during the stall, and the system side cannot hold all four.
void responses_behind_nonce_draw(Bench &b) {
  if (!boot(b, kLcManufacturing)) return;
  const unsigned slot = parse_log(b.otp.memory, 64).next_slot;
  b.entropy.stall_until = b.cycle + 30000;
  b.request_challenge(kLevelCompressed);
  std::vector<AesBlock> tags;
  for (int i = 0; i < 4; i++) {
    tags.push_back(wrong_tag(b));
    b.send_response(tags.back());
  }
  b.run(200);
  b.check(parse_log(b.otp.memory, 64).next_slot == slot, "attempt made while the nonce waits");
  if (!b.run_until([&] { return bool(b.otp.memory[log_word(slot)] & attempt_bit(slot)); }, 40000))
    return b.fail("no attempt after the stall");
  b.run(800);
  b.read_status();
  const Status s = b.read_status();
  const unsigned used = parse_log(b.otp.memory, 64).next_slot - slot;
  std::printf("  [%s] %u attempts from four responses, overrun %d, refusal %u\n", b.name.c_str(), used, s.overrun,
              s.refusal);
  b.check(used >= 1 && used < 4, std::to_string(used) + " attempts from four responses");
  b.check(s.overrun || s.refusal == kRefuseBusy, std::to_string(used) + " attempts without overrun or REFUSE_BUSY");
  std::printf("  [%s] cover command discarded behind a waiting one: %d\n", b.name.c_str(), s.refusal == kRefuseBusy);
  for (unsigned i = 0; i < used; i++) b.model.response(tags[i]);
  b.model.overrun = s.overrun;
  if (s.refusal == kRefuseBusy) b.model.refusal = kRefuseBusy;
  StatusMask mask;
  mask.refusal = true;
  b.check_status("after the responses", mask);
  b.read_challenge();
  b.check(!b.read_challenge().valid, "nonce still live after the attempts");
}

// A challenge reaches the system side while the OTP holds the attempt of a
// correct RESPONSE: the attempt completes with its pass bit, no grant is
// made and the core is never quiesced, and the new nonce follows.
void challenge_behind_response(Bench &b) {
  if (!boot(b, kLcManufacturing)) return;
  b.configure_scan(kModeCompressed, session_length(b));
  const Challenge before = b.request_challenge(kLevelCompressed);
  Challenge now;
  if (!b.poll_challenge(before.serial, now)) return b.fail("no nonce");
  const unsigned slot = parse_log(b.otp.memory, 64).next_slot;
  const AesBlock tag = expected_response(b.model.personality().test_key, now.nonce, now.device_id, kLevelCompressed);
  const double ready = b.otp.ready_probability;
  b.otp.ready_probability = 0;
  b.send_response(tag);
  const uint64_t update = b.last_update;
  b.check(b.model.response(tag).pass, "model rejects the response");
  b.request_challenge(kLevelCompressed);
  b.otp.ready_probability = ready;
  Challenge next;
  if (!b.poll_challenge(now.serial, next)) return b.fail("no nonce after the challenge: " + b.read_status().describe());
  b.check(next.nonce == b.model.nonce(), "nonce after the challenge");
  const uint32_t log = b.otp.memory[log_word(slot)];
  b.check((log & attempt_bit(slot)) && (log & pass_bit(slot)), "attempt and pass bits of the response not programmed");
  b.check(b.pins.last_quiesce_rise < update && b.pins.mission(), "the core was quiesced after the response");
  b.check_status("after the challenge behind the response");
}

// An APB advance to returned written while the OTP holds the attempt of a
// passing level 7 RESPONSE is accepted, both programs land in either order,
// and the lifecycle becomes returned with lc_advanced set.
void advance_meets_level7(Bench &b) {
  if (!boot(b, kLcField)) return;
  const Challenge before = b.request_challenge(kLevelAdvance);
  Challenge now;
  if (!b.poll_challenge(before.serial, now)) return b.fail("no nonce for level 7");
  const AesBlock tag = expected_response(b.model.personality().test_key, now.nonce, now.device_id, kLevelAdvance);
  const double ready = b.otp.ready_probability;
  b.otp.ready_probability = 0;
  b.send_response(tag);
  b.run(40);
  const ApbAgent::Result advance = apb_access_once(b, true, 0x01C, kLcReturned);
  b.check(advance.done && !advance.error, "apb advance refused while the level 7 response is checked");
  b.otp.ready_probability = ready;
  b.check(b.model.response(tag).advance, "model does not take the level 7 pass");
  b.run(600);
  b.check((b.otp.memory[kOtpAdvance] & 4) != 0, "returned bit not programmed");
  Status seen;
  b.wait_status([](const Status &s) { return s.lifecycle == kLcReturned; }, seen, 10);
  b.check_status("after the advance and the level 7 pass");
  const uint32_t status = apb_access_once(b, false, 0x004).data;
  b.check(((status >> 24) & 3) == kLcReturned, "apb status lifecycle " + std::to_string((status >> 24) & 3));
}

// An IR scan and CONFIG and IDCODE scans that pass through Pause and Exit2 in
// the middle of their shift, as IEEE 1149.1 allows
void tap_pause_states(Bench &b) {
  if (!boot(b, kLcManufacturing)) return;
  auto pause = [&](unsigned cycles) {
    b.tck_cycle(0, 0);  // exit1 to pause
    for (unsigned i = 1; i < cycles; i++) b.tck_cycle(0, 0);
    b.tck_cycle(1, 0);  // pause to exit2
    b.tck_cycle(0, 0);  // exit2 to shift
  };

  // IR scan of CONFIG with a pause after four bits
  b.tck_cycle(1, 0);
  b.tck_cycle(1, 0);
  b.tck_cycle(0, 0);
  b.tck_cycle(0, 0);
  unsigned captured = 0;
  for (unsigned i = 0; i < 8; i++) {
    captured |= unsigned(b.tck_cycle(i == 3 || i == 7, (kIrConfig >> i) & 1)) << i;
    if (i == 3) pause(3);
  }
  b.tck_cycle(1, 0);
  b.tck_cycle(0, 0);
  b.current_ir = kIrConfig;
  b.check(captured == 0x01, "ir capture " + std::to_string(captured) + " through pause-ir");

  // CONFIG write with a pause after twenty bits
  const uint32_t value = 0x5A5AC3C3;
  Bits in(kConfigBits, 0);
  in[0] = 1;
  for (unsigned i = 0; i < 8; i++) in[2 + i] = (kCfgSeedBase >> i) & 1;
  for (unsigned i = 0; i < 32; i++) in[10 + i] = (value >> i) & 1;
  b.tck_cycle(1, 0);
  b.tck_cycle(0, 0);
  b.tck_cycle(0, 0);
  for (unsigned i = 0; i < in.size(); i++) {
    b.tck_cycle(i == 19 || i + 1 == in.size(), in[i]);
    if (i == 19) pause(2);
  }
  b.dr_update();
  b.model.config_write(kCfgSeedBase, value);
  uint32_t seen = 0;
  if (b.config_read(kCfgSeedBase, seen))
    b.check(seen == value, "word written through pause-dr reads " + std::to_string(seen));

  // IDCODE with a pause after sixteen bits
  b.select(kIrIdcode);
  b.tck_cycle(1, 0);
  b.tck_cycle(0, 0);
  b.tck_cycle(0, 0);
  uint32_t idcode = 0;
  for (unsigned i = 0; i < 32; i++) {
    idcode |= uint32_t(b.tck_cycle(i == 15 || i == 31, 0)) << i;
    if (i == 15) pause(4);
  }
  b.dr_update();
  b.check(idcode == kIdcode, "idcode through pause-dr " + std::to_string(idcode));
  b.check_status("after the paused scans");
}

// A second command four tck edges after the first, while the first still
// crosses: the second is dropped and overrun is set, the first lands, and a
// TAP reset clears the flag
void overrun_back_to_back(Bench &b) {
  if (!boot(b, kLcManufacturing)) return;
  const uint32_t value = 0x0BAD0B0E;
  b.config_op(kCfgOpWrite, kCfgSeedBase + 1, value);
  // straight from update-dr to a capture and update without a shift, which
  // writes the captured read-back word back to its own address or reads
  b.tck_cycle(1, 0);
  b.tck_cycle(0, 0);
  b.tck_cycle(1, 0);
  b.tck_cycle(1, 0);
  b.tck_cycle(0, 0);
  b.model.config_write(kCfgSeedBase + 1, value);
  b.run(100);
  const Status s = b.read_status();
  std::printf("  [%s] overrun %d\n", b.name.c_str(), s.overrun);
  b.check(s.overrun, "cover point overrun not hit by a command four tck edges after another");
  b.model.overrun = s.overrun;
  b.check_status("after the back-to-back commands");
  uint32_t seen = 0;
  if (b.config_read(kCfgSeedBase + 1, seen)) b.check(seen == value, "first write lost");
  b.trst();
  b.run(100);
  b.check_status("overrun cleared by trst_n");
}

// CONFIG reads outside the word map and past the check vector return zero
void config_unmapped_reads(Bench &b) {
  if (!boot(b, kLcManufacturing)) return;
  for (unsigned address : {0x72u, 0x7Fu, 0xC7u, 0xCFu, kCfgCheckBase + b.config.mask_words(), 0xFFu}) {
    uint32_t data = 1;
    if (b.config_read(address, data))
      b.check(data == 0, "config word " + std::to_string(address) + " reads " + std::to_string(data));
  }
  b.check_status("after the unmapped reads");
}

// an apply while the transition of the grant runs is refused with REFUSE_BUSY
void apply_during_transition(Bench &b) {
  if (!boot(b, kLcManufacturing)) return;
  b.configure_scan(kModeCompressed, session_length(b));
  if (!b.authenticate(kLevelCompressed)) return;
  if (!b.run_until([&] { return bool(b.top->quiesce_req); }, 4000)) return b.fail("no transition after the grant");
  b.config_op(kCfgOpApply, 0, 0);
  b.model.refusal = kRefuseBusy;
  if (!b.wait_open(b.config.grant_to_open_limit() + 4000)) return b.fail("session did not open");
  b.model.opened(b.model.entry());
  run_patterns(b, 1);
  StatusMask mask;
  mask.refusal = true;
  b.check_status("apply during the entry transition", mask);
  abort_session(b);
}

// An OTP error on the read-back of the attempt (step 1) or on the pass-bit
// program (step 2) of a correct RESPONSE: alarm and keystore_error, no grant,
// and the TAP refuses the next challenge as locked
void otp_error_in_response(Bench &b, unsigned step) {
  if (!boot(b, kLcManufacturing)) return;
  b.configure_scan(kModeCompressed, session_length(b));
  const Challenge before = b.request_challenge(kLevelCompressed);
  Challenge now;
  if (!b.poll_challenge(before.serial, now)) return b.fail("no nonce");
  const AesBlock tag = expected_response(b.model.personality().test_key, now.nonce, now.device_id, kLevelCompressed);
  b.otp.error_request = long(b.otp.accepted + step);
  const uint64_t rise = b.pins.last_quiesce_rise;
  const size_t events = b.otp.events.size();
  b.send_response(tag);
  b.run(800);
  unsigned request = 0;
  for (size_t i = events; i < b.otp.events.size(); i++) {
    const OtpAgent::Event &e = b.otp.events[i];
    if (e.response) continue;
    if (request++ == step)
      std::printf("  [%s] otp error on the %s of word %u\n", b.name.c_str(), e.write ? "program" : "read", e.addr);
  }
  b.read_status();
  const Status s = b.read_status();
  b.check(s.alarm && b.top->alarm_o && s.keystore_error, "no alarm or keystore_error after the otp error: " + s.describe());
  b.check(!s.granted && b.pins.last_quiesce_rise == rise, "grant made after an otp error in the response");
  b.request_challenge(kLevelCompressed);
  b.run(400);
  b.read_status();
  b.check(b.read_status().refusal == kRefuseLocked, "tap not locked after an otp error in the response");
}

// Sixteen failures in the log without the lock word, as a power cut between
// the last attempt and the lock program leaves them: the next challenge is
// refused as locked and the lock word is programmed
void lifetime_lock_missing(Bench &b) {
  auto edit = [](OtpImage &image) {
    for (unsigned s = 0; s < 16; s++) image[log_word(s)] |= attempt_bit(s);
  };
  OtpImage image = image_for(b, kLcManufacturing);
  edit(image);
  b.power_on(image);
  if (!b.wait_boot()) return;
  b.read_status();
  const Status booted = b.read_status();
  std::printf("  [%s] after boot: lifetime_fails %u, lock_permanent %d, lock word %08x\n", b.name.c_str(),
              booted.lifetime_fails, booted.lock_permanent, b.otp.memory[kOtpLock]);
  b.check(booted.lifetime_fails == 16, "lifetime_fails " + std::to_string(booted.lifetime_fails));
  const Challenge before = b.read_challenge(true, kLevelCompressed);
  b.run(800);
  b.read_status();
  const Status s = b.read_status();
  b.check(b.otp.memory[kOtpLock] == 0xFFFFFFFF, "lock word not programmed");
  b.check(s.lock_permanent && s.alarm && s.refusal == kRefuseLocked, "challenge not refused as locked: " + s.describe());
  b.check(!b.read_challenge().valid || before.valid, "nonce issued with sixteen lifetime failures");
  b.assert_rst();
  b.run(20);
  b.release_rst();
  b.wait_boot();
  b.check_status("the lock after boot");
}

// A RESPONSE while the TAP is locked for three failures, and one with the
// attempt log full: no slot is programmed for it and the lock holds
void response_while_refusing(Bench &b) {
  if (!boot(b, kLcManufacturing)) return;
  for (int i = 0; i < 3; i++) {
    AesBlock tag = wrong_tag(b);
    b.authenticate(kLevelCompressed, false, &tag);
    b.run(600);
  }
  b.check_status("after three failures");
  unsigned slot = parse_log(b.otp.memory, 64).next_slot;
  b.send_response(wrong_tag(b));
  b.run(600);
  b.read_status();
  Status s = b.read_status();
  unsigned used = parse_log(b.otp.memory, 64).next_slot - slot;
  std::printf("  [%s] response while locked: %u slots used, power_fails %u, refusal %u\n", b.name.c_str(), used,
              s.power_fails, s.refusal);
  b.check(used == 0 && s.power_fails == 3 && s.refusal == kRefuseLocked,
          "a response while locked is refused without an attempt: " + s.describe());
  b.check(s.lock_power && s.mode == kModeLocked, "lock lost after a response while locked");

  auto full = [](OtpImage &image) {
    for (unsigned s = 0; s < 64; s++) image[log_word(s)] |= attempt_bit(s) | pass_bit(s);
  };
  if (!boot(b, kLcManufacturing, full)) return;
  const OtpImage log_before = b.otp.memory;
  b.send_response(wrong_tag(b));
  b.run(600);
  b.read_status();
  s = b.read_status();
  std::printf("  [%s] response with the log full: power_fails %u, refusal %u\n", b.name.c_str(), s.power_fails,
              s.refusal);
  b.check(b.otp.memory == log_before, "a response with the log full programmed the otp");
  b.check(s.log_full && !s.granted && s.refusal == kRefuseLogFull,
          "a response with the log full is refused: " + s.describe());
}

// trst_n a few cycles after the last entropy word of a nonce, while the
// expected response and the session key are still computed: the nonce is
// killed, and the next grant's response and session key are those of its
// own nonce
void trst_during_cmac(Bench &b) {
  if (!boot(b, kLcManufacturing)) return;
  b.entropy.valid_probability = 1.0;
  for (unsigned delay : {2u, 40u}) {
    const uint64_t issued = b.entropy.issued;
    b.request_challenge(kLevelCompressed);
    if (!b.run_until([&] { return b.entropy.issued > issued; }, 4000)) return b.fail("no nonce drawn");
    b.run(delay);
    b.trst();
    b.run(200);
    b.read_challenge();
    b.check(!b.read_challenge().valid, "nonce live after trst_n");
    b.check_status("trst_n " + std::to_string(delay) + " cycles after the nonce");
  }
  b.entropy.valid_probability = 0.6;
  if (!open_session(b, kLevelCompressed, kModeCompressed)) return;
  run_patterns(b, 1);
  abort_session(b);
}

}  // namespace

std::vector<TestCase> all_tests() {
  std::vector<TestCase> t;
  t.push_back({"idcode_and_reset_values", 0x1001, idcode_and_reset_values});
  t.push_back({"compressed_manufacturing", 0x1002, [](Bench &b) { enter_scan(b, kLcManufacturing, 2, kModeCompressed, true); }});
  t.push_back({"compressed_personalized", 0x1003, [](Bench &b) { enter_scan(b, kLcPersonalized, 2, kModeCompressed, true); }});
  t.push_back({"compressed_returned_level3", 0x1004, [](Bench &b) { enter_scan(b, kLcReturned, 3, kModeCompressed, true); }});
  t.push_back({"compressed_returned_level2", 0x1029, [](Bench &b) { enter_scan(b, kLcReturned, 2, kModeCompressed, true); }});
  t.push_back({"refuse_compressed_at_level1_field", 0x102A, [](Bench &b) { enter_scan(b, kLcField, 1, kModeCompressed, false); }});
  t.push_back({"refuse_level3_personalized", 0x102B, [](Bench &b) { enter_scan(b, kLcPersonalized, 3, kModeFull, false); }});
  t.push_back({"refuse_advance_manufacturing", 0x102C, [](Bench &b) { enter_scan(b, kLcManufacturing, 7, kModeCompressed, false); }});
  t.push_back({"full_returned", 0x1005, [](Bench &b) { enter_scan(b, kLcReturned, 3, kModeFull, true); }});
  t.push_back({"refuse_level2_field", 0x1006, [](Bench &b) { enter_scan(b, kLcField, 2, kModeCompressed, false); }});
  t.push_back({"refuse_level3_manufacturing", 0x1007, [](Bench &b) { enter_scan(b, kLcManufacturing, 3, kModeFull, false); }});
  t.push_back({"refuse_full_at_level2", 0x1008, [](Bench &b) { enter_scan(b, kLcReturned, 2, kModeFull, false); }});
  t.push_back({"refuse_lbist", 0x1009, [](Bench &b) { enter_scan(b, kLcManufacturing, 2, kModeLbist, false); }});
  t.push_back({"trst_in_challenge_window", 0x100A, trst_in_challenge_window});
  t.push_back({"stale_nonce", 0x100B, stale_nonce});
  t.push_back({"third_attempt", 0x100C, third_attempt});
  t.push_back({"entropy_stall", 0x100D, entropy_stall});
  t.push_back({"entropy_repeat", 0x100E, entropy_repeat});
  t.push_back({"three_strikes", 0x100F, three_strikes});
  t.push_back({"lifetime_lock", 0x1010, lifetime_lock});
  t.push_back({"log_full_at_boot", 0x1011, log_full_at_boot});
  t.push_back({"attempt_log_cut", 0x1012, attempt_log_cut});
  t.push_back({"grant_expiry_trst", 0x1013, [](Bench &b) { grant_expiry_tap_reset(b, true); }});
  t.push_back({"grant_expiry_tlr", 0x1014, [](Bench &b) { grant_expiry_tap_reset(b, false); }});
  t.push_back({"grant_expiry_idle", 0x1015, grant_expiry_idle, false});
  t.push_back({"abort_phases", 0x1016, abort_phases});
  t.push_back({"quiesce_timeout", 0x1017, quiesce_timeout});
  t.push_back({"rst_mid_shift_compressed", 0x1018, [](Bench &b) { rst_mid_shift(b, kModeCompressed); }});
  t.push_back({"rst_mid_shift_full", 0x1019, [](Bench &b) { rst_mid_shift(b, kModeFull); }});
  t.push_back({"trst_alone", 0x101A, trst_alone});
  t.push_back({"rst_tck_stopped", 0x101B, rst_tck_stopped});
  t.push_back({"reauthenticate", 0x101C, reauthenticate});
  t.push_back({"flush_one_stuck_chain", 0x101D, [](Bench &b) { flush_stuck(b, {5}); }});
  t.push_back({"flush_two_stuck_chains", 0x101E, [](Bench &b) {
    const unsigned n = b.config.num_chains;
    flush_stuck(b, {3, n > 64 ? 3 + 64 : 3 + n / 2});
  }});
  t.push_back({"challenge_no_gap", 0x101F, challenge_no_gap});
  t.push_back({"config_interleave", 0x1020, config_interleave});
  t.push_back({"mission_compare", 0x1021, mission_compare});
  t.push_back({"lifecycle_advance", 0x1022, lifecycle_advance});
  t.push_back({"keystore_error", 0x1023, keystore_error});
  t.push_back({"otp_error_on_attempt", 0x1024, otp_error_on_attempt});
  t.push_back({"quiesce_release_order", 0x1025, quiesce_release_order});
  t.push_back({"apply_new_settings", 0x1026, apply_new_settings});
  t.push_back({"apply_without_grant", 0x1027, apply_without_grant});
  t.push_back({"nonce_repeat", 0x1028, nonce_repeat});
  t.push_back({"boot_stuck_chain", 0x102D, boot_stuck_chain});
  t.push_back({"otp_error_at_boot", 0x102E, otp_error_at_boot});
  t.push_back({"apb_access", 0x102F, apb_access});
  t.push_back({"apb_lifecycle_advance", 0x1040, apb_lifecycle_advance});
  t.push_back({"apb_run_and_abort", 0x1041, apb_run_and_abort});
  t.push_back({"response_overrun", 0x1030, response_overrun});
  t.push_back({"slow_flush", 0x1031, slow_flush});
  t.push_back({"record_parity_errors", 0x1032, record_parity_errors});
  t.push_back({"record_correctable_errors", 0x1033, record_correctable_errors});
  t.push_back({"record_five_errors", 0x1034, record_five_errors});
  t.push_back({"record_miscorrection", 0x1035, record_miscorrection});
  t.push_back({"lifecycle_at_boot", seed_lifecycle_at_boot, lifecycle_at_boot});
  t.push_back({"otp_four_outstanding", seed_otp_four_outstanding, otp_four_outstanding});
  t.push_back({"crossing_reset_drops", seed_crossing_reset_drops, crossing_reset_drops});
  t.push_back({"lock_in_session", seed_lock_in_session, [](Bench &b) { lock_in_session(b, false); }});
  t.push_back({"permanent_lock_in_session", seed_permanent_lock_in_session, [](Bench &b) { lock_in_session(b, true); }});
  t.push_back({"responses_behind_nonce_draw", seed_responses_behind_nonce_draw, responses_behind_nonce_draw});
  t.push_back({"challenge_behind_response", seed_challenge_behind_response, challenge_behind_response});
  t.push_back({"advance_meets_level7", seed_advance_meets_level7, advance_meets_level7});
  t.push_back({"tap_pause_states", seed_tap_pause_states, tap_pause_states});
  t.push_back({"overrun_back_to_back", seed_overrun_back_to_back, overrun_back_to_back});
  t.push_back({"config_unmapped_reads", seed_config_unmapped_reads, config_unmapped_reads});
  t.push_back({"apply_during_transition", seed_apply_during_transition, apply_during_transition});
  t.push_back({"otp_error_on_readback", seed_otp_error_on_readback, [](Bench &b) { otp_error_in_response(b, 1); }});
  t.push_back({"otp_error_on_pass", seed_otp_error_on_pass, [](Bench &b) { otp_error_in_response(b, 2); }});
  t.push_back({"lifetime_lock_missing", seed_lifetime_lock_missing, lifetime_lock_missing});
  t.push_back({"response_while_refusing", seed_response_while_refusing, response_while_refusing});
  t.push_back({"trst_during_cmac", seed_trst_during_cmac, trst_during_cmac});
  t.push_back({"random_sessions_a", seed_random_sessions_a, random_sessions});
  t.push_back({"random_sessions_b", seed_random_sessions_b, random_sessions});
  t.push_back({"random_sessions_c", seed_random_sessions_c, random_sessions});
  for (TestCase &test : scramble_tests()) t.push_back(test);
  add_lbist_tests(t);
  add_corner_tests(t);
  add_auth_tests(t);
  add_repair_tests(t);
  for (TestCase &test : apb_tests()) t.push_back(test);
  add_mbist_tests(t);
  add_puf_tests(t);
  add_puf_session_tests(t);
  add_wrapper_tests(t);
  add_wrapper_random_tests(t);
  add_power_tests(t);
  add_stagger_tests(t);
  add_gate_stagger_tests(t);
  add_transition_repair_tests(t);
  return t;
}

void write_record_faults(std::ostream &out, unsigned rs_t) {
  const unsigned bases[3] = {kOtpTestKey, kOtpScanKey, kOtpDevice};
  for (RecordFault fault : {RecordFault::kParity, RecordFault::kCorrectable, RecordFault::kBeyond}) {
    const RecordImage image = record_fault_image(fault, rs_t);
    for (unsigned record : image.records) {
      if (fault == RecordFault::kBeyond)
        out << "uncorrectable " << rs_t << ' ' << record_hex(image.corrupted, record, rs_t) << '\n';
      else
        out << "correctable " << rs_t << ' ' << record_hex(image.corrupted, record, rs_t) << ' '
            << record_hex(image.clean, record, rs_t) << '\n';
      write_decode(out, rs_t, get_record(image.corrupted, bases[record], rs_t));
    }
  }
  const RecordImage image = neighbour_image(rs_t);
  Personality other = record_personality();
  other.device_id ^= kNeighbourIdChange;
  OtpImage neighbour = image.clean;
  put_record(neighbour, kOtpDevice, rs_encode(record_data(other, 2), rs_t));
  out << "correctable " << rs_t << ' ' << record_hex(image.corrupted, 2, rs_t) << ' '
      << record_hex(neighbour, 2, rs_t) << '\n';
  write_decode(out, rs_t, get_record(image.corrupted, kOtpDevice, rs_t));
}

void write_decode(std::ostream &out, unsigned rs_t, const std::vector<uint8_t> &received) {
  static const char digits[] = "0123456789abcdef";
  auto text = [](const std::vector<uint8_t> &bytes) {
    std::string hex;
    for (uint8_t byte : bytes) {
      hex += digits[byte >> 4];
      hex += digits[byte & 15];
    }
    return hex;
  };
  const RsDecode decoded = rs_decode(received, rs_t);
  out << "decode " << rs_t << ' ' << text(received) << ' ' << (decoded.correctable ? "corrected" : "failed")
      << ' ' << text(decoded.codeword) << '\n';
}

}  // namespace bfs
