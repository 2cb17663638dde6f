#include <openssl/core_names.h>
#include <openssl/evp.h>
#include <openssl/params.h>

#include <algorithm>
#include <array>
#include <cstdint>
#include <cstdio>
#include <deque>
#include <functional>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "../common/reed_solomon.h"
#include "../common/unit_suite.h"
#include "Vbfs_puf_tb.h"
#include "verilated.h"

#ifndef TB_RS_T
#error "TB_RS_T must be defined"
#endif
#ifndef TB_REPEAT
#error "TB_REPEAT must be defined"
#endif

namespace {

using Bytes = std::vector<uint8_t>;

constexpr int kRsT = TB_RS_T;
constexpr int kRepeat = TB_REPEAT;
constexpr int kRecordBytes = 32 + 2 * kRsT;
constexpr int kRecordWords = (kRecordBytes + 3) / 4;
constexpr int kHelperWords = kRepeat * kRecordWords;
constexpr int kCheckBase = kHelperWords;
constexpr int kSlotWords = 128;
constexpr int kSealIndex = 127;
constexpr int kPufWords = 128;
constexpr int kOtpWords = 512;
constexpr int kMaxOutstanding = 4;
constexpr int kProgramLatency = 32;
constexpr int kCmacLatency = 60;
constexpr int kDecodeLatency = 40;
constexpr int kWatchdog = 40000;
constexpr int kEnrollBudget = 8000;
constexpr uint32_t kSealPattern = 0xFFFFFFFFu;

constexpr int kModeMission = 0;
constexpr int kModeEnroll = 6;
constexpr int kLifecycleManufacturing = 0;
constexpr int kLifecycleField = 2;
constexpr int kLifecycleReturned = 3;

constexpr int kMsgDeviceKey = 2;
constexpr int kMsgKeyCheck = 3;

// PUF_STATUS outcomes and enrollment statuses
constexpr int kOutcomeNotEnrolled = 1;
constexpr int kOutcomeKeyLoaded = 2;
constexpr int kOutcomeUncorrectable = 3;
constexpr int kOutcomeCheckMismatch = 4;
constexpr int kOutcomeTwoSealed = 5;
constexpr int kOutcomeReturned = 6;
constexpr int kOutcomeOtpError = 7;

constexpr int kEnrollNone = 0;
constexpr int kEnrollDone = 1;
constexpr int kEnrollAlready = 2;
constexpr int kEnrollNoSlot = 3;
constexpr int kEnrollRefused = 4;
constexpr int kEnrollMismatch = 5;
constexpr int kEnrollOtpError = 6;
constexpr int kEnrollEntropy = 7;
constexpr int kEnrollSealIssued = 8;
constexpr int kEnrollUnstable = 9;
constexpr int kEnrollAborted = 10;

constexpr int kSlotBlank = 0;
constexpr int kSlotSealed = 1;
constexpr int kSlotTorn = 2;

// a read-to-read bit error rate of 10% between two reads
constexpr double kNoisyFlipRate = 0.053;
// about 2% between two reads, within what R 5 and 7 meet at every RS_T
constexpr double kLowFlipRate = 0.01;

constexpr uint32_t seed_puf_cells = 0x9F0C3E11u;
constexpr uint32_t seed_puf_noise = 0x0B5E7A2Du;
constexpr uint32_t seed_otp_stalls = 0x07B1A5E5u;
constexpr uint32_t seed_entropy = 0x5EC2E7A1u;
constexpr uint32_t seed_cmac_stalls = 0xC3AC0517u;

const char kLabel[] = "BFS PUF DEVKEY1";

int failures = 0;

Bytes cmac_zero_key(const Bytes& message) {
  Bytes key(16, 0);
  Bytes tag(16, 0);
  EVP_MAC* mac = EVP_MAC_fetch(nullptr, "CMAC", nullptr);
  EVP_MAC_CTX* context = mac ? EVP_MAC_CTX_new(mac) : nullptr;
  char cipher[] = "AES-128-CBC";
  OSSL_PARAM params[] = {OSSL_PARAM_construct_utf8_string(OSSL_MAC_PARAM_CIPHER, cipher, 0),
                         OSSL_PARAM_construct_end()};
  size_t length = 0;
  bool ok = context && EVP_MAC_init(context, key.data(), key.size(), params) &&
            EVP_MAC_update(context, message.data(), message.size()) &&
            EVP_MAC_final(context, tag.data(), &length, tag.size()) && length == 16;
  EVP_MAC_CTX_free(context);
  EVP_MAC_free(mac);
  if (!ok) {
    std::printf("OpenSSL CMAC failed\n");
    failures++;
  }
  return tag;
}

Bytes aes_zero_block(const Bytes& key) {
  Bytes block(16, 0);
  Bytes out(32, 0);
  EVP_CIPHER_CTX* context = EVP_CIPHER_CTX_new();
  int length = 0;
  bool ok = context && EVP_EncryptInit_ex(context, EVP_aes_128_ecb(), nullptr, key.data(), nullptr) &&
            EVP_CIPHER_CTX_set_padding(context, 0) &&
            EVP_EncryptUpdate(context, out.data(), &length, block.data(), 16) && length == 16;
  EVP_CIPHER_CTX_free(context);
  if (!ok) {
    std::printf("OpenSSL AES failed\n");
    failures++;
  }
  out.resize(16);
  return out;
}

Bytes device_key(const Bytes& secret) {
  Bytes message = {0x01};
  message.insert(message.end(), kLabel, kLabel + 15);
  message.insert(message.end(), secret.begin(), secret.end());
  return cmac_zero_key(message);
}

const ReedSolomon& rs() {
  static ReedSolomon code(2 * kRsT);
  return code;
}

// code word w of a record, pad bytes zero
uint32_t code_word(const Bytes& codeword, int w) {
  uint32_t word = 0;
  for (int k = 0; k < 4; k++) {
    int b = 4 * w + k;
    word = word << 8 | (b < kRecordBytes ? codeword[b] : 0);
  }
  return word;
}

std::string hex(const Bytes& bytes) {
  std::string text;
  char digits[4];
  for (uint8_t b : bytes) {
    std::snprintf(digits, sizeof(digits), "%02x", b);
    text += digits;
  }
  return text;
}

std::string hex32(uint32_t value) {
  char text[12];
  std::snprintf(text, sizeof(text), "%08x", value);
  return text;
}

int popcount(uint32_t value) { return __builtin_popcount(value); }

template <size_t N>
Bytes wide_bytes(const VlWide<N>& value, int bytes) {
  Bytes out(bytes);
  for (int i = 0; i < bytes; i++) out[i] = static_cast<uint8_t>(value[(bytes - 1 - i) / 4] >> (8 * ((bytes - 1 - i) % 4)));
  return out;
}

template <size_t N>
bool wide_zero(const VlWide<N>& value) {
  for (size_t i = 0; i < N; i++) {
    if (value[i]) return false;
  }
  return true;
}

// PUF macro: nominal cells from a seed, each read flips each bit with probability q, and unstable
// cells read at random
class PufModel {
 public:
  uint32_t nominal[kPufWords] = {};
  uint32_t unstable[kPufWords] = {};
  double flip_rate = 0.0;
  int latency = 5;
  int stall_percent = 0;
  std::vector<std::pair<int, uint32_t>> served;

