#pragma once

#include <algorithm>
#include <array>
#include <cstdint>
#include <string>
#include <utility>
#include <vector>

#include "mbist_model.h"
#include "puf_model.h"
#include "scan_model.h"

namespace bfs {

struct TopConfig {
  unsigned num_chains = 256;
  unsigned num_channels = 8;
  unsigned max_chain_len = 1024;
  unsigned rs_t = 4;
  unsigned capture_groups = 4;
  unsigned lbist_seeds = 16;
  unsigned flush_verify = 64;
  unsigned grant_idle_log2 = 24;
  unsigned shift_div = 4;
  unsigned attempt_slots = 64;
  unsigned lifetime_fail_limit = 16;
  unsigned power_fail_limit = 3;
  unsigned puf_repeat = 11;
  unsigned num_cores = 4;
  MbistConfig mbist = default_mbist_config();

  unsigned chains_per_channel() const { return num_chains / num_channels; }
  unsigned flush_length() const { return max_chain_len + flush_verify; }
  unsigned record_bytes() const { return 32 + 2 * rs_t; }
  unsigned record_words() const { return (record_bytes() + 3) / 4; }
  unsigned min_fill() const { return (64 + num_channels - 1) / num_channels + 4; }
  unsigned mask_words() const { return (num_chains + 31) / 32; }
  uint64_t grant_idle_limit() const { return uint64_t{1} << grant_idle_log2; }
  unsigned grant_to_open_limit() const { return max_chain_len + 200; }
  unsigned abort_to_mission_limit() const { return max_chain_len + flush_verify + 32; }
  PufGeometry puf() const { return PufGeometry{rs_t, puf_repeat}; }
};

enum Mode : unsigned {
  kModeMission = 0,
  kModeLocked = 1,
  kModeLbist = 2,
  kModeCompressed = 3,
  kModeFull = 4,
  kModeMbist = 5,
  kModeEnroll = 6
};
enum Lifecycle : unsigned { kLcManufacturing = 0, kLcPersonalized = 1, kLcField = 2, kLcReturned = 3 };
enum Owner : unsigned { kOwnerNone = 0, kOwnerTap = 1, kOwnerCpu = 2 };
enum Level : unsigned { kLevelNone = 0, kLevelLbist = 1, kLevelCompressed = 2, kLevelFull = 3, kLevelAdvance = 7 };
enum Refusal : unsigned {
  kRefuseNone = 0,
  kRefuseLocked = 1,
  kRefuseNotAllowed = 2,
  kRefuseOwned = 3,
  kRefuseLogFull = 4,
  kRefuseNoGrant = 5,
  kRefuseBusy = 6,
  kRefuseBankLocked = 7
};

// tap instructions and data registers
constexpr unsigned kIrIdcode = 0x01;
constexpr unsigned kIrChallenge = 0x10;
constexpr unsigned kIrResponse = 0x11;
constexpr unsigned kIrStatus = 0x12;
constexpr unsigned kIrConfig = 0x13;
constexpr unsigned kIrBypass = 0xFF;
constexpr unsigned kChallengeBits = 208;
constexpr unsigned kResponseBits = 128;
constexpr unsigned kStatusBits = 64;
constexpr unsigned kConfigBits = 42;
constexpr uint32_t kIdcode = 0x1BF51001;

// otp word map
constexpr unsigned kOtpTestKey = 0x00;
constexpr unsigned kOtpScanKey = 0x10;
constexpr unsigned kOtpDevice = 0x20;
constexpr unsigned kOtpLog = 0x30;
constexpr unsigned kOtpAdvance = 0x38;
constexpr unsigned kOtpLock = 0x39;

// configuration word map
constexpr unsigned kCfgMode = 0x00;
constexpr unsigned kCfgScan = 0x01;
constexpr unsigned kCfgTiming = 0x02;
constexpr unsigned kCfgLbist = 0x03;
constexpr unsigned kCfgWrapper = 0x05;
constexpr unsigned kCfgWeightBase = 0x06;
constexpr unsigned kCfgSlots = 0x70;
constexpr unsigned kCfgBudget = 0x71;
constexpr unsigned kCfgLbistCores = 0xC6;
constexpr unsigned kCfgWrapperStatus = 0xC5;
// WRAPPER_STATUS bit that follows core_wrap_flush, left to the tests that time the override
constexpr uint32_t kWrapperStatusOverride = 1u << 18;
constexpr unsigned kCfgSeedBase = 0x10;
constexpr unsigned kCfgCountBase = 0x30;
constexpr unsigned kCfgSignatureBase = 0x40;
constexpr unsigned kCfgMaskBase = 0x60;
constexpr unsigned kCfgCheckBase = 0xE0;

// power-aware LBIST fields
constexpr uint32_t kModeStaggerBit = 1u << 4;
constexpr unsigned kSkipShift = 24;
constexpr uint32_t kCountMask = 0x1FFFFF;
constexpr unsigned kSlotBits = 3;
constexpr unsigned kWeightBits = 8;
constexpr uint32_t kCfgBudgetMask = 0x7FF;
// LBIST_CORES: lbist_fail_cores in 7:0, lbist_budget_error in bit 8
constexpr uint32_t kLbistCoresBudgetError = 1u << 8;

enum ConfigOp : unsigned { kCfgOpRead = 0, kCfgOpWrite = 1, kCfgOpAbort = 2, kCfgOpApply = 3 };

struct Status {
  bool sys_ready = false;
  bool boot_busy = false;
  bool alarm = false;
  bool keystore_error = false;
  bool lock_power = false;
  bool lock_permanent = false;
  bool log_full = false;
  bool entropy_alarm = false;
  bool nonce_pending = false;
  bool granted = false;
  bool transition_busy = false;
  bool transition_failed = false;
  bool core_held = false;
  bool tap_bank_locked = false;
  bool cpu_bank_locked = false;
  bool quiesce_timeout = false;
  unsigned mode = 0;
  unsigned owner = 0;
  unsigned level = 0;
  unsigned lifecycle = 0;
  unsigned power_fails = 0;
  unsigned lifetime_fails = 0;
  unsigned refusal = 0;
  bool dropped = false;
  bool overrun = false;
  bool cfg_write_refused = false;
  bool check_failed_chains = false;
  bool lc_advanced = false;
  bool lbist_running = false;
  bool lbist_done = false;
  bool lbist_pass = false;
  unsigned lbist_first_fail = 0;
  bool lbist_config_error = false;
  bool mbist_running = false;
  bool mbist_done = false;
  bool mbist_pass = false;
  bool mbist_config_error = false;
  bool repair_dirty = false;
  bool repair_programming = false;
  bool repair_fault = false;
  bool puf_fault = false;
  bool puf_key_loaded = false;
  bool puf_enrolling = false;
  bool wrapper_load_failed = false;
  bool wrapper_check_failed = false;
  bool wrapper_config_error = false;

