#include <openssl/evp.h>

#include <algorithm>
#include <cstdio>
#include <functional>
#include <limits>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "apb_bench.h"
#include "apb_model.h"
#include "bench.h"
#include "repair_env.h"
#include "tests.h"

namespace bfs {

namespace {

constexpr uint64_t seed_puf_key_sessions = 0x9F5E0001;
constexpr uint64_t seed_puf_key_no_flush = 0x9F5E0002;
constexpr uint64_t seed_puf_key_returned = 0x9F5E0003;
constexpr uint64_t seed_puf_key_core_held = 0x9F5E0004;
constexpr uint64_t seed_puf_boot_time = 0x9F5E0005;
constexpr uint64_t seed_puf_enroll_time = 0x9F5E0006;
constexpr uint64_t seed_puf_unstable = 0x9F5E0007;
constexpr uint64_t seed_puf_apb_abort_phases = 0x9F5E0008;
constexpr uint64_t seed_puf_tap_abort_phases = 0x9F5E0009;
constexpr uint64_t seed_puf_trst_phases = 0x9F5E000A;
constexpr uint64_t seed_puf_idle_expiry_phases = 0x9F5E000B;
constexpr uint64_t seed_puf_seal_window = 0x9F5E000C;
constexpr uint64_t seed_puf_two_sealed = 0x9F5E000D;
constexpr uint64_t seed_puf_rst_mid_reconstruction = 0x9F5E000E;
constexpr uint64_t seed_puf_rst_mid_enrollment = 0x9F5E000F;
constexpr uint64_t seed_puf_key_check_value = 0x9F5E0010;
constexpr uint64_t seed_puf_check_mismatch = 0x9F5E0011;
constexpr uint64_t seed_puf_refusals = 0x9F5E0012;
constexpr uint64_t seed_puf_challenge_waits = 0x9F5E0013;
constexpr uint64_t seed_puf_entropy = 0x9F5E0014;
constexpr uint64_t seed_puf_otp_errors = 0x9F5E0015;
constexpr uint64_t seed_puf_boot_corrections = 0x9F5E0016;
constexpr uint64_t seed_puf_enroll_boot = 0x9F5E0017;
constexpr uint64_t seed_puf_enroll_with_repair = 0x9F5E0018;
constexpr uint64_t seed_puf_key_full_returned = 0x9F5E0019;
constexpr uint64_t seed_puf_abort_exit_flush = 0x9F5E001A;
constexpr uint64_t seed_puf_advance_in_enrollment = 0x9F5E001B;

// dies of the PUF macro model and secrets of the model-made images
constexpr uint64_t die_stable = 0xD1E05E55;
constexpr uint64_t die_unstable = 0xD1E0B0B0;
constexpr uint64_t unstable_cells_seed = 0xCE115EED;
constexpr uint64_t secret_slot0_seed = 0x5EC00000;
constexpr uint64_t secret_slot1_seed = 0x5EC00001;
constexpr uint64_t error_pattern_seed = 0xE44B7E5;

// enough unstable cells that the check reconstruction corrects more than RS_T / 2 bytes
constexpr unsigned kUnstableCells = 2800;

// cycles from update-dr until a command acts in the clk domain
constexpr uint64_t kCrossing = 16;
// A TAP command or the TAP reset level passes two synchronizer flops, so the system side sees it
// no earlier than this many cycles after the tck edge or the fall of trst_n.
constexpr uint64_t kSynchronizer = 2;
// cycles from the abort's arrival in the system domain until it reaches the PUF controller
constexpr uint64_t kAbortReach = 8;

// targets of the PUF device key
constexpr uint64_t kBootReconstructionLimit = 1000;
constexpr uint64_t kEnrollmentLimit = 8000;

// status word bits above 31 and register fields
constexpr unsigned kFaultPuf = 6;
constexpr unsigned kApbPufStatus = 0x024;
constexpr uint32_t kApbIdRelease14 = 0x42465314;

// OTP words that slot 0 aliases in eight address bits
constexpr unsigned kAliasAdvance = kOtpPufBase + kOtpAdvance;
constexpr unsigned kAliasLock = kOtpPufBase + kOtpLock;

const char *const kPhaseNames[] = {"entry flush",   "slot scan", "entropy draw", "helper programming",
                                   "V programming", "check",     "seal"};
enum Phase : unsigned { kEntryFlush, kSlotScan, kEntropyDraw, kHelper, kCheckValue, kCheck, kSeal, kPhases };

enum class Source { kApb, kTap, kTrst, kExpiry };
const char *source_name(Source source) {
  switch (source) {
    case Source::kApb:
      return "apb abort";
    case Source::kTap:
      return "tap abort";
    case Source::kTrst:
      return "trst_n";
    default:
      return "grant expiry";
  }
}

bool in_puf_area(unsigned address) { return address >= kOtpPufBase && address <= kOtpPufLast; }

std::string hex32(uint32_t value) {
  char text[16];
  std::snprintf(text, sizeof text, "0x%08x", value);
  return text;
}

// port traffic of the PUF controller and the enrollment session at the core ports
struct Trace {
  struct Request {
    uint64_t cycle = 0;
    bool write = false;
    unsigned address = 0;
    uint32_t data = 0;
    // first cycle in which the request was offered
    uint64_t offered = 0;
  };
  std::vector<Request> otp;
  // PUF-area requests that left the port without being taken, each with the cycle of its last offer
  std::vector<Request> withdrawn;
  std::vector<uint64_t> otp_responses;
  // positions in otp of the PUF-area requests answered with an error
  std::vector<size_t> otp_errors;
  std::vector<uint64_t> puf;
  // first cycle in which each accepted PUF request was offered
  std::vector<uint64_t> puf_offered;
  bool puf_waiting = false;
  uint64_t puf_offer = 0;
  std::vector<uint64_t> entropy;
  // cycles in which the OTP port held off a request with otp_req_ready low
  std::vector<uint64_t> otp_stalls;
  // offered and not yet taken in the last cycle
  bool otp_offered = false;
  Request offer;
  uint64_t release = 0;
  uint64_t first_quiesce_fall = 0;
  // the session holds the core with its clocks off, between the entry and the exit flush
  uint64_t session_start = 0;
  uint64_t session_end = 0;
  uint64_t flush_start = 0;
  bool previous_rst = false;
  bool previous_quiesce = true;
  bool in_session = false;
  // a flush ran since quiesce_req rose, so the dead cycles ahead of the entry flush are not the session
  bool after_flush = false;
  unsigned otp_outstanding = 0;
  // position in otp of each outstanding OTP request, or -1 outside the PUF area
  std::vector<long> outstanding_puf;

  void clear_session() {
    session_start = 0;
    session_end = 0;
    flush_start = 0;
    in_session = false;
  }

  void sample(Bench &b) {
    auto &t = *b.top;
    const bool rst = t.rst_n;
    if (rst && !previous_rst) {
      release = b.cycle;
      first_quiesce_fall = 0;
    }
    previous_rst = rst;
    if (!rst) {
      previous_quiesce = true;
      in_session = false;
      after_flush = false;
      otp_offered = false;
      puf_waiting = false;
      otp_outstanding = 0;
      outstanding_puf.clear();
      return;
    }
    if (!t.quiesce_req && previous_quiesce && !first_quiesce_fall) first_quiesce_fall = b.cycle;
    previous_quiesce = t.quiesce_req;

    // a request offered and not taken stays offered unchanged until it is taken
    Request now{b.cycle, bool(t.otp_req_write), unsigned(t.otp_req_addr), uint32_t(t.otp_req_wdata), b.cycle};
    const bool same = t.otp_req_valid && now.write == offer.write && now.address == offer.address &&
                      (!now.write || now.data == offer.data);
    if (otp_offered && !same) withdrawn.push_back(offer);
    if (otp_offered && same) now.offered = offer.offered;
    otp_offered = t.otp_req_valid && !t.otp_req_ready && in_puf_area(t.otp_req_addr);
    if (t.otp_req_valid && !t.otp_req_ready) otp_stalls.push_back(b.cycle);
    offer = now;
    if (t.otp_req_valid && t.otp_req_ready) {
      outstanding_puf.push_back(in_puf_area(t.otp_req_addr) ? long(otp.size()) : -1);
      if (in_puf_area(t.otp_req_addr)) otp.push_back(offer);
    }
    if (t.otp_rsp_valid && !outstanding_puf.empty()) {
      if (outstanding_puf.front() >= 0) {
        otp_responses.push_back(b.cycle);
        if (t.otp_rsp_error) otp_errors.push_back(size_t(outstanding_puf.front()));
      }
      outstanding_puf.erase(outstanding_puf.begin());
    }
    if (t.puf_req_valid && !puf_waiting) puf_offer = b.cycle;
    puf_waiting = t.puf_req_valid && !t.puf_req_ready;
    if (t.puf_req_valid && t.puf_req_ready) {
      puf.push_back(b.cycle);
      puf_offered.push_back(puf_offer);
    }
    if (t.entropy_valid && t.entropy_ready) entropy.push_back(b.cycle);

    const unsigned cce = t.core_clock_enable & 0xF;
    const bool held = t.quiesce_req && t.core_scan_enable && cce == 0;
    const bool flushing = t.quiesce_req && t.core_scan_enable && cce == 0xF;
    if (!t.quiesce_req) after_flush = false;
    if (flushing && !flush_start) flush_start = b.cycle;
    if (flushing && in_session) {
      session_end = b.cycle;
      in_session = false;
    }
    if (flushing) after_flush = true;
    if (held && after_flush && !in_session && !session_start) {
      session_start = b.cycle;
      in_session = true;
    }
  }

  // PUF-area requests accepted from cycle from on
  size_t count(uint64_t from, const std::function<bool(const Request &)> &match) const {
    size_t n = 0;
    for (const Request &r : otp)
      if (r.cycle >= from && match(r)) n++;
    return n;
  }
  size_t count_since(const std::vector<uint64_t> &cycles, uint64_t from) const {
    return size_t(std::count_if(cycles.begin(), cycles.end(), [&](uint64_t c) { return c >= from; }));
  }
};

AesBlock aes_zero_block(const AesKey &key) {
  AesBlock out{};
  const AesBlock zero{};
  EVP_CIPHER_CTX *context = EVP_CIPHER_CTX_new();
  int length = 0;
  const bool ok = context && EVP_EncryptInit_ex(context, EVP_aes_128_ecb(), nullptr, key.data(), nullptr) == 1 &&
                  EVP_CIPHER_CTX_set_padding(context, 0) == 1 &&
                  EVP_EncryptUpdate(context, out.data(), &length, zero.data(), 16) == 1 && length == 16;
  EVP_CIPHER_CTX_free(context);
  if (!ok) throw std::runtime_error("AES-128 of the zero block failed in libcrypto");
  return out;
}

// K = CMAC(0, 0x01 || label || s), computed here from the words the entropy port delivered
AesKey reference_key(const std::vector<uint32_t> &secret_words) {
  std::vector<uint8_t> message;
  message.push_back(0x01);
  for (const char *c = "BFS PUF DEVKEY1"; *c; c++) message.push_back(uint8_t(*c));
  for (unsigned w = 0; w < 8 && w < secret_words.size(); w++)
    for (unsigned b = 0; b < 4; b++) message.push_back(uint8_t(secret_words[w] >> (24 - 8 * b)));
  return aes_cmac(AesKey{}, message.data(), message.size());
}

// the eight words an enrollment keeps from the entropy port: a word equal to the one accepted
// before it is discarded
std::vector<uint32_t> kept_words(const std::vector<uint32_t> &taken) {
  std::vector<uint32_t> kept;
  for (size_t i = 0; i < taken.size() && kept.size() < 8; i++)
    if (kept.empty() || taken[i] != taken[i - 1]) kept.push_back(taken[i]);
  return kept;
}

PufSecret random_secret(uint64_t seed) {
  std::mt19937_64 rng(seed);
  PufSecret secret{};
  for (auto &byte : secret) byte = uint8_t(rng());
  return secret;
}

// a PUF test: register block, port traces and the model's enrollment steps
class PufSession {
 public:
  explicit PufSession(Bench &bench) : b(bench), env(bench), trace(std::make_shared<Trace>()), g(bench.config.puf()) {
    auto t = trace;
    b.monitors.push_back([t](Bench &bb) { t->sample(bb); });
  }

  Bench &b;
  ApbEnv env;
  std::shared_ptr<Trace> trace;
  PufGeometry g;
  // the last enrollment the model decided, and the entropy words of its session
  EnrollResult last;
  std::vector<uint32_t> session_entropy;

  // images

  std::vector<uint32_t> nominal_reads() const { return {b.puf.nominal.begin(), b.puf.nominal.end()}; }