  PufModel() : noise_(seed_puf_noise) {
    std::mt19937 cells(seed_puf_cells);
    for (uint32_t& word : nominal) word = cells();
  }

  void power_cut() { pending_.clear(); }

  bool ready() { return stall_percent == 0 || static_cast<int>(noise_() % 100) >= stall_percent; }

  void accept(uint64_t cycle, int addr) {
    uint32_t value = nominal[addr];
    std::bernoulli_distribution flip(flip_rate);
    for (int b = 0; b < 32; b++) {
      if (flip_rate > 0 && flip(noise_)) value ^= 1u << b;
    }
    value = (value & ~unstable[addr]) | (static_cast<uint32_t>(noise_()) & unstable[addr]);
    served.push_back({addr, value});
    uint64_t due = cycle + latency;
    if (!pending_.empty() && due <= pending_.back().first) due = pending_.back().first + 1;
    pending_.push_back({due, value});
  }

  bool respond(uint64_t cycle, uint32_t& data) {
    if (pending_.empty() || pending_.front().first > cycle) return false;
    data = pending_.front().second;
    pending_.pop_front();
    return true;
  }

  size_t outstanding() const { return pending_.size(); }

 private:
  std::mt19937 noise_;
  std::deque<std::pair<uint64_t, uint32_t>> pending_;
};

// OTP macro of 512 words: a program sets its bits when it completes, a cut loses it
class OtpModel {
 public:
  uint32_t mem[kOtpWords] = {};
  bool read_error[kOtpWords] = {};
  bool program_error[kOtpWords] = {};
  uint32_t stuck_zero[kOtpWords] = {};
  int read_latency = 8;
  int stall_percent = 0;

  explicit OtpModel(uint32_t seed) : rng_(seed) {}

  void power_cut() {
    pending_.clear();
    last_due_ = 0;
  }

  bool ready() { return stall_percent == 0 || static_cast<int>(rng_() % 100) >= stall_percent; }

  void accept(uint64_t cycle, bool write, int addr, uint32_t wdata) {
    uint64_t due = cycle + (write ? kProgramLatency : read_latency);
    if (due <= last_due_) due = last_due_ + 1;
    last_due_ = due;
    pending_.push_back({due, write, addr, wdata});
  }

  bool respond(uint64_t cycle, uint32_t& rdata, bool& error) {
    if (pending_.empty() || pending_.front().due > cycle) return false;
    Pending entry = pending_.front();
    pending_.pop_front();
    if (entry.write) {
      error = program_error[entry.addr];
      if (!error) mem[entry.addr] |= entry.wdata & ~stuck_zero[entry.addr];
      rdata = 0;
    } else {
      error = read_error[entry.addr];
      rdata = mem[entry.addr];
    }
    return true;
  }

  size_t outstanding() const { return pending_.size(); }

 private:
  struct Pending {
    uint64_t due;
    bool write;
    int addr;
    uint32_t wdata;
  };
  std::deque<Pending> pending_;
  uint64_t last_due_ = 0;
  std::mt19937 rng_;
};

struct OtpRequest {
  uint64_t cycle;
  bool write;
  int addr;
  uint32_t wdata;
};

struct CmacRequest {
  uint64_t due;
  int msg;
  Bytes secret;
  Bytes key;
};

class Bench {
 public:
  explicit Bench(VerilatedContext* context)
      : dut_(new Vbfs_puf_tb{context}), otp_(seed_otp_stalls), entropy_rng_(seed_entropy), cmac_rng_(seed_cmac_stalls) {
    // a falling reset applies the asynchronous reset to the random initial state before the
    // first clock edge
    dut_->clk = 0;
    dut_->rst_n = 1;
    idle();
    dut_->eval();
    dut_->rst_n = 0;
    dut_->eval();
  }

  ~Bench() { dut_->final(); }

  int errors() const { return errors_; }
  void error(const std::string& what) {
    errors_++;
    std::printf("  cycle %llu: %s\n", static_cast<unsigned long long>(cycle_), what.c_str());
  }

  Vbfs_puf_tb& dut() { return *dut_; }
  PufModel& puf() { return puf_; }
  OtpModel& otp() { return otp_; }
  uint64_t cycle() const { return cycle_; }

  // observations
  std::vector<OtpRequest> otp_accepted;
  std::vector<uint32_t> entropy_taken;
  std::vector<uint32_t> drawn;
  std::deque<uint32_t> entropy_script;
  int entropy_stall_percent = 0;
  int cmac_stall_percent = 0;
  int max_otp_outstanding = 0;
  int max_puf_outstanding = 0;
  int cmac_input_changes = 0;
  int cmac_requests = 0;
  int decode_records = 0;
  int decode_early = 0;
  int window_violations = 0;
  int key_port_violations = 0;
  Bytes decoder_reference;
  bool reference_from_draw = true;
  uint64_t stop_cycle = 0;
  bool stopped = false;
  int offers_after_stop = 0;
  uint64_t boot_cycles = 0;

  void idle() {
    dut_->puf_req_ready_i = 0;
    dut_->puf_rsp_valid_i = 0;
    dut_->puf_rsp_data_i = 0;
    dut_->otp_req_ready_i = 0;
    dut_->otp_rsp_valid_i = 0;
    dut_->otp_rsp_rdata_i = 0;
    dut_->otp_rsp_error_i = 0;
    dut_->keystore_done_i = 0;
    dut_->sealed_i = 0;
    dut_->lifecycle_i = kLifecycleManufacturing;
    dut_->fix_valid_i = 0;
    dut_->fix_group_i = 0;
    dut_->fix_i = 0;
    dut_->verdict_valid_i = 0;
    dut_->verdict_failed_i = 0;
    dut_->verdict_corrected_i = 0;
    dut_->entropy_valid_i = 0;
    dut_->entropy_data_i = 0;
    dut_->cmac_req_ready_i = 0;
    dut_->cmac_rsp_valid_i = 0;
    for (int i = 0; i < 4; i++) dut_->cmac_rsp_tag_i[i] = 0;
    dut_->mode_i = kModeMission;
    dut_->run_i = 0;
    dut_->stop_i = 0;
    dut_->key_allowed_i = 0;
  }

