#include <openssl/core_names.h>
#include <openssl/evp.h>
#include <openssl/params.h>

#include <algorithm>
#include <array>
#include <cstdint>
#include <cstdio>
#include <deque>
#include <memory>
#include <optional>
#include <random>
#include <string>
#include <vector>

#include "../common/reed_solomon.h"
#include "Vbfs_auth_tb.h"
#include "bfs_otp_model.h"
#include "verilated.h"

namespace {

using Bytes = std::vector<uint8_t>;

constexpr uint32_t seed_entropy = 0xE17A0B01u;
constexpr uint32_t seed_responses = 0x5EC0DE42u;
constexpr uint32_t seed_otp_stalls = 0x0751A11Du;
constexpr int kRsT = 4;
constexpr int kLogBase = 0x30;
constexpr int kAdvanceWord = 0x38;
constexpr int kLockWord = 0x39;
constexpr int kSettle = 400;
constexpr int kCmacWait = 300;

// auth_op_e, auth_result_e, refusal_e
constexpr int kOpChallenge = 0;
constexpr int kOpResponse = 1;
constexpr int kOpKillNonce = 2;
constexpr int kOpAdvance = 3;
constexpr int kFail = 0;
constexpr int kGrant = 1;
constexpr int kAdvanced = 2;
constexpr int kRefused = 3;
constexpr int kRefuseLocked = 1;
constexpr int kRefuseLogFull = 4;

const Bytes test_key_fixed = {0x2b, 0x7e, 0x15, 0x16, 0x28, 0xae, 0xd2, 0xa6,
                              0xab, 0xf7, 0x15, 0x88, 0x09, 0xcf, 0x4f, 0x3c};
const Bytes scan_key_fixed = {0x60, 0x3d, 0xeb, 0x10, 0x15, 0xca, 0x71, 0xbe,
                              0x2b, 0x73, 0xae, 0xf0, 0x85, 0x7d, 0x77, 0x81};
const Bytes device_id_fixed = {0xB0, 0xF5, 0x55, 0xA0, 0x12, 0x34, 0x56, 0x78};

int passed = 0;
int failed = 0;

void check(bool ok, const std::string &what) {
  if (ok) {
    passed++;
  } else {
    failed++;
    std::printf("FAIL %s\n", what.c_str());
  }
}

// reference AES-CMAC
Bytes cmac(const Bytes &key, const Bytes &message) {
  Bytes tag(16, 0);
  EVP_MAC *mac = EVP_MAC_fetch(nullptr, "CMAC", nullptr);
  EVP_MAC_CTX *context = mac ? EVP_MAC_CTX_new(mac) : nullptr;
  char cipher[] = "AES-128-CBC";
  OSSL_PARAM params[] = {OSSL_PARAM_construct_utf8_string(OSSL_MAC_PARAM_CIPHER, cipher, 0), OSSL_PARAM_construct_end()};
  size_t length = 0;
  bool ok = context && EVP_MAC_init(context, key.data(), key.size(), params) &&
            EVP_MAC_update(context, message.data(), message.size()) &&
            EVP_MAC_final(context, tag.data(), &length, tag.size()) && length == 16;
  EVP_MAC_CTX_free(context);
  EVP_MAC_free(mac);
  if (!ok) {
    std::printf("OpenSSL CMAC failed\n");
    failed++;
  }
  return tag;
}

Bytes wide_bytes(const VlWide<4> &value) {
  Bytes bytes(16);
  for (int i = 0; i < 16; i++) bytes[i] = static_cast<uint8_t>(value[(15 - i) / 4] >> (8 * ((15 - i) % 4)));
  return bytes;
}

void set_wide(VlWide<4> &value, const Bytes &bytes) {
  for (int word = 0; word < 4; word++) value[word] = 0;
  for (int i = 0; i < 16; i++) value[(15 - i) / 4] |= static_cast<uint32_t>(bytes[i]) << (8 * ((15 - i) % 4));
}

// spec layout: two entropy words, the next attempt slot and the number since rst_n
Bytes compose_nonce(uint32_t first, uint32_t second, int slot, uint64_t number) {
  Bytes nonce;
  for (uint32_t word : {first, second}) {
    for (int shift = 24; shift >= 0; shift -= 8) nonce.push_back(static_cast<uint8_t>(word >> shift));
  }
  nonce.push_back(static_cast<uint8_t>(slot));
  for (int shift = 48; shift >= 0; shift -= 8) nonce.push_back(static_cast<uint8_t>(number >> shift));
  return nonce;
}

struct Response {
  int result;
  int level;
  int refusal;
};

struct OtpImage {
  uint32_t log[4] = {0, 0, 0, 0};
  uint32_t advance = 0;
  uint32_t lock = 0;
  int base_lifecycle = 0;
};

// entropy source: scripted words first, then random words, with stalls
class Entropy {
 public:
  explicit Entropy(uint32_t seed) : rng_(seed) {}
  std::deque<uint32_t> script;
  int stall = 0;
  int idle_percent = 20;
  // present a word only while the block is drawing, so nothing is held over
  bool lazy = false;
  std::vector<uint32_t> kept;
  bool have_kept = false;
  uint32_t last_kept = 0;

  void drive(Vbfs_auth_tb &dut) {
    if (!presenting_) {
      if (stall > 0) {
        stall--;
      } else if (lazy && !dut.entropy_ready_o) {
      } else if (static_cast<int>(rng_() % 100) >= idle_percent) {
        presenting_ = true;
        if (!script.empty()) {
          word_ = script.front();
          script.pop_front();
        } else {
          word_ = rng_();
        }
      }
    }
    dut.entropy_valid_i = presenting_;
    dut.entropy_data_i = presenting_ ? word_ : 0;
  }

  // spec rule: a word equal to the last kept word is dropped
  void taken() {
    if (!(have_kept && word_ == last_kept)) {
      kept.push_back(word_);
      last_kept = word_;
      have_kept = true;
    }
    presenting_ = false;
  }

  uint32_t kept_word(size_t back) const { return kept[kept.size() - 1 - back]; }