  static Status decode(uint64_t word);
  uint64_t encode() const;
  std::string describe() const;
};

// fields a test compares; refusal only after a refused request
struct StatusMask {
  bool refusal = false;
  bool transient = false;  // boot_busy, transition_busy and the bank locks
};

std::string status_diff(const Status &expected, const Status &seen, const StatusMask &mask);

// crypto
AesBlock aes_cmac(const AesKey &key, const uint8_t *message, size_t length);
AesBlock expected_response(const AesKey &test_key, const AesBlock &nonce, uint64_t device_id,
                           unsigned level);
AesKey session_key(const AesKey &scan_key, const AesBlock &nonce, unsigned level);
// two accepted entropy words, the slot of the next RESPONSE and the count since rst_n
AesBlock make_nonce(uint32_t first, uint32_t second, unsigned slot, uint64_t number);

// key records
std::vector<uint8_t> rs_encode(const std::vector<uint8_t> &data, unsigned rs_t);

// bounded-distance decode of a shortened record, byte 0 the highest power
struct RsDecode {
  bool correctable = false;
  unsigned errors = 0;
  // the corrected word, or the received word when uncorrectable
  std::vector<uint8_t> codeword;
};
RsDecode rs_decode(const std::vector<uint8_t> &received, unsigned rs_t);

struct Personality {
  AesKey test_key{};
  AesKey scan_key{};
  uint64_t device_id = 0;
  unsigned base_lifecycle = kLcManufacturing;
};

std::vector<uint8_t> record_data(const Personality &personality, unsigned record);
OtpImage build_otp(const Personality &personality, unsigned rs_t);
void put_record(OtpImage &image, unsigned base, const std::vector<uint8_t> &codeword);
std::vector<uint8_t> get_record(const OtpImage &image, unsigned base, unsigned rs_t);
// RS_T + 1 byte errors in the scan key record, uncorrectable for reedsolo
void corrupt_scan_key(OtpImage &image, unsigned rs_t);

// attempt log
struct LogState {
  unsigned next_slot = 0;
  unsigned lifetime_fails = 0;
  bool full = false;
};

inline unsigned log_word(unsigned slot) { return kOtpLog + slot / 16; }
inline uint32_t attempt_bit(unsigned slot) { return uint32_t{1} << (2 * (slot % 16)); }
inline uint32_t pass_bit(unsigned slot) { return uint32_t{1} << (2 * (slot % 16) + 1); }
LogState parse_log(const OtpImage &image, unsigned slots);

unsigned effective_lifecycle(unsigned base, uint32_t advance_word);
unsigned highest_level(unsigned lifecycle);
bool level_allowed(unsigned level, unsigned lifecycle);
bool tap_mode_allowed(unsigned mode, unsigned level, unsigned lifecycle);

// The acknowledge wait of a transition from mission, with the limit of the bank that asks and the
// cycles from the rise of quiesce_req to the acknowledge. quiesce_req rises up to 2 cycles after
// the transition starts, so an acknowledge within 2 cycles of the limit may go either way.
enum class QuiesceWait { kAcknowledged, kTimedOut, kEither };
constexpr unsigned kQuiesceWaitSlack = 2;
QuiesceWait quiesce_wait(unsigned limit, unsigned ack_cycles);
const char *quiesce_wait_name(QuiesceWait wait);

// configuration bank read-back, with the bits of each field only
struct ConfigBank {
  explicit ConfigBank(const TopConfig &config);
  void reset();
  void write(unsigned address, uint32_t data);
  uint32_t read(unsigned address) const;
  uint32_t mask(unsigned address) const;

