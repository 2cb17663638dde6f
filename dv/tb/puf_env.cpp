#include "puf_env.h"

#include <algorithm>
#include <cstdio>

#include "apb_model.h"

namespace bfs {

namespace {

constexpr uint32_t kDoneIrq = 1u << kIrqDone;
constexpr uint32_t kErrorIrq = 1u << kIrqError;
constexpr uint32_t kAbortDoneIrq = 1u << kIrqAbortDone;

// status bits of the session wait, in STATUS_LO
constexpr unsigned kLoTransitionBusy = 10;
constexpr unsigned kLoMode = 16;

constexpr uint64_t kPollCycles = 128;
// enrollment from the commit of mode 6 to its end, as the specification bounds it
constexpr uint64_t kEnrollLimit = 8000;

bool in_puf_area(unsigned address) { return address >= kOtpPufBase && address <= kOtpPufLast; }

unsigned bank_address(unsigned word) { return kApbBank + 4 * word; }

std::string hex_word(uint32_t value) {
  char text[16];
  std::snprintf(text, sizeof text, "0x%08x", value);
  return text;
}

std::string address_text(unsigned address) {
  char text[16];
  std::snprintf(text, sizeof text, "0x%03x", address);
  return text;
}

}  // namespace

PufEnv::PufEnv(Bench &bench) : b(bench), geometry(bench.config.puf()) {
  if (!geometry.valid())
    b.fail("PUF_REPEAT " + std::to_string(geometry.repeat) + " does not fit a slot at RS_T " +
           std::to_string(geometry.rs_t));
}

// macro

void PufEnv::die(uint64_t die_seed) { b.puf.load(die_seed); }

void PufEnv::noise(double read_to_read_rate, uint64_t noise_seed) {
  b.puf.set_rate(read_to_read_rate);
  b.puf.noise_seed(noise_seed);
}

void PufEnv::unstable(unsigned cells, uint64_t seed) { b.puf.add_unstable(cells, seed); }

void PufEnv::port(unsigned latency, double ready_probability) {
  b.puf.latency = latency;
  b.puf.ready_probability = ready_probability;
}

// images

PufEnrollment PufEnv::model_enrollment(uint64_t secret_seed) const {
  std::mt19937_64 draw(secret_seed);
  PufSecret secret{};
  for (auto &byte : secret) byte = uint8_t(draw());
  const std::vector<uint32_t> reads(b.puf.nominal.begin(), b.puf.nominal.end());
  return puf_enroll(geometry, secret, reads);
}

OtpImage PufEnv::blank_image(unsigned lifecycle) const {
  Personality p = b.model.personality();
  p.base_lifecycle = lifecycle;
  return build_otp(p, b.config.rs_t);
}

OtpImage PufEnv::enrolled_image(unsigned lifecycle, unsigned slot, const PufEnrollment &enrollment,
                                bool sealed) const {
  OtpImage image = blank_image(lifecycle);
  put_puf_slot(image, geometry, slot, enrollment, sealed);
  return image;
}

// boot

bool PufEnv::boot(unsigned lifecycle) { return boot(blank_image(lifecycle), lifecycle); }

bool PufEnv::boot(const OtpImage &image, unsigned lifecycle) {
  lifecycle_ = lifecycle;
  Personality p = b.model.personality();
  p.base_lifecycle = lifecycle;
  b.model = BfsModel(b.config, p);
  b.power_on(image);
  if (!b.wait_boot()) return false;
  return b.check_status("after boot");
}

bool PufEnv::power_cycle() {
  const OtpImage image = b.otp.memory;
  return boot(image, lifecycle_);
}

void PufEnv::check_boot_reads(const std::string &where) {
  const std::vector<PufRead> reads = b.puf.since_reset();
  std::vector<unsigned> expected;
  if (b.model.puf.boot_slot >= 0 && b.model.puf.outcome != kPufTwoSealed) expected = puf_reconstruction_order(geometry);
  if (reads.size() != expected.size()) {
    b.fail(where + ": " + std::to_string(reads.size()) + " PUF reads at boot, expected " +
           std::to_string(expected.size()));
    return;
  }
  for (size_t n = 0; n < reads.size(); n++)
    if (reads[n].address != expected[n]) {
      b.fail(where + ": PUF read " + std::to_string(n) + " of word " + std::to_string(reads[n].address) +
             ", expected word " + std::to_string(expected[n]));
      return;
    }
}

// registers

uint32_t PufEnv::apb_read(unsigned address) {
  b.run_until([&] { return !b.apb.busy(); }, 100);
  b.apb_start(false, address, 0, 0, 0xF);
  if (!b.run_until([&] { return !b.apb.busy(); }, 200)) b.fail("APB read of " + hex_word(address) + " never ended");
  if (b.apb.result.error) b.fail("APB read of " + hex_word(address) + " refused");
  return b.apb.result.data;
}

bool PufEnv::apb_write(unsigned address, uint32_t data) {
  b.run_until([&] { return !b.apb.busy(); }, 100);
  b.apb_start(true, address, data, 0, 0xF);
  if (!b.run_until([&] { return !b.apb.busy(); }, 200)) b.fail("APB write of " + hex_word(address) + " never ended");
  return !b.apb.result.error;
}

uint32_t PufEnv::read_puf_status() { return apb_read(kApbPufStatus); }

bool PufEnv::read_puf_status_tap(uint32_t &word) { return b.config_read(kCfgPufStatus, word); }

void PufEnv::check_puf_status(const std::string &where, bool tap) {
  const uint32_t seen = read_puf_status();
  const uint32_t expected = b.model.puf_status_word(b.key_port.valid());
  const std::string diff = puf_status_diff(expected, seen);
  if (!diff.empty()) b.fail(where + ": " + diff);
  if (!tap) return;
  uint32_t word = 0;
  if (!read_puf_status_tap(word)) return;
  const uint32_t tap_expected = b.model.puf_status_word(b.key_port.valid());
  const std::string tap_diff = puf_status_diff(tap_expected, word);
  if (!tap_diff.empty()) b.fail(where + ": over CONFIG " + tap_diff);
}

void PufEnv::check_status_bits(const std::string &where) {
  const uint32_t high = apb_read(kApbStatusHi);
  const uint32_t fault = apb_read(kApbFault);
  const PufModel &m = b.model.puf;
  b.check(bool((high >> (kStatusPufFault - 32)) & 1) == m.fault, where + ": puf_fault in STATUS");
  b.check(bool((high >> (kStatusPufKeyLoaded - 32)) & 1) == m.key_loaded, where + ": puf_key_loaded in STATUS");
  b.check(bool((high >> (kStatusPufEnrolling - 32)) & 1) == m.enrolling, where + ": puf_enrolling in STATUS");
  b.check(bool((fault >> kFaultPuf) & 1) == m.fault, where + ": FAULT bit 6 " + std::to_string((fault >> kFaultPuf) & 1));
  b.check(bool(b.top->alarm_o) == b.model.alarm, where + ": alarm_o " + std::to_string(b.top->alarm_o));
}

// otp

void PufEnv::check_slot(const std::string &where, unsigned slot, const PufEnrollment &enrollment, bool sealed) {
  OtpImage expected{};
  put_puf_slot(expected, geometry, slot, enrollment, sealed);
  const unsigned base = PufGeometry::slot_base(slot);
  for (unsigned w = 0; w < kPufSlotWords; w++) {
    const uint32_t seen = b.otp.memory[base + w];
    if (seen != expected[base + w]) {
      b.fail(where + ": OTP word " + address_text(base + w) + " " + hex_word(seen) + ", model " +
             hex_word(expected[base + w]));
      return;
    }
  }
}

void PufEnv::check_slot_blank(const std::string &where, unsigned slot) {
  const unsigned base = PufGeometry::slot_base(slot);
  for (unsigned w = 0; w < kPufSlotWords; w++)
    if (b.otp.memory[base + w]) {
      b.fail(where + ": OTP word " + address_text(base + w) + " programmed in slot " + std::to_string(slot));
      return;
    }
}

void PufEnv::check_otp_outside_puf(const std::string &where, const OtpImage &before, bool tap) {
  for (unsigned a = 0; a < kOtpWords; a++) {
    if (in_puf_area(a)) continue;
    if (tap && a >= kOtpLog && a < kOtpLog + 4) continue;
    if (b.otp.memory[a] != before[a])
      b.fail(where + ": OTP word " + address_text(a) + " changed to " + hex_word(b.otp.memory[a]));
  }
}

// key port

void PufEnv::check_key_port(const std::string &where, uint64_t limit) {
  if (!b.run_until([&] { return b.pins.mission(); }, limit)) {
    b.fail(where + ": the block did not reach mission");
    return;
  }
  // the converse check of the key port looks three cycles ahead
  b.run(4);
  const bool expected = b.model.puf.key_loaded && b.model.lifecycle != kLcReturned;
  if (bool(b.top->device_key_valid_o) != expected) {
    b.fail(where + ": device_key_valid_o " + std::to_string(b.top->device_key_valid_o) + " in mission, model " +
           std::to_string(expected));
    return;
  }
  const AesKey seen = b.device_key();
  const AesKey model = expected ? b.model.puf.key : AesKey{};
  b.check(seen == model, where + ": device_key_o " + hex(seen) + ", model " + hex(model));
}

// sessions

uint64_t PufEnv::session_budget() const {
  // entry and exit flush at the slow rate, the enrollment bound and room for a stalled macro
  return kEnrollLimit * 4 + 2 * uint64_t(b.config.flush_length()) * b.config.shift_div + 20000;
}

void PufEnv::begin_session(bool cpu) {
  last = EnrollRecord{};
  last.cpu = cpu;
  last.entropy_mark = b.entropy.taken.size();
  last.puf_mark = b.puf.reads;
  last.otp_mark = b.otp.events.size();
  last.otp_before = b.otp.memory;
  last.inputs.lifecycle = b.model.lifecycle;
  b.model.puf.enrolling = true;
  if (b.key_port.expected() != KeyPortChecker::Expect::kLoaded) b.key_port.expect_pending();
}

bool PufEnv::cpu_enroll(const std::string &where) {
  if (!apb_write(bank_address(kCfgMode), kModeEnroll)) {
    b.fail(where + ": CPU bank write refused");
    return false;
  }
  apb_write(kApbIrqStatus, 0xF);
  begin_session(true);
  apb_write(kApbCommand, kCommandRun);
  last.start = b.cycle;
  if (!wait_session(where, true)) return false;
  finish_session(where);
  return true;
}

bool PufEnv::tap_enroll(unsigned level, const std::string &where) {
  b.config_write(kCfgMode, kModeEnroll);
  b.model.config_write(kCfgMode, kModeEnroll);
  // the nonce's entropy words are drawn before the session starts
  if (!b.authenticate(level)) return false;
  const BfsModel::Entry entry = b.model.entry();
  if (!entry.opens) {
    b.fail(where + ": the model refuses the enrollment entry");
    return false;
  }
  b.model.opened(entry);
  begin_session(false);
  last.start = b.last_update;
  if (!wait_session(where, false)) return false;
  if (b.model.mode == kModeEnroll) b.model.mode = kModeMission;
  b.model.flush_passed();
  finish_session(where);
  return true;
}

bool PufEnv::wait_session(const std::string &where, bool cpu) {
  const uint64_t deadline = b.cycle + session_budget();
  uint64_t next_poll = b.cycle + kPollCycles;
  bool started = false;
  while (b.cycle < deadline) {
    if (!last.aborted && during_session && during_session(*this)) last.aborted = true;
    if (b.cycle >= next_poll) {
      next_poll = b.cycle + kPollCycles;
      if (cpu) {
        last.irq = apb_read(kApbIrqStatus);
        const bool ended = last.aborted ? (last.irq & kAbortDoneIrq) : (last.irq & (kDoneIrq | kErrorIrq));
        if (ended) {
          last.ended = true;
          break;
        }
      } else {
        const uint32_t low = apb_read(kApbStatusLo);
        const uint32_t high = apb_read(kApbStatusHi);
        const unsigned mode = (low >> kLoMode) & 7;
        const bool busy = (low >> kLoTransitionBusy) & 1;
        const bool enrolling = (high >> (kStatusPufEnrolling - 32)) & 1;
        started = started || mode == kModeEnroll || busy || enrolling;
        if (started && mode != kModeEnroll && !busy && !enrolling) {
          last.ended = true;
          break;
        }
      }
      continue;
    }
    b.run(1);
  }
  last.end = b.cycle;
  if (last.ended) return true;
  b.fail(where + ": enrollment session did not end within " + std::to_string(session_budget()) + " cycles, " +
         b.read_status().describe());
  b.model.puf.enrolling = false;
  return false;
}

void PufEnv::finish_session(const std::string &where) {
  PufModel &m = b.model.puf;
  last.inputs.entropy.assign(b.entropy.taken.begin() + long(last.entropy_mark), b.entropy.taken.end());
  last.reads = b.puf.since(last.puf_mark);
  last.inputs.reads = last.reads;
  last.inputs.otp = last.otp_before;
  last.inputs.lifecycle_at_seal = lifecycle_at_seal >= 0 ? unsigned(lifecycle_at_seal) : last.inputs.lifecycle;
  for (size_t n = last.otp_mark; n < b.otp.events.size(); n++) {
    const OtpAgent::Event &e = b.otp.events[n];
    if (!e.response && e.write && in_puf_area(e.addr)) last.programs.push_back({e.addr, e.wdata});
  }

  if (last.aborted) {
    // slot states from what the macro holds; a slot that took a program is torn unless its seal took
    std::array<unsigned, kPufSlots> slots = m.slots;
    bool seal_accepted = false;
    for (const auto &program : last.programs) {
      const unsigned slot = (program.first - kOtpPufBase) / kPufSlotWords;
      if ((program.first - kOtpPufBase) % kPufSlotWords == kPufSealWord) seal_accepted = true;
      slots[slot] = puf_slot_sealed(b.otp.memory, slot) ? kPufSlotSealed : kPufSlotTorn;
    }
    last.expected.status = kEnrollAborted;
    last.expected.slots = slots;
    m.aborted(slots, seal_accepted);
  } else {
    last.expected = m.enroll(last.inputs);
    if (!last.expected.note.empty()) b.fail(where + ": " + last.expected.note);
    m.enrolled(last.expected);
    if (last.expected.entropy_alarm) {
      b.model.entropy_alarm = true;
      b.model.alarm = true;
    }
  }
  m.enrolling = false;
  if (m.key_loaded)
    b.key_port.expect_key(b, m.key);
  else
    b.key_port.expect_none(b);

  if (!last.aborted) {
    // programs of the PUF area in order
    const auto &expected = last.expected.programs;
    if (last.programs.size() != expected.size())
      b.fail(where + ": " + std::to_string(last.programs.size()) + " programs of the PUF area, model " +
             std::to_string(expected.size()));
    for (size_t n = 0; n < std::min(last.programs.size(), expected.size()); n++)
      if (last.programs[n] != expected[n]) {
        b.fail(where + ": program " + std::to_string(n) + " of " + address_text(last.programs[n].first) + " with " +
               hex_word(last.programs[n].second) + ", model " + address_text(expected[n].first) + " with " +
               hex_word(expected[n].second));
        break;
      }

    // PUF reads: helper words in order, then the check reconstruction's order
    std::vector<unsigned> order;
    if (!last.expected.programs.empty())
      for (unsigned i = 0; i < geometry.helper_words(); i++) order.push_back(i);
    if (last.expected.check_ran)
      for (unsigned i : puf_reconstruction_order(geometry)) order.push_back(i);
    bool same = last.reads.size() == order.size();
    for (size_t n = 0; same && n < order.size(); n++) same = last.reads[n].address == order[n];
    if (!same) b.fail(where + ": " + std::to_string(last.reads.size()) + " PUF reads not in the specified order");

    // the slot as the model programs it
    if (last.expected.slot >= 0 && !last.expected.programs.empty())
      check_slot(where, unsigned(last.expected.slot), last.expected.enrollment,
                 last.expected.status == kEnrollDone);
  }
  check_otp_outside_puf(where, last.otp_before, !last.cpu);

  if (last.cpu) {
    last.irq = apb_read(kApbIrqStatus);
    if (last.aborted)
      b.check((last.irq & kAbortDoneIrq) && !(last.irq & (kDoneIrq | kErrorIrq)),
              where + ": interrupt status " + hex_word(last.irq) + " after an abort");
    else
      b.check((last.irq & kDoneIrq) && !(last.irq & kErrorIrq), where + ": interrupt status " + hex_word(last.irq));
  }
  last.puf_status = read_puf_status();
  b.check(PufStatus::decode(last.puf_status).enroll_status == last.expected.status,
          where + ": enrollment status " + std::to_string(PufStatus::decode(last.puf_status).enroll_status) +
              ", model " + std::to_string(last.expected.status));
  check_key_port(where);
  check_puf_status(where, !last.cpu);
  check_status_bits(where);
}

}  // namespace bfs