 private:
  std::mt19937 rng_;
  bool presenting_ = false;
  uint32_t word_ = 0;
};

class Bench {
 public:
  explicit Bench(VerilatedContext *context)
      : dut_(new Vbfs_auth_tb{context}), otp_(seed_otp_stalls), entropy_(seed_entropy), rs_(2 * kRsT) {
    dut_->clk = 0;
    dut_->rst_n = 0;
    dut_->req_valid_i = 0;
    dut_->kill_i = 0;
    dut_->eval();
  }
  ~Bench() { dut_->final(); }

  Vbfs_auth_tb &dut() { return *dut_; }
  OtpModel &otp() { return otp_; }
  Entropy &entropy() { return entropy_; }
  std::deque<Response> responses;
  bool grant_seen = false;
  bool compare_seen = false;
  // CMAC results, the cycles of the last one and of the first compare cycle, and compare lengths
  int cmac_results = 0;
  int cmac_results_at_compare = 0;
  uint64_t last_cmac_cycle = 0;
  uint64_t last_take_cycle = 0;
  uint64_t compare_start_cycle = 0;
  std::vector<int> compare_lengths;

  void load(const OtpImage &image) {
    for (int addr = 0; addr < OtpModel::kWords; addr++) {
      otp_.mem[addr] = 0;
      otp_.read_error[addr] = false;
      otp_.program_error[addr] = false;
    }
    Bytes test = test_key_fixed;
    test.resize(32, 0);
    Bytes scan = scan_key_fixed;
    scan.resize(32, 0);
    Bytes device = device_id_fixed;
    device.push_back(static_cast<uint8_t>(image.base_lifecycle));
    device.resize(32, 0);
    const Bytes records[3] = {rs_.encode(test), rs_.encode(scan), rs_.encode(device)};
    for (int record = 0; record < 3; record++) {
      for (size_t b = 0; b < records[record].size(); b++) {
        otp_.mem[16 * record + b / 4] |= static_cast<uint32_t>(records[record][b]) << (24 - 8 * (b % 4));
      }
    }
    for (int word = 0; word < 4; word++) otp_.mem[kLogBase + word] = image.log[word];
    otp_.mem[kAdvanceWord] = image.advance;
    otp_.mem[kLockWord] = image.lock;
  }

  // power cut of block and otp, then a boot from the otp contents
  void boot() {
    otp_.power_cut();
    dut_->rst_n = 0;
    dut_->req_valid_i = 0;
    for (int i = 0; i < 3; i++) step();
    dut_->rst_n = 1;
    responses.clear();
    int guard = 0;
    while (!dut_->keystore_done_o && guard++ < 2000) step();
    check(dut_->keystore_done_o && !dut_->keystore_error_o, "key store loads a clean image");
  }

  void step() {
    bool live = dut_->rst_n;
    uint32_t rdata = 0;
    bool error = false;
    dut_->otp_req_ready_i = live && otp_.ready();
    dut_->otp_rsp_valid_i = 0;
    if (live && otp_.respond(cycle_, rdata, error)) {
      dut_->otp_rsp_valid_i = 1;
      dut_->otp_rsp_rdata_i = rdata;
      dut_->otp_rsp_error_i = error;
    }
    entropy_.drive(*dut_);
    dut_->eval();
    if (live && dut_->otp_req_valid_o && dut_->otp_req_ready_i) {
      otp_.accept(cycle_, dut_->otp_req_write_o, dut_->otp_req_addr_o, dut_->otp_req_wdata_o);
    }
    if (live && dut_->entropy_valid_i && dut_->entropy_ready_o) {
      entropy_.taken();
      last_take_cycle = cycle_;
    }
    if (dut_->entropy_ready_o && !dut_->nonce_pending_o) ready_violations_++;
    req_accepted_ = live && dut_->req_valid_i && dut_->req_ready_o;
    if (live && dut_->cmac_done_o) {
      cmac_results++;
      last_cmac_cycle = cycle_;
    }
    if (dut_->comparing_o) {
      if (compare_run_ == 0) {
        compare_start_cycle = cycle_;
        cmac_results_at_compare = cmac_results;
      }
      compare_seen = true;
      compare_run_++;
    } else if (compare_run_ > 0) {
      compare_lengths.push_back(compare_run_);
      compare_run_ = 0;
    }
    dut_->clk = 1;
    dut_->eval();
    dut_->clk = 0;
    dut_->eval();
    cycle_++;
    if (!live) issued_ = 0;
    if (dut_->nonce_valid_o && !valid_before_) issued_++;
    valid_before_ = dut_->nonce_valid_o;
    if (dut_->rsp_valid_o) {
      responses.push_back({dut_->rsp_result_o, dut_->rsp_level_o, dut_->rsp_refusal_o});
      if (dut_->rsp_result_o == kGrant) grant_seen = true;
    }
  }

  void run(int cycles) {
    for (int i = 0; i < cycles; i++) step();
  }

  void send(int op, int level, const Bytes &response = Bytes(16, 0)) {
    dut_->req_valid_i = 1;
    dut_->req_op_i = op;
    dut_->req_level_i = level;
    set_wide(dut_->req_response_i, response);
    int guard = 0;
    do {
      step();
    } while (!req_accepted_ && guard++ < 2000);
    dut_->req_valid_i = 0;
    check(req_accepted_, "request accepted");
  }

  std::optional<Response> wait_response(int timeout = 800) {
    for (int i = 0; i < timeout && responses.empty(); i++) step();
    if (responses.empty()) return std::nullopt;
    Response response = responses.front();
    responses.pop_front();
    return response;
  }

  // challenge: either a published nonce or a refusal
  std::optional<Response> challenge(int level, int timeout = 3000) {
    int serial = dut_->nonce_serial_o;
    send(kOpChallenge, level);
    for (int i = 0; i < timeout; i++) {
      if (!responses.empty()) {
        Response response = responses.front();
        responses.pop_front();
        return response;
      }
      if (dut_->nonce_valid_o && !dut_->busy_o) break;
      step();
    }
    check(dut_->nonce_valid_o && dut_->nonce_serial_o == ((serial + 1) & 0xFF), "nonce published with the next serial");
    check(dut_->nonce_level_o == level, "nonce level");
    check(wide_bytes(dut_->nonce_o) == predicted_nonce(),
          "nonce is two kept entropy words, the next slot and its number");
    return std::nullopt;
  }