  unsigned mode() const { return words[kCfgMode] & 7; }
  bool slow_flush() const { return (words[kCfgMode] >> 3) & 1; }
  unsigned chain_length() const { return words[kCfgScan] & 0x1FFF; }
  unsigned fill() const { return (words[kCfgScan] >> 16) & 0xFF; }
  unsigned dead_cycles() const { return words[kCfgTiming] & 0xF; }
  unsigned group_gap() const { return (words[kCfgTiming] >> 8) & 0xF; }
  unsigned quiesce_limit() const { return (words[kCfgTiming] >> 16) & 0xFF; }
  bool stagger() const { return words[kCfgMode] & kModeStaggerBit; }
  unsigned weight(unsigned core) const;
  unsigned slot(unsigned core) const { return (read(kCfgSlots) >> (kSlotBits * core)) & 7; }
  // shift edge of a core under stagger, counted from the tick's first edge
  unsigned edge(unsigned core) const { return std::min(slot(core), config.shift_div - 1); }
  unsigned budget() const { return read(kCfgBudget); }
  // cores left out of seed i, bit k for core k
  unsigned skip(unsigned seed) const { return read(kCfgCountBase + seed) >> kSkipShift; }
  unsigned all_cores() const { return (1u << config.num_cores) - 1; }
  unsigned total_weight() const;
  // peak load of one shift edge over a set of cores, with or without stagger
  unsigned peak(unsigned cores, bool staggered) const;
  // the flush decision registered in the bank: stagger bit, or a budget below the total weight
  bool flush_staggered() const { return stagger() || budget() < total_weight(); }
  unsigned flush_peak() const { return peak(all_cores(), flush_staggered()); }
  // the budget check of a commit into LBIST
  bool budget_ok() const;
  // WIR code of every core, core 0 first
  std::vector<unsigned> wir_codes() const;

