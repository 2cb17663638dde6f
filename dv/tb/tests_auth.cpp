#include <cstdio>
#include <limits>
#include <memory>
#include <string>
#include <vector>

#include "apb_bench.h"
#include "tests.h"

namespace bfs {

namespace {

constexpr uint64_t seed_refused_level_kills_nonce = 0xA0C4E001;
constexpr uint64_t seed_owned_challenge_kills_nonce = 0xA0C4E002;
constexpr uint64_t seed_early_response = 0xA0C4E003;
constexpr uint64_t seed_early_response_wrong_tag = 0xA0C4E004;
constexpr uint64_t seed_nonce_entropy_repeat = 0xA0C4E005;
constexpr uint64_t seed_nonce_replay_after_rst = 0xA0C4E006;
constexpr uint64_t seed_trst_during_draw = 0xA0C4E007;
constexpr uint64_t seed_challenge_during_draw = 0xA0C4E008;
constexpr uint64_t seed_advance_during_draw = 0xA0C4E009;
constexpr uint64_t seed_rst_during_draw = 0xA0C4E00A;
constexpr uint64_t seed_trst_with_waiting_response = 0xA0C4E00B;
constexpr uint64_t seed_advance_with_waiting_response = 0xA0C4E00C;
constexpr uint64_t lbist_seed_value = 0x0F1E2D3C4B5A6978ull;

// entropy words of the scripted nonces
constexpr uint32_t word_a_first = 0xA1A1F00D;
constexpr uint32_t word_a_second = 0xA2A2F00D;
constexpr uint32_t word_b_first = 0xB1B1F00D;
constexpr uint32_t word_b_second = 0xB2B2F00D;

constexpr uint64_t never = std::numeric_limits<uint64_t>::max();

// OTP of the timing cases: programs in 32 cycles, reads in 8, always ready
void fast_otp(Bench &b) {
  b.otp.ready_probability = 1.0;
  b.otp.read_latency = 8;
  b.otp.program_latency = 32;
}

AesBlock tag_for(const Bench &b, const AesBlock &nonce, unsigned level) {
  return expected_response(b.model.personality().test_key, nonce, b.model.loaded().device_id, level);
}

// STATUS shows the snapshot taken at the scan before
bool tap_status(Bench &b, const std::string &where, bool refusal = false) {
  b.read_status();
  StatusMask mask;
  mask.refusal = refusal;
  return b.check_status(where, mask);
}

// a nonce issued and left unanswered
bool live_nonce(Bench &b, unsigned level, Challenge &now, const std::string &where) {
  const Challenge before = b.request_challenge(level);
  if (!b.poll_challenge(before.serial, now)) {
    b.fail(where + ": no nonce: " + b.read_status().describe());
    return false;
  }
  b.check(now.nonce == b.model.nonce(), where + ": nonce " + hex(now.nonce) + " expected " + hex(b.model.nonce()));
  b.check(now.serial == b.model.nonce_serial(), where + ": serial " + std::to_string(now.serial) + " expected " +
                                                     std::to_string(b.model.nonce_serial()));
  return true;
}

// the nonce that a level 1 challenge taken now would draw from these words
AesBlock predict_nonce(const Bench &b, unsigned level, const std::vector<uint32_t> &words) {
  BfsModel future = b.model;
  future.challenge(level);
  for (uint32_t word : words)
    if (future.entropy_word(word)) return future.nonce();
  return AesBlock{};
}

// a program response of the word seen since the event index
bool otp_programmed(const Bench &b, size_t from, unsigned address) {
  for (size_t i = from; i < b.otp.events.size(); i++) {
    const auto &e = b.otp.events[i];
    if (e.response && e.write && e.addr == address) return true;
  }
  return false;
}

bool slot_bits(const Bench &b, unsigned slot, bool &attempt, bool &pass) {
  const uint32_t word = b.otp.memory[log_word(slot)];
  attempt = word & attempt_bit(slot);
  pass = word & pass_bit(slot);
  return attempt;
}

// A live nonce, then a challenge refused for its level, then the tag of the
// old nonce. The refused challenge kills the nonce, so the RESPONSE fails and
// counts as one attempt. Every level runs in a power cycle of its own.
void refused_level_kills_nonce(Bench &b) {
  for (unsigned level : {4u, 5u, 6u}) {
    const std::string where = "level " + std::to_string(level);
    if (!boot(b, kLcManufacturing)) return;
    Challenge live;
    if (!live_nonce(b, kLevelLbist, live, where)) return;
    const AesBlock tag = tag_for(b, live.nonce, kLevelLbist);
    const unsigned slot = b.model.log.next_slot;

    b.request_challenge(level);
    b.check(b.model.refusal == kRefuseNotAllowed, where + ": model does not refuse the level");
    b.run(200);
    const Challenge first = b.read_challenge();
    const Challenge second = b.read_challenge();
    b.check(!first.valid && !second.valid, where + ": nonce still valid after the refused challenge, serial " +
                                               std::to_string(second.serial));
    tap_status(b, where + ": refused challenge", true);

    b.send_response(tag);
    b.check(!b.model.response(tag).pass, where + ": model passes the old nonce");
    b.run(800);
    const Status seen = b.read_status();
    bool attempt = false, pass = false;
    slot_bits(b, slot, attempt, pass);
    std::printf("  [%s] %s: captures valid %d %d serial %u, response power_fails %u granted %d pass bit %d\n",
                b.name.c_str(), where.c_str(), first.valid, second.valid, second.serial, seen.power_fails,
                seen.granted, pass);
    b.check(attempt && !pass, where + ": attempt log of slot " + std::to_string(slot));
    tap_status(b, where + ": response to the killed nonce", true);
  }
}

// A challenge refused with REFUSE_OWNED in a CPU run kills the live nonce, so
// the nonce of before the run does not grant after it.
void owned_challenge_kills_nonce(Bench &b) {
  ApbEnv env(b);
  if (!env.boot(kLcManufacturing)) return;
  env.setup_lbist({lbist_seed_value, lbist_seed_value ^ 0xFFFF}, {40, 40}, {}, session_length(b));
  env.write(kApbIrqEnable, kIrqAll, "enable all");
  Challenge live;
  if (!live_nonce(b, kLevelLbist, live, "before the run")) return;
  const AesBlock tag = tag_for(b, live.nonce, kLevelLbist);
  const unsigned slot = b.model.log.next_slot;

  env.clear_irq();
  if (!env.start_run()) return b.fail("model refuses a run with a live nonce");
  if (!b.run_until([&] { return env.lbist.committed(); }, b.config.flush_length() + 2000))
    return b.fail("run did not start");
  b.request_challenge(kLevelLbist);
  b.check(b.model.refusal == kRefuseOwned, "model does not refuse the challenge as owned");
  b.run(200);
  const Challenge during = b.read_challenge();
  b.check(!b.read_challenge().valid && !during.valid, "nonce valid after the challenge refused in the run");
  tap_status(b, "challenge refused in the run", true);
  env.finish_run("run with a refused challenge");

  const Challenge after = b.read_challenge();
  b.check(!after.valid, "nonce valid after the run");
  b.send_response(tag);
  b.check(!b.model.response(tag).pass, "model passes the nonce of before the run");
  b.run(800);
  const Status seen = b.read_status();
  bool attempt = false, pass = false;
  slot_bits(b, slot, attempt, pass);
  std::printf("  [%s] after the run: capture valid %d serial %u, response power_fails %u granted %d pass bit %d\n",
              b.name.c_str(), after.valid, after.serial, seen.power_fails, seen.granted, pass);
  b.check(attempt && !pass, "attempt log of slot " + std::to_string(slot));
  tap_status(b, "response after the run", true);
  env.check_status("response after the run");
}

struct EarlyCase {
  uint64_t delay = 0;
  bool correct = true;
  // otp_req_ready low for this many cycles from the issue of the nonce
  uint64_t otp_hold = 0;
  // the TAP bank holds an LBIST run, so a grant starts it
  bool open = false;
};

// A live nonce, entropy stalled, a level 1 challenge, then a RESPONSE whose tag
// is computed over the nonce that the held words will make. The words come
// delay cycles after the RESPONSE update, and the CMACs of the nonce follow.
// The RESPONSE waits behind the draw and then for the CMACs, so it is checked
// against the new nonce whatever the OTP latency.
void early_response(Bench &b, const EarlyCase &c) {
  const std::string where = std::string(c.correct ? "tag" : "wrong tag") + " with entropy " +
                            std::to_string(c.delay) + " cycles after the update" +
                            (c.otp_hold ? ", otp held " + std::to_string(c.otp_hold) : "");
  if (!boot(b, kLcManufacturing)) return;
  fast_otp(b);
  b.entropy.valid_probability = 1.0;
  if (c.open) {
    b.config_write(kCfgLbist, 1);
    b.model.config_write(kCfgLbist, 1);
    const std::vector<std::pair<unsigned, uint32_t>> run = {
        {kCfgSeedBase, uint32_t(lbist_seed_value)},
        {kCfgSeedBase + 1, uint32_t(lbist_seed_value >> 32)},
        {kCfgCountBase, 4},
        {kCfgScan, session_length(b) | (b.config.min_fill() << 16)},
        {kCfgMode, kModeLbist}};
    for (const auto &[address, data] : run) {
      b.config_write(address, data);
      b.model.config_write(address, data);
    }
  }
  Challenge live;
  if (!live_nonce(b, kLevelLbist, live, where)) return;
  b.entropy.stall_until = never;
  const std::vector<uint32_t> words = b.entropy.offer(b, {word_a_first, word_a_second});
  const AesBlock predicted = predict_nonce(b, kLevelLbist, words);
  const unsigned slot = b.model.log.next_slot;

  b.request_challenge(kLevelLbist);
  b.run(100);
  AesBlock tag = tag_for(b, predicted, kLevelLbist);
  if (!c.correct) tag[15] ^= 1;

  // the stall ends a fixed time after the RESPONSE update
  const uint64_t mark = b.last_update;
  auto issued = std::make_shared<uint64_t>(0);
  b.drivers.push_back([&b, &c, mark, issued] {
    if (b.entropy.stall_until == never && b.last_update != mark) b.entropy.stall_until = b.last_update + c.delay;
    if (!*issued && b.model.nonce_live()) {
      *issued = b.cycle;
      if (c.otp_hold) b.otp.ready_probability = 0;
    }
    if (c.otp_hold && *issued && b.cycle == *issued + c.otp_hold) b.otp.ready_probability = 1.0;
  });
  b.send_response(tag);
  const uint64_t update = b.last_update;
  const bool drawn = b.run_until([&] { return b.model.nonce_live(); }, c.delay + 4000);
  if (!drawn) {
    b.drivers.pop_back();
    return b.fail(where + ": no nonce drawn");
  }
  b.check(b.model.nonce() == predicted, where + ": predicted nonce " + hex(predicted) + ", model " +
                                            hex(b.model.nonce()));
  std::printf("  [%s] %s: nonce %s issued %llu cycles after the update\n", b.name.c_str(), where.c_str(),
              hex(b.model.nonce()).c_str(), (unsigned long long)(*issued - update));
  const BfsModel::Attempt attempt = b.model.response(tag);
  b.check(attempt.pass == c.correct, where + ": model says the response " + (attempt.pass ? "passes" : "fails"));
  const uint64_t rise_before = b.pins.last_quiesce_rise;
  if (c.open) b.pins.close();
  b.run(1500 + c.otp_hold);
  b.drivers.pop_back();

  const Challenge capture = b.read_challenge();
  const Status seen = b.read_status();
  bool attempt_bit_set = false, pass = false;
  slot_bits(b, slot, attempt_bit_set, pass);
  std::printf("  [%s] %s: serial %u valid %d, power_fails %u, granted %d, pass bit %d\n", b.name.c_str(),
              where.c_str(), capture.serial, capture.valid, seen.power_fails, seen.granted, pass);
  b.check(attempt_bit_set && pass == c.correct, where + ": attempt log of slot " + std::to_string(slot));
  b.check(!capture.valid, where + ": nonce still valid after the response");

  if (c.open && attempt.pass) {
    if (!b.run_until([&] { return b.pins.last_quiesce_rise != rise_before; }, 4000))
      return b.fail(where + ": the grant started no run: " + b.read_status().describe());
    const uint64_t rise = b.pins.last_quiesce_rise;
    b.model.opened(b.model.entry());
    if (!b.run_until([&] { return b.pins.last_quiesce_fall > rise; }, 400000)) return b.fail(where + ": run did not end");
    b.model.lbist_finished(false, 0);
    b.model.flush_passed();
    b.run(200);
    tap_status(b, where + ": after the run");
    b.config_op(kCfgOpAbort, 0, 0);
    b.model.abort();
    b.run(b.config.abort_to_mission_limit() + 100);
  }
  tap_status(b, where + ": end");
}

void early_response_sweep(Bench &b) {
  for (uint64_t delay : {20, 60, 110, 170, 260, 420}) {
    early_response(b, EarlyCase{delay, true, 0, delay == 420});
    if (b.errors) return;
  }
  early_response(b, EarlyCase{20, true, 100, false});
}

void early_response_wrong_tag(Bench &b) {
  for (uint64_t delay : {20, 170, 420}) {
    early_response(b, EarlyCase{delay, false, 0, false});
    if (b.errors) return;
  }
}

// After a first nonce the source offers the words of a nonce A, then of B,
// then A again. Every captured nonce differs from every earlier one, and the
// tag of the first scripted nonce, sent while the last is live, fails.
void nonce_entropy_repeat(Bench &b) {
  if (!boot(b, kLcManufacturing)) return;
  b.entropy.valid_probability = 1.0;
  Challenge first;
  if (!live_nonce(b, kLevelLbist, first, "first nonce")) return;

  // a word already raised opens A; four words so that A and B are whole nonces at any width
  std::vector<uint32_t> order = b.entropy.offer(b, {});
  const uint32_t a0 = order.empty() ? word_a_first : order.front();
  const uint32_t a1 = a0 == word_a_second ? ~word_a_second : word_a_second;
  const uint32_t b0 = word_b_first;
  const uint32_t b1 = a0 == word_b_second ? ~word_b_second : word_b_second;
  std::vector<uint32_t> words = {a0, a1, a0, a1, b0, b1, b0, b1, a0, a1, a0, a1};
  if (!order.empty()) words.erase(words.begin());
  b.entropy.offer(b, words);
  const size_t scripted = 12;
  const size_t mark = b.entropy.taken.size();

  std::vector<Challenge> seen{first};
  std::vector<AesBlock> tags{tag_for(b, first.nonce, kLevelLbist)};
  while (b.entropy.taken.size() - mark < scripted && seen.size() < 10) {
    Challenge now;
    if (!live_nonce(b, kLevelLbist, now, "nonce " + std::to_string(seen.size() + 1))) return;
    for (size_t i = 0; i < seen.size(); i++)
      b.check(now.nonce != seen[i].nonce, "serial " + std::to_string(now.serial) + " repeats the nonce of serial " +
                                              std::to_string(seen[i].serial) + ": " + hex(now.nonce));
    std::printf("  [%s] serial %u nonce %s\n", b.name.c_str(), now.serial, hex(now.nonce).c_str());
    seen.push_back(now);
    tags.push_back(tag_for(b, now.nonce, kLevelLbist));
  }
  b.check(b.entropy.taken.size() - mark == scripted, "scripted words taken: " +
                                                         std::to_string(b.entropy.taken.size() - mark));

  // the recorded tag of the first scripted nonce against the last
  const unsigned slot = b.model.log.next_slot;
  b.send_response(tags[1]);
  b.check(!b.model.response(tags[1]).pass, "model passes a replayed tag");
  b.run(800);
  const Status status = b.read_status();
  bool attempt = false, pass = false;
  slot_bits(b, slot, attempt, pass);
  std::printf("  [%s] tag of serial %u sent for serial %u: power_fails %u, granted %d, pass bit %d\n",
              b.name.c_str(), seen[1].serial, seen.back().serial, status.power_fails, status.granted, pass);
  b.check(attempt && !pass, "attempt log of slot " + std::to_string(slot));
  tap_status(b, "after the replayed tag");
}

// A nonce answered by a RESPONSE spends its slot, so the same entropy words
// after rst_n make another nonce and the recorded tag fails.
void nonce_replay_after_rst(Bench &b) {
  if (!boot(b, kLcManufacturing)) return;
  b.entropy.valid_probability = 1.0;
  AesBlock recorded{};
  Challenge answered;
  for (int round = 0; round < 2; round++) {
    const std::string where = round ? "after rst_n" : "first power cycle";
    b.assert_rst();
    b.entropy.offer(b, {word_a_first, word_a_second, word_a_first, word_a_second});
    b.run(20);
    b.release_rst();
    if (!b.wait_boot()) return;
    Challenge now;
    if (!live_nonce(b, kLevelLbist, now, where)) return;
    const unsigned slot = b.model.log.next_slot;
    std::printf("  [%s] %s: serial %u nonce %s slot %u\n", b.name.c_str(), where.c_str(), now.serial,
                hex(now.nonce).c_str(), slot);
    if (round == 0) {
      recorded = tag_for(b, now.nonce, kLevelLbist);
      answered = now;
    } else {
      b.check(now.nonce != answered.nonce, "the answered nonce is issued again after rst_n");
    }
    b.send_response(recorded);
    b.check(b.model.response(recorded).pass == (round == 0), where + ": model verdict");
    b.run(800);
    const Status seen = b.read_status();
    bool attempt = false, pass = false;
    slot_bits(b, slot, attempt, pass);
    std::printf("  [%s] %s: recorded tag gives power_fails %u, granted %d, pass bit %d\n", b.name.c_str(),
                where.c_str(), seen.power_fails, seen.granted, pass);
    b.check(attempt && pass == (round == 0), where + ": attempt log of slot " + std::to_string(slot));
    tap_status(b, where + ": after the recorded tag");
  }
}

// CHALLENGE scans after a reset or a second challenge: none may show a nonce
// valid, and each shows the serial of the model
void captures_invalid(Bench &b, unsigned scans, const std::string &where) {
  for (unsigned scan = 0; scan < scans; scan++) {
    const Challenge seen = b.read_challenge();
    b.check(!seen.valid, where + ": scan " + std::to_string(scan) + " shows serial " + std::to_string(seen.serial) +
                             " valid");
    b.check(seen.serial == b.model.nonce_serial(), where + ": scan " + std::to_string(scan) + " serial " +
                                                       std::to_string(seen.serial) + " expected " +
                                                       std::to_string(b.model.nonce_serial()));
  }
}

// A live nonce, then a stalled source holding the words of the next draw,
// and the level 1 tag of the nonce that those words would make
bool hold_draw(Bench &b, Challenge &live, AesBlock &tag, const std::string &where) {
  b.entropy.valid_probability = 1.0;
  if (!live_nonce(b, kLevelLbist, live, where)) return false;
  b.entropy.stall_until = never;
  const std::vector<uint32_t> words = b.entropy.offer(b, {word_a_first, word_a_second});
  tag = tag_for(b, predict_nonce(b, kLevelLbist, words), kLevelLbist);
  return true;
}

void no_word_taken(Bench &b, size_t taken, const std::string &where, const std::string &event) {
  b.check(b.entropy.taken.size() == taken,
          where + ": " + std::to_string(b.entropy.taken.size() - taken) + " words taken after " + event);
}

// The tag of the nonce that the ended draw would have made fails as one
// attempt and makes no grant
void ended_draw_tag_fails(Bench &b, const AesBlock &tag, size_t taken, const std::string &where,
                          const std::string &event) {
  const unsigned slot = b.model.log.next_slot;
  b.send_response(tag);
  b.check(!b.model.response(tag).pass, where + ": model passes the nonce of the ended draw");
  b.run(800);
  const Status seen = b.read_status();
  bool attempt = false, pass = false;
  slot_bits(b, slot, attempt, pass);
  std::printf("  [%s] %s: words taken after %s %zu, response power_fails %u granted %d pass bit %d\n",
              b.name.c_str(), where.c_str(), event.c_str(), b.entropy.taken.size() - taken, seen.power_fails,
              seen.granted, pass);
  b.check(attempt && !pass, where + ": attempt log of slot " + std::to_string(slot));
  tap_status(b, where + ": response to the ended draw");
}

// the next challenge gets the serial after the live nonce's
bool next_serial_follows(Bench &b, const Challenge &live, Challenge &next, const std::string &where) {
  if (!live_nonce(b, kLevelLbist, next, where + ": next challenge")) return false;
  b.check(next.serial == ((live.serial + 1) & 0xFF),
          where + ": next serial " + std::to_string(next.serial) + " after " + std::to_string(live.serial));
  return true;
}

// A live nonce, then a level 1 challenge whose draw waits for a stalled
// source, then trst_n. The reset ends the draw, so once the source resumes no
// word is taken, no CHALLENGE scan shows a nonce valid, and the tag of the
// nonce that the held words would have made fails as one attempt. The next
// challenge gets the next serial. Once with the stall ending right after the
// reset, once 400 cycles later.
void trst_during_draw(Bench &b) {
  for (uint64_t resume : {0, 400}) {
    const std::string where = "source resumed " + std::to_string(resume) + " cycles after trst_n";
    if (!boot(b, kLcManufacturing)) return;
    Challenge live;
    AesBlock tag;
    if (!hold_draw(b, live, tag, where)) return;

    b.request_challenge(kLevelLbist);
    b.run(300);
    tap_status(b, where + ": draw waits");
    b.trst();
    b.run(resume);
    const size_t taken = b.entropy.taken.size();
    b.entropy.stall_until = b.cycle;
    captures_invalid(b, 3, where);
    tap_status(b, where + ": after the reset");
    no_word_taken(b, taken, where, "the reset");

    ended_draw_tag_fails(b, tag, taken, where, "the reset");

    Challenge next;
    if (!next_serial_follows(b, live, next, where)) return;
  }
}

// A level 1 challenge whose draw waits for a stalled source, then a level 2
// challenge. The second challenge ends the first draw, so the words offered
// after it make the level 2 nonce with the next serial, and the tag of the
// level 1 nonce from the same words fails.
void challenge_during_draw(Bench &b) {
  if (!boot(b, kLcManufacturing)) return;
  b.entropy.valid_probability = 1.0;
  Challenge live;
  if (!live_nonce(b, kLevelLbist, live, "first nonce")) return;
  b.entropy.stall_until = never;
  const std::vector<uint32_t> words = b.entropy.offer(b, {word_b_first, word_b_second});
  const AesBlock first_draw = predict_nonce(b, kLevelLbist, words);
  const AesBlock tag = tag_for(b, first_draw, kLevelLbist);

  b.request_challenge(kLevelLbist);
  b.run(300);
  b.request_challenge(kLevelCompressed);
  b.run(300);
  tap_status(b, "second challenge taken");
  captures_invalid(b, 1, "second challenge taken");
  b.entropy.stall_until = b.cycle;

  Challenge now;
  if (!b.poll_challenge(live.serial, now)) return b.fail("no nonce after the second challenge");
  std::printf("  [%s] after the second challenge: serial %u level %u nonce %s, model serial %u nonce %s\n",
              b.name.c_str(), now.serial, now.level, hex(now.nonce).c_str(), b.model.nonce_serial(),
              hex(b.model.nonce()).c_str());
  b.check(now.serial == ((live.serial + 1) & 0xFF), "serial " + std::to_string(now.serial) + " after " +
                                                        std::to_string(live.serial));
  b.check(now.serial == b.model.nonce_serial(), "serial " + std::to_string(now.serial) + " expected " +
                                                    std::to_string(b.model.nonce_serial()));
  b.check(now.level == kLevelCompressed, "nonce level " + std::to_string(now.level));
  b.check(now.nonce == b.model.nonce(), "nonce " + hex(now.nonce) + " expected " + hex(b.model.nonce()));

  const unsigned slot = b.model.log.next_slot;
  b.send_response(tag);
  b.check(!b.model.response(tag).pass, "model passes the level 1 nonce of the ended draw");
  b.run(800);
  const Status seen = b.read_status();
  bool attempt = false, pass = false;
  slot_bits(b, slot, attempt, pass);
  std::printf("  [%s] tag of the ended draw: power_fails %u, granted %d, pass bit %d\n", b.name.c_str(),
              seen.power_fails, seen.granted, pass);
  b.check(attempt && !pass, "attempt log of slot " + std::to_string(slot));
  tap_status(b, "after the tag of the ended draw");
}

// A live nonce, then a level 1 challenge whose draw waits for a stalled
// source, then an APB advance to personalized. The lifecycle change ends the
// draw, so once STATUS shows the new lifecycle and the source resumes no word
// is taken, the CHALLENGE captures keep valid 0 and the old serial, and the
// tag of the nonce that the held words would have made fails as one attempt.
// The next challenge gets the next serial and the model's nonce.
void advance_during_draw(Bench &b) {
  ApbEnv env(b);
  for (uint64_t resume : {0, 400}) {
    const std::string where = "source resumed " + std::to_string(resume) + " cycles after the lifecycle change";
    if (!env.boot(kLcManufacturing)) return;
    Challenge live;
    AesBlock tag;
    if (!hold_draw(b, live, tag, where)) return;

    b.request_challenge(kLevelLbist);
    b.run(300);
    tap_status(b, where + ": draw waits");

    // the lifecycle changes when the program completes, which STATUS shows
    const size_t events = b.otp.events.size();
    env.write(kApbLcAdvance, kLcPersonalized, where + ": advance in the draw");
    if (!b.run_until([&] { return otp_programmed(b, events, kOtpAdvance); }, 2000))
      return b.fail(where + ": advance word not programmed");
    env.model.lc_programmed();
    bool changed = false;
    for (int poll = 0; poll < 40 && !changed; poll++)
      changed = ((env.access(false, kApbStatusLo).rdata >> 24) & 3) == kLcPersonalized;
    if (!changed) return b.fail(where + ": STATUS never shows the new lifecycle");
    b.run(resume);
    const size_t taken = b.entropy.taken.size();
    b.entropy.stall_until = b.cycle;
    captures_invalid(b, 3, where);
    tap_status(b, where + ": after the lifecycle change");
    env.check_status(where + ": after the lifecycle change");
    no_word_taken(b, taken, where, "the lifecycle change");

    ended_draw_tag_fails(b, tag, taken, where, "the lifecycle change");

    Challenge next;
    if (!next_serial_follows(b, live, next, where)) return;
  }
}

// A live nonce, then a level 1 challenge whose draw waits for a stalled
// source, then rst_n. The reset clears the challenge and the nonce count, so
// after boot no word is taken, CHALLENGE shows valid 0, serial 0, level 0 and
// a zero nonce, and the next challenge gets serial 1 with the model's nonce.
void rst_during_draw(Bench &b) {
  for (uint64_t resume : {0, 400}) {
    const std::string where = "source resumed " + std::to_string(resume) + " cycles after rst_n";
    if (!boot(b, kLcManufacturing)) return;
    b.entropy.valid_probability = 1.0;
    Challenge live;
    if (!live_nonce(b, kLevelLbist, live, where)) return;
    b.entropy.stall_until = never;
    b.entropy.offer(b, {word_a_first, word_a_second});

    b.request_challenge(kLevelLbist);
    b.run(300);
    tap_status(b, where + ": draw waits");
    const size_t taken = b.entropy.taken.size();
    b.assert_rst();
    b.run(20);
    b.release_rst();
    b.run(resume);
    b.entropy.stall_until = b.cycle;
    if (!b.wait_boot()) return;
    b.run(400);

    captures_invalid(b, 3, where);
    const Challenge after = b.read_challenge();
    b.check(after.level == 0 && after.nonce == AesBlock{}, where + ": capture after boot shows level " +
                                                               std::to_string(after.level) + " nonce " +
                                                               hex(after.nonce));
    tap_status(b, where + ": after boot");
    no_word_taken(b, taken, where, "the reset");
    std::printf("  [%s] %s: serial before the reset %u, after boot %u, words taken after the reset %zu\n",
                b.name.c_str(), where.c_str(), live.serial, after.serial, b.entropy.taken.size() - taken);

    Challenge next;
    if (!live_nonce(b, kLevelLbist, next, where + ": next challenge")) return;
    b.check(next.serial == 1, where + ": first serial after rst_n " + std::to_string(next.serial));
  }
}

// A live nonce, a level 1 challenge whose draw waits for a stalled source, a
// RESPONSE with the tag of the nonce that the held words would make, which
// waits on the system side, then trst_n. The reset ends the draw, so no nonce
// is ever live for the RESPONSE. It makes no grant and is either dropped
// without a slot or taken and failed as one attempt, which the test prints.
// No word is taken after the reset, and the next challenge gets the next
// serial and the model's nonce, whose slot field shows whether a slot was
// spent.
void trst_with_waiting_response(Bench &b) {
  for (uint64_t resume : {0, 400}) {
    const std::string where = "source resumed " + std::to_string(resume) + " cycles after trst_n";
    if (!boot(b, kLcManufacturing)) return;
    fast_otp(b);
    Challenge live;
    AesBlock tag;
    if (!hold_draw(b, live, tag, where)) return;
    const unsigned slot = b.model.log.next_slot;

    b.request_challenge(kLevelLbist);
    b.run(300);
    b.send_response(tag);
    b.run(300);
    bool attempt = false, pass = false;
    slot_bits(b, slot, attempt, pass);
    b.check(!attempt, where + ": attempt made while the draw waits");
    tap_status(b, where + ": response waits behind the draw");

    b.trst();
    b.run(resume);
    const size_t taken = b.entropy.taken.size();
    b.entropy.stall_until = b.cycle;
    b.run(1500);
    captures_invalid(b, 3, where);
    no_word_taken(b, taken, where, "the reset");

    slot_bits(b, slot, attempt, pass);
    b.check(!pass, where + ": pass bit of slot " + std::to_string(slot) + " programmed");
    if (attempt) b.check(!b.model.response(tag).pass, where + ": model passes the nonce of the ended draw");
    const Status seen = b.read_status();
    std::printf("  [%s] %s: response %s, attempt bit %d pass bit %d, power_fails %u, granted %d\n", b.name.c_str(),
                where.c_str(), attempt ? "taken" : "dropped", attempt, pass, seen.power_fails, seen.granted);
    b.check(!seen.granted, where + ": grant after the reset");
    tap_status(b, where + ": after the reset");

    Challenge next;
    if (!next_serial_follows(b, live, next, where)) return;
    b.check(next.nonce[8] == (attempt ? slot + 1 : slot), where + ": slot field " + std::to_string(next.nonce[8]));
  }
}

// As trst_with_waiting_response, with an APB advance to personalized in
// place of trst_n. No reset voids the RESPONSE, so once the change has ended
// the draw it is checked against no nonce and fails as one attempt.
void advance_with_waiting_response(Bench &b) {
  ApbEnv env(b);
  for (uint64_t resume : {0, 400}) {
    const std::string where = "source resumed " + std::to_string(resume) + " cycles after the lifecycle change";
    if (!env.boot(kLcManufacturing)) return;
    fast_otp(b);
    Challenge live;
    AesBlock tag;
    if (!hold_draw(b, live, tag, where)) return;
    const unsigned slot = b.model.log.next_slot;

    b.request_challenge(kLevelLbist);
    b.run(300);
    b.send_response(tag);
    b.run(300);
    bool attempt = false, pass = false;
    slot_bits(b, slot, attempt, pass);
    b.check(!attempt, where + ": attempt made while the draw waits");

    const size_t events = b.otp.events.size();
    env.write(kApbLcAdvance, kLcPersonalized, where + ": advance in the draw");
    if (!b.run_until([&] { return otp_programmed(b, events, kOtpAdvance); }, 2000))
      return b.fail(where + ": advance word not programmed");
    env.model.lc_programmed();
    b.check(!b.model.response(tag).pass, where + ": model passes the nonce of the ended draw");
    bool changed = false;
    for (int poll = 0; poll < 40 && !changed; poll++)
      changed = ((env.access(false, kApbStatusLo).rdata >> 24) & 3) == kLcPersonalized;
    if (!changed) return b.fail(where + ": STATUS never shows the new lifecycle");
    b.run(resume);
    const size_t taken = b.entropy.taken.size();
    b.entropy.stall_until = b.cycle;
    b.run(1500);
    captures_invalid(b, 3, where);
    no_word_taken(b, taken, where, "the lifecycle change");

    slot_bits(b, slot, attempt, pass);
    const Status seen = b.read_status();
    std::printf("  [%s] %s: attempt bit %d pass bit %d, power_fails %u, granted %d\n", b.name.c_str(),
                where.c_str(), attempt, pass, seen.power_fails, seen.granted);
    b.check(attempt && !pass, where + ": attempt log of slot " + std::to_string(slot));
    tap_status(b, where + ": after the lifecycle change");
    env.check_status(where + ": after the lifecycle change");

    Challenge next;
    if (!next_serial_follows(b, live, next, where)) return;
  }
}

}  // namespace

void add_auth_tests(std::vector<TestCase> &t) {
  t.push_back({"refused_level_kills_nonce", seed_refused_level_kills_nonce, refused_level_kills_nonce});
  t.push_back({"owned_challenge_kills_nonce", seed_owned_challenge_kills_nonce, owned_challenge_kills_nonce});
  t.push_back({"early_response", seed_early_response, early_response_sweep});
  t.push_back({"early_response_wrong_tag", seed_early_response_wrong_tag, early_response_wrong_tag});
  t.push_back({"nonce_entropy_repeat", seed_nonce_entropy_repeat, nonce_entropy_repeat});
  t.push_back({"nonce_replay_after_rst", seed_nonce_replay_after_rst, nonce_replay_after_rst});
  t.push_back({"trst_during_draw", seed_trst_during_draw, trst_during_draw});
  t.push_back({"challenge_during_draw", seed_challenge_during_draw, challenge_during_draw});
  t.push_back({"advance_during_draw", seed_advance_during_draw, advance_during_draw});
  t.push_back({"rst_during_draw", seed_rst_during_draw, rst_during_draw});
  t.push_back({"trst_with_waiting_response", seed_trst_with_waiting_response, trst_with_waiting_response});
  t.push_back({"advance_with_waiting_response", seed_advance_with_waiting_response, advance_with_waiting_response});
}

}  // namespace bfs