  Bytes nonce() const { return wide_bytes(dut_->nonce_o); }

  // the last issued nonce as the rules give it from the kept words, the log and the issues seen
  Bytes predicted_nonce() const {
    return compose_nonce(entropy_.kept_word(1), entropy_.kept_word(0), dut_->log_next_slot_o, issued_);
  }

  uint64_t issued() const { return issued_; }
  uint64_t cycle() const { return cycle_; }

  Bytes expected_tag(const Bytes &nonce, int level) const {
    Bytes message = nonce;
    message.insert(message.end(), device_id_fixed.begin(), device_id_fixed.end());
    message.push_back(static_cast<uint8_t>(level));
    return cmac(test_key_fixed, message);
  }

  Bytes expected_session(const Bytes &nonce, int level) const {
    Bytes message = nonce;
    message.push_back(static_cast<uint8_t>(level));
    return cmac(scan_key_fixed, message);
  }

  std::optional<Response> respond(const Bytes &tag) {
    send(kOpResponse, 0, tag);
    return wait_response();
  }

  int ready_violations() const { return ready_violations_; }

 private:
  std::unique_ptr<Vbfs_auth_tb> dut_;
  OtpModel otp_;
  Entropy entropy_;
  ReedSolomon rs_;
  uint64_t cycle_ = 0;
  bool req_accepted_ = false;
  int ready_violations_ = 0;
  uint64_t issued_ = 0;
  bool valid_before_ = false;
  int compare_run_ = 0;
};

bool is(const std::optional<Response> &response, int result, int refusal = -1) {
  if (!response) return false;
  if (response->result != result) return false;
  return refusal < 0 || response->refusal == refusal;
}

Bytes wrong_tag(std::mt19937 &rng) {
  Bytes tag(16);
  for (auto &byte : tag) byte = static_cast<uint8_t>(rng());
  return tag;
}

bool slot_bits(const OtpModel &otp, int slot, bool &attempt, bool &pass) {
  uint32_t word = otp.mem[kLogBase + slot / 16];
  attempt = (word >> (2 * (slot % 16))) & 1;
  pass = (word >> (2 * (slot % 16) + 1)) & 1;
  return attempt;
}

void test_full_pass(Bench &bench) {
  Vbfs_auth_tb &dut = bench.dut();
  bench.load(OtpImage{});
  bench.boot();
  check(!bench.challenge(2).has_value(), "pass: challenge issues a nonce");
  check(dut.nonce_serial_o == 1, "pass: first nonce has serial 1");
  Bytes nonce = bench.nonce();
  check(nonce == compose_nonce(bench.entropy().kept_word(1), bench.entropy().kept_word(0), 0, 1),
        "pass: first nonce holds slot 0 and number 1");
  bench.run(kCmacWait);
  std::optional<Response> response = bench.respond(bench.expected_tag(nonce, 2));
  check(is(response, kGrant) && response->level == 2, "pass: correct response is granted at level 2");
  check(dut.session_key_valid_o, "pass: session key valid with the grant");
  check(wide_bytes(dut.session_key_o) == bench.expected_session(nonce, 2), "pass: session key matches OpenSSL");
  check(!dut.nonce_valid_o, "pass: nonce killed by the compare");
  bool attempt = false, pass = false;
  slot_bits(bench.otp(), 0, attempt, pass);
  check(attempt && pass, "pass: slot 0 holds attempt and pass");
  bench.run(8);
  check(dut.lifetime_fails_o == 0 && dut.log_next_slot_o == 1, "pass: log shows no failure, next slot 1");

  response = bench.respond(bench.expected_tag(nonce, 2));
  check(is(response, kFail), "pass: the same tag again fails, the nonce is single use");
  check(!dut.session_key_valid_o, "pass: session key withdrawn by the next request");
  slot_bits(bench.otp(), 1, attempt, pass);
  check(attempt && !pass, "pass: replay used slot 1 without a pass");
  bench.run(8);
  check(dut.power_fails_o == 1 && dut.lifetime_fails_o == 1, "pass: replay counted as a failure");
}

void test_power_lock(Bench &bench, std::mt19937 &rng) {
  Vbfs_auth_tb &dut = bench.dut();
  bench.load(OtpImage{});
  bench.boot();
  for (int attempt = 1; attempt <= 3; attempt++) {
    check(!bench.challenge(1).has_value(), "power lock: challenge " + std::to_string(attempt));
    bench.run(kCmacWait);
    std::optional<Response> response = bench.respond(wrong_tag(rng));
    check(is(response, kFail), "power lock: wrong response fails");
    check(dut.power_fails_o == attempt, "power lock: power failures count up");
    check(dut.lock_power_o == (attempt == 3), "power lock: lock only at the third failure");
  }
  check(is(bench.challenge(1), kRefused, kRefuseLocked), "power lock: challenge refused as locked");
  check(!dut.nonce_valid_o, "power lock: no nonce while locked");
  check(is(bench.respond(wrong_tag(rng)), kRefused, kRefuseLocked), "power lock: response refused as locked");
  check(dut.lifetime_fails_o == 3, "power lock: three lifetime failures");
  bench.boot();
  check(!dut.lock_power_o && dut.power_fails_o == 0, "power lock: cleared by rst_n");
  check(dut.lifetime_fails_o == 3, "power lock: lifetime failures read back at boot");
}

void test_third_attempt(Bench &bench, std::mt19937 &rng) {
  Vbfs_auth_tb &dut = bench.dut();
  bench.load(OtpImage{});
  bench.boot();
  for (int attempt = 0; attempt < 2; attempt++) {
    bench.challenge(2);
    bench.run(kCmacWait);
    check(is(bench.respond(wrong_tag(rng)), kFail), "third attempt: wrong response fails");
  }
  bench.challenge(2);
  Bytes nonce = bench.nonce();
  check(nonce[8] == 2 && nonce[15] == 3, "third attempt: third nonce holds slot 2 and number 3");
  bench.run(kCmacWait);
  std::optional<Response> response = bench.respond(bench.expected_tag(nonce, 2));
  check(is(response, kGrant), "third attempt: correct response granted");
  check(!dut.lock_power_o && dut.power_fails_o == 2, "third attempt: two failures, no lock");
  bench.run(8);
  check(dut.lifetime_fails_o == 2 && dut.log_next_slot_o == 3, "third attempt: log holds two failures");
}

void test_no_live_nonce(Bench &bench, std::mt19937 &rng) {
  Vbfs_auth_tb &dut = bench.dut();
  bench.load(OtpImage{});
  bench.boot();
  check(is(bench.respond(wrong_tag(rng)), kFail), "no nonce: response after boot fails");
  bool attempt = false, pass = false;
  slot_bits(bench.otp(), 0, attempt, pass);
  check(attempt && !pass, "no nonce: the response used a slot");

  bench.challenge(2);
  Bytes stale = bench.nonce();
  bench.run(kCmacWait);
  bench.challenge(2);
  bench.run(kCmacWait);
  check(is(bench.respond(bench.expected_tag(stale, 2)), kFail), "no nonce: response to a stale nonce fails");

  bench.challenge(1);
  Bytes killed = bench.nonce();
  bench.run(kCmacWait);
  bench.send(kOpKillNonce, 0);
  bench.run(4);
  check(!dut.nonce_valid_o, "no nonce: kill clears the nonce");
  check(is(bench.respond(bench.expected_tag(killed, 1)), kFail), "no nonce: response after a kill fails");

  bench.send(kOpAdvance, 0);
  check(!bench.wait_response(50).has_value() && dut.req_ready_o, "no nonce: the reserved op is ignored");
}

// A RESPONSE taken while the CMACs of the live nonce are outstanding programs its attempt at once
// and is compared when both results are back. Its tag is computed before the nonce is drawn.
void test_response_during_cmacs(Bench &bench, std::mt19937 &rng) {
  Vbfs_auth_tb &dut = bench.dut();
  Entropy &entropy = bench.entropy();
  bench.load(OtpImage{});
  bench.boot();
  entropy.lazy = true;
  // a word the source still holds from the tests before goes into this nonce
  check(!bench.challenge(1).has_value(), "response during cmacs: first challenge");
  bench.run(kCmacWait);
  bench.compare_lengths.clear();
  uint64_t wait_right = 0;
  uint64_t wait_wrong = 0;
  int busy = 0;
  const int stalls[] = {20, 150, 420, 64};
  for (int round = 0; round < 4; round++) {
    int stall = stalls[round];
    bool right = round < 3;
    std::string tag = "response during cmacs " + std::to_string(round) + ": ";
    uint32_t first = 0x5A5A0000u | static_cast<uint32_t>(stall);
    uint32_t second = 0xA5A50000u | static_cast<uint32_t>(stall);
    entropy.script = {first, second};
    entropy.stall = stall;
    int slot = dut.log_next_slot_o;
    Bytes nonce = compose_nonce(first, second, slot, bench.issued() + 1);
    int results_before = bench.cmac_results;
    bench.send(kOpChallenge, 1);
    bench.send(kOpResponse, 0, right ? bench.expected_tag(nonce, 1) : wrong_tag(rng));
    uint64_t taken = bench.cycle();
    check(bench.cmac_results - results_before < 2, tag + "a CMAC result is outstanding when the response is taken");
    // the response is taken in the first idle cycle, the one before taken
    busy = static_cast<int>(taken - bench.last_take_cycle) - 2;
    std::optional<Response> response = bench.wait_response();
    check(bench.nonce() == nonce, tag + "nonce as computed from its words, slot and number");
    check(!dut.nonce_valid_o, tag + "nonce killed by the response");
    check(bench.cmac_results_at_compare - results_before == 2, tag + "compare starts after both CMAC results");
    check(!bench.compare_lengths.empty() && bench.compare_lengths.back() == 8, tag + "compare takes 8 cycles");
    bool attempt = false, pass = false;
    slot_bits(bench.otp(), slot, attempt, pass);
    if (right) {
      check(is(response, kGrant) && response->level == 1, tag + "correct tag granted at level 1");
      check(wide_bytes(dut.session_key_o) == bench.expected_session(nonce, 1), tag + "session key matches OpenSSL");
      check(attempt && pass, tag + "attempt and pass bits programmed");
      check(dut.power_fails_o == 0, tag + "no failure counted");
      wait_right = bench.compare_start_cycle - bench.last_cmac_cycle;
    } else {
      check(is(response, kFail), tag + "wrong tag fails");
      check(attempt && !pass, tag + "attempt bit alone programmed");
      check(dut.power_fails_o == 1, tag + "one failure counted");
      wait_wrong = bench.compare_start_cycle - bench.last_cmac_cycle;
    }
    bench.run(kCmacWait);
  }
  check(wait_right == wait_wrong, "response during cmacs: compare starts as late after the results for either tag");
  std::printf("response during cmacs: authenticator busy for %d cycles after the last entropy word\n", busy);
  entropy.lazy = false;
}

void test_entropy(Bench &bench) {
  Vbfs_auth_tb &dut = bench.dut();
  Entropy &entropy = bench.entropy();
  bench.load(OtpImage{});
  bench.boot();
  entropy.lazy = true;

  entropy.stall = 600;
  bench.send(kOpChallenge, 2);
  bench.run(300);
  check(dut.nonce_pending_o && !dut.nonce_valid_o && dut.busy_o, "entropy: challenge pending during a stall");
  for (int i = 0; i < 2000 && !(dut.nonce_valid_o && !dut.busy_o); i++) bench.step();
  check(dut.nonce_valid_o && !dut.nonce_pending_o, "entropy: nonce issued after the stall");
  check(bench.nonce() == bench.predicted_nonce(), "entropy: nonce after a stall");
  check(!dut.entropy_alarm_o, "entropy: no alarm without repeats");

  const uint32_t repeat_word = 0x0BADF00Du;
  entropy.script = {repeat_word, repeat_word, repeat_word, repeat_word, repeat_word, 0x11111111u};
  check(!bench.challenge(2).has_value(), "entropy: challenge with a repetition run");
  check(dut.entropy_alarm_o, "entropy: four repeats raise the alarm");
  Bytes expected = compose_nonce(repeat_word, 0x11111111u, 0, 2);
  check(bench.nonce() == expected, "entropy: repeats are left out of the nonce");
  check(entropy.script.empty(), "entropy: the draw ends at the second kept word");

  // The source offers four words A, four words B and A again, as many nonces as they make. The
  // last nonce repeats the words of an earlier one, whose tag must not pass for it.
  const std::vector<uint32_t> words_a = {0x0A0A0001u, 0x0A0A0002u, 0x0A0A0003u, 0x0A0A0004u};
  const std::vector<uint32_t> words_b = {0x0B0B0001u, 0x0B0B0002u, 0x0B0B0003u, 0x0B0B0004u};
  entropy.script.clear();
  for (const auto *words : {&words_a, &words_b, &words_a}) {
    entropy.script.insert(entropy.script.end(), words->begin(), words->end());
  }
  std::vector<Bytes> nonces;
  while (!entropy.script.empty() && nonces.size() < 12) {
    check(!bench.challenge(1).has_value(), "entropy: challenge drawing A, B, A");
    nonces.push_back(bench.nonce());
  }
  check(nonces.size() == 6, "entropy: A, B and A make six nonces of two words");
  for (size_t i = 0; i < nonces.size(); i++) {
    std::string name = "entropy: nonce " + std::to_string(i);
    check(nonces[i][15] == 3 + i && nonces[i][8] == 0, name + " holds slot 0 and its number");
    for (size_t j = 0; j < i; j++) check(nonces[i] != nonces[j], name + " differs from nonce " + std::to_string(j));
  }
  const Bytes &last = nonces.back();
  size_t earlier = 0;
  while (earlier + 1 < nonces.size() && !std::equal(last.begin(), last.begin() + 8, nonces[earlier].begin())) {
    earlier++;
  }
  check(earlier + 1 < nonces.size(), "entropy: the last nonce repeats the words of an earlier one");
  bench.run(kCmacWait);
  check(is(bench.respond(bench.expected_tag(nonces[earlier], 1)), kFail),
        "entropy: the earlier tag fails for the repeated words");
  check(dut.power_fails_o == 1, "entropy: the replayed tag counts as a failure");
  check(bench.ready_violations() == 0, "entropy: ready only while a nonce is pending");
  entropy.lazy = false;
}

// A kill taken while a nonce is drawn ends the draw, before any word or after
// the first. No nonce is issued and the number does not count, so the next
// nonce has the serial after the last one. A RESPONSE is not taken during the
// draw.
void test_kill_during_draw(Bench &bench) {
  Vbfs_auth_tb &dut = bench.dut();
  Entropy &entropy = bench.entropy();
  bench.load(OtpImage{});
  bench.boot();
  entropy.lazy = true;
  check(!bench.challenge(1).has_value(), "kill during draw: first challenge");
  bench.run(kCmacWait);

  for (int words_before : {0, 1}) {
    const std::string tag = "kill during draw after " + std::to_string(words_before) + " words: ";
    const int serial = dut.nonce_serial_o;
    const uint64_t taken_before = bench.last_take_cycle;
    entropy.stall = words_before ? 0 : 2000;
    bench.send(kOpChallenge, 2);
    if (words_before) {
      for (int i = 0; i < 200 && bench.last_take_cycle == taken_before; i++) bench.step();
      check(bench.last_take_cycle != taken_before, tag + "first word taken");
      entropy.stall = 2000;
    }
    bench.run(50);
    check(dut.nonce_pending_o && dut.busy_o && !dut.nonce_valid_o, tag + "draw waits for a word");

    dut.req_valid_i = 1;
    dut.req_op_i = kOpResponse;
    bench.run(4);
    check(!dut.req_ready_o, tag + "a RESPONSE is not taken during the draw");
    dut.req_valid_i = 0;

    const uint64_t taken_at_kill = bench.last_take_cycle;
    bench.send(kOpKillNonce, 0);
    check(!dut.busy_o && !dut.nonce_pending_o && !dut.entropy_ready_o, tag + "the kill ends the draw at once");
    entropy.stall = 0;
    bench.run(kCmacWait);
    check(bench.last_take_cycle == taken_at_kill, tag + "no word taken after the kill");
    check(!dut.nonce_valid_o && dut.nonce_serial_o == serial, tag + "no nonce issued");
    check(bench.wait_response(10) == std::nullopt, tag + "no response to the kill");

    check(!bench.challenge(1).has_value(), tag + "next challenge issues the next serial");
    bench.run(kCmacWait);
    check(is(bench.respond(bench.expected_tag(bench.nonce(), 1)), kGrant), tag + "next nonce granted");
    bench.run(8);
  }
  entropy.lazy = false;
}

// A RESPONSE held at the request port while the draw waits for a word, then
// kill_i, as the mode controller raises it when a kill queues behind the
// RESPONSE. The draw ends, no word is taken and no nonce is issued, and the
// RESPONSE is taken next and fails against no nonce. The KILL request that
// follows gets no response.
void test_kill_input_during_draw(Bench &bench) {
  Vbfs_auth_tb &dut = bench.dut();
  Entropy &entropy = bench.entropy();
  bench.load(OtpImage{});
  bench.boot();
  entropy.lazy = true;
  check(!bench.challenge(1).has_value(), "kill input: first challenge");
  bench.run(kCmacWait);
  const int serial = dut.nonce_serial_o;
  const Bytes held_tag(16, 0x5A);

  entropy.stall = 2000;
  bench.send(kOpChallenge, 2);
  bench.run(50);
  dut.req_valid_i = 1;
  dut.req_op_i = kOpResponse;
  dut.req_level_i = 0;
  set_wide(dut.req_response_i, held_tag);
  bench.run(20);
  check(!dut.req_ready_o && dut.nonce_pending_o && dut.busy_o, "kill input: RESPONSE held during the draw");

  const uint64_t taken_at_kill = bench.last_take_cycle;
  dut.kill_i = 1;
  bench.step();
  check(!dut.nonce_pending_o && !dut.entropy_ready_o, "kill input: the draw ends in the cycle of kill_i");
  int guard = 0;
  while (!dut.req_ready_o && guard++ < 10) bench.step();
  check(dut.req_ready_o, "kill input: RESPONSE taken after the draw");
  bench.step();
  dut.req_valid_i = 0;
  dut.kill_i = 0;
  entropy.stall = 0;
  check(is(bench.wait_response(), kFail), "kill input: RESPONSE fails against no nonce");
  bench.run(8);
  check(dut.power_fails_o == 1, "kill input: one failure counted");
  check(bench.last_take_cycle == taken_at_kill, "kill input: no word taken after kill_i");
  check(!dut.nonce_valid_o && dut.nonce_serial_o == serial, "kill input: no nonce issued");

  bench.send(kOpKillNonce, 0);
  check(bench.wait_response(10) == std::nullopt, "kill input: no response to the KILL that follows");
  check(!bench.challenge(1).has_value(), "kill input: next challenge issues the next serial");
  bench.run(kCmacWait);
  check(is(bench.respond(bench.expected_tag(bench.nonce(), 1)), kGrant), "kill input: next nonce granted");
  bench.run(8);
  entropy.lazy = false;
}

void test_log_full(Bench &bench, std::mt19937 &rng) {
  Vbfs_auth_tb &dut = bench.dut();
  OtpImage image;
  // every attempt bit set, one failure in the last slot
  image.log[0] = image.log[1] = image.log[2] = 0xFFFFFFFFu;
  image.log[3] = 0x7FFFFFFFu;
  bench.load(image);
  bench.boot();
  check(dut.log_full_o, "log full: seen at boot");
  int programs = bench.otp().programs_done;
  check(is(bench.challenge(2), kRefused, kRefuseLogFull), "log full: challenge refused");
  check(is(bench.respond(wrong_tag(rng)), kRefused, kRefuseLogFull), "log full: response refused");
  bench.run(100);
  check(bench.otp().programs_done == programs, "log full: nothing programmed");
}

void test_permanent_lock(Bench &bench, std::mt19937 &rng) {
  Vbfs_auth_tb &dut = bench.dut();
  OtpImage image;
  for (int slot = 0; slot < 15; slot++) image.log[slot / 16] |= 1u << (2 * (slot % 16));
  image.log[1] = 0x5;  // slots 16 and 17 passed, slot 15 free
  image.log[1] |= 0xA;
  bench.load(image);
  bench.boot();
  check(dut.lifetime_fails_o == 15 && dut.log_next_slot_o == 15, "permanent lock: fifteen failures at boot");
  bench.challenge(2);
  check(bench.nonce()[8] == 15, "permanent lock: nonce holds slot 15");
  bench.run(kCmacWait);
  check(is(bench.respond(wrong_tag(rng)), kFail), "permanent lock: sixteenth failure");
  check(bench.otp().mem[kLockWord] == 0xFFFFFFFFu, "permanent lock: lock word programmed");
  check(dut.lock_permanent_o, "permanent lock: status shows the lock");
  check(is(bench.challenge(2), kRefused, kRefuseLocked), "permanent lock: challenge refused");
  bench.boot();
  check(dut.lock_permanent_o, "permanent lock: read back at boot");
  check(is(bench.challenge(2), kRefused, kRefuseLocked), "permanent lock: refused after a reboot");

  // a cut after the sixteenth failure left the lock word clear
  image = OtpImage{};
  for (int slot = 0; slot < 16; slot++) image.log[slot / 16] |= 1u << (2 * (slot % 16));
  bench.load(image);
  bench.boot();
  check(!dut.lock_permanent_o && dut.lifetime_fails_o == 16, "permanent lock: sixteen failures, no lock word");
  check(is(bench.challenge(2), kRefused, kRefuseLocked), "permanent lock: challenge refused and the lock repaired");
  check(bench.otp().mem[kLockWord] == 0xFFFFFFFFu && dut.lock_permanent_o, "permanent lock: lock word now set");
}

void test_advance(Bench &bench) {
  Vbfs_auth_tb &dut = bench.dut();
  OtpImage image;
  image.base_lifecycle = 2;
  bench.load(image);
  bench.boot();
  check(dut.lifecycle_o == 2, "advance: field lifecycle at boot");
  check(!bench.challenge(7).has_value(), "advance: level 7 challenge");
  Bytes nonce = bench.nonce();
  bench.run(kCmacWait);
  std::optional<Response> response = bench.respond(bench.expected_tag(nonce, 7));
  check(is(response, kAdvanced) && response->level == 7, "advance: correct response advances");
  check(!dut.session_key_valid_o, "advance: no grant, no session key");
  check(bench.otp().mem[kAdvanceWord] == 0x4u, "advance: bit 2 of the advance word programmed");
  bool attempt = false, pass = false;
  slot_bits(bench.otp(), 0, attempt, pass);
  check(attempt && pass, "advance: slot 0 passed");
  bench.run(8);
  check(dut.lifecycle_o == 3, "advance: lifecycle now returned");
  check(!bench.challenge(3).has_value(), "advance: a level 3 challenge follows");
  nonce = bench.nonce();
  bench.run(kCmacWait);
  check(is(bench.respond(bench.expected_tag(nonce, 3)), kGrant), "advance: level 3 granted");
}

// requests in the first cycle after reset, before the key store is done
void test_first_cycle(Bench &bench, std::mt19937 &rng) {
  Vbfs_auth_tb &dut = bench.dut();
  bench.load(OtpImage{});
  bench.otp().power_cut();
  dut.rst_n = 0;
  for (int i = 0; i < 3; i++) bench.step();
  dut.rst_n = 1;
  bench.responses.clear();
  check(!dut.keystore_done_o, "first cycle: key store still loading");
  check(is(bench.challenge(2), kRefused, kRefuseLocked), "first cycle: challenge refused while loading");
  check(is(bench.respond(wrong_tag(rng)), kRefused, kRefuseLocked), "first cycle: response refused while loading");
  for (int i = 0; i < 2000 && !dut.keystore_done_o; i++) bench.step();
  check(dut.keystore_done_o && dut.log_next_slot_o == 0, "first cycle: load finishes with no slot used");
  check(!bench.challenge(2).has_value(), "first cycle: challenge accepted once loaded");
}

void test_otp_error(Bench &bench, std::mt19937 &rng) {
  Vbfs_auth_tb &dut = bench.dut();
  bench.load(OtpImage{});
  bench.otp().program_error[kLogBase] = true;
  bench.boot();
  bench.challenge(2);
  bench.run(kCmacWait);
  check(is(bench.respond(wrong_tag(rng)), kRefused, kRefuseLocked), "otp error: attempt write error locks");
  check(dut.auth_otp_error_o && dut.otp_error_o, "otp error: flags raised");
  check(is(bench.challenge(2), kRefused, kRefuseLocked), "otp error: later challenge refused");
}

// step until the otp model has completed one more program
bool run_to_next_program(Bench &bench, int timeout = 2000) {
  int programs = bench.otp().programs_done;
  for (int i = 0; i < timeout && bench.otp().programs_done == programs; i++) bench.step();
  return bench.otp().programs_done != programs;
}

void test_otp_error_read_back(Bench &bench) {
  Vbfs_auth_tb &dut = bench.dut();
  bench.load(OtpImage{});
  bench.boot();
  bench.otp().read_error[kLogBase] = true;
  bench.grant_seen = false;
  bench.compare_seen = false;
  bench.challenge(2);
  Bytes nonce = bench.nonce();
  bench.run(kCmacWait);
  std::optional<Response> response = bench.respond(bench.expected_tag(nonce, 2));
  check(is(response, kRefused, kRefuseLocked), "read-back error: correct response refused as locked");
  check(dut.auth_otp_error_o && dut.otp_error_o, "read-back error: flags raised");
  check(!bench.compare_seen, "read-back error: no compare");
  check(is(bench.challenge(2), kRefused, kRefuseLocked), "read-back error: later challenge refused");
  check(!bench.grant_seen && !dut.session_key_valid_o, "read-back error: nothing granted");
  bench.otp().read_error[kLogBase] = false;
}

// the program completes without an error but the attempt bit reads back clear
void test_attempt_not_read_back(Bench &bench) {
  Vbfs_auth_tb &dut = bench.dut();
  bench.load(OtpImage{});
  bench.boot();
  bench.grant_seen = false;
  bench.compare_seen = false;
  bench.challenge(2);
  Bytes nonce = bench.nonce();
  bench.run(kCmacWait);
  bench.send(kOpResponse, 0, bench.expected_tag(nonce, 2));
  check(run_to_next_program(bench), "attempt lost: attempt program completes");
  bench.otp().mem[kLogBase] &= ~1u;
  std::optional<Response> response = bench.wait_response();
  check(is(response, kRefused, kRefuseLocked), "attempt lost: correct response refused as locked");
  check(dut.auth_otp_error_o, "attempt lost: otp error flag raised");
  check(!bench.compare_seen, "attempt lost: no compare");
  check(is(bench.challenge(2), kRefused, kRefuseLocked), "attempt lost: later challenge refused");
  check(!bench.grant_seen && !dut.session_key_valid_o, "attempt lost: nothing granted");
}

void test_otp_error_pass_bit(Bench &bench) {
  Vbfs_auth_tb &dut = bench.dut();
  bench.load(OtpImage{});
  bench.boot();
  bench.grant_seen = false;
  bench.challenge(2);
  Bytes nonce = bench.nonce();
  bench.run(kCmacWait);
  bench.send(kOpResponse, 0, bench.expected_tag(nonce, 2));

  // fail only the second program of the log word
  check(run_to_next_program(bench), "pass bit error: attempt program completes");
  bench.otp().program_error[kLogBase] = true;
  std::optional<Response> response = bench.wait_response();
  check(response.has_value() && response->result != kGrant, "pass bit error: correct response not granted");
  check(dut.auth_otp_error_o && dut.otp_error_o, "pass bit error: flags raised");
  bool attempt = false, pass = false;
  slot_bits(bench.otp(), 0, attempt, pass);
  check(attempt && !pass, "pass bit error: slot 0 holds the attempt alone");
  bench.run(8);
  check(dut.lifetime_fails_o == 1 && dut.log_next_slot_o == 1,
        "pass bit error: live log counts the attempt as a failure");
  check(is(bench.challenge(2), kRefused, kRefuseLocked), "pass bit error: later challenge refused");
  check(!bench.grant_seen && !dut.session_key_valid_o, "pass bit error: nothing granted");
  check(dut.lifetime_fails_o == 1, "pass bit error: live failure count holds");

  bench.otp().program_error[kLogBase] = false;
  bench.boot();
  check(dut.lifetime_fails_o == 1 && !dut.auth_otp_error_o, "pass bit error: attempt counted as a failure at boot");
}

void test_otp_error_advance(Bench &bench) {
  Vbfs_auth_tb &dut = bench.dut();
  OtpImage image;
  image.base_lifecycle = 2;
  bench.load(image);
  bench.otp().program_error[kAdvanceWord] = true;
  bench.boot();
  bench.grant_seen = false;
  check(!bench.challenge(7).has_value(), "advance error: level 7 challenge");
  Bytes nonce = bench.nonce();
  bench.run(kCmacWait);
  std::optional<Response> response = bench.respond(bench.expected_tag(nonce, 7));
  check(response.has_value() && response->result != kAdvanced && response->result != kGrant,
        "advance error: correct response neither advances nor grants");
  check(dut.auth_otp_error_o && dut.otp_error_o, "advance error: flags raised");
  check(bench.otp().mem[kAdvanceWord] == 0, "advance error: advance word still clear");
  check(dut.lifecycle_o == 2, "advance error: live lifecycle stays field");
  bench.run(8);
  check(dut.lifecycle_o == 2, "advance error: live lifecycle still field after the program");
  check(is(bench.challenge(3), kRefused, kRefuseLocked), "advance error: later challenge refused");
  check(!bench.grant_seen && !dut.session_key_valid_o, "advance error: nothing granted");
  check(dut.lifecycle_o == 2, "advance error: live lifecycle field before the reboot");

  bench.otp().program_error[kAdvanceWord] = false;
  bench.boot();
  check(dut.lifecycle_o == 2 && !dut.auth_otp_error_o, "advance error: field lifecycle read at boot");
}

void test_otp_error_lock_word(Bench &bench, std::mt19937 &rng) {
  Vbfs_auth_tb &dut = bench.dut();
  OtpImage image;
  for (int slot = 0; slot < 15; slot++) image.log[slot / 16] |= 1u << (2 * (slot % 16));
  bench.load(image);
  bench.otp().program_error[kLockWord] = true;
  bench.boot();
  check(dut.lifetime_fails_o == 15 && !dut.lock_permanent_o, "lock word error: fifteen failures at boot");
  bench.grant_seen = false;
  bench.challenge(2);
  bench.run(kCmacWait);
  int programs = bench.otp().programs_done;
  check(is(bench.respond(wrong_tag(rng)), kFail), "lock word error: sixteenth failure");
  check(bench.otp().programs_done == programs + 2, "lock word error: attempt and lock word programmed");
  check(bench.otp().mem[kLockWord] == 0, "lock word error: lock word still clear");
  check(!dut.lock_permanent_o, "lock word error: live lock stays clear");
  check(dut.auth_otp_error_o && dut.otp_error_o, "lock word error: flags raised");
  bench.run(8);
  check(dut.lifetime_fails_o == 16, "lock word error: sixteen failures");
  check(!dut.lock_permanent_o, "lock word error: live lock still clear after the program");

  check(is(bench.challenge(2), kRefused, kRefuseLocked), "lock word error: later challenge refused");
  check(!dut.nonce_valid_o, "lock word error: no nonce issued");
  check(is(bench.respond(wrong_tag(rng)), kRefused, kRefuseLocked), "lock word error: response refused");
  check(!bench.grant_seen && !dut.session_key_valid_o, "lock word error: nothing granted");
  check(!dut.lock_permanent_o, "lock word error: live lock clear before the reboot");

  // the repair at the next boot meets the same error
  bench.boot();
  check(dut.lifetime_fails_o == 16 && !dut.lock_permanent_o && !dut.auth_otp_error_o,
        "lock word error: sixteen failures and no lock word at boot");
  check(is(bench.challenge(2), kRefused, kRefuseLocked), "lock word error: challenge refused at the repair");
  bench.run(8);
  check(bench.otp().mem[kLockWord] == 0, "lock word error: repair program failed too");
  check(!dut.lock_permanent_o, "lock word error: live lock clear after the failed repair");
  check(dut.auth_otp_error_o, "lock word error: repair error flagged");
  check(is(bench.challenge(2), kRefused, kRefuseLocked), "lock word error: challenge refused after the repair");
  check(!bench.grant_seen && !dut.session_key_valid_o, "lock word error: nothing granted after a reboot");
}

// rst_n cut at every cycle from the response to the end of the pass write
void test_reset_cut(Bench &bench) {
  Vbfs_auth_tb &dut = bench.dut();
  int span = -1;
  {
    bench.load(OtpImage{});
    bench.boot();
    bench.challenge(2);
    Bytes nonce = bench.nonce();
    bench.run(kCmacWait);
    bench.send(kOpResponse, 0, bench.expected_tag(nonce, 2));
    for (int i = 1; i < 1000 && span < 0; i++) {
      bench.step();
      if (!bench.responses.empty()) span = i;
    }
    check(span > 0 && is(bench.responses.front(), kGrant), "reset cut: reference run is granted");
  }
  int counted = 0, cleared = 0;
  for (int cut = 0; cut <= span + 1; cut++) {
    bench.load(OtpImage{});
    bench.boot();
    bench.challenge(2);
    Bytes nonce = bench.nonce();
    bench.run(kCmacWait);
    bench.grant_seen = false;
    bench.compare_seen = false;
    bench.send(kOpResponse, 0, bench.expected_tag(nonce, 2));
    bench.run(cut);
    bool granted = bench.grant_seen;
    bool compared = bench.compare_seen;
    bench.boot();
    bool attempt = false, pass = false;
    slot_bits(bench.otp(), 0, attempt, pass);
    std::string tag = "reset cut " + std::to_string(cut) + ": ";
    check(!granted || pass, tag + "no grant before the pass bit");
    check(!compared || attempt, tag + "no compare before the attempt bit");
    check(!pass || attempt, tag + "pass only with an attempt");
    check(dut.lifetime_fails_o == ((attempt && !pass) ? 1 : 0), tag + "attempt counted as a failure unless passed");
    if (attempt && !pass) counted++;
    if (pass) cleared++;
  }
  std::printf("reset cut: %d cut points, %d counted as failures, %d with the pass bit\n", span + 2, counted, cleared);
  check(counted > 0 && cleared > 0, "reset cut: both outcomes reached");
}

}  // namespace