  PufEnrollment enrollment(uint64_t secret_seed) const {
    return puf_enroll(g, random_secret(secret_seed), nominal_reads());
  }

  // a sealed slot enrolled from the die's nominal cells
  std::function<void(OtpImage &)> sealed(unsigned slot, uint64_t secret_seed,
                                         const std::function<void(OtpImage &)> &then = nullptr) const {
    const PufEnrollment e = enrollment(secret_seed);
    const PufGeometry geometry = g;
    return [=](OtpImage &image) {
      put_puf_slot(image, geometry, slot, e, true);
      if (then) then(image);
    };
  }

  // XOR delta into code byte position of every copy in copies, in the slot's helper words
  void edit_byte(OtpImage &image, unsigned slot, unsigned position, uint8_t delta, unsigned copies) const {
    const unsigned word = position / 4;
    const unsigned shift = 24 - 8 * (position % 4);
    for (unsigned r = 0; r < copies && r < g.repeat; r++)
      image[PufGeometry::slot_base(slot) + g.index(r, word)] ^= uint32_t(delta) << shift;
  }

  // boots

  bool boot(unsigned lifecycle, const std::function<void(OtpImage &)> &edit = nullptr) {
    trace->clear_session();
    return env.boot(lifecycle, edit);
  }

  // a power cycle that keeps the OTP as the macro holds it
  bool power_cycle(unsigned lifecycle) {
    const OtpImage image = b.otp.memory;
    return boot(lifecycle, [image](OtpImage &next) { next = image; });
  }

  // registers

  uint32_t puf_status() {
    const ApbMaster::Transfer t = env.access(false, kApbPufStatus);
    if (t.error) b.fail("PUF_STATUS read raised pslverr");
    return t.rdata;
  }

  PufStatus status() { return PufStatus::decode(puf_status()); }

  bool check_puf_status(const std::string &where) {
    const uint32_t seen = puf_status();
    const uint32_t expected = b.model.puf_status_word(b.key_port.valid());
    const std::string diff = puf_status_diff(expected, seen);
    if (!diff.empty()) b.fail(where + ": PUF_STATUS " + diff);
    return diff.empty();
  }

  uint32_t fault() { return env.access(false, kApbFault).rdata; }

  // sessions

  uint64_t session_budget() const {
    const uint64_t programs = 2 * (g.helper_words() + kPufCheckWords + 2) * uint64_t(b.otp.program_latency);
    return 4 * uint64_t(b.config.flush_length()) * b.config.shift_div + 3 * kPufSlotWords * 24 + programs + 20000;
  }

  // snapshot taken at the start of a session, for the model's enrollment steps
  struct Start {
    size_t entropy = 0;
    uint64_t puf_reads = 0;
    size_t otp_requests = 0;
    OtpImage otp{};
    unsigned lifecycle = 0;
    uint64_t cycle = 0;
  };
  Start mark() {
    trace->clear_session();
    Start s;
    s.entropy = b.entropy.taken.size();
    s.puf_reads = b.puf.reads;
    s.otp_requests = trace->otp.size();
    s.otp = b.otp.memory;
    s.lifecycle = b.model.lifecycle;
    s.cycle = b.cycle;
    b.model.puf.enrolling = true;
    // a key that the session loads reaches the port before the model has decided the session
    if (!b.model.puf.key_loaded) b.key_port.expect_pending();
    return s;
  }

  // the model's steps over what the ports delivered since the start
  EnrollResult decide(const Start &start, unsigned lifecycle_at_seal) {
    EnrollInputs inputs;
    inputs.lifecycle = start.lifecycle;
    inputs.lifecycle_at_seal = lifecycle_at_seal;
    inputs.entropy.assign(b.entropy.taken.begin() + long(start.entropy), b.entropy.taken.end());
    session_entropy = inputs.entropy;
    inputs.reads = b.puf.since(start.puf_reads);
    inputs.otp = start.otp;
    for (size_t position : trace->otp_errors)
      if (position >= start.otp_requests) {
        inputs.otp_error_request = long(position - start.otp_requests);
        break;
      }
    return b.model.puf.enroll(inputs);
  }

  void take(const EnrollResult &result) {
    last = result;
    b.model.puf.enrolled(result);
    if (result.entropy_alarm) {
      b.model.entropy_alarm = true;
      b.model.alarm = true;
    }
    b.model.puf.enrolling = false;
    if (b.model.mode == kModeEnroll) b.model.mode = kModeMission;
    if (result.otp_error) env.model.otp_failed();
    if (b.model.puf.key_loaded)
      b.key_port.expect_key(b, b.model.puf.key);
    else
      b.key_port.expect_none(b);
  }

  bool wait_session_end(const std::string &where) {
    if (!b.run_until([&] { return trace->session_end != 0 && b.pins.mission() && b.pins.mission_since > trace->session_end; },
                     session_budget())) {
      b.fail(where + ": the enrollment session did not end in mission");
      return false;
    }
    return true;
  }

  // COMMAND run with the CPU bank's MODE at 6, up to the done interrupt in mission
  bool cpu_enroll(const std::string &where, unsigned expected_status) {
    env.bank_write(kCfgMode, kModeEnroll, where + ": mode 6");
    env.clear_irq();
    const Start start = mark();
    if (!env.start_run()) {
      b.model.puf.enrolling = false;
      b.fail(where + ": the model refuses the run");
      return false;
    }
    if (!env.model.commit()) {
      b.model.puf.enrolling = false;
      b.fail(where + ": the model refuses the commit of mode 6");
      return false;
    }
    if (!wait_session_end(where)) return false;
    bool done = false;
    for (int poll = 0; poll < 40 && !done; poll++) {
      done = env.access(false, kApbIrqStatus).rdata & (1u << kIrqDone);
      if (!done) b.run(20);
    }
    b.check(done, where + ": no done interrupt after the enrollment");
    env.model.reached_mission();
    take(decide(start, b.model.lifecycle));
    return finish(where, expected_status);
  }

  // a TAP grant of level 1 with MODE 6 in the TAP bank; the grant stays after the session
  bool tap_enroll_start(const std::string &where, Start &start) {
    b.config_write(kCfgMode, kModeEnroll);
    b.model.config_write(kCfgMode, kModeEnroll);
    // the nonce's entropy words belong to the authenticator, so the session starts with the grant
    if (!b.authenticate(kLevelLbist)) return false;
    start = mark();
    const BfsModel::Entry entry = b.model.entry();
    if (!entry.opens) {
      b.model.puf.enrolling = false;
      b.fail(where + ": the model refuses the enrollment entry");
      return false;
    }
    b.model.opened(entry);
    return true;
  }

  bool tap_enroll(const std::string &where, unsigned expected_status) {
    Start start;
    if (!tap_enroll_start(where, start)) return false;
    if (!wait_session_end(where)) return false;
    take(decide(start, b.model.lifecycle));
    b.read_status();
    return finish(where, expected_status);
  }

  bool finish(const std::string &where, unsigned expected_status) {
    b.check(last.status == expected_status, where + ": the model's enrollment status " + std::to_string(last.status) +
                                                ", the test expects " + std::to_string(expected_status) + " " +
                                                last.note);
    const PufStatus seen = status();
    b.check(seen.enroll_status == expected_status,
            where + ": enrollment status " + std::to_string(seen.enroll_status) + ", expected " +
                std::to_string(expected_status));
    check_puf_status(where);
    env.check_status(where);
    if (trace->session_start && trace->session_end)
      std::printf("  [%s] %s: status %u, session %llu cycles, slot %d\n", b.name.c_str(), where.c_str(),
                  seen.enroll_status, (unsigned long long)(trace->session_end - trace->session_start), last.slot);
    return true;
  }