  // rst_n alone: the macros lose what is pending, the OTP keeps what it holds
  void reset() {
    puf_.power_cut();
    otp_.power_cut();
    cmac_.clear();
    decode_bytes_.clear();
    decode_events_.clear();
    entropy_valid_ = false;
    key_open_before_ = false;
    dut_->rst_n = 0;
    idle();
    for (int i = 0; i < 3; i++) step();
    dut_->rst_n = 1;
  }

  void step() {
    bool live = dut_->rst_n;
    Vbfs_puf_tb& d = *dut_;

    // macro responses and readies
    uint32_t data = 0;
    bool error = false;
    d.puf_req_ready_i = live && puf_.ready();
    d.puf_rsp_valid_i = live && puf_.respond(cycle_, data);
    d.puf_rsp_data_i = d.puf_rsp_valid_i ? data : 0;
    d.otp_req_ready_i = live && otp_.ready();
    d.otp_rsp_valid_i = live && otp_.respond(cycle_, data, error);
    d.otp_rsp_rdata_i = d.otp_rsp_valid_i ? data : 0;
    d.otp_rsp_error_i = d.otp_rsp_valid_i && error;

    // entropy source holds its word until it is taken
    if (live && !entropy_valid_ && static_cast<int>(entropy_rng_() % 100) >= entropy_stall_percent) {
      entropy_valid_ = true;
      if (!entropy_script.empty()) {
        entropy_word_ = entropy_script.front();
        entropy_script.pop_front();
      } else {
        entropy_word_ = entropy_rng_();
      }
    }
    d.entropy_valid_i = entropy_valid_;
    d.entropy_data_i = entropy_word_;

    // cmac stand-in, one request at a time
    d.cmac_req_ready_i = live && cmac_.empty() && static_cast<int>(cmac_rng_() % 100) >= cmac_stall_percent;
    d.cmac_rsp_valid_i = 0;
    for (int i = 0; i < 4; i++) d.cmac_rsp_tag_i[i] = 0;
    if (live && !cmac_.empty() && cmac_.front().due <= cycle_) {
      CmacRequest request = cmac_.front();
      cmac_.pop_front();
      Bytes tag = request.msg == kMsgDeviceKey ? device_key(request.secret) : aes_zero_block(request.key);
      if (request.msg == kMsgDeviceKey && wide_bytes(d.secret_o, 32) != request.secret && !stopped) cmac_input_changes++;
      if (request.msg == kMsgKeyCheck && wide_bytes(d.aes_key_o, 16) != request.key && !stopped) cmac_input_changes++;
      d.cmac_rsp_valid_i = 1;
      for (int i = 0; i < 16; i++) d.cmac_rsp_tag_i[(15 - i) / 4] |= static_cast<uint32_t>(tag[i]) << (8 * ((15 - i) % 4));
    }

    // decoder stand-in: corrections, then the verdict
    d.fix_valid_i = 0;
    d.fix_group_i = 0;
    d.fix_i = 0;
    d.verdict_valid_i = 0;
    d.verdict_failed_i = 0;
    d.verdict_corrected_i = 0;
    if (live && !decode_events_.empty() && decode_events_.front().cycle <= cycle_) {
      DecodeEvent event = decode_events_.front();
      decode_events_.pop_front();
      if (event.verdict) {
        d.verdict_valid_i = 1;
        d.verdict_failed_i = event.failed;
        d.verdict_corrected_i = event.corrected;
      } else {
        d.fix_valid_i = 1;
        d.fix_group_i = event.group;
        d.fix_i = event.fix;
      }
    }

    d.eval();

    if (live) observe();

    d.clk = 1;
    d.eval();
    d.clk = 0;
    d.eval();
    cycle_++;
  }

  void wait_for(const std::function<bool()>& done, const std::string& what, int budget = kWatchdog) {
    for (int i = 0; i < budget; i++) {
      if (done()) return;
      step();
    }
    throw CycleBudgetExceeded("watchdog: no " + what + " within " + std::to_string(budget) + " cycles");
  }

  void run(int cycles) {
    for (int i = 0; i < cycles; i++) step();
  }

  uint32_t status() const { return dut_->status_o; }
  int outcome() const { return status() & 7; }
  bool fault() const { return (status() >> 3) & 1; }
  int enroll_status() const { return (status() >> 4) & 15; }
  int slot_state(int slot) const { return (status() >> (8 + 2 * slot)) & 3; }
  bool enrolling() const { return (status() >> 12) & 1; }
  bool seal_issued() const { return (status() >> 13) & 1; }
  int corrected() const { return (status() >> 16) & 15; }
  bool key_valid_bit() const { return (status() >> 20) & 1; }

  bool busy() const { return otp_.outstanding() || puf_.outstanding() || !cmac_.empty(); }

  int programs() const {
    return static_cast<int>(std::count_if(otp_accepted.begin(), otp_accepted.end(),
                                          [](const OtpRequest& r) { return r.write; }));
  }

  bool sealed_word(int slot) const { return popcount(otp_.mem[slot_base(slot) + kSealIndex]) >= 24; }

  static int slot_base(int slot) { return 0x100 + 0x80 * slot; }

  void clear_slot(int slot) {
    for (int i = 0; i < kSlotWords; i++) otp_.mem[slot_base(slot) + i] = 0;
  }

  Bytes secret_of_draw() const {
    Bytes secret;
    for (uint32_t word : drawn) {
      for (int k = 3; k >= 0; k--) secret.push_back(static_cast<uint8_t>(word >> (8 * k)));
    }
    return secret;
  }

  Bytes key_port() const { return wide_bytes(dut_->device_key_o, 16); }

  void mark_stop() {
    stopped = true;
    stop_cycle = cycle_;
    // a request on offer in the cycle of the stop was loaded before it
    held_otp_ = dut_->otp_req_valid_o;
    held_puf_ = dut_->puf_req_valid_o;
    held_cmac_ = dut_->cmac_req_valid_o;
  }

 private:
  struct DecodeEvent {
    uint64_t cycle;
    bool verdict;
    bool failed;
    int corrected;
    int group;
    uint64_t fix;
  };

