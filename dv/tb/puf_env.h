#pragma once

#include <array>
#include <cstdint>
#include <functional>
#include <memory>
#include <string>
#include <vector>

#include "bench.h"
#include "puf_model.h"

namespace bfs {

// APB and CONFIG view of the PUF device key
constexpr unsigned kApbPufStatus = 0x024;
constexpr unsigned kFaultPuf = 6;
constexpr unsigned kStatusPufFault = 58;
constexpr unsigned kStatusPufKeyLoaded = 59;
constexpr unsigned kStatusPufEnrolling = 60;

// read-to-read bit error rates of the boot tests
constexpr double kPufRateQuiet = 0.0;
constexpr double kPufRateHalf = 0.05;
constexpr double kPufRateSpec = 0.10;

// one enrollment session as the ports saw it, and the model's verdict on it
struct EnrollRecord {
  bool ended = false;
  bool aborted = false;
  bool cpu = false;
  uint32_t irq = 0;
  uint32_t puf_status = 0;
  // session start (COMMAND write or RESPONSE update) and the cycle its end was seen
  uint64_t start = 0;
  uint64_t end = 0;
  // marks into the agents' logs at the start
  size_t entropy_mark = 0;
  uint64_t puf_mark = 0;
  size_t otp_mark = 0;
  OtpImage otp_before{};
  EnrollInputs inputs;
  EnrollResult expected;
  // OTP programs of the PUF area and PUF reads of the session, in order
  std::vector<std::pair<unsigned, uint32_t>> programs;
  std::vector<PufRead> reads;
};

// PUF macro, OTP slots, enrollment sessions and the key port of one bench
class PufEnv {
 public:
  explicit PufEnv(Bench &bench);

  Bench &b;
  PufGeometry geometry;
  EnrollRecord last;

  // PUF macro controls; the die sets the nominal cells, noise the per-read flips
  void die(uint64_t die_seed);
  void noise(double read_to_read_rate, uint64_t noise_seed);
  void unstable(unsigned cells, uint64_t seed);
  void port(unsigned latency, double ready_probability);
  PufAgent &agent() { return b.puf; }

  // Enrollment made by the model from the macro's nominal cells and a secret drawn from
  // secret_seed, and an OTP image holding it in a slot. Boot tests use these, so they need no
  // enrollment session.
  PufEnrollment model_enrollment(uint64_t secret_seed) const;
  OtpImage enrolled_image(unsigned lifecycle, unsigned slot, const PufEnrollment &enrollment,
                          bool sealed = true) const;
  OtpImage blank_image(unsigned lifecycle) const;

  // power-on with an image; the bench's wait_boot makes the model's boot decision and
  // reconstruction from the PUF words the block read, and arms the key port checker
  bool boot(unsigned lifecycle);
  bool boot(const OtpImage &image, unsigned lifecycle);
  // rst_n with the OTP as the macro holds it
  bool power_cycle();
  // the boot reconstruction read every helper word once, in the specified order
  void check_boot_reads(const std::string &where);

  // Sessions: a CPU run (COMMAND with the CPU bank's MODE at 6) or a TAP grant with the TAP
  // bank's MODE at 6. Each waits for the end, asks the model for the outcome from the entropy
  // words, PUF words and OTP image of the session, then compares PUF_STATUS, the OTP slot,
  // the read order and the interrupt. False when the session did not end.
  bool cpu_enroll(const std::string &where);
  bool tap_enroll(unsigned level, const std::string &where);
  // hook called in every cycle of a session's wait; return true once it has aborted the session
  std::function<bool(PufEnv &)> during_session;
  // lifecycle at the seal step, for a test that advances it during a CPU enrollment
  int lifecycle_at_seal = -1;

  // registers
  uint32_t apb_read(unsigned address);
  bool apb_write(unsigned address, uint32_t data);
  uint32_t read_puf_status();
  bool read_puf_status_tap(uint32_t &word);
  // PUF_STATUS over APB (and over CONFIG when tap is set) against the model, the key valid
  // bit against the port
  void check_puf_status(const std::string &where, bool tap = false);
  // STATUS bits 58 to 60 and FAULT bit 6 over APB
  void check_status_bits(const std::string &where);

  // OTP slot against the model: helper words, V, and the seal when sealed
  void check_slot(const std::string &where, unsigned slot, const PufEnrollment &enrollment, bool sealed);
  void check_slot_blank(const std::string &where, unsigned slot);
  // no OTP word outside the PUF area changed since before, the attempt log of a TAP grant aside
  void check_otp_outside_puf(const std::string &where, const OtpImage &before, bool tap);

  // key port: waits until the block is in mission and checks that the port carries the model's
  // K, or stays zero when the model holds no key
  void check_key_port(const std::string &where, uint64_t limit = 4000);

  // the PUF words the block read since the given read index
  std::vector<PufRead> reads_since(uint64_t mark) const { return b.puf.since(mark); }

 private:
  void begin_session(bool cpu);
  bool wait_session(const std::string &where, bool cpu);
  void finish_session(const std::string &where);
  uint64_t session_budget() const;
  unsigned lifecycle_ = 0;
};

}  // namespace bfs