  // K from the words the entropy port delivered and V in the slot, both from OpenSSL
  void check_key_references(const std::string &where) {
    if (last.status != kEnrollDone || last.slot < 0) return;
    const std::vector<uint32_t> words = kept_words(session_entropy);
    b.check(words == last.secret_words, where + ": the model keeps other entropy words than the test");
    const AesKey reference = reference_key(words);
    b.check(reference == last.enrollment.key,
            where + ": model K " + hex(last.enrollment.key) + ", OpenSSL " + hex(reference));
    const AesBlock check = aes_zero_block(reference);
    const AesBlock stored = puf_slot_check(b.otp.memory, g, unsigned(last.slot));
    b.check(stored == check, where + ": V in the slot " + hex(stored) + ", OpenSSL AES_K(0) " + hex(check));
    if (b.key_port.valid()) b.check(b.device_key() == reference, where + ": device_key_o " + hex(b.device_key()));
  }
};

// The cycle in which an abort reached the system domain, exact for an APB abort. For the TAP
// sources the test sees only the tck edge or trst_n, so it keeps the earliest cycle the
// synchronizers allow and its estimate, the latest cycle the bench allows. The checks run from the
// estimate, so a request offered up to late - early cycles past the window can pass. Such a request
// is printed.
struct Arrival {
  uint64_t early = 0;
  uint64_t late = 0;
};

// No PUF or OTP request may be first offered after the abort reached the PUF controller, which is
// at most kAbortReach cycles after its arrival in the system domain. The OTP controller keeps a
// request that it took in time behind one that the OTP port holds off, so at the OTP port the
// window grows by the cycles in which otp_req_ready held a request off since the arrival.
size_t late_offers(PufSession &s, uint64_t from, const Arrival &arrival, const std::string &where) {
  Bench &b = s.b;
  const Trace &t = *s.trace;
  size_t late = 0;
  auto stalls_before = [&](uint64_t offered) {
    uint64_t count = 0;
    for (uint64_t cycle : t.otp_stalls)
      if (cycle >= arrival.early && cycle < offered) count++;
    return count;
  };
  auto judge = [&](const std::string &request, uint64_t offered, uint64_t held) {
    const uint64_t limit = arrival.late + kAbortReach + held;
    if (offered <= arrival.early + kAbortReach + held) return;
    const std::string text = where + ": " + request + " first offered in cycle " + std::to_string(offered) + ", " +
                             std::to_string(offered - arrival.early) + " cycles after the earliest arrival (cycle " +
                             std::to_string(arrival.early) + ") and " + std::to_string(long(offered) - long(arrival.late)) +
                             " after the estimate (cycle " + std::to_string(arrival.late) + ")";
    if (offered <= limit) {
      std::printf("  [%s] %s, inside the estimate's error\n", b.name.c_str(), text.c_str());
      return;
    }
    late++;
    b.fail(text);
  };
  for (const Trace::Request &r : t.otp)
    if (r.cycle >= from)
      judge(std::string(r.write ? "program" : "read") + " of " + hex32(r.address), r.offered, stalls_before(r.offered));
  for (size_t i = 0; i < t.puf.size(); i++)
    if (t.puf[i] >= from) judge("PUF read", t.puf_offered[i], 0);
  return late;
}

// Slot state after an abort in the seal window. The slot is sealed when the seal's read-back was
// offered before the abort reached the controller and read 24 bits or more, and torn when no
// read-back was offered. A read-back first offered inside the reach window allows either.
struct SealOutcome {
  bool torn = true;
  bool sealed = false;
  std::string reason;
};

SealOutcome seal_outcome(PufSession &s, uint64_t from, const Arrival &arrival, unsigned seal_address) {
  const Trace &t = *s.trace;
  SealOutcome out;
  // the slot scan reads the seal word too, so the read-back is the first read after the program
  const Trace::Request *program = nullptr;
  const Trace::Request *read_back = nullptr;
  for (const Trace::Request &r : t.otp) {
    if (r.cycle < from || r.address != seal_address) continue;
    if (r.write && !program) program = &r;
    if (!r.write && program) {
      read_back = &r;
      break;
    }
  }
  if (!read_back) {
    out.reason = "no read-back of the seal was offered";
    return out;
  }
  const unsigned bits = unsigned(__builtin_popcount(s.b.otp.memory[seal_address]));
  const long offset = long(read_back->offered) - long(arrival.early);
  out.reason = "the seal's read-back was first offered " + std::to_string(offset) +
               " cycles after the abort's earliest arrival and reads " + std::to_string(bits) + " bits";
  if (bits < kPufSealThreshold) return out;
  out.sealed = read_back->offered <= arrival.late + kAbortReach;
  out.torn = read_back->offered >= arrival.early;
  return out;
}

// the state PUF_STATUS must show for slot 0; where either is allowed the one seen is taken
unsigned expected_seal_slot(PufSession &s, const SealOutcome &outcome, const std::string &where) {
  const unsigned seen = s.status().slots[0];
  std::printf("  [%s] %s: %s, slot 0 state %u\n", s.b.name.c_str(), where.c_str(), outcome.reason.c_str(), seen);
  if (outcome.torn && outcome.sealed) return seen == kPufSlotSealed ? kPufSlotSealed : kPufSlotTorn;
  return outcome.sealed ? kPufSlotSealed : kPufSlotTorn;
}

// valid/ready on the OTP port: no PUF-area request left the port untaken
void check_offers(PufSession &s, const std::string &where) {
  std::vector<Trace::Request> &gone = s.trace->withdrawn;
  for (size_t n = 0; n < gone.size() && n < 4; n++)
    s.b.fail(where + ": " + (gone[n].write ? "program of " : "read of ") + std::to_string(gone[n].address) +
             " offered in cycle " + std::to_string(gone[n].cycle) + " and withdrawn before it was taken");
  gone.clear();
}

// the key is back on the port within a few cycles of the return to mission
bool key_back(PufSession &s, const std::string &where) {
  Bench &b = s.b;
  if (!b.run_until([&] { return b.pins.mission() && !b.top->quiesce_req; }, 4 * uint64_t(b.config.flush_length()) + 4000)) {
    b.fail(where + ": no return to mission");
    return false;
  }
  const uint64_t fall = b.pins.last_quiesce_fall;
  if (!b.run_until([&] { return b.key_port.valid(); }, 8)) {
    b.fail(where + ": device_key_valid_o low " + std::to_string(b.cycle - fall) + " cycles after quiesce_req fell");
    return false;
  }
  b.check(b.device_key() == b.model.puf.key, where + ": device_key_o " + hex(b.device_key()));
  std::printf("  [%s] %s: key back %llu cycles after quiesce_req fell\n", b.name.c_str(), where.c_str(),
              (unsigned long long)(b.key_port.last_rise - fall));
  return true;
}

// a CPU run of the memory BIST over the smallest memory, without its commands compared
bool cpu_mbist(PufSession &s, const std::string &where) {
  Bench &b = s.b;
  const MbistConfig &c = b.config.mbist;
  unsigned smallest = 0;
  for (unsigned m = 1; m < c.num_mems; m++)
    if (c.memories[m].addr_bits < c.memories[smallest].addr_bits) smallest = m;
  MbistSettings settings;
  settings.algorithm = kMatsPlus;
  settings.backgrounds = 1;
  settings.memories = 1u << smallest;
  s.env.bank_write(kCfgMbist, settings.word(), where + ": mbist word");
  s.env.bank_write(kCfgMode, kModeMbist, where + ": mbist mode");
  s.env.clear_irq();
  if (!s.env.start_run() || !s.env.model.commit()) {
    b.fail(where + ": the model refuses the run");
    return false;
  }
  b.model.mbist.run(settings);
  bool done = false;
  const uint64_t deadline = b.cycle + 4 * uint64_t(b.config.flush_length()) + 64 * c.memories[smallest].depth() + 8000;
  while (!done && b.cycle < deadline) {
    b.run(64);
    done = s.env.access(false, kApbIrqStatus).rdata & (1u << kIrqDone);
  }
  b.check(done, where + ": no done interrupt");
  s.env.model.reached_mission();
  b.model.mbist_finished();
  return done;
}

// a TAP scan session of two patterns, ended by a CONFIG abort
bool tap_scan(PufSession &s, const std::string &where, unsigned mode = kModeCompressed) {
  Bench &b = s.b;
  b.configure_scan(mode, session_length(b));
  if (!b.authenticate(scan_level(mode))) return false;
  if (!b.wait_open(b.config.grant_to_open_limit() + 4000)) {
    b.fail(where + ": pins did not open");
    return false;
  }
  b.model.opened(b.model.entry());
  const uint64_t target = b.pins.patterns + 2;
  if (!b.run_until([&] { return b.pins.patterns >= target; }, 400000)) b.fail(where + ": patterns stopped");
  b.config_op(kCfgOpAbort, 0, 0);
  const uint64_t start = b.last_update;
  b.pins.closing(start + kCrossing);
  b.model.abort();
  if (!b.run_until([&] { return b.pins.mission() && b.pins.mission_since > start; },
                   b.config.abort_to_mission_limit() + 2000))
    b.fail(where + ": abort did not reach mission");
  b.pins.close();
  b.model.flush_passed();
  return true;
}

// key zero through an LBIST, an MBIST, a compressed scan and two enrollment sessions, back after each
void key_sessions(Bench &b) {
  PufSession s(b);
  b.puf.load(die_stable);
  if (!s.boot(kLcManufacturing, s.sealed(0, secret_slot0_seed))) return;
  b.check(s.status().outcome == kPufKeyLoaded, "no key after boot");
  if (!key_back(s, "after boot")) return;

  s.env.setup_lbist({0x1B157EED5EED0001ull}, {2}, {}, session_length(b));
  s.env.clear_irq();
  if (!s.env.start_run()) return b.fail("LBIST run refused");
  s.env.finish_run("CPU LBIST run");
  key_back(s, "after the CPU LBIST run");

  cpu_mbist(s, "CPU MBIST run");
  key_back(s, "after the CPU MBIST run");

  tap_scan(s, "TAP compressed scan session");
  key_back(s, "after the compressed scan session");

  // an enrolled die refuses enrollment inside a session of its own
  s.cpu_enroll("CPU enrollment session", kEnrollAlready);
  key_back(s, "after the CPU enrollment session");
  s.tap_enroll("TAP enrollment session", kEnrollAlready);
  key_back(s, "after the TAP enrollment session");
  s.check_puf_status("end");
}

// a run that the commit refuses ends with the error interrupt
bool refused_run_ended(PufSession &s, const std::string &where) {
  Bench &b = s.b;
  uint32_t irq = 0;
  const uint64_t deadline = b.cycle + 4 * uint64_t(b.config.flush_length()) + 2000;
  while (!(irq & (1u << kIrqError)) && b.cycle < deadline) {
    b.run(16);
    irq = s.env.access(false, kApbIrqStatus).rdata;
  }
  if (!(irq & (1u << kIrqError))) {
    b.fail(where + ": no error interrupt");
    return false;
  }
  s.env.model.irq_status = irq;
  return true;
}

// returns to mission without a flush: quiesce timeout, abort before the acknowledge, refused commits
void key_no_flush(Bench &b) {
  PufSession s(b);
  b.puf.load(die_stable);
  if (!s.boot(kLcManufacturing, s.sealed(0, secret_slot0_seed))) return;
  if (!key_back(s, "after boot")) return;
  const unsigned dead = 4, gap = 2;

  // the acknowledge never comes
  s.env.setup_lbist({0x1B157EED5EED0001ull}, {2}, {}, session_length(b));
  b.top->quiesce_ack_block = 1;
  s.env.clear_irq();
  if (!s.env.start_run()) return b.fail("run refused");
  s.env.lbist.off();
  s.env.commit_pending = false;
  uint64_t shifts = b.pins.shift_edges;
  b.run(400);
  b.top->quiesce_ack_block = 0;
  b.check(b.pins.shift_edges == shifts, "flush after a quiesce timeout");
  s.env.model.quiesce_timed_out();
  key_back(s, "after the quiesce timeout");
  s.env.check_status("after the quiesce timeout");

  // abort while waiting for the acknowledge, under a long quiesce limit
  s.env.bank_write(kCfgTiming, dead | gap << 8 | 255u << 16, "long quiesce limit");
  b.top->quiesce_ack_block = 1;
  s.env.clear_irq();
  if (!s.env.start_run()) return b.fail("run refused");
  s.env.lbist.off();
  s.env.commit_pending = false;
  shifts = b.pins.shift_edges;
  if (!b.run_until([&] { return bool(b.top->quiesce_req); }, 200)) return b.fail("quiesce_req did not rise");
  b.run(20);
  s.env.abort_run("abort before the acknowledge");
  b.top->quiesce_ack_block = 0;
  b.check(b.pins.shift_edges == shifts, "flush after an abort before the acknowledge");
  key_back(s, "after the abort before the acknowledge");
  s.env.check_status("after the abort before the acknowledge");
  s.env.bank_write(kCfgTiming, dead | gap << 8 | 64u << 16, "quiesce limit");

  // the commit refuses an all-zero seed, and a mode the CPU may not run
  s.env.bank_write(kCfgSeedBase, 0, "zero seed");
  s.env.bank_write(kCfgSeedBase + 1, 0, "zero seed");
  s.env.clear_irq();
  if (!s.env.start_run()) return b.fail("run refused");
  s.env.lbist.off();
  s.env.commit_pending = false;
  b.check(!s.env.model.commit(), "the model commits a zero seed");
  if (!refused_run_ended(s, "refused seed table")) return;
  key_back(s, "after the refused seed table");
  s.env.check_status("after the refused seed table");
  s.env.bank_write(kCfgMode, kModeCompressed, "compressed scan mode");
  s.env.clear_irq();
  if (!s.env.start_run()) return b.fail("run refused");
  b.check(!s.env.model.commit(), "the model commits compressed scan for the CPU");
  if (!refused_run_ended(s, "refused mode")) return;
  key_back(s, "after the refused mode");
  b.run(200);
  s.env.check_status("end");
}

// an APB advance to returned, up to the key's fall
bool advance_to_returned(PufSession &s) {
  Bench &b = s.b;
  const size_t events = b.otp.events.size();
  b.key_port.lifecycle_settling = true;
  s.env.write(kApbLcAdvance, 3, "advance to returned");
  s.env.model.lc_advance(3);
  uint64_t response = 0;
  b.run_until([&] {
    for (size_t i = events; i < b.otp.events.size(); i++)
      if (b.otp.events[i].response && b.otp.events[i].write && b.otp.events[i].addr == kOtpAdvance)
        response = b.otp.events[i].cycle;
    return response != 0;
  }, 400);
  if (!response) {
    b.fail("the advance was not programmed");
    return false;
  }
  b.run_until([&] { return !b.key_port.valid(); }, 64);
  std::printf("  [%s] key off %llu cycles after the advance program's response\n", b.name.c_str(),
              (unsigned long long)(b.key_port.last_fall - response));
  b.check(!b.key_port.valid(), "key still on the port after the advance to returned");
  s.env.model.lc_programmed();
  b.key_port.lifecycle_settling = false;
  b.key_port.expect_none(b);
  return true;
}

// boot in the returned state, and an APB advance to returned that clears the key
void key_returned(Bench &b) {
  PufSession s(b);
  b.puf.load(die_stable);
  if (!s.boot(kLcReturned, s.sealed(0, secret_slot0_seed))) return;
  PufStatus st = s.status();
  b.check(st.outcome == kPufReturned, "outcome " + std::to_string(st.outcome) + " after a boot in returned");
  b.check(b.key_port.valid_cycles == 0, "key on the port in returned");
  b.check(b.puf.reads == b.puf.reset_mark, "PUF read in a boot in returned");
  s.check_puf_status("boot in returned");

  if (!s.boot(kLcField, s.sealed(0, secret_slot0_seed))) return;
  if (!key_back(s, "after boot in field")) return;
  if (!advance_to_returned(s)) return;
  const uint64_t rises = b.key_port.rises;
  b.run(400);
  st = s.status();
  b.check(st.outcome == kPufReturned, "outcome " + std::to_string(st.outcome) + " after the advance");
  b.check(b.key_port.rises == rises, "key back on the port in returned");
  s.check_puf_status("after the advance");
  s.env.check_status("after the advance");
}

// a failed boot flush holds the core and keeps the key off; a later passing flush brings it
void key_core_held(Bench &b) {
  PufSession s(b);
  b.puf.load(die_stable);
  const std::vector<unsigned> stuck{7};
  b.set_stuck(stuck);
  Personality p = b.model.personality();
  p.base_lifecycle = kLcManufacturing;
  b.model = BfsModel(b.config, p);
  s.env.model.system_reset();
  OtpImage image = build_otp(p, b.config.rs_t);
  s.sealed(0, secret_slot0_seed)(image);
  b.power_on(image);
  if (!b.wait_boot()) return;
  s.env.model.boot(b.otp.memory, false);
  s.env.model.flush_failed(b.model.check_vector(stuck));
  b.run(200);
  b.check(b.key_port.valid_cycles == 0, "key on the port while the core is held");
  b.check(b.top->quiesce_req, "core released after a failed boot flush");
  const PufStatus st = s.status();
  b.check(st.outcome == kPufKeyLoaded, "reconstruction did not pass beside the failed flush");
  b.check(!st.key_valid, "PUF_STATUS shows the key valid while the core is held");
  b.set_stuck({});
  s.env.setup_lbist({0x1B157EED5EED0001ull}, {2}, {}, session_length(b));
  s.env.clear_irq();
  if (!s.env.start_run()) return b.fail("run refused");
  s.env.finish_run("CPU LBIST run after the failed boot flush");
  key_back(s, "after the passing flushes");

  // a chain sticks in the run, so the exit flush fails and holds the core again
  s.env.clear_irq();
  if (!s.env.start_run()) return b.fail("run refused");
  s.env.lbist.off();
  s.env.commit_pending = false;
  b.run_until([&] { return b.top->quiesce_req && b.top->core_scan_enable && (b.top->core_clock_enable & 0xF) == 0xF; }, 400);
  b.run(b.config.flush_length() + 200);
  b.set_stuck(stuck);
  const uint64_t valid_before = b.key_port.valid_cycles;
  b.run(s.env.run_budget());
  b.check(b.key_port.valid_cycles == valid_before, "key on the port while the core is held after the exit flush");
  b.check(b.top->quiesce_req, "core released after a failed exit flush");
  b.set_stuck({});
}

struct BootTime {
  uint64_t decision = 0;
  uint64_t quiesce_fall = 0;
  unsigned outcome = 0;
};

// a boot that polls PUF_STATUS back to back from the release of rst_n until the PUF decision shows
bool timed_boot(PufSession &s, unsigned lifecycle, const std::function<void(OtpImage &)> &edit, BootTime &out) {
  Bench &b = s.b;
  Personality p = b.model.personality();
  p.base_lifecycle = lifecycle;
  b.model = BfsModel(b.config, p);
  s.env.model.system_reset();
  s.env.lbist.off();
  OtpImage image = build_otp(p, b.config.rs_t);
  if (edit) edit(image);
  s.trace->clear_session();
  b.power_on(image);
  for (int poll = 0; poll < 2000 && !out.decision; poll++) {
    const ApbMaster::Transfer t = s.env.access(false, kApbPufStatus);
    if (t.rdata & 7) {
      out.decision = t.setup - s.trace->release;
      out.outcome = t.rdata & 7;
    }
  }
  if (!b.wait_boot()) return false;
  s.env.model.boot(b.otp.memory, false);
  out.quiesce_fall = s.trace->first_quiesce_fall ? s.trace->first_quiesce_fall - s.trace->release : 0;
  if (!out.decision) {
    b.fail("PUF_STATUS never left pending during boot");
    return false;
  }
  b.check(out.quiesce_fall >= out.decision,
          "quiesce_req fell " + std::to_string(out.quiesce_fall) + " cycles after the release of rst_n, before the PUF "
          "decision at " + std::to_string(out.decision));
  return s.env.check_status("after boot");
}

// boot and reconstruction time with a sealed slot and with none, at read latency 8 and 23
void boot_time(Bench &b) {
  PufSession s(b);
  b.puf.load(die_stable);
  const bool default_point = b.config.max_chain_len == 1024 && b.config.rs_t == 4 && b.config.puf_repeat == 11;
  for (unsigned latency : {8u, 23u}) {
    b.otp.read_latency = latency;
    BootTime none, sealed;
    if (!timed_boot(s, kLcManufacturing, nullptr, none)) return;
    b.check(none.outcome == kPufNotEnrolled, "outcome " + std::to_string(none.outcome) + " without a sealed slot");
    if (!timed_boot(s, kLcManufacturing, s.sealed(0, secret_slot0_seed), sealed)) return;
    b.check(sealed.outcome == kPufKeyLoaded, "outcome " + std::to_string(sealed.outcome) + " with a sealed slot");
    key_back(s, "after the boot at latency " + std::to_string(latency));
    const bool limit_applies = default_point && latency == 8;
    const bool met = sealed.decision <= kBootReconstructionLimit;
    for (const auto &[name, time] : {std::pair<const char *, BootTime>{"none", none}, {"sealed", sealed}})
      std::printf("puf-boot MAX_CHAIN_LEN %u RS_T %u R %u latency %u slot %s decision %llu quiesce-fall %llu%s\n",
                  b.config.max_chain_len, b.config.rs_t, b.config.puf_repeat, latency, name,
                  (unsigned long long)time.decision, (unsigned long long)time.quiesce_fall,
                  std::string(name) == "sealed" && limit_applies
                      ? (std::string(" limit ") + std::to_string(kBootReconstructionLimit) + (met ? " met" : " missed"))
                            .c_str()
                      : "");
    if (limit_applies) {
      b.check(met, "reconstruction ended " + std::to_string(sealed.decision) + " cycles after the release of rst_n, "
                   "limit " + std::to_string(kBootReconstructionLimit));
      // the reconstruction ends inside the boot flush, so the first fall of quiesce_req is not delayed
      b.check(sealed.quiesce_fall <= none.quiesce_fall + 8,
              "quiesce_req falls at " + std::to_string(sealed.quiesce_fall) + " with a sealed slot, at " +
                  std::to_string(none.quiesce_fall) + " without");
    }
    if (b.config.max_chain_len == 64)
      b.check(sealed.quiesce_fall > none.quiesce_fall,
              "at MAX_CHAIN_LEN 64 quiesce_req did not wait for the reconstruction");
  }
  b.otp.read_latency = b.options.otp_read_latency;
}

// enrollment time from the commit of mode 6 to its end, with the 32-cycle OTP model, then a boot
void enroll_time(Bench &b) {
  PufSession s(b);
  b.puf.load(die_stable);
  b.puf.set_rate(0.10);
  if (!s.boot(kLcManufacturing)) return;
  if (!s.cpu_enroll("CPU enrollment", kEnrollDone)) return;
  const uint64_t cycles = s.trace->session_end - s.trace->session_start;
  std::printf("puf-enroll MAX_CHAIN_LEN %u RS_T %u R %u latency %u program %u cycles %llu limit %llu %s\n",
              b.config.max_chain_len, b.config.rs_t, b.config.puf_repeat, b.otp.read_latency, b.otp.program_latency,
              (unsigned long long)cycles, (unsigned long long)kEnrollmentLimit,
              cycles <= kEnrollmentLimit ? "met" : "missed");
  b.check(cycles <= kEnrollmentLimit, "enrollment took " + std::to_string(cycles) + " cycles");
  s.check_key_references("CPU enrollment");
  key_back(s, "after the enrollment");
  if (!s.power_cycle(kLcManufacturing)) return;
  b.check(s.status().outcome == kPufKeyLoaded, "no key after the boot that follows the enrollment");
  key_back(s, "after the boot");
  b.check(b.device_key() == s.last.enrollment.key, "boot key differs from the enrollment's");
}

// an unstable PUF tears slot 0, a calm one then takes slot 1, and a die with both slots torn cannot enroll
void unstable(Bench &b) {
  PufSession s(b);
  b.puf.load(die_unstable);
  b.puf.add_unstable(kUnstableCells, unstable_cells_seed);
  if (!s.boot(kLcManufacturing)) return;
  s.cpu_enroll("unstable PUF", kEnrollUnstable);
  PufStatus st = s.status();
  b.check(st.slots[0] == kPufSlotTorn, "slot 0 state " + std::to_string(st.slots[0]) + " after the unstable check");
  b.check(!st.seal_issued, "seal issued for an unstable PUF");
  b.check(!puf_slot_sealed(b.otp.memory, 0), "slot 0 sealed for an unstable PUF");
  std::printf("  [%s] the check corrected %u bytes, %s\n", b.name.c_str(), s.last.check.corrected,
              s.last.check.correctable ? "correctable" : "uncorrectable");

  b.puf.unstable.fill(0);
  s.cpu_enroll("enrollment of the calm PUF", kEnrollDone);
  b.check(s.last.slot == 1, "the second enrollment took slot " + std::to_string(s.last.slot));
  st = s.status();
  b.check(st.slots[0] == kPufSlotTorn && st.slots[1] == kPufSlotSealed,
          "slot states " + std::to_string(st.slots[0]) + " " + std::to_string(st.slots[1]));
  s.check_key_references("enrollment of the calm PUF");
  key_back(s, "after the second enrollment");
  if (!s.power_cycle(kLcManufacturing)) return;
  b.check(s.status().outcome == kPufKeyLoaded, "no key from slot 1 after the power cycle");
  key_back(s, "after the power cycle");

  // a stray bit in each slot
  if (!s.boot(kLcManufacturing, [](OtpImage &image) {
        image[PufGeometry::slot_base(0) + 5] = 0x00000010;
        image[PufGeometry::slot_base(1) + 90] = 0x80000000;
      }))
    return;
  const uint64_t from = b.cycle;
  s.cpu_enroll("both slots torn", kEnrollNoSlot);
  b.check(s.trace->count(from, [](const Trace::Request &r) { return r.write; }) == 0,
          "a program was issued without a blank slot");
  st = s.status();
  b.check(st.slots[0] == kPufSlotTorn && st.slots[1] == kPufSlotTorn,
          "slot states " + std::to_string(st.slots[0]) + " " + std::to_string(st.slots[1]) + " after the scan");
}

// an enrollment started by the CPU or the TAP, left running
bool start_enrollment(PufSession &s, bool cpu, PufSession::Start &start, const std::string &where) {
  Bench &b = s.b;
  if (!cpu) return s.tap_enroll_start(where, start);
  s.env.bank_write(kCfgMode, kModeEnroll, where + ": mode 6");
  s.env.clear_irq();
  start = s.mark();
  if (!s.env.start_run()) {
    b.fail(where + ": the model refuses the run");
    return false;
  }
  return true;
}

struct Holds {
  Bench &b;
  bool otp = false, entropy = false, puf = false;
  void hold_otp() {
    otp = true;
    b.otp.ready_probability = 0;
  }
  void hold_entropy() {
    entropy = true;
    b.entropy.stall_until = std::numeric_limits<uint64_t>::max();
  }
  void hold_puf() {
    puf = true;
    b.puf.ready_probability = 0;
  }
  void release() {
    b.otp.ready_probability = b.options.otp_ready_probability;
    b.entropy.stall_until = 0;
    b.puf.ready_probability = 0.8;
    otp = entropy = puf = false;
  }
};

// runs until the enrollment is in the phase and holds it there; lead is the cycles the abort needs to arrive
bool reach_phase(PufSession &s, unsigned phase, uint64_t lead, Holds &holds) {
  Bench &b = s.b;
  Trace &t = *s.trace;
  const unsigned base = PufGeometry::slot_base(0);
  const unsigned helper = s.g.helper_words();
  const uint64_t budget = s.session_budget();
  auto since = [&] { return t.session_start ? t.session_start : std::numeric_limits<uint64_t>::max(); };
  auto helper_programs = [&] {
    return t.count(since(), [&](const Trace::Request &r) { return r.write && r.address - base < helper; });
  };
  auto check_programs = [&] {
    return t.count(since(), [&](const Trace::Request &r) {
      return r.write && r.address - base >= helper && r.address - base < helper + kPufCheckWords;
    });
  };
  switch (phase) {
    case kEntryFlush: {
      if (!b.run_until([&] { return t.flush_start != 0; }, b.config.grant_to_open_limit() + 4000)) return false;
      const uint64_t aim = t.flush_start + b.config.flush_length() / 2 - std::min<uint64_t>(lead, 16);
      b.run_until([&] { return b.cycle >= aim; }, b.config.flush_length());
      return t.session_start == 0 && b.cycle + lead < t.flush_start + b.config.flush_length();
    }
    case kSlotScan:
      if (!b.run_until([&] { return t.count(since(), [](const Trace::Request &r) { return !r.write; }) >= 16; }, budget))
        return false;
      holds.hold_otp();
      return true;
    case kEntropyDraw:
      if (!b.run_until([&] { return t.count_since(t.entropy, since()) >= 3; }, budget)) return false;
      holds.hold_entropy();
      return true;
    case kHelper:
      if (!b.run_until([&] { return helper_programs() >= 8; }, budget)) return false;
      holds.hold_otp();
      return true;
    case kCheckValue:
      if (!b.run_until([&] { return check_programs() >= 1; }, budget)) return false;
      holds.hold_otp();
      return true;
    case kCheck: {
      if (!b.run_until([&] { return check_programs() >= kPufCheckWords; }, budget)) return false;
      uint64_t from = 0;
      for (const Trace::Request &r : t.otp)
        if (r.write && r.address - base >= helper) from = r.cycle;
      if (!b.run_until([&] { return t.count_since(t.puf, from + 1) >= 12; }, budget)) return false;
      holds.hold_puf();
      return true;
    }
    default:
      // the seal's program is answered late, so the abort lands in its window
      if (!b.run_until([&] { return check_programs() >= kPufCheckWords; }, budget)) return false;
      b.otp.program_latency = unsigned(std::max<uint64_t>(600, 2 * lead + 200));
      return b.run_until([&] {
        return t.count(since(), [&](const Trace::Request &r) { return r.write && r.address == base + kPufSealWord; }) > 0;
      }, budget);
  }
}

// an abort from the source in each phase of an enrollment, each from a fresh OTP image
void abort_phases(Bench &b, Source source) {
  PufSession s(b);
  b.puf.load(die_stable);
  const bool cpu = source == Source::kApb;
  const std::string name = source_name(source);
  const uint64_t bound = b.config.abort_to_mission_limit();
  for (unsigned phase = 0; phase < kPhases; phase++) {
    const std::string where = name + " in the " + kPhaseNames[phase];
    // the grant expires 2^GRANT_IDLE_LOG2 cycles after the response, long after the entry flush
    if (source == Source::kExpiry && phase == kEntryFlush) {
      std::printf("  [%s] %s: not reachable, the flush ends before the idle limit\n", b.name.c_str(), where.c_str());
      continue;
    }
    if (!s.boot(kLcManufacturing)) return;
    Holds holds{b};
    PufSession::Start start;
    if (!start_enrollment(s, cpu, start, where)) return;
    uint64_t lead = 0;
    if (source == Source::kTap) {
      // the update waits in Exit1-DR, so the abort leaves with two tck cycles
      b.config_op(kCfgOpAbort, 0, 0, false);
      lead = kCrossing + 24;
    }
    // The idle limit counts from the delivery of the RESPONSE, which lies kSynchronizer to kCrossing
    // cycles after its update, so the estimate of the expiry may be up to 14 cycles late.
    const uint64_t expiry = b.last_update + kCrossing + b.config.grant_idle_limit();
    const uint64_t earliest_expiry = b.last_update + kSynchronizer + b.config.grant_idle_limit();
    // A late seal response cannot span the wait for the idle limit within the abort bound, so the
    // seal program is held at the port until the grant has expired by the estimate.
    const unsigned seal_address = PufGeometry::slot_base(0) + kPufSealWord;
    const bool hold_seal = source == Source::kExpiry && phase == kSeal;
    if (hold_seal) {
      Bench *bench = &b;
      b.drivers.push_back([bench, expiry, seal_address] {
        auto &t = *bench->top;
        if (bench->cycle < expiry + 2 && t.otp_req_valid && t.otp_req_write && t.otp_req_addr == seal_address)
          t.otp_req_ready = 0;
      });
    }
    const bool in_phase = hold_seal ? b.run_until([&] {
      return s.trace->otp_offered && s.trace->offer.write &&
             s.trace->offer.address == PufGeometry::slot_base(0) + kPufSealWord;
    }, s.session_budget()) : reach_phase(s, phase, lead, holds);
    if (!in_phase) {
      holds.release();
      return b.fail(where + ": the enrollment did not reach the phase");
    }
    if (cpu && phase != kEntryFlush) s.env.model.commit();
    // fired is the latest arrival, from which the abort bound is measured
    uint64_t fired = 0;
    Arrival arrival;
    switch (source) {
      case Source::kApb: {
        const ApbMaster::Transfer t = s.env.access(true, kApbCommand, kCommandAbort);
        fired = t.end;
        arrival = {fired, fired};
        s.env.model.abort();
        break;
      }
      case Source::kTap:
        // the CONFIG command is delivered kSynchronizer to kCrossing cycles after Update-DR, so the
        // estimate may be up to 14 cycles late
        b.tck_jitter = false;
        b.dr_update();
        b.tck_jitter = true;
        fired = b.last_update + kCrossing;
        arrival = {b.last_update + kSynchronizer, fired};
        b.model.abort();
        break;
      case Source::kTrst:
        // The TAP reset level follows trst_n and passes two flops, so the system side sees it two or
        // three cycles after the fall, and the estimate may be one cycle late.
        fired = b.cycle + 3;
        arrival = {b.cycle + kSynchronizer, fired};
        b.trst();
        break;
      case Source::kExpiry:
        if (b.cycle > expiry) {
          holds.release();
          return b.fail(where + ": the phase came after the grant expired");
        }
        b.run_until([&] { return b.cycle >= expiry; }, b.config.grant_idle_limit() + 100);
        fired = expiry;
        arrival = {earliest_expiry, expiry};
        b.model.grant_expired();
        break;
    }
    b.run_until([&] { return b.cycle >= fired + 2; }, 100);
    holds.release();
    b.otp.program_latency = 32;
    const bool reached = b.run_until([&] { return b.pins.mission() && b.pins.mission_since > fired; }, bound + 4000);
    const uint64_t took = reached ? b.pins.mission_since - fired : 0;
    std::printf("  [%s] %s at cycle %llu, mission after %llu cycles (bound %llu)\n", b.name.c_str(), where.c_str(),
                (unsigned long long)fired, (unsigned long long)took, (unsigned long long)bound);
    if (!reached) {
      const Status status = b.read_status();
      return b.fail(where + ": no mission, quiesce_req " + std::to_string(b.top->quiesce_req) + " core_scan_enable " +
                    std::to_string(b.top->core_scan_enable) + ", " + status.describe() + ", PUF_STATUS " +
                    s.status().describe());
    }
    b.check(took <= bound, where + " took " + std::to_string(took) + " cycles, bound " + std::to_string(bound));

    // responses drain in the exit flush; a request offered before the abort may still be taken
    b.run(200);
    const Trace &t = *s.trace;
    late_offers(s, start.cycle, arrival, where);
    check_offers(s, where);
    const bool programmed = t.count(start.cycle, [](const Trace::Request &r) { return r.write; }) > 0;
    const bool seal = t.count(start.cycle, [&](const Trace::Request &r) { return r.write && r.address == seal_address; }) > 0;
    std::array<unsigned, kPufSlots> slots = b.model.puf.slots;
    if (programmed) slots[0] = kPufSlotTorn;
    if (seal) slots[0] = expected_seal_slot(s, seal_outcome(s, start.cycle, arrival, seal_address), where);
    if (phase == kEntryFlush) {
      b.model.puf.enrolling = false;
    } else {
      b.model.puf.aborted(slots, seal);
      b.model.puf.enrolling = false;
    }
    if (b.model.mode == kModeEnroll) b.model.mode = kModeMission;
    if (!b.model.puf.key_loaded) b.key_port.expect_none(b);
    b.model.flush_passed();
    if (cpu) {
      s.env.model.raise(kIrqAbortDone);
      b.run(40);
      s.env.model.irq_status = s.env.access(false, kApbIrqStatus).rdata;
    }
    const PufStatus st = s.status();
    b.check(st.seal_issued == seal, where + ": seal issued " + std::to_string(st.seal_issued));
    // no enrollment started before the commit of mode 6, so the status stays as the boot left it
    const unsigned expected_status = phase == kEntryFlush ? kEnrollNone : kEnrollAborted;
    b.check(st.enroll_status == expected_status, where + ": enrollment status " + std::to_string(st.enroll_status) +
                                                     ", expected " + std::to_string(expected_status));
    s.check_puf_status(where);
    if (!cpu) b.read_status();
    s.env.check_status(where);
    if (hold_seal) b.drivers.pop_back();
  }
}

// the challenge of the TAP is answered with a nonce only after its refusal check, so a nonce means not locked
void check_tap_open(PufSession &s, const std::string &where) {
  Bench &b = s.b;
  const Challenge before = b.request_challenge(kLevelLbist);
  Challenge now;
  b.check(b.poll_challenge(before.serial, now), where + ": no nonce, the TAP is locked");
}

// an abort in the seal program's window, a retry refused until rst_n, and the seal found at the next boot;
// then a seal program held at the port across the abort
void seal_window(Bench &b) {
  PufSession s(b);
  b.puf.load(die_stable);
  const unsigned seal_address = PufGeometry::slot_base(0) + kPufSealWord;
  for (bool held : {false, true}) {
    const std::string where = held ? "seal program held at the port" : "seal program in flight";
    if (!s.boot(kLcManufacturing)) return;
    PufSession::Start start;
    if (!start_enrollment(s, true, start, where)) return;
    Holds holds{b};
    bool hold_seal = false;
    b.drivers.push_back([&] {
      auto &t = *b.top;
      if (hold_seal && t.otp_req_valid && t.otp_req_write && t.otp_req_addr == seal_address) t.otp_req_ready = 0;
    });
    if (held) {
      hold_seal = true;
      if (!b.run_until([&] { return s.trace->otp_offered && s.trace->offer.write && s.trace->offer.address == seal_address; },
                       s.session_budget()))
        return b.fail(where + ": the seal program was not offered");
      b.run(20);
    } else if (!reach_phase(s, kSeal, 0, holds)) {
      return b.fail(where + ": the seal program was not issued");
    }
    s.env.model.commit();
    const ApbMaster::Transfer abort = s.env.access(true, kApbCommand, kCommandAbort);
    s.env.model.abort();
    hold_seal = false;
    b.otp.program_latency = 32;
    if (!b.run_until([&] { return b.pins.mission() && b.pins.mission_since > abort.end; },
                     b.config.abort_to_mission_limit() + 4000))
      return b.fail(where + ": no mission after the abort");
    b.check(b.pins.mission_since - abort.end <= b.config.abort_to_mission_limit(),
            where + ": abort took " + std::to_string(b.pins.mission_since - abort.end) + " cycles");
    b.run(800);
    b.drivers.pop_back();
    const bool accepted = s.trace->count(start.cycle, [&](const Trace::Request &r) {
      return r.write && r.address == seal_address;
    }) > 0;
    b.check(accepted, where + ": the seal program was never accepted");
    check_offers(s, where);
    const Arrival arrival{abort.end, abort.end};
    late_offers(s, start.cycle, arrival, where);
    for (const Trace::Request &r : s.trace->otp)
      if (r.cycle >= start.cycle && r.address == seal_address)
        std::printf("  [%s] %s: %s of the seal word offered at cycle %llu, accepted at %llu, abort at %llu\n",
                    b.name.c_str(), where.c_str(), r.write ? "program" : "read", (unsigned long long)r.offered,
                    (unsigned long long)r.cycle, (unsigned long long)abort.end);
    const unsigned slot_state = expected_seal_slot(s, seal_outcome(s, start.cycle, arrival, seal_address), where);
    b.model.puf.aborted({slot_state, b.model.puf.slots[1]}, true);
    b.model.puf.enrolling = false;
    if (!b.model.puf.key_loaded) b.key_port.expect_none(b);
    b.model.flush_passed();
    s.env.model.raise(kIrqAbortDone);
    b.run(40);
    s.env.model.irq_status = s.env.access(false, kApbIrqStatus).rdata;
    PufStatus st = s.status();
    std::printf("  [%s] %s: slot 0 state %u after the abort, OTP seal word %s\n", b.name.c_str(), where.c_str(),
                st.slots[0], hex32(b.otp.memory[seal_address]).c_str());
    b.check(st.seal_issued, where + ": seal issued not set");
    b.check(st.enroll_status == kEnrollAborted, where + ": status " + std::to_string(st.enroll_status));
    b.check(st.slots[0] == slot_state,
            where + ": slot 0 state " + std::to_string(st.slots[0]) + ", expected " + std::to_string(slot_state));
    s.check_puf_status(where);

    const uint64_t from = b.cycle;
    s.cpu_enroll(where + ", retry", kEnrollSealIssued);
    b.check(s.trace->count(from, [](const Trace::Request &) { return true; }) == 0,
            where + ": the refused retry issued OTP requests");
    const AesKey session_key = reference_key(kept_words(
        std::vector<uint32_t>(b.entropy.taken.begin() + long(start.entropy), b.entropy.taken.end())));

    // the seal took, so the next boot reconstructs slot 0 with the aborted session's key
    if (!s.power_cycle(kLcManufacturing)) return;
    st = s.status();
    b.check(st.outcome == kPufKeyLoaded, where + ": outcome " + std::to_string(st.outcome) + " after the power cycle");
    b.check(!st.seal_issued, where + ": seal issued survives rst_n");
    if (key_back(s, where + ", after the power cycle"))
      b.check(b.device_key() == session_key, where + ": the boot key is not the aborted session's K");
  }
}

// two sealed slots: failed reconstruction with the alarm, never a fallback, and the TAP stays open
void two_sealed(Bench &b) {
  PufSession s(b);
  b.puf.load(die_stable);
  if (!s.boot(kLcManufacturing, s.sealed(0, secret_slot0_seed, s.sealed(1, secret_slot1_seed)))) return;
  const PufStatus st = s.status();
  b.check(st.outcome == kPufTwoSealed, "outcome " + std::to_string(st.outcome));
  b.check(st.fault, "PUF_STATUS fault clear");
  b.check(b.top->alarm_o, "no alarm");
  b.check((s.fault() >> kFaultPuf) & 1, "FAULT bit 6 clear");
  b.check(b.key_port.valid_cycles == 0, "a key reached the port");
  b.check(b.puf.reads == b.puf.reset_mark, "PUF read with two sealed slots");
  s.check_puf_status("two sealed slots");
  check_tap_open(s, "two sealed slots");
}

// rst_n alone in the middle of the boot reconstruction, and accesses in the first cycle after it
void rst_mid_reconstruction(Bench &b) {
  PufSession s(b);
  b.puf.load(die_stable);
  Personality p = b.model.personality();
  b.model = BfsModel(b.config, p);
  s.env.model.system_reset();
  OtpImage image = build_otp(p, b.config.rs_t);
  s.sealed(0, secret_slot0_seed)(image);
  b.power_on(image);
  const uint64_t half = s.g.helper_words() / 2;
  if (!b.run_until([&] { return b.puf.reads - b.puf.reset_mark >= half; }, 4000))
    return b.fail("the boot reconstruction did not start");
  s.env.assert_rst();
  b.run(6);
  b.check(!b.top->puf_req_valid && !b.top->otp_req_valid, "PUF or OTP request in reset");
  ApbMaster::Transfer id, status;
  id.addr = kApbId;
  status.addr = kApbPufStatus;
  s.env.master.queue.push_back(id);
  s.env.master.queue.push_back(status);
  const size_t finished = s.env.master.finished.size();
  b.release_rst();
  b.run(20);
  if (s.env.master.finished.size() < finished + 2) return b.fail("APB accesses after rst_n did not complete");
  const ApbMaster::Transfer &seen_id = s.env.master.finished[finished];
  const ApbMaster::Transfer &seen_status = s.env.master.finished[finished + 1];
  b.check(!seen_id.error && seen_id.rdata == kApbIdRelease14, "ID in the first cycle after rst_n " + hex32(seen_id.rdata));
  b.check(!seen_status.error && (seen_status.rdata & 7) == kPufPending,
          "PUF_STATUS in the first cycles after rst_n " + hex32(seen_status.rdata));
  if (!b.wait_boot()) return;
  s.env.model.boot(b.otp.memory, false);
  b.check(s.status().outcome == kPufKeyLoaded, "no key after the reset in mid-reconstruction");
  key_back(s, "after the reset");
  s.check_puf_status("after the reset");
  s.env.check_status("after the reset");
}

// rst_n alone in the helper programming of an enrollment: slot 0 stays as the OTP holds it, and the
// next enrollment takes slot 1
void rst_mid_enrollment(Bench &b) {
  PufSession s(b);
  b.puf.load(die_stable);
  if (!s.boot(kLcManufacturing)) return;
  PufSession::Start start;
  if (!start_enrollment(s, true, start, "enrollment")) return;
  s.env.model.commit();
  const unsigned base = PufGeometry::slot_base(0);
  const unsigned helper = s.g.helper_words();
  if (!b.run_until([&] {
        return s.trace->count(start.cycle, [&](const Trace::Request &r) { return r.write && r.address - base < helper; }) >= 10;
      }, s.session_budget()))
    return b.fail("helper programming did not start");
  s.env.assert_rst();
  b.model.puf.enrolling = false;
  b.run(6);
  ApbMaster::Transfer status;
  status.addr = kApbPufStatus;
  const size_t finished = s.env.master.finished.size();
  s.env.master.queue.push_back(status);
  b.release_rst();
  b.run(20);
  if (s.env.master.finished.size() <= finished) return b.fail("APB access after rst_n did not complete");
  b.check(s.env.master.finished[finished].rdata == 0, "PUF_STATUS in the first cycles after rst_n " +
                                                          hex32(s.env.master.finished[finished].rdata));
  if (!b.wait_boot()) return;
  s.env.model.boot(b.otp.memory, false);
  b.check(puf_slot_state(b.otp.memory, 0) == kPufSlotTorn, "slot 0 not torn in the OTP after the reset");
  const PufStatus st = s.status();
  b.check(st.outcome == kPufNotEnrolled, "outcome " + std::to_string(st.outcome) + " after the reset");
  b.check(st.slots[0] == kPufSlotBlank && st.slots[1] == kPufSlotBlank, "slot states before a scan");
  s.check_puf_status("after the reset");
  s.cpu_enroll("enrollment after the reset", kEnrollDone);
  b.check(s.last.slot == 1, "the enrollment after the reset took slot " + std::to_string(s.last.slot));
  if (!s.power_cycle(kLcManufacturing)) return;
  b.check(s.status().outcome == kPufKeyLoaded, "no key after the power cycle");
  if (key_back(s, "after the power cycle")) b.check(b.device_key() == s.last.enrollment.key, "boot key differs");
}

// K and V against OpenSSL after a TAP enrollment, and the program of word 0x138 leaves 0x38 and its copy alone
void key_check_value(Bench &b) {
  PufSession s(b);
  b.puf.load(die_stable);
  b.puf.set_rate(0.10);
  if (!s.boot(kLcManufacturing)) return;
  const uint32_t advance = b.otp.memory[kOtpAdvance];
  const uint32_t lock = b.otp.memory[kOtpLock];
  const uint64_t from = b.cycle;
  if (!s.tap_enroll("TAP enrollment", kEnrollDone)) return;
  s.check_key_references("TAP enrollment");
  uint32_t alias = 0;
  bool programmed = false;
  for (const Trace::Request &r : s.trace->otp)
    if (r.cycle >= from && r.write && r.address == kAliasAdvance) {
      alias = r.data;
      programmed = true;
    }
  b.check(programmed, "word 0x138 was not programmed by the enrollment");
  std::printf("  [%s] word 0x138 programmed with %s, advance bits %s\n", b.name.c_str(), hex32(alias).c_str(),
              (alias & 7) ? "set" : "clear, so the alias check is weak for this seed");
  b.check(b.otp.memory[kOtpAdvance] == advance, "OTP word 0x38 changed");
  b.check(b.otp.memory[kOtpLock] == lock, "OTP word 0x39 changed");
  const uint32_t status = s.env.access(false, kApbStatusLo).rdata;
  b.check(((status >> 24) & 3) == kLcManufacturing, "effective lifecycle " + std::to_string((status >> 24) & 3));
  b.check(!((status >> 5) & 1), "permanent lock after the program of 0x139");
  s.env.check_status("after the enrollment");
  key_back(s, "after the TAP enrollment");
  if (!s.power_cycle(kLcManufacturing)) return;
  const uint32_t after = s.env.access(false, kApbStatusLo).rdata;
  b.check(((after >> 24) & 3) == kLcManufacturing, "effective lifecycle after the power cycle");
  if (key_back(s, "after the power cycle")) b.check(b.device_key() == s.last.enrollment.key, "boot key differs");
}

// a changed V, and helper words that make the decoder land on another codeword, fail the key check
void check_mismatch(Bench &b) {
  PufSession s(b);
  b.puf.load(die_stable);
  const unsigned t = b.config.rs_t;
  const unsigned bytes = s.g.record_bytes();

  auto failed = [&](const std::string &where, unsigned outcome) {
    const PufStatus st = s.status();
    b.check(st.outcome == outcome, where + ": outcome " + std::to_string(st.outcome) + ", expected " +
                                       std::to_string(outcome));
    b.check(st.fault && b.top->alarm_o && ((s.fault() >> kFaultPuf) & 1), where + ": no fault or alarm");
    b.check(b.key_port.valid_cycles == 0, where + ": a key reached the port");
    s.check_puf_status(where);
    check_tap_open(s, where);
  };

  if (!s.boot(kLcManufacturing, s.sealed(0, secret_slot0_seed, [&](OtpImage &image) {
        image[PufGeometry::slot_base(0) + s.g.check_base() + 2] ^= 0x00010000;
      })))
    return;
  failed("V with one bit changed", kPufCheckMismatch);

  // the voted word carries T + 1 bytes of a neighbour codeword, which lies within T of it
  const PufSecret secret = random_secret(secret_slot0_seed);
  PufSecret other = secret;
  other[0] ^= 0x01;
  const std::vector<uint8_t> mine = rs_encode(std::vector<uint8_t>(secret.begin(), secret.end()), t);
  const std::vector<uint8_t> theirs = rs_encode(std::vector<uint8_t>(other.begin(), other.end()), t);
  std::vector<unsigned> differ;
  for (unsigned i = 0; i < bytes; i++)
    if (mine[i] != theirs[i]) differ.push_back(i);
  std::vector<uint8_t> voted = mine;
  for (unsigned i = 0; i <= t && i < differ.size(); i++) voted[differ[i]] = theirs[differ[i]];
  const RsDecode decoded = rs_decode(voted, t);
  b.check(decoded.correctable && decoded.codeword == theirs,
          "the reference decoder does not land on the neighbour, " + std::to_string(differ.size()) + " bytes differ");
  if (!s.boot(kLcManufacturing, s.sealed(0, secret_slot0_seed, [&](OtpImage &image) {
        for (unsigned i = 0; i <= t && i < differ.size(); i++)
          s.edit_byte(image, 0, differ[i], uint8_t(mine[differ[i]] ^ theirs[differ[i]]), s.g.repeat);
      })))
    return;
  failed("miscorrection to a neighbour codeword", kPufCheckMismatch);
  std::printf("  [%s] miscorrection: %zu bytes differ, %u moved\n", b.name.c_str(), differ.size(), t + 1);
}

// refused lifecycles, the other side's resource, no grant, and the TAP locked
void refusals(Bench &b) {
  PufSession s(b);
  b.puf.load(die_stable);
  for (unsigned lifecycle : {kLcPersonalized, kLcField, kLcReturned}) {
    const std::string where = "CPU enrollment in lifecycle " + std::to_string(lifecycle);
    if (!s.boot(lifecycle)) return;
    const uint64_t from = b.cycle;
    s.cpu_enroll(where, kEnrollRefused);
    b.check(s.trace->count(from, [](const Trace::Request &) { return true; }) == 0,
            where + ": OTP requests of the PUF area");
  }
  if (!s.boot(kLcField)) return;
  s.tap_enroll("TAP enrollment in the field", kEnrollRefused);

  // the TAP owns the resource with a long LBIST run: the CPU's enrollment is refused
  if (!s.boot(kLcManufacturing)) return;
  const uint64_t booted = b.cycle;
  b.config_write(kCfgMode, kModeLbist);
  b.model.config_write(kCfgMode, kModeLbist);
  for (const auto &[address, data] : std::vector<std::pair<unsigned, uint32_t>>{
           {kCfgLbist, 1}, {kCfgSeedBase, 0x1B157EED}, {kCfgSeedBase + 1, 1}, {kCfgCountBase, 400},
           {kCfgScan, session_length(b) | b.config.min_fill() << 16}}) {
    b.config_write(address, data);
    b.model.config_write(address, data);
  }
  if (!b.authenticate(kLevelLbist)) return;
  b.model.opened(b.model.entry());
  b.run(b.config.flush_length() + 400);
  s.env.bank_write(kCfgMode, kModeEnroll, "mode 6");
  s.env.clear_irq();
  b.check(!s.env.start_run(), "the model accepts a CPU enrollment while the TAP owns the resource");
  b.run(40);
  const uint32_t irq = s.env.access(false, kApbIrqStatus).rdata;
  b.check(irq & (1u << kIrqError), "no error interrupt for the refused enrollment");
  s.env.model.irq_status = irq;
  s.env.check_run_refusal("enrollment while the TAP owns");
  b.check(s.trace->count(booted, [](const Trace::Request &) { return true; }) == 0, "PUF-area OTP request");
  b.config_op(kCfgOpAbort, 0, 0);
  b.model.abort();
  b.run(b.config.abort_to_mission_limit() + 400);
  b.model.flush_passed();
  s.env.clear_irq();

  // the CPU owns the resource in its enrollment: a challenge is refused, the enrollment goes on
  PufSession::Start start;
  if (!start_enrollment(s, true, start, "CPU enrollment")) return;
  s.env.model.commit();
  b.run_until([&] { return s.trace->session_start != 0; }, 4 * uint64_t(b.config.flush_length()) + 2000);
  b.request_challenge(kLevelLbist);
  if (!s.wait_session_end("CPU enrollment beside a challenge")) return;
  b.run_until([&] { return bool(s.env.access(false, kApbIrqStatus).rdata & (1u << kIrqDone)); }, 400);
  s.env.model.reached_mission();
  s.take(s.decide(start, b.model.lifecycle));
  s.finish("CPU enrollment beside a challenge", kEnrollDone);
  const Status tap = b.read_status();
  b.check(tap.refusal == kRefuseOwned, "refusal " + std::to_string(tap.refusal) + " for a challenge in a CPU enrollment");
  b.check(!tap.nonce_pending, "the challenge refused in the CPU enrollment is still pending");
  b.model.refusal = tap.refusal;

  // apply without a grant
  b.config_write(kCfgMode, kModeEnroll);
  b.model.config_write(kCfgMode, kModeEnroll);
  b.config_op(kCfgOpApply, 0, 0);
  b.run(200);
  Status seen = b.read_status();
  b.check(seen.refusal == kRefuseNoGrant, "refusal " + std::to_string(seen.refusal) + " for an apply without a grant");
  b.check(!b.top->quiesce_req, "apply without a grant started a transition");

  // three failed responses lock the TAP, which then refuses the challenge for an enrollment
  for (int i = 0; i < 3; i++) {
    AesBlock wrong{};
    wrong[0] = uint8_t(i + 1);
    b.authenticate(kLevelLbist, false, &wrong);
    b.run(600);
  }
  b.request_challenge(kLevelLbist);
  b.run(400);
  seen = b.read_status();
  b.check(seen.lock_power && seen.refusal == kRefuseLocked,
          "challenge while locked: lock " + std::to_string(seen.lock_power) + " refusal " + std::to_string(seen.refusal));

  // the commit checks owner and level only, so a CPU enrollment opens while the TAP is locked and the
  // controller refuses it, because the seal of this power cycle's enrollment was issued
  b.model.refusal = seen.refusal;
  const uint64_t locked = b.cycle;
  s.cpu_enroll("CPU enrollment while the TAP is locked", kEnrollSealIssued);
  b.check(s.trace->session_start >= locked, "no enrollment session while the TAP is locked");
  b.check(s.trace->count(locked, [](const Trace::Request &) { return true; }) == 0,
          "PUF-area OTP request in the enrollment refused for its issued seal");
}

// a challenge in a TAP enrollment waits for its end; the nonce is drawn after the exit flush
void challenge_waits(Bench &b) {
  PufSession s(b);
  b.puf.load(die_stable);
  if (!s.boot(kLcManufacturing)) return;
  PufSession::Start start;
  if (!s.tap_enroll_start("TAP enrollment", start)) return;
  const unsigned base = PufGeometry::slot_base(0);
  const unsigned helper = s.g.helper_words();
  if (!b.run_until([&] {
        return s.trace->count(start.cycle, [&](const Trace::Request &r) { return r.write && r.address - base < helper; }) >= 4;
      }, s.session_budget()))
    return b.fail("helper programming did not start");
  const Challenge before = b.read_challenge(true, kLevelLbist);
  const uint64_t asked = b.cycle;
  if (!s.wait_session_end("TAP enrollment with a challenge")) return;
  s.take(s.decide(start, b.model.lifecycle));
  b.check(s.last.status == kEnrollDone, "the model's status " + std::to_string(s.last.status));
  b.model.challenge(kLevelLbist);
  Challenge now;
  if (!b.poll_challenge(before.serial, now)) return b.fail("no nonce after the enrollment");
  b.check(now.nonce == b.model.nonce(), "nonce " + hex(now.nonce) + " expected " + hex(b.model.nonce()));
  const uint64_t session_end = s.trace->session_end;
  const size_t nonce_words = s.trace->count_since(s.trace->entropy, session_end);
  b.check(nonce_words >= 2, std::to_string(nonce_words) + " entropy words after the session, 2 expected");
  const unsigned seal = base + kPufSealWord;
  b.check(s.trace->count(asked, [&](const Trace::Request &r) { return r.write && r.address == seal; }) == 1,
          "the enrollment did not reach its seal after the challenge");
  std::printf("  [%s] challenge at %llu, session end %llu\n", b.name.c_str(), (unsigned long long)asked,
              (unsigned long long)session_end);
  const PufStatus st = s.status();
  b.check(st.enroll_status == kEnrollDone, "enrollment status " + std::to_string(st.enroll_status));
  s.check_key_references("TAP enrollment with a challenge");
}

// a stalled entropy source, repeats inside the draw, and four repeats in a row
void entropy(Bench &b) {
  PufSession s(b);
  b.puf.load(die_stable);
  if (!s.boot(kLcManufacturing)) return;
  b.entropy.stall_until = b.cycle + 4 * uint64_t(b.config.flush_length()) + 3000;
  s.cpu_enroll("stalled entropy", kEnrollDone);
  b.check(s.trace->session_end - s.trace->session_start > 3000 || !s.trace->session_end, "the stall did not show");
  s.check_key_references("stalled entropy");

  const std::vector<uint32_t> three = {0x11111111, 0x22222222, 0x22222222, 0x22222222, 0x22222222, 0x33333333,
                                       0x44444444, 0x55555555, 0x66666666, 0x77777777, 0x88888888};
  if (!s.boot(kLcManufacturing)) return;
  b.entropy.script.assign(three.begin(), three.end());
  s.cpu_enroll("three repeats", kEnrollDone);
  b.check(!s.status().fault && !b.top->alarm_o, "alarm after three repeats");
  s.check_key_references("three repeats");

  const std::vector<uint32_t> four = {0x11111111, 0x22222222, 0x22222222, 0x22222222, 0x22222222, 0x22222222,
                                      0x33333333, 0x44444444, 0x55555555, 0x66666666, 0x77777777};
  if (!s.boot(kLcManufacturing)) return;
  const uint64_t from = b.cycle;
  b.entropy.script.assign(four.begin(), four.end());
  s.cpu_enroll("four repeats", kEnrollEntropy);
  // the TAP's STATUS shows the value captured at the scan before
  b.read_status();
  const Status seen = b.read_status();
  b.check(seen.entropy_alarm && b.top->alarm_o, "no entropy alarm after four repeats: " + seen.describe());
  b.check((s.fault() >> kFaultEntropy) & 1, "FAULT bit 2 clear after four repeats");
  b.check(s.trace->count(from, [](const Trace::Request &r) { return r.write; }) == 0, "programs after four repeats");
}

// an OTP error on a helper program of an enrollment, and on a helper read of the boot reconstruction
void otp_errors(Bench &b) {
  PufSession s(b);
  b.puf.load(die_stable);
  if (!s.boot(kLcManufacturing)) return;
  const unsigned base = PufGeometry::slot_base(0);
  const unsigned helper = s.g.helper_words();
  bool armed = false;
  uint64_t from = 0;
  b.monitors.push_back([&](Bench &bb) {
    if (!armed && from && s.trace->count(from, [&](const Trace::Request &r) { return r.write && r.address - base < helper; }) >= 5) {
      bb.otp.error_request = long(bb.otp.accepted);
      armed = true;
    }
  });
  from = b.cycle;
  s.cpu_enroll("OTP error in helper programming", kEnrollOtpError);
  from = 0;
  b.monitors.pop_back();
  const PufStatus st = s.status();
  b.check(st.slots[0] == kPufSlotTorn, "slot 0 state " + std::to_string(st.slots[0]));
  b.check((s.fault() >> kFaultOtp) & 1, "FAULT bit 1 clear after the OTP error");
  b.check(b.top->alarm_o, "no alarm after the OTP error");
  b.otp.error_request = -1;

  // the error lands on a read of the sealed slot in the boot reconstruction
  Personality p = b.model.personality();
  b.model = BfsModel(b.config, p);
  s.env.model.system_reset();
  OtpImage image = build_otp(p, b.config.rs_t);
  s.sealed(0, secret_slot0_seed)(image);
  bool boot_armed = false;
  b.monitors.push_back([&](Bench &bb) {
    if (!boot_armed && bb.top->rst_n && bb.top->otp_req_valid && bb.top->otp_req_ready &&
        bb.top->otp_req_addr >= base + 8 && bb.top->otp_req_addr < base + helper) {
      bb.otp.error_request = long(bb.otp.accepted) + 1;
      boot_armed = true;
    }
  });
  b.power_on(image);
  if (!b.wait_boot()) return;
  b.monitors.pop_back();
  s.env.model.boot(b.otp.memory, true);
  const PufStatus boot = s.status();
  std::printf("  [%s] error on the read of OTP word %s\n", b.name.c_str(), hex32(uint32_t(b.otp.error_address)).c_str());
  b.check(boot.outcome == kPufOtpError, "outcome " + std::to_string(boot.outcome) + " after an OTP error in the reconstruction");
  b.check(boot.fault && b.top->alarm_o, "no fault or alarm");
  b.check(b.key_port.valid_cycles == 0, "a key reached the port");
  const Status seen = b.read_status();
  b.check(seen.keystore_error, "keystore_error clear after the OTP error");
  b.request_challenge(kLevelLbist);
  b.run(400);
  b.check(b.read_status().refusal == kRefuseLocked, "challenge not refused after the OTP error");
  b.otp.error_request = -1;
}

// whole code bytes wrong after voting: RS_T corrected, RS_T + 1 failed, and edits inside the vote's margin
void boot_corrections(Bench &b) {
  PufSession s(b);
  b.puf.load(die_stable);
  const unsigned t = b.config.rs_t;
  const unsigned r = s.g.repeat;
  const unsigned bytes = s.g.record_bytes();
  std::mt19937_64 pattern(error_pattern_seed);
  auto positions = [&](unsigned count) {
    std::vector<unsigned> all(bytes);
    for (unsigned i = 0; i < bytes; i++) all[i] = i;
    std::shuffle(all.begin(), all.end(), pattern);
    all.resize(count);
    return all;
  };
  auto delta = [&] { return uint8_t(1 + pattern() % 255); };
  struct Case {
    std::string name;
    std::vector<unsigned> positions;
    unsigned copies;
    unsigned outcome;
    unsigned corrected;
  };
  std::vector<Case> cases = {
      {"RS_T bytes in every copy", positions(t), r, kPufKeyLoaded, t},
      {"RS_T + 1 bytes in every copy", positions(t + 1), r, kPufUncorrectable, 0},
      {"2 RS_T + 2 bytes in (R - 1) / 2 copies", positions(2 * t + 2), (r - 1) / 2, kPufKeyLoaded, 0},
      {"RS_T bytes in (R + 1) / 2 copies", positions(t), (r + 1) / 2, kPufKeyLoaded, t},
  };
  // pad bytes of the last code word never reach the decoder
  if (bytes % 4) cases.push_back({"pad bytes in every copy", {bytes, unsigned(4 * s.g.record_words() - 1)}, r,
                                  kPufKeyLoaded, 0});
  const PufEnrollment e = s.enrollment(secret_slot0_seed);
  for (const Case &c : cases) {
    std::vector<uint8_t> deltas;
    for (size_t i = 0; i < c.positions.size(); i++) deltas.push_back(delta());
    // the reference decoder must see the same decision, or the pattern is replaced
    std::vector<uint8_t> voted = rs_encode(std::vector<uint8_t>(e.secret.begin(), e.secret.end()), t);
    if (c.copies > r / 2)
      for (size_t i = 0; i < c.positions.size(); i++)
        if (c.positions[i] < bytes) voted[c.positions[i]] ^= deltas[i];
    const RsDecode reference = rs_decode(voted, t);
    if (c.outcome == kPufUncorrectable && reference.correctable) {
      std::printf("  [%s] %s: pattern miscorrects in the reference decoder, skipped\n", b.name.c_str(), c.name.c_str());
      b.fail(c.name + ": the error pattern seed gives a miscorrection, choose another");
      continue;
    }
    const uint64_t valid_before = b.key_port.valid_cycles;
    if (!s.boot(kLcManufacturing, s.sealed(0, secret_slot0_seed, [&](OtpImage &image) {
          for (size_t i = 0; i < c.positions.size(); i++) s.edit_byte(image, 0, c.positions[i], deltas[i], c.copies);
        })))
      return;
    const PufStatus st = s.status();
    std::printf("  [%s] %s: outcome %u, corrected %u\n", b.name.c_str(), c.name.c_str(), st.outcome, st.corrected);
    b.check(st.outcome == c.outcome, c.name + ": outcome " + std::to_string(st.outcome) + ", expected " +
                                         std::to_string(c.outcome));
    if (c.outcome == kPufKeyLoaded) {
      b.check(st.corrected == c.corrected, c.name + ": corrected " + std::to_string(st.corrected) + ", expected " +
                                               std::to_string(c.corrected));
      key_back(s, c.name);
    } else {
      b.check(st.fault && b.top->alarm_o && ((s.fault() >> kFaultPuf) & 1), c.name + ": no fault, alarm or FAULT bit 6");
      b.check(b.key_port.valid_cycles == valid_before, c.name + ": a key reached the port");
      check_tap_open(s, c.name);
    }
    s.check_puf_status(c.name);
  }
}

// a CPU enrollment and the boot after it, at the point's R and RS_T
void enroll_boot(Bench &b) {
  PufSession s(b);
  b.puf.load(die_stable);
  // at R 5 and RS_T 2 only a quiet macro passes the check's margin with certainty
  b.puf.set_rate(s.g.repeat <= 5 ? 0.01 : 0.10);
  if (!s.boot(kLcManufacturing)) return;
  if (!s.cpu_enroll("CPU enrollment", kEnrollDone)) return;
  s.check_key_references("CPU enrollment");
  key_back(s, "after the enrollment");
  if (!s.power_cycle(kLcManufacturing)) return;
  const PufStatus st = s.status();
  b.check(st.outcome == kPufKeyLoaded, "outcome " + std::to_string(st.outcome) + " after the power cycle");
  if (key_back(s, "after the power cycle")) b.check(b.device_key() == s.last.enrollment.key, "boot key differs");
  std::printf("  [%s] R %u RS_T %u: check corrected %u, boot corrected %u\n", b.name.c_str(), s.g.repeat, s.g.rs_t,
              s.last.check.corrected, st.corrected);
}

// a repair record program and an enrollment in one power cycle share the encoder; both load at the next boot
void enroll_with_repair(Bench &b) {
  RepairEnv env(b);
  auto trace = std::make_shared<Trace>();
  b.monitors.push_back([trace](Bench &bb) { trace->sample(bb); });
  b.puf.load(die_stable);
  if (!env.boot(kLcManufacturing)) return;
  const std::vector<uint16_t> entries = env.vectors_entries("record_one_row_each");
  if (entries.empty()) return;
  env.inject_rows(entries);
  MbistSettings settings;
  settings.algorithm = kMatsPlus;
  settings.backgrounds = 1;
  settings.memories = env.point.memory_mask();
  settings.repair = true;
  settings.program = true;
  if (!env.cpu_run(settings, "repair and program")) return;
  env.check_repair_status("after programming", kProgramDone, false);

  // enrollment through the CPU bank, with the model's steps over what the ports delivered
  const size_t entropy = b.entropy.taken.size();
  const uint64_t reads = b.puf.reads;
  EnrollInputs inputs;
  inputs.lifecycle = b.model.lifecycle;
  inputs.lifecycle_at_seal = b.model.lifecycle;
  inputs.otp = b.otp.memory;
  trace->clear_session();
  b.model.puf.enrolling = true;
  b.key_port.expect_pending();
  env.apb_write(kApbBank + 4 * kCfgMode, kModeEnroll);
  env.apb_write(kApbIrqStatus, kIrqAll);
  env.apb_write(kApbCommand, kCommandRun);
  const uint64_t deadline = b.cycle + 4 * uint64_t(b.config.flush_length()) * b.config.shift_div + 40000;
  bool done = false;
  while (!done && b.cycle < deadline) {
    b.run(256);
    done = env.apb_read(kApbIrqStatus) & (1u << kIrqDone);
  }
  b.model.puf.enrolling = false;
  if (!done) return b.fail("the enrollment did not end");
  inputs.entropy.assign(b.entropy.taken.begin() + long(entropy), b.entropy.taken.end());
  inputs.reads = b.puf.since(reads);
  const EnrollResult result = b.model.puf.enroll(inputs);
  b.model.puf.enrolled(result);
  if (b.model.puf.key_loaded)
    b.key_port.expect_key(b, b.model.puf.key);
  else
    b.key_port.expect_none(b);
  const PufStatus st = PufStatus::decode(env.apb_read(kApbPufStatus));
  b.check(result.status == kEnrollDone && st.enroll_status == kEnrollDone,
          "enrollment status " + std::to_string(st.enroll_status) + ", model " + std::to_string(result.status));
  std::printf("  [%s] enrollment after the repair program: %llu cycles\n", b.name.c_str(),
              (unsigned long long)(trace->session_end - trace->session_start));

  if (!env.power_cycle(kLcManufacturing)) return;
  env.check_live("after the power cycle", entries);
  const PufStatus boot = PufStatus::decode(env.apb_read(kApbPufStatus));
  b.check(boot.outcome == kPufKeyLoaded, "outcome " + std::to_string(boot.outcome) + " after the power cycle");
  b.run(16);
  b.check(b.key_port.valid() && b.device_key() == result.enrollment.key, "the boot key is not the enrollment's K");
}

// full scan opens only in returned, where the key never returns after the advance
void key_full_returned(Bench &b) {
  PufSession s(b);
  b.puf.load(die_stable);
  if (!s.boot(kLcField, s.sealed(0, secret_slot0_seed))) return;
  if (!key_back(s, "after boot in field")) return;
  if (!advance_to_returned(s)) return;
  const uint64_t rises = b.key_port.rises;
  tap_scan(s, "TAP full scan session", kModeFull);
  b.run(200);
  b.check(b.key_port.rises == rises && !b.key_port.valid(), "key on the port after the advance to returned");
  b.check(s.status().outcome == kPufReturned, "outcome not returned after the full scan session");
  s.check_puf_status("after the full scan session");
  s.env.check_status("after the full scan session");
}

// An abort in the exit flush of an enrollment session. The enrollment has ended with its own
// status, which the abort leaves as it was.
void abort_exit_flush(Bench &b) {
  PufSession s(b);
  b.puf.load(die_stable);
  const uint64_t bound = b.config.abort_to_mission_limit();
  for (const bool cpu : {true, false}) {
    const std::string where = std::string(cpu ? "apb abort" : "tap abort") + " in the exit flush";
    if (!s.boot(kLcManufacturing, s.sealed(0, secret_slot0_seed))) return;
    if (!key_back(s, where + ": after boot")) return;
    PufSession::Start start;
    if (!start_enrollment(s, cpu, start, where)) return;
    // the TAP abort is shifted in beforehand and waits in Exit1-DR for its update
    if (!cpu) b.config_op(kCfgOpAbort, 0, 0, false);
    if (cpu) s.env.model.commit();
    if (!b.run_until([&] { return s.trace->session_end != 0; }, s.session_budget()))
      return b.fail(where + ": the enrollment session did not end");
    const uint64_t aim = s.trace->session_end + b.config.flush_length() / 2;
    b.run_until([&] { return b.cycle >= aim; }, b.config.flush_length());
    if (b.pins.mission()) return b.fail(where + ": the exit flush ended before the abort");
    s.take(s.decide(start, b.model.lifecycle));
    uint64_t fired = 0;
    if (cpu) {
      fired = s.env.access(true, kApbCommand, kCommandAbort).end;
      s.env.model.abort();
    } else {
      b.tck_jitter = false;
      b.dr_update();
      b.tck_jitter = true;
      fired = b.last_update + kCrossing;
      b.model.abort();
    }
    const bool reached = b.run_until([&] { return b.pins.mission() && b.pins.mission_since > fired; }, bound + 4000);
    if (!reached) return b.fail(where + ": no return to mission");
    const uint64_t took = b.pins.mission_since > fired ? b.pins.mission_since - fired : 0;
    std::printf("  [%s] %s at cycle %llu, mission after %llu cycles (bound %llu)\n", b.name.c_str(), where.c_str(),
                (unsigned long long)fired, (unsigned long long)took, (unsigned long long)bound);
    b.check(took <= bound, where + " took " + std::to_string(took) + " cycles, bound " + std::to_string(bound));
    b.model.flush_passed();
    if (cpu) {
      s.env.model.raise(kIrqAbortDone);
      b.run(40);
      s.env.model.irq_status = s.env.access(false, kApbIrqStatus).rdata;
    }
    s.finish(where, kEnrollAlready);
    key_back(s, where);
    check_offers(s, where);
    if (!cpu) b.read_status();
  }
}

// An APB advance to personalized while a CPU enrollment programs its helper words. The
// enrollment runs on and the seal step refuses it.
void advance_in_enrollment(Bench &b) {
  PufSession s(b);
  b.puf.load(die_stable);
  if (!s.boot(kLcManufacturing)) return;
  const std::string where = "advance in a CPU enrollment";
  PufSession::Start start;
  if (!start_enrollment(s, true, start, where)) return;
  s.env.model.commit();
  const unsigned base = PufGeometry::slot_base(0);
  const unsigned helper = s.g.helper_words();
  auto helper_programs = [&] {
    return s.trace->count(start.cycle, [&](const Trace::Request &r) { return r.write && r.address - base < helper; });
  };
  if (!b.run_until([&] { return helper_programs() >= 8; }, s.session_budget()))
    return b.fail(where + ": no helper programs");
  const size_t events = b.otp.events.size();
  s.env.write(kApbLcAdvance, kLcPersonalized, where + ": advance to personalized");
  s.env.model.lc_advance(kLcPersonalized);
  uint64_t response = 0;
  b.run_until([&] {
    for (size_t i = events; i < b.otp.events.size(); i++)
      if (b.otp.events[i].response && b.otp.events[i].write && b.otp.events[i].addr == kOtpAdvance)
        response = b.otp.events[i].cycle;
    return response != 0;
  }, 2000);
  if (!response) return b.fail(where + ": the advance was not programmed");
  s.env.model.lc_programmed();
  b.check(helper_programs() < helper, where + ": the advance landed after the helper programs");
  if (!s.wait_session_end(where)) return;
  bool done = false;
  for (int poll = 0; poll < 40 && !done; poll++) {
    done = s.env.access(false, kApbIrqStatus).rdata & (1u << kIrqDone);
    if (!done) b.run(20);
  }
  b.check(done, where + ": no done interrupt after the enrollment");
  s.env.model.reached_mission();
  s.take(s.decide(start, b.model.lifecycle));
  s.finish(where, kEnrollRefused);
  const PufStatus st = s.status();
  b.check(!st.seal_issued && st.slots[0] == kPufSlotTorn, where + ": seal issued " + std::to_string(st.seal_issued) +
                                                              ", slot 0 state " + std::to_string(st.slots[0]));
  b.check(b.key_port.valid_cycles == 0, where + ": key on the port");
  check_offers(s, where);
}

}  // namespace

void add_puf_session_tests(std::vector<TestCase> &t) {
  t.push_back({"puf_key_sessions", seed_puf_key_sessions, key_sessions, false});
  t.push_back({"puf_key_no_flush", seed_puf_key_no_flush, key_no_flush, false});
  t.push_back({"puf_key_returned", seed_puf_key_returned, key_returned, false});
  t.push_back({"puf_key_core_held", seed_puf_key_core_held, key_core_held, false});
  t.push_back({"puf_boot_time", seed_puf_boot_time, boot_time, false});
  t.push_back({"puf_enroll_time", seed_puf_enroll_time, enroll_time, false});
  t.push_back({"puf_unstable", seed_puf_unstable, unstable, false});
  t.push_back({"puf_apb_abort_phases", seed_puf_apb_abort_phases, [](Bench &b) { abort_phases(b, Source::kApb); }, false});
  t.push_back({"puf_tap_abort_phases", seed_puf_tap_abort_phases, [](Bench &b) { abort_phases(b, Source::kTap); }, false});
  t.push_back({"puf_trst_phases", seed_puf_trst_phases, [](Bench &b) { abort_phases(b, Source::kTrst); }, false});
  t.push_back({"puf_idle_expiry_phases", seed_puf_idle_expiry_phases, [](Bench &b) { abort_phases(b, Source::kExpiry); },
               false});
  t.push_back({"puf_seal_window", seed_puf_seal_window, seal_window, false});
  t.push_back({"puf_two_sealed", seed_puf_two_sealed, two_sealed, false});
  t.push_back({"puf_rst_mid_reconstruction", seed_puf_rst_mid_reconstruction, rst_mid_reconstruction, false});
  t.push_back({"puf_rst_mid_enrollment", seed_puf_rst_mid_enrollment, rst_mid_enrollment, false});
  t.push_back({"puf_key_check_value", seed_puf_key_check_value, key_check_value, false});
  t.push_back({"puf_check_mismatch", seed_puf_check_mismatch, check_mismatch, false});
  t.push_back({"puf_refusals", seed_puf_refusals, refusals, false});
  t.push_back({"puf_challenge_waits", seed_puf_challenge_waits, challenge_waits, false});
  t.push_back({"puf_entropy", seed_puf_entropy, entropy, false});
  t.push_back({"puf_otp_errors", seed_puf_otp_errors, otp_errors, false});
  t.push_back({"puf_boot_corrections", seed_puf_boot_corrections, boot_corrections, false});
  t.push_back({"puf_enroll_boot", seed_puf_enroll_boot, enroll_boot, false});
  t.push_back({"puf_enroll_with_repair", seed_puf_enroll_with_repair, enroll_with_repair, false});
  t.push_back({"puf_key_full_returned", seed_puf_key_full_returned, key_full_returned, false});
  t.push_back({"puf_abort_exit_flush", seed_puf_abort_exit_flush, abort_exit_flush, false});
  t.push_back({"puf_advance_in_enrollment", seed_puf_advance_in_enrollment, advance_in_enrollment, false});
}

}  // namespace bfs