  TopConfig config;
  std::array<uint32_t, 256> words{};
};

// the block as the tap, the pins and the otp see it
class BfsModel {
 public:
  BfsModel(const TopConfig &config, const Personality &personality);

  const TopConfig &config() const { return config_; }
  const Personality &personality() const { return personality_; }
  // record contents as the last boot decoded them
  const Personality &loaded() const { return loaded_; }

  // rst_n: everything but the otp and the tap bank's tck half
  void system_reset();
  void boot(const OtpImage &otp, bool otp_error);
  // trst_n or test-logic-reset
  void tap_reset();

  // challenge request taken by the system side, returns the refusal; every one kills the nonce
  unsigned challenge(unsigned level);
  // one word accepted on the entropy port; true when a nonce was issued
  bool entropy_word(uint32_t word);
  bool nonce_live() const { return nonce_live_; }
  const AesBlock &nonce() const { return nonce_; }
  unsigned nonce_serial() const { return serial_; }
  uint64_t nonce_number() const { return number_; }
  // the nonce that two more accepted words would complete now
  AesBlock next_nonce(uint32_t first, uint32_t second) const;
  unsigned nonce_level() const { return nonce_level_; }
  AesBlock expected_tag() const;
  AesKey expected_session_key() const;

  struct Attempt {
    bool pass = false;
    unsigned slot = 0;
    bool advance = false;
    // programs (word, bits) the block must make, in order
    std::vector<std::pair<unsigned, uint32_t>> programs;
  };
  Attempt response(const AesBlock &tag);

  // configuration commands of the tap bank
  bool config_write(unsigned address, uint32_t data);
  uint32_t config_read(unsigned address) const;
  void abort();
  void grant_expired();
  // a lifecycle change kills the live nonce, ends a nonce draw and ends the grant
  void lifecycle_changed();
  // outcome of the transition that follows a grant or an apply
  struct Entry {
    bool opens = false;
    unsigned mode = kModeMission;
    unsigned refusal = kRefuseNone;
    bool lbist_config_error = false;
    // the budget check refused the commit, with lbist_config_error
    bool lbist_budget_error = false;
    bool mbist_config_error = false;
    // refused before the load for a core in WS_BYPASS or a reserved code
    bool wrapper_config_error = false;
  };
  Entry entry() const;
  // a grant or an apply waits with the limit of the TAP bank
  QuiesceWait grant_quiesce(unsigned ack_cycles) const { return quiesce_wait(tap_bank.quiesce_limit(), ack_cycles); }
  // the code check of an entry into LBIST, compressed or full scan: every core in WP_INTEST,
  // WP_EXTEST or WS_SAFE, and no WP_EXTEST in LBIST
  static bool wrapper_codes_allowed(unsigned mode, const std::vector<unsigned> &codes);
  void opened(const Entry &entry);
  void flush_failed(const std::vector<uint8_t> &vector);
  void flush_passed();
  // an LBIST run that finished every seed and left through the exit flush
  void lbist_finished(bool pass, unsigned first_fail, unsigned fail_cores = 0);
  // LBIST_CORES at word 0xC6
  uint32_t lbist_cores_word() const {
    return (lbist_fail_cores & 0xFF) | (lbist_budget_error ? kLbistCoresBudgetError : 0);
  }
  // settings of the MBIST words of a bank
  static MbistSettings mbist_settings(const ConfigBank &bank);
  // a memory BIST run that finished and left through the exit flush
  void mbist_finished();
  // result and repair words at 0xC0 to 0xDF
  uint32_t mbist_word(unsigned address) const;
  enum SlotState : unsigned { kSlotBlank = 0, kSlotSealed = 1, kSlotTorn = 2 };
  std::array<unsigned, kRepairSlots> repair_slots{};
  bool boot_repair_loaded = false;
  unsigned boot_repair_slot = 0;
  // the boot reconstruction with the PUF words served since rst_n
  void puf_reconstructed(const std::vector<PufRead> &reads, bool otp_error);
  // key port level as the rule gives it, with the transition and quiesce_req seen by the bench
  bool puf_key_allowed(bool transition, bool quiesce_req) const {
    return puf.key_allowed(lifecycle, mode, transition, quiesce_req);
  }
  uint32_t puf_status_word(bool key_valid) const { return puf.status_word(key_valid); }
  // WRAPPER_STATUS with the override bit clear
  uint32_t wrapper_status_word() const;
  unsigned wrapper_load_cores = 0;
  unsigned wrapper_check_cores = 0;
  bool wrapper_load_failed = false;
  bool wrapper_check_failed = false;
  // STATUS bit 63: set by a commit refused for its codes, cleared by the next session that opens
  bool wrapper_config_error = false;
  // a load or WIR check that gave its response, with the cores whose read-back mismatched
  void wrapper_load_done(unsigned failing_cores);
  void wrapper_check_done(unsigned failing_cores);