  void observe() {
    Vbfs_puf_tb& d = *dut_;
    if (d.puf_req_valid_o && d.puf_req_ready_i) puf_.accept(cycle_, d.puf_req_addr_o);
    if (d.otp_req_valid_o && d.otp_req_ready_i) {
      otp_.accept(cycle_, d.otp_req_write_o, d.otp_req_addr_o, d.otp_req_wdata_o);
      otp_accepted.push_back({cycle_, static_cast<bool>(d.otp_req_write_o), d.otp_req_addr_o, d.otp_req_wdata_o});
    }
    if (d.otp_req_valid_o && (d.otp_req_addr_o < 0x100 || d.otp_req_addr_o > 0x1FF)) window_violations++;
    max_otp_outstanding = std::max(max_otp_outstanding, static_cast<int>(otp_.outstanding()));
    max_puf_outstanding = std::max(max_puf_outstanding, static_cast<int>(puf_.outstanding()));

    // requests offered after a stop: only the one already offered may stay, until taken
    if (stopped) {
      if (d.otp_req_valid_o && !held_otp_) offers_after_stop++;
      if (d.puf_req_valid_o && !held_puf_) offers_after_stop++;
      if (d.cmac_req_valid_o && !held_cmac_) offers_after_stop++;
      if (d.otp_req_valid_o && d.otp_req_ready_i) held_otp_ = false;
      if (d.puf_req_valid_o && d.puf_req_ready_i) held_puf_ = false;
      if (d.cmac_req_valid_o && d.cmac_req_ready_i) held_cmac_ = false;
    }

    // the draw, with the repetition rule of the specification
    if (d.entropy_valid_i && d.entropy_ready_o) {
      entropy_taken.push_back(entropy_word_);
      if (drawn.empty() || drawn.back() != entropy_word_) {
        if (drawn.size() < 8) drawn.push_back(entropy_word_);
        if (drawn.size() == 8 && reference_from_draw) decoder_reference = rs().encode(secret_of_draw());
      }
      entropy_valid_ = false;
    }

    if (d.cmac_req_valid_o && d.cmac_req_ready_i) {
      cmac_requests++;
      cmac_.push_back({cycle_ + kCmacLatency, d.cmac_req_msg_o, wide_bytes(d.secret_o, 32), wide_bytes(d.aes_key_o, 16)});
    }

    if (d.decode_valid_o) {
      if (!d.keystore_done_i) decode_early++;
      decode_bytes_.push_back(d.decode_byte_o);
      if (static_cast<int>(decode_bytes_.size()) == kRecordBytes) decode_record();
    }

    // the port follows its conditions one cycle later
    if (d.device_key_valid_o != key_open_before_) key_port_violations++;
    if (!d.device_key_valid_o && !wide_zero(d.device_key_o)) key_port_violations++;
    key_open_before_ = d.key_loaded_o && d.lifecycle_i != kLifecycleReturned && d.key_allowed_i;
  }

  // a bounded-distance decision against the codeword the bench expects
  void decode_record() {
    decode_records++;
    Bytes received(decode_bytes_.begin(), decode_bytes_.end());
    decode_bytes_.clear();
    Bytes reference = decoder_reference;
    if (reference.size() != static_cast<size_t>(kRecordBytes)) reference.assign(kRecordBytes, 0);
    int errors = 0;
    for (int b = 0; b < kRecordBytes; b++) errors += received[b] != reference[b];
    bool failed = errors > kRsT;
    uint64_t when = cycle_ + kDecodeLatency;
    int groups = (kRecordBytes + 7) / 8;
    for (int g = 0; g < groups; g++) {
      uint64_t fix = 0;
      for (int k = 0; k < 8; k++) {
        int b = 8 * g + k;
        // a failed record may carry any corrections before its verdict
        uint8_t value = b < kRecordBytes ? (failed ? static_cast<uint8_t>(0x5A + b) : received[b] ^ reference[b]) : 0;
        fix |= static_cast<uint64_t>(value) << (8 * k);
      }
      decode_events_.push_back({when + g, false, false, 0, g, fix});
    }
    decode_events_.push_back({when + groups, true, failed, failed ? 0 : errors, 0, 0});
  }

