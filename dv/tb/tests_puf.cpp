#include <algorithm>
#include <cstdio>
#include <string>

#include "apb_model.h"
#include "bench.h"
#include "puf_env.h"
#include "tests.h"

namespace bfs {

namespace {

constexpr uint64_t seed_puf_enroll_cpu = 0x9F0E0001;
constexpr uint64_t seed_puf_enroll_tap = 0x9F0E0002;
constexpr uint64_t seed_puf_boot_reconstruct = 0x9F0E0003;
constexpr uint64_t seed_puf_boot_not_enrolled = 0x9F0E0004;
constexpr uint64_t seed_puf_boot_two_sealed = 0x9F0E0005;
constexpr uint64_t seed_puf_boot_returned = 0x9F0E0006;
constexpr uint64_t seed_gate_level_puf = 0x9F0E0007;

// dies, secrets and noise streams of the tests
constexpr uint64_t kDieEnrollCpu = 0xD1E0C0DE0001ull;
constexpr uint64_t kDieEnrollTap = 0xD1E0C0DE0002ull;
constexpr uint64_t kDieBoot = 0xD1E0C0DE0003ull;
constexpr uint64_t kNoiseEnrollCpu = 0x0015E0000001ull;
constexpr uint64_t kNoiseEnrollTap = 0x0015E0000002ull;
constexpr uint64_t kNoiseRebootCpu = 0x0015E0000003ull;
constexpr uint64_t kNoiseGateLevel = 0x0015E0000004ull;
constexpr uint64_t kNoiseBootBase = 0x0015E0000100ull;
constexpr uint64_t kSecretBoot = 0x5EC7E70000000001ull;
constexpr uint64_t kSecretOther = 0x5EC7E70000000002ull;

constexpr unsigned kBootsPerRate = 3;

// helper bits flipped in every copy: a bit of data byte 1 and of the first byte of the last code word,
// which is parity at every RS_T
constexpr uint32_t kHelperDataFlip = 0x00100000;
constexpr uint32_t kHelperParityFlip = 0x02000000;

// highest read-to-read bit error rate at which each point meets 10^-6 per boot, from the
// specification's reliability table, R = 5, 7, 9, 11 across and RS_T = 2 to 8 down
double rate_bound(unsigned rs_t, unsigned repeat) {
  static const double table[7][4] = {{0.019, 0.038, 0.058, 0.076}, {0.029, 0.053, 0.076, 0.097},
                                     {0.039, 0.066, 0.090, 0.112}, {0.047, 0.076, 0.102, 0.125},
                                     {0.055, 0.086, 0.112, 0.135}, {0.062, 0.094, 0.121, 0.0},
                                     {0.068, 0.101, 0.128, 0.0}};
  if (rs_t < 2 || rs_t > 8 || repeat < 5 || repeat > 11 || repeat % 2 == 0) return 0;
  return table[rs_t - 2][(repeat - 5) / 2];
}

// the 0, 5 and 10 percent rates of the default point, held to the point's bound elsewhere
std::vector<double> boot_rates(const PufGeometry &g) {
  const double bound = rate_bound(g.rs_t, g.repeat);
  return {kPufRateQuiet, std::min(kPufRateHalf, bound / 2), std::min(kPufRateSpec, bound)};
}

double enroll_rate(const PufGeometry &g) { return std::min(kPufRateSpec, rate_bound(g.rs_t, g.repeat)); }

std::string percent(double rate) {
  char text[16];
  std::snprintf(text, sizeof text, "%.1f%%", 100 * rate);
  return text;
}

// after a passed enrollment: the sealed slot, K on the port, and the same K after a power cycle
void check_enrolled(PufEnv &env, const std::string &where, uint64_t reboot_noise) {
  Bench &b = env.b;
  const EnrollResult &r = env.last.expected;
  b.check(r.status == kEnrollDone, where + ": model status " + std::to_string(r.status) + ", expected done");
  b.check(r.slot == 0, where + ": model slot " + std::to_string(r.slot));
  if (r.status != kEnrollDone) return;
  b.check(puf_slot_sealed(b.otp.memory, 0), where + ": slot 0 not sealed");
  env.check_slot_blank(where, 1);
  b.check(r.enrollment.check == puf_check_value(puf_device_key(r.enrollment.secret)),
          where + ": V is not AES_K(0) of the conditioned secret");
  b.check(r.check.corrected <= b.config.rs_t / 2, where + ": check reconstruction corrected too many bytes");
  const AesKey key = r.enrollment.key;

  env.noise(enroll_rate(env.geometry), reboot_noise);
  if (!env.power_cycle()) return;
  env.check_boot_reads(where + ", boot after enrollment");
  b.check(b.model.puf.outcome == kPufKeyLoaded, where + ": boot after enrollment, model outcome " +
                                                   std::to_string(b.model.puf.outcome));
  b.check(b.model.puf.key == key, where + ": boot after enrollment rebuilt another K");
  env.check_puf_status(where + ", boot after enrollment");
  env.check_key_port(where + ", boot after enrollment");
}

void enroll_cpu(Bench &b) {
  PufEnv env(b);
  env.die(kDieEnrollCpu);
  env.noise(enroll_rate(env.geometry), kNoiseEnrollCpu);
  if (!env.boot(kLcManufacturing)) return;
  env.check_puf_status("after boot");
  env.check_key_port("after boot");
  if (!env.cpu_enroll("CPU enrollment")) return;
  check_enrolled(env, "CPU enrollment", kNoiseRebootCpu);
}

void enroll_tap(Bench &b) {
  PufEnv env(b);
  env.die(kDieEnrollTap);
  env.noise(enroll_rate(env.geometry), kNoiseEnrollTap);
  if (!env.boot(kLcManufacturing)) return;
  if (!env.tap_enroll(kLevelLbist, "TAP enrollment")) return;
  check_enrolled(env, "TAP enrollment", kNoiseRebootCpu);
}

// one enrollment made by the model, booted at three noise rates, in slot 1 to use the ninth address bit
void boot_reconstruct(Bench &b) {
  PufEnv env(b);
  env.die(kDieBoot);
  const PufEnrollment enrollment = env.model_enrollment(kSecretBoot);
  const OtpImage image = env.enrolled_image(kLcField, 1, enrollment);
  uint64_t noise_seed = kNoiseBootBase;
  for (double rate : boot_rates(env.geometry))
    for (unsigned boot = 0; boot < kBootsPerRate; boot++) {
      const std::string where = "boot " + std::to_string(boot) + " at " + percent(rate);
      env.noise(rate, noise_seed++);
      if (!env.boot(image, kLcField)) return;
      env.check_boot_reads(where);
      const PufReconstruction &r = b.model.puf.last_reconstruction;
      b.check(b.model.puf.outcome == kPufKeyLoaded,
              where + ": model outcome " + std::to_string(b.model.puf.outcome) + " from the words the block read");
      b.check(b.model.puf.key == enrollment.key, where + ": model rebuilt another K");
      if (rate == 0) b.check(r.corrected == 0, where + ": corrections without noise");
      env.check_puf_status(where);
      env.check_status_bits(where);
      env.check_key_port(where);
    }
}

void boot_not_enrolled(Bench &b) {
  PufEnv env(b);
  if (!env.boot(kLcPersonalized)) return;
  b.check(b.model.puf.outcome == kPufNotEnrolled, "model outcome " + std::to_string(b.model.puf.outcome));
  env.check_boot_reads("not enrolled");
  env.check_puf_status("not enrolled");
  env.check_status_bits("not enrolled");
  env.check_key_port("not enrolled");
}

// two sealed slots: failed reconstruction with the alarm, no fallback, the TAP still opens
void boot_two_sealed(Bench &b) {
  PufEnv env(b);
  env.die(kDieBoot);
  OtpImage image = env.enrolled_image(kLcManufacturing, 0, env.model_enrollment(kSecretBoot));
  put_puf_slot(image, env.geometry, 1, env.model_enrollment(kSecretOther));
  if (!env.boot(image, kLcManufacturing)) return;
  b.check(b.model.puf.outcome == kPufTwoSealed && b.model.puf.fault && b.model.alarm, "model outcome");
  env.check_boot_reads("two sealed");
  env.check_puf_status("two sealed");
  env.check_status_bits("two sealed");
  env.check_key_port("two sealed");
  const Status status = b.read_status();
  b.check(status.mode != kModeLocked && !status.keystore_error, "TAP locked by two sealed slots: " + status.describe());
  const Challenge before = b.request_challenge(kLevelLbist);
  Challenge now;
  b.check(b.poll_challenge(before.serial, now), "no nonce after two sealed slots, the TAP is locked");
}

// returned: the sealed slot is not reconstructed and the key stays invalid
void boot_returned(Bench &b) {
  PufEnv env(b);
  env.die(kDieBoot);
  const OtpImage image = env.enrolled_image(kLcReturned, 0, env.model_enrollment(kSecretBoot));
  if (!env.boot(image, kLcReturned)) return;
  b.check(b.model.puf.outcome == kPufReturned && !b.model.puf.fault, "model outcome");
  env.check_boot_reads("returned");
  env.check_puf_status("returned");
  env.check_status_bits("returned");
  env.check_key_port("returned");
}

// A boot that rebuilds K from an enrollment made by the model, through the top's ports only, so
// that it also runs on the synthesized netlist. One data byte and one parity byte are wrong in every
// copy of the helper data, so the decoder corrects at least two bytes besides the read noise.
void gate_level_puf(Bench &b) {
  PufEnv env(b);
  env.die(kDieBoot);
  env.noise(enroll_rate(env.geometry), kNoiseGateLevel);
  const PufEnrollment enrollment = env.model_enrollment(kSecretBoot);
  OtpImage image = env.enrolled_image(kLcField, 0, enrollment);
  const unsigned base = PufGeometry::slot_base(0);
  const unsigned last_word = env.geometry.record_words() - 1;
  for (unsigned copy = 0; copy < env.geometry.repeat; copy++) {
    image[base + env.geometry.index(copy, 0)] ^= kHelperDataFlip;
    image[base + env.geometry.index(copy, last_word)] ^= kHelperParityFlip;
  }

  if (!env.boot(image, kLcField)) return;
  env.check_boot_reads("gate-level boot");
  const PufReconstruction &r = b.model.puf.last_reconstruction;
  b.check(b.model.puf.outcome == kPufKeyLoaded,
          "gate-level boot: model outcome " + std::to_string(b.model.puf.outcome) + " from the words the block read");
  b.check(b.model.puf.key == enrollment.key, "gate-level boot: model rebuilt another K");
  b.check(r.corrected >= 2,
          "gate-level boot: model corrected " + std::to_string(r.corrected) + " bytes, at least 2 expected");
  env.check_puf_status("gate-level boot");
  env.check_key_port("gate-level boot");
}

}  // namespace

void add_puf_tests(std::vector<TestCase> &tests) {
  tests.push_back({"puf_enroll_cpu", seed_puf_enroll_cpu, enroll_cpu});
  tests.push_back({"puf_enroll_tap", seed_puf_enroll_tap, enroll_tap});
  tests.push_back({"puf_boot_reconstruct", seed_puf_boot_reconstruct, boot_reconstruct});
  tests.push_back({"puf_boot_not_enrolled", seed_puf_boot_not_enrolled, boot_not_enrolled});
  tests.push_back({"puf_boot_two_sealed", seed_puf_boot_two_sealed, boot_two_sealed});
  tests.push_back({"puf_boot_returned", seed_puf_boot_returned, boot_returned});
  tests.push_back({"gate_level_puf", seed_gate_level_puf, gate_level_puf});
}

}  // namespace bfs