  Status expected_status() const;

  // flush check vector for chains whose output is stuck at one
  std::vector<uint8_t> check_vector(const std::vector<unsigned> &stuck_chains) const;
  uint32_t check_word(unsigned word) const;

  OtpImage otp{};
  ConfigBank tap_bank;
  MbistModel mbist;
  PufModel puf;
  std::vector<uint8_t> last_check_vector;

  // state seen at the tap
  bool sys_ready = false;
  bool keystore_error = false;
  bool alarm = false;
  bool lock_power = false;
  bool lock_permanent = false;
  bool entropy_alarm = false;
  bool nonce_pending = false;
  bool granted = false;
  bool bank_locked = false;
  unsigned grant_level = 0;
  unsigned owner = kOwnerNone;
  unsigned mode = kModeMission;
  unsigned lifecycle = kLcManufacturing;
  unsigned power_fails = 0;
  LogState log;
  bool transition_failed = false;
  bool core_held = false;
  bool check_failed_chains = false;
  bool lc_advanced = false;
  bool lbist_running = false;
  bool lbist_done = false;
  bool lbist_pass = false;
  unsigned lbist_first_fail = 0;
  bool lbist_config_error = false;
  unsigned lbist_fail_cores = 0;
  bool lbist_budget_error = false;
  bool dropped = false;
  bool overrun = false;
  bool cfg_write_refused = false;
  unsigned refusal = kRefuseNone;

 private:
  void kill_nonce() { nonce_live_ = false; }
  void boot_repair(const OtpImage &image);
  void end_grant();

  TopConfig config_;
  Personality personality_;
  Personality loaded_;
  bool nonce_live_ = false;
  AesBlock nonce_{};
  unsigned nonce_level_ = 0;
  uint64_t number_ = 0;
  unsigned serial_ = 0;
  std::vector<uint32_t> draw_;
  bool last_word_valid_ = false;
  uint32_t last_word_ = 0;
  unsigned discard_run_ = 0;
  unsigned pending_level_ = 0;
};

// bit helpers, element 0 is the first bit shifted
Bits to_bits(uint64_t value, unsigned width);
uint64_t from_bits(const Bits &bits, unsigned offset, unsigned width);
Bits block_to_bits(const AesBlock &block);  // bit 127 is the msb of byte 0
AesBlock bits_to_block(const Bits &bits, unsigned offset);
std::string hex(const AesBlock &block);

}  // namespace bfs