  int errors_ = 0;
  std::unique_ptr<Vbfs_puf_tb> dut_;
  PufModel puf_;
  OtpModel otp_;
  std::mt19937 entropy_rng_;
  std::mt19937 cmac_rng_;
  bool entropy_valid_ = false;
  bool key_open_before_ = false;
  uint32_t entropy_word_ = 0;
  std::deque<CmacRequest> cmac_;
  std::deque<uint8_t> decode_bytes_;
  std::deque<DecodeEvent> decode_events_;
  bool held_otp_ = false;
  bool held_puf_ = false;
  bool held_cmac_ = false;
  uint64_t cycle_ = 0;
};

// what the bench expects a slot to hold after an enrollment
struct Enrolled {
  Bytes secret;
  Bytes codeword;
  Bytes key;
  Bytes check;
  int slot = -1;
};

// reset, then the key store's load ends with the seals that the OTP holds
bool boot(Bench& b, int lifecycle, int wait_cycles = 4) {
  Vbfs_puf_tb& d = b.dut();
  b.reset();
  b.run(wait_cycles);
  d.lifecycle_i = lifecycle;
  d.sealed_i = (b.sealed_word(0) ? 1 : 0) | (b.sealed_word(1) ? 2 : 0);
  b.otp_accepted.clear();
  b.puf().served.clear();
  d.keystore_done_i = 1;
  uint64_t start = b.cycle();
  b.wait_for([&] { return d.boot_done_o != 0; }, "boot done", 4000);
  b.boot_cycles = b.cycle() - start;
  return true;
}

// one enrollment session from the commit of mode 6 to done; returns the status
int enroll(Bench& b, uint64_t* cycles = nullptr) {
  Vbfs_puf_tb& d = b.dut();
  b.drawn.clear();
  b.reference_from_draw = true;
  b.puf().served.clear();
  b.otp_accepted.clear();
  b.stopped = false;
  d.mode_i = kModeEnroll;
  d.run_i = 1;
  uint64_t start = b.cycle();
  b.wait_for([&] { return d.done_o != 0; }, "enrollment done");
  if (cycles) *cycles = b.cycle() - start;
  int status = b.enroll_status();
  b.step();
  d.run_i = 0;
  d.mode_i = kModeMission;
  b.run(2);
  return status;
}

Enrolled expected_enrollment(Bench& b, int slot) {
  Enrolled e;
  e.secret = b.secret_of_draw();
  e.codeword = rs().encode(e.secret);
  e.key = device_key(e.secret);
  e.check = aes_zero_block(e.key);
  e.slot = slot;
  return e;
}

// helper words equal c XOR p for the PUF words that the model served, then V and the seal
bool slot_holds(Bench& b, const Enrolled& e, const std::string& tag) {
  bool ok = true;
  const auto& served = b.puf().served;
  ok &= expect(b, served.size() >= static_cast<size_t>(kHelperWords), tag + ": helper PUF reads served");
  for (int i = 0; i < kHelperWords && i < static_cast<int>(served.size()); i++) {
    if (served[i].first != i) {
      ok &= expect(b, false, tag + ": PUF read " + std::to_string(i) + " of word " + std::to_string(served[i].first));
      break;
    }
    uint32_t helper = code_word(e.codeword, i % kRecordWords) ^ served[i].second;
    uint32_t held = b.otp().mem[Bench::slot_base(e.slot) + i];
    if (held != helper) {
      ok &= expect(b, false, tag + ": helper word " + std::to_string(i) + " holds " + hex32(held) + ", c xor p is " +
                                 hex32(helper));
      break;
    }
  }
  for (int v = 0; v < 4; v++) {
    uint32_t word = static_cast<uint32_t>(e.check[4 * v]) << 24 | e.check[4 * v + 1] << 16 | e.check[4 * v + 2] << 8 |
                    e.check[4 * v + 3];
    uint32_t held = b.otp().mem[Bench::slot_base(e.slot) + kCheckBase + v];
    ok &= expect(b, held == word,
                 tag + ": key check word " + std::to_string(v) + " holds " + hex32(held) + ", AES_K(0) gives " + hex32(word));
  }
  for (int i = kCheckBase + 4; i < kSealIndex; i++) {
    ok &= expect(b, b.otp().mem[Bench::slot_base(e.slot) + i] == 0, tag + ": unused word " + std::to_string(i) + " zero");
  }
  ok &= expect(b, b.otp().mem[Bench::slot_base(e.slot) + kSealIndex] == kSealPattern, tag + ": seal programmed");
  return ok;
}

bool key_on_port(Bench& b, const Bytes& key, const std::string& tag) {
  Vbfs_puf_tb& d = b.dut();
  d.key_allowed_i = 1;
  b.step();
  bool ok = expect(b, d.device_key_valid_o && b.key_port() == key && b.key_valid_bit(),
                   tag + ": key " + hex(key) + " on the port (got " + hex(b.key_port()) + ")");
  d.key_allowed_i = 0;
  b.step();
  ok &= expect(b, !d.device_key_valid_o && wide_zero(d.device_key_o), tag + ": port zero while not allowed");
  return ok;
}

bool no_traffic_left(Bench& b, const std::string& tag) {
  Vbfs_puf_tb& d = b.dut();
  bool ok = expect(b, !b.busy(), tag + ": every OTP, PUF and CMAC response drained");
  ok &= expect(b, !d.otp_req_valid_o && !d.puf_req_valid_o && !d.cmac_req_valid_o && !d.entropy_ready_o,
               tag + ": nothing offered");
  ok &= expect(b, wide_zero(d.secret_o) && wide_zero(d.aes_key_o), tag + ": secret and AES key ports zero");
  return ok;
}

// a clean enrollment into blank OTP, with its checks
bool enroll_clean(Bench& b, Enrolled& e, const std::string& tag, int expected_slot = 0) {
  uint64_t cycles = 0;
  int status = enroll(b, &cycles);
  bool ok = expect(b, status == kEnrollDone, tag + ": status done (got " + std::to_string(status) + ")");
  e = expected_enrollment(b, expected_slot);
  ok &= slot_holds(b, e, tag);
  ok &= expect(b, b.slot_state(expected_slot) == kSlotSealed, tag + ": slot shown sealed");
  ok &= expect(b, b.outcome() == kOutcomeKeyLoaded && b.dut().key_loaded_o, tag + ": key loaded");
  ok &= expect(b, b.cmac_input_changes == 0, tag + ": secret and key held through each CMAC request");
  ok &= expect(b, cycles <= kEnrollBudget,
               tag + ": " + std::to_string(cycles) + " cycles from the session start to done (budget " +
                   std::to_string(kEnrollBudget) + ")");
  ok &= key_on_port(b, e.key, tag);
  b.run(10);
  ok &= no_traffic_left(b, tag);
  return ok;
}

// reconstruction at boot of a slot the bench enrolled
bool boot_loads(Bench& b, const Enrolled& e, const std::string& tag) {
  b.reference_from_draw = false;
  b.decoder_reference = e.codeword;
  boot(b, kLifecycleField);
  bool ok = expect(b, b.outcome() == kOutcomeKeyLoaded && !b.fault(),
                   tag + ": boot outcome key loaded (got " + std::to_string(b.outcome()) + ")");
  ok &= expect(b, b.slot_state(e.slot) == kSlotSealed, tag + ": slot sealed at boot");
  ok &= key_on_port(b, e.key, tag + " after boot");
  return ok;
}

}  // namespace

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  context->fatalOnError(false);
  std::printf("PUF controller: RS_T %d, PUF_REPEAT %d\n", kRsT, kRepeat);

  Suite<Bench> suite{context.get()};

  suite.run("boot with no slot sealed", [](Bench& b) {
    boot(b, kLifecycleManufacturing);
    b.run(20);
    bool ok = expect(b, b.outcome() == kOutcomeNotEnrolled && !b.fault() && !b.dut().key_loaded_o, "not enrolled");
    ok &= expect(b, b.otp_accepted.empty() && b.puf().served.empty(), "no OTP or PUF read at boot");
    ok &= expect(b, b.slot_state(0) == kSlotBlank && b.slot_state(1) == kSlotBlank, "slots read 0");
    return ok;
  });

  suite.run("enrollment then boot, quiet PUF", [](Bench& b) {
    boot(b, kLifecycleManufacturing);
    Enrolled e;
    uint64_t start = b.cycle();
    bool ok = enroll_clean(b, e, "enrollment");
    std::printf("  enrollment at OTP read latency 8: %llu cycles from the session start to the port check\n",
                static_cast<unsigned long long>(b.cycle() - start));
    ok &= expect(b, b.corrected() == 0, "no byte corrected with a quiet PUF");
    ok &= boot_loads(b, e, "boot");
    std::printf("  boot reconstruction at OTP read latency 8: %llu cycles from the end of the load\n",
                static_cast<unsigned long long>(b.boot_cycles));
    return ok;
  });

  suite.run("enrollment then boot on a noisy PUF, stalls", [](Bench& b) {
    b.puf().flip_rate = kRepeat >= 9 ? kNoisyFlipRate : kLowFlipRate;
    b.puf().stall_percent = 20;
    b.otp().stall_percent = 20;
    b.entropy_stall_percent = 40;
    b.cmac_stall_percent = 30;
    boot(b, kLifecycleManufacturing);
    Enrolled e;
    bool ok = enroll_clean(b, e, "enrollment");
    ok &= expect(b, b.max_otp_outstanding <= kMaxOutstanding && b.max_puf_outstanding <= kMaxOutstanding,
                 "at most four outstanding on each port");
    for (int i = 0; i < 3; i++) ok &= boot_loads(b, e, "boot " + std::to_string(i));
    return ok;
  });

  suite.run("reads overlap: four outstanding at read latency 23", [](Bench& b) {
    b.otp().read_latency = 23;
    b.puf().latency = 20;
    boot(b, kLifecycleManufacturing);
    Enrolled e;
    bool ok = enroll_clean(b, e, "enrollment");
    ok &= expect(b, b.max_otp_outstanding == kMaxOutstanding && b.max_puf_outstanding == kMaxOutstanding,
                 "four outstanding reached on both ports (" + std::to_string(b.max_otp_outstanding) + ", " +
                     std::to_string(b.max_puf_outstanding) + ")");
    ok &= boot_loads(b, e, "boot");
    std::printf("  boot reconstruction at OTP read latency 23: %llu cycles from the end of the load\n",
                static_cast<unsigned long long>(b.boot_cycles));
    return ok;
  });

  suite.run("boot outcomes: two sealed, returned, tampered helper and V, OTP error", [](Bench& b) {
    boot(b, kLifecycleManufacturing);
    Enrolled e;
    bool ok = enroll_clean(b, e, "enrollment");
    b.reference_from_draw = false;
    b.decoder_reference = e.codeword;

    boot(b, kLifecycleReturned);
    ok &= expect(b, b.outcome() == kOutcomeReturned && !b.fault() && !b.dut().key_loaded_o, "returned: no key");
    ok &= expect(b, b.puf().served.empty() && b.otp_accepted.empty(), "returned: no reconstruction");

    // helper copies of one code word flipped in every copy: more than RS_T bytes fail
    uint32_t saved[kHelperWords];
    for (int i = 0; i < kHelperWords; i++) saved[i] = b.otp().mem[0x100 + i];
    for (int w = 0; w < kRecordWords; w++) {
      for (int r = 0; r < kRepeat; r++) b.otp().mem[0x100 + r * kRecordWords + w] |= 0x80808080u;
    }
    boot(b, kLifecycleField);
    ok &= expect(b, b.outcome() == kOutcomeUncorrectable && b.fault() && !b.dut().key_loaded_o,
                 "altered helper data: uncorrectable with the fault (got " + std::to_string(b.outcome()) + ")");
    for (int i = 0; i < kHelperWords; i++) b.otp().mem[0x100 + i] = saved[i];

    uint32_t check_word = b.otp().mem[0x100 + kCheckBase + 2];
    b.otp().mem[0x100 + kCheckBase + 2] = check_word ^ 0x00010000u;
    boot(b, kLifecycleField);
    ok &= expect(b, b.outcome() == kOutcomeCheckMismatch && b.fault() && !b.dut().key_loaded_o,
                 "altered V: check mismatch with the fault");
    b.otp().mem[0x100 + kCheckBase + 2] = check_word;

    b.otp().read_error[0x100 + 3 * kRecordWords + 1] = true;
    boot(b, kLifecycleField);
    ok &= expect(b, b.outcome() == kOutcomeOtpError && b.fault() && !b.dut().key_loaded_o,
                 "OTP error on a helper read: outcome OTP error");
    b.otp().read_error[0x100 + 3 * kRecordWords + 1] = false;

    b.otp().read_error[0x100 + kCheckBase + 3] = true;
    boot(b, kLifecycleField);
    ok &= expect(b, b.outcome() == kOutcomeOtpError && b.fault(), "OTP error on a V read: outcome OTP error");
    b.otp().read_error[0x100 + kCheckBase + 3] = false;

    ok &= boot_loads(b, e, "boot after the repairs");

    b.otp().mem[0x180 + kSealIndex] = kSealPattern;
    boot(b, kLifecycleField);
    ok &= expect(b, b.outcome() == kOutcomeTwoSealed && b.fault() && !b.dut().key_loaded_o,
                 "two sealed slots: failed with the fault, no fallback");
    ok &= expect(b, b.puf().served.empty() && b.otp_accepted.empty(), "two sealed: no reconstruction");
    return ok;
  });

  suite.run("boot corrects RS_T bytes of data and parity", [](Bench& b) {
    boot(b, kLifecycleManufacturing);
    Enrolled e;
    bool ok = enroll_clean(b, e, "enrollment");
    // byte b altered in every copy of its code word, so the vote keeps the error
    for (int j = 0; j < kRsT; j++) {
      int byte = (9 * j) % kRecordBytes;
      for (int r = 0; r < kRepeat; r++) {
        b.otp().mem[0x100 + r * kRecordWords + byte / 4] ^= 0xA5u << (8 * (3 - byte % 4));
      }
    }
    ok &= boot_loads(b, e, "boot");
    ok &= expect(b, b.corrected() == kRsT, "corrected count RS_T (got " + std::to_string(b.corrected()) + ")");
    return ok;
  });

  suite.run("enrollment margin: more than RS_T / 2 corrected is unstable", [](Bench& b) {
    // every bit of these code bytes reads at random in every copy
    int bad = kRsT / 2 + 1;
    for (int j = 0; j < bad; j++) {
      int byte = (9 * j) % kRecordBytes;
      for (int r = 0; r < kRepeat; r++) b.puf().unstable[r * kRecordWords + byte / 4] |= 0xFFu << (8 * (3 - byte % 4));
    }
    boot(b, kLifecycleManufacturing);
    int status = enroll(b);
    bool ok = expect(b, status == kEnrollUnstable, "status unstable (got " + std::to_string(status) + ")");
    ok &= expect(b, b.corrected() > kRsT / 2 && b.corrected() <= kRsT,
                 "record correctable with " + std::to_string(b.corrected()) + " bytes corrected");
    ok &= expect(b, b.slot_state(0) == kSlotTorn && !b.seal_issued() && !b.dut().key_loaded_o, "torn, no seal");
    return ok;
  });

  suite.run("refusals: lifecycle, already enrolled, seal issued", [](Bench& b) {
    boot(b, kLifecycleField);
    bool ok = expect(b, enroll(b) == kEnrollRefused && b.programs() == 0 && b.otp_accepted.empty(),
                     "field lifecycle refused without a request");

    boot(b, kLifecycleManufacturing);
    Enrolled e;
    ok &= enroll_clean(b, e, "first enrollment");
    ok &= expect(b, enroll(b) == kEnrollSealIssued && b.otp_accepted.empty(), "second enrollment: seal issued");

    boot(b, kLifecycleManufacturing);
    ok &= expect(b, enroll(b) == kEnrollAlready && b.otp_accepted.empty(), "after a boot: already enrolled");
    return ok;
  });

  suite.run("torn slots: slot 0 torn takes slot 1, both torn no slot", [](Bench& b) {
    b.otp().mem[0x100 + 77] = 0x00000400u;
    boot(b, kLifecycleManufacturing);
    Enrolled e;
    bool ok = enroll_clean(b, e, "slot 0 torn", 1);
    ok &= expect(b, b.slot_state(0) == kSlotTorn, "slot 0 shown torn after the scan");
    ok &= boot_loads(b, e, "boot of slot 1");

    b.clear_slot(1);
    b.otp().mem[0x180 + 5] = 1;
    boot(b, kLifecycleManufacturing);
    int status = enroll(b);
    ok &= expect(b, status == kEnrollNoSlot && b.programs() == 0, "both slots torn: no slot, nothing programmed");
    int scanned = static_cast<int>(b.otp_accepted.size());
    ok &= expect(b, scanned == 2 * kSlotWords, "both slots scanned once (" + std::to_string(scanned) + " reads)");
    ok &= expect(b, b.slot_state(0) == kSlotTorn && b.slot_state(1) == kSlotTorn, "both shown torn");
    status = enroll(b);
    ok &= expect(b, status == kEnrollNoSlot && b.otp_accepted.empty(), "known torn slots are not read again");
    return ok;
  });

  suite.run("entropy: three repeats kept out, four raise the alarm", [](Bench& b) {
    boot(b, kLifecycleManufacturing);
    b.entropy_script = {0x11111111u, 0x11111111u, 0x11111111u, 0x11111111u, 0x22222222u, 0x33333333u,
                        0x44444444u, 0x55555555u, 0x66666666u, 0x77777777u, 0x88888888u};
    Enrolled e;
    bool ok = enroll_clean(b, e, "three repeats");
    // the source may hold one word of its own before the script
    auto first = std::find(b.drawn.begin(), b.drawn.end(), 0x11111111u);
    ok &= expect(b, first != b.drawn.end() && first + 1 != b.drawn.end() && first[1] == 0x22222222u,
                 "repeats discarded from s");
    ok &= expect(b, !b.dut().entropy_alarm_o, "no alarm");

    b.clear_slot(0);
    boot(b, kLifecycleManufacturing);
    b.entropy_script = {0x12345678u, 0x12345678u, 0x12345678u, 0x12345678u, 0x12345678u};
    int status = enroll(b);
    ok &= expect(b, status == kEnrollEntropy && b.dut().entropy_alarm_o, "four repeats: entropy failure and alarm");
    ok &= expect(b, b.programs() == 0 && b.slot_state(0) == kSlotBlank, "nothing programmed");
    b.run(5);
    ok &= no_traffic_left(b, "after the entropy failure");
    return ok;
  });

  suite.run("OTP program error and read-back mismatch", [](Bench& b) {
    b.otp().program_error[0x100 + 5] = true;
    boot(b, kLifecycleManufacturing);
    int status = enroll(b);
    bool ok = expect(b, status == kEnrollOtpError && b.slot_state(0) == kSlotTorn, "program error: OTP error, torn");
    b.run(10);
    ok &= no_traffic_left(b, "after the OTP error");

    b.otp().program_error[0x100 + 5] = false;
    b.otp().stuck_zero[0x180 + kCheckBase + 1] = 0xFFFFFFFFu;
    status = enroll(b);
    ok &= expect(b, status == kEnrollMismatch && b.slot_state(1) == kSlotTorn,
                 "V word that does not program: mismatch, slot 1 torn (got " + std::to_string(status) + ")");
    ok &= expect(b, !b.seal_issued() && !b.dut().key_loaded_o, "no seal, no key");
    b.run(10);
    ok &= no_traffic_left(b, "after the mismatch");

    // a seal word with 23 bits set fails its read-back
    b.otp().stuck_zero[0x180 + kCheckBase + 1] = 0;
    b.clear_slot(0);
    b.clear_slot(1);
    b.otp().stuck_zero[0x100 + kSealIndex] = 0x000001FFu;
    boot(b, kLifecycleManufacturing);
    status = enroll(b);
    ok &= expect(b, status == kEnrollMismatch && b.seal_issued() && b.slot_state(0) == kSlotTorn,
                 "seal of 23 bits: mismatch, seal issued, slot torn");
    ok &= expect(b, !b.dut().key_loaded_o, "no key");
    return ok;
  });

  suite.run("helper read-back mismatch and V program error", [](Bench& b) {
    b.otp().stuck_zero[0x100 + 5] = 0xFFFFFFFFu;
    boot(b, kLifecycleManufacturing);
    int status = enroll(b);
    bool ok = expect(b, status == kEnrollMismatch && b.slot_state(0) == kSlotTorn,
                     "helper word that does not program: mismatch, torn (got " + std::to_string(status) + ")");
    ok &= expect(b, !b.seal_issued() && !b.dut().key_loaded_o, "no seal, no key");
    b.run(10);
    ok &= no_traffic_left(b, "after the helper mismatch");

    b.otp().stuck_zero[0x100 + 5] = 0;
    b.otp().program_error[0x180 + kCheckBase] = true;
    status = enroll(b);
    ok &= expect(b, status == kEnrollOtpError && b.slot_state(1) == kSlotTorn,
                 "V program error: OTP error, slot 1 torn (got " + std::to_string(status) + ")");
    ok &= expect(b, !b.seal_issued() && !b.dut().key_loaded_o, "no seal, no key");
    b.run(10);
    ok &= no_traffic_left(b, "after the V program error");
    return ok;
  });

  suite.run("unstable PUF fails the check reconstruction", [](Bench& b) {
    for (int i = 0; i < kPufWords; i++) b.puf().unstable[i] = 0x0000FFFFu;
    boot(b, kLifecycleManufacturing);
    int status = enroll(b);
    bool ok = expect(b, status == kEnrollUnstable, "status unstable (got " + std::to_string(status) + ")");
    ok &= expect(b, b.slot_state(0) == kSlotTorn && !b.seal_issued() && !b.dut().key_loaded_o,
                 "slot torn, no seal, no key");
    b.run(10);
    ok &= no_traffic_left(b, "after the unstable check");

    // the next enrollment on a stable die takes slot 1
    for (int i = 0; i < kPufWords; i++) b.puf().unstable[i] = 0;
    Enrolled e;
    ok &= enroll_clean(b, e, "second enrollment", 1);
    return ok;
  });

  // abort at a point of each phase, then drain and a retry
  struct AbortPoint {
    std::string name;
    std::function<bool(Bench&)> reached;
  };
  std::vector<AbortPoint> points = {
      {"slot scan", [](Bench& b) { return b.otp_accepted.size() >= 20; }},
      {"entropy draw", [](Bench& b) { return b.entropy_taken.size() >= 3; }},
      {"encode", [](Bench& b) { return b.dut().encode_start_o != 0; }},
      {"helper programs", [](Bench& b) { return b.programs() >= 17; }},
      {"conditioning CMAC", [](Bench& b) { return b.cmac_requests >= 1; }},
      {"key check program",
       [](Bench& b) { return b.programs() >= kHelperWords + 1; }},
      {"check reconstruction", [](Bench& b) { return b.dut().decode_valid_o != 0; }},
      {"seal program", [](Bench& b) { return b.seal_issued(); }},
  };
  for (const AbortPoint& point : points) {
    suite.run("abort in the " + point.name, [point](Bench& b) {
      Vbfs_puf_tb& d = b.dut();
      // a stalling OTP leaves a request on offer when the stop arrives
      b.otp().stall_percent = 50;
      boot(b, kLifecycleManufacturing);
      b.drawn.clear();
      b.entropy_taken.clear();
      b.otp_accepted.clear();
      b.cmac_requests = 0;
      d.mode_i = kModeEnroll;
      d.run_i = 1;
      b.wait_for([&] { return point.reached(b); }, point.name, 20000);
      // an abort is the stop of the transition, with run low
      b.mark_stop();
      d.stop_i = 1;
      d.run_i = 0;
      b.step();
      d.stop_i = 0;
      d.mode_i = kModeMission;
      bool ok = expect(b, !d.enrolling_o && !d.done_o, "session ended at once, no done pulse");
      b.wait_for([&] { return !b.busy(); }, "drain", 2000);
      b.run(3);
      ok &= expect(b, b.offers_after_stop == 0, "no request offered after the abort");
      ok &= expect(b, b.enroll_status() == kEnrollAborted, "status aborted");
      ok &= no_traffic_left(b, "after the drain");
      ok &= expect(b, !d.key_loaded_o, "no key");
      bool sealed = b.slot_state(0) == kSlotSealed;
      bool seal_accepted = b.seal_issued();
      if (point.name == "seal program") {
        ok &= expect(b, seal_accepted && (sealed || b.slot_state(0) == kSlotTorn), "slot torn or sealed");
      } else if (b.programs() > 0) {
        ok &= expect(b, b.slot_state(0) == kSlotTorn, "slot torn after an issued program");
      }

      // retry: refused after a seal program, otherwise the next blank slot
      b.stopped = false;
      if (seal_accepted) {
        ok &= expect(b, enroll(b) == kEnrollSealIssued && b.otp_accepted.empty(), "retry refused: seal issued");
      } else {
        Enrolled e;
        int slot = b.programs() > 0 || b.slot_state(0) == kSlotTorn ? 1 : 0;
        ok &= enroll_clean(b, e, "retry", slot);
        ok &= boot_loads(b, e, "boot after the retry");
      }
      return ok;
    });
  }

  suite.run("rst_n in mid-enrollment and in mid-reconstruction", [](Bench& b) {
    Vbfs_puf_tb& d = b.dut();
    boot(b, kLifecycleManufacturing);
    d.mode_i = kModeEnroll;
    d.run_i = 1;
    b.wait_for([&] { return b.programs() >= 30; }, "helper programs", 20000);
    // the boot decision and a session in the first cycles after the reset
    boot(b, kLifecycleManufacturing, 0);
    bool ok = expect(b, b.outcome() == kOutcomeNotEnrolled && b.slot_state(0) == kSlotBlank,
                     "torn slot 0 reads 0 at boot");
    Enrolled e;
    ok &= enroll_clean(b, e, "enrollment after the reset", 1);
    ok &= expect(b, b.slot_state(0) == kSlotTorn, "slot 0 found torn by the scan");

    b.reference_from_draw = false;
    b.decoder_reference = e.codeword;
    for (int cut : {1, 60, 200}) {
      b.reset();
      d.lifecycle_i = kLifecycleField;
      d.sealed_i = 2;
      d.keystore_done_i = 1;
      b.run(cut);
      ok &= boot_loads(b, e, "boot after a reset " + std::to_string(cut) + " cycles into the reconstruction");
    }
    return ok;
  });

  suite.run("an abort before the session's first cycle issues nothing", [](Bench& b) {
    Vbfs_puf_tb& d = b.dut();
    boot(b, kLifecycleManufacturing);
    b.otp_accepted.clear();
    d.mode_i = kModeEnroll;
    d.run_i = 1;
    d.stop_i = 1;
    b.step();
    d.run_i = 0;
    d.stop_i = 0;
    d.mode_i = kModeMission;
    b.run(50);
    bool ok = expect(b, b.otp_accepted.empty() && b.enroll_status() == kEnrollNone, "nothing issued, no status");
    return ok;
  });

  suite.run("key port follows its conditions, returned clears the key", [](Bench& b) {
    Vbfs_puf_tb& d = b.dut();
    boot(b, kLifecycleManufacturing);
    Enrolled e;
    bool ok = enroll_clean(b, e, "enrollment");
    ok &= boot_loads(b, e, "boot");
    d.key_allowed_i = 1;
    b.step();
    ok &= expect(b, d.device_key_valid_o && b.key_port() == e.key, "key on the port");
    d.lifecycle_i = kLifecycleReturned;
    b.step();
    ok &= expect(b, !d.device_key_valid_o && wide_zero(d.device_key_o), "port zero from the cycle after the advance");
    b.step();
    d.lifecycle_i = kLifecycleField;
    b.step();
    ok &= expect(b, !d.device_key_valid_o && !d.key_loaded_o && wide_zero(d.device_key_o),
                 "key register cleared, stays invalid");
    ok &= expect(b, b.outcome() == kOutcomeReturned, "outcome returned");
    d.key_allowed_i = 0;
    ok &= expect(b, b.key_port_violations == 0, "port equal to its conditions of the cycle before, in every cycle");
    return ok;
  });

  suite.run("requests stay in the PUF window, records after the load", [](Bench& b) {
    boot(b, kLifecycleManufacturing);
    Enrolled e;
    bool ok = enroll_clean(b, e, "enrollment");
    ok &= boot_loads(b, e, "boot");
    ok &= expect(b, b.window_violations == 0 && b.decode_early == 0, "window and load order");
    return ok;
  });

  std::printf("%d passed, %d failed\n", suite.passed, suite.failed + failures);
  return suite.failed || failures ? 1 : 0;
}