int main(int argc, char **argv) {
  const std::unique_ptr<VerilatedContext> context{new VerilatedContext};
  context->commandArgs(argc, argv);
  std::mt19937 rng(seed_responses);
  Bench bench(context.get());

  test_full_pass(bench);
  test_power_lock(bench, rng);
  test_third_attempt(bench, rng);
  test_no_live_nonce(bench, rng);
  test_response_during_cmacs(bench, rng);
  test_entropy(bench);
  test_kill_during_draw(bench);
  test_kill_input_during_draw(bench);
  test_log_full(bench, rng);
  test_permanent_lock(bench, rng);
  test_advance(bench);
  test_otp_error(bench, rng);
  test_otp_error_read_back(bench);
  test_attempt_not_read_back(bench);
  test_otp_error_pass_bit(bench);
  test_otp_error_advance(bench);
  test_otp_error_lock_word(bench, rng);
  test_first_cycle(bench, rng);
  test_reset_cut(bench);

  bench.otp().stall_percent = 25;
  bench.otp().read_latency = 23;
  test_full_pass(bench);
  test_third_attempt(bench, rng);
  test_response_during_cmacs(bench, rng);

  check(bench.otp().outstanding_violations == 0, "at most four otp requests outstanding");
  check(bench.ready_violations() == 0, "entropy ready only while drawing");
  std::printf("%d passed, %d failed\n", passed, failed);
  return failed == 0 ? 0 : 1;
}
