#include "bfs_model.h"
#include "lbist_model.h"

#include <openssl/core_names.h>
#include <openssl/evp.h>
#include <openssl/params.h>

#include <algorithm>
#include <cstdio>
#include <sstream>
#include <stdexcept>

namespace bfs {

// status word

namespace {

uint64_t field(uint64_t word, unsigned low, unsigned width) {
  return (word >> low) & ((uint64_t{1} << width) - 1);
}

void put(uint64_t &word, unsigned low, unsigned width, uint64_t value) {
  word |= (value & ((uint64_t{1} << width) - 1)) << low;
}

}  // namespace

Status Status::decode(uint64_t word) {
  Status s;
  s.sys_ready = field(word, 0, 1);
  s.boot_busy = field(word, 1, 1);
  s.alarm = field(word, 2, 1);
  s.keystore_error = field(word, 3, 1);
  s.lock_power = field(word, 4, 1);
  s.lock_permanent = field(word, 5, 1);
  s.log_full = field(word, 6, 1);
  s.entropy_alarm = field(word, 7, 1);
  s.nonce_pending = field(word, 8, 1);
  s.granted = field(word, 9, 1);
  s.transition_busy = field(word, 10, 1);
  s.transition_failed = field(word, 11, 1);
  s.core_held = field(word, 12, 1);
  s.tap_bank_locked = field(word, 13, 1);
  s.cpu_bank_locked = field(word, 14, 1);
  s.quiesce_timeout = field(word, 15, 1);
  s.mode = field(word, 16, 3);
  s.owner = field(word, 19, 2);
  s.level = field(word, 21, 3);
  s.lifecycle = field(word, 24, 2);
  s.power_fails = field(word, 26, 4);
  s.lifetime_fails = field(word, 30, 5);
  s.refusal = field(word, 35, 3);
  s.dropped = field(word, 38, 1);
  s.overrun = field(word, 39, 1);
  s.cfg_write_refused = field(word, 40, 1);
  s.check_failed_chains = field(word, 41, 1);
  s.lc_advanced = field(word, 42, 1);
  s.lbist_running = field(word, 43, 1);
  s.lbist_done = field(word, 44, 1);
  s.lbist_pass = field(word, 45, 1);
  s.lbist_first_fail = field(word, 46, 4);
  s.lbist_config_error = field(word, 50, 1);
  s.mbist_running = field(word, 51, 1);
  s.mbist_done = field(word, 52, 1);
  s.mbist_pass = field(word, 53, 1);
  s.mbist_config_error = field(word, 54, 1);
  s.repair_dirty = field(word, 55, 1);
  s.repair_programming = field(word, 56, 1);
  s.repair_fault = field(word, 57, 1);
  s.puf_fault = field(word, 58, 1);
  s.puf_key_loaded = field(word, 59, 1);
  s.puf_enrolling = field(word, 60, 1);
  s.wrapper_load_failed = field(word, 61, 1);
  s.wrapper_check_failed = field(word, 62, 1);
  s.wrapper_config_error = field(word, 63, 1);
  return s;
}

uint64_t Status::encode() const {
  uint64_t w = 0;
  put(w, 0, 1, sys_ready);
  put(w, 1, 1, boot_busy);
  put(w, 2, 1, alarm);
  put(w, 3, 1, keystore_error);
  put(w, 4, 1, lock_power);
  put(w, 5, 1, lock_permanent);
  put(w, 6, 1, log_full);
  put(w, 7, 1, entropy_alarm);
  put(w, 8, 1, nonce_pending);
  put(w, 9, 1, granted);
  put(w, 10, 1, transition_busy);
  put(w, 11, 1, transition_failed);
  put(w, 12, 1, core_held);
  put(w, 13, 1, tap_bank_locked);
  put(w, 14, 1, cpu_bank_locked);
  put(w, 15, 1, quiesce_timeout);
  put(w, 16, 3, mode);
  put(w, 19, 2, owner);
  put(w, 21, 3, level);
  put(w, 24, 2, lifecycle);
  put(w, 26, 4, power_fails);
  put(w, 30, 5, lifetime_fails);
  put(w, 35, 3, refusal);
  put(w, 38, 1, dropped);
  put(w, 39, 1, overrun);
  put(w, 40, 1, cfg_write_refused);
  put(w, 41, 1, check_failed_chains);
  put(w, 42, 1, lc_advanced);
  put(w, 43, 1, lbist_running);
  put(w, 44, 1, lbist_done);
  put(w, 45, 1, lbist_pass);
  put(w, 46, 4, lbist_first_fail);
  put(w, 50, 1, lbist_config_error);
  put(w, 51, 1, mbist_running);
  put(w, 52, 1, mbist_done);
  put(w, 53, 1, mbist_pass);
  put(w, 54, 1, mbist_config_error);
  put(w, 55, 1, repair_dirty);
  put(w, 56, 1, repair_programming);
  put(w, 57, 1, repair_fault);
  put(w, 58, 1, puf_fault);
  put(w, 59, 1, puf_key_loaded);
  put(w, 60, 1, puf_enrolling);
  put(w, 61, 1, wrapper_load_failed);
  put(w, 62, 1, wrapper_check_failed);
  put(w, 63, 1, wrapper_config_error);
  return w;
}

std::string Status::describe() const {
  std::ostringstream out;
  out << "ready=" << sys_ready << " boot=" << boot_busy << " alarm=" << alarm
      << " ks_err=" << keystore_error << " lock_pw=" << lock_power << " lock_perm=" << lock_permanent
      << " log_full=" << log_full << " ent_alarm=" << entropy_alarm << " pending=" << nonce_pending
      << " granted=" << granted << " busy=" << transition_busy << " failed=" << transition_failed
      << " held=" << core_held << " mode=" << mode << " owner=" << owner << " level=" << level
      << " lc=" << lifecycle << " pf=" << power_fails << " lf=" << lifetime_fails
      << " refusal=" << refusal << " dropped=" << dropped << " overrun=" << overrun
      << " cfg_ref=" << cfg_write_refused << " chk=" << check_failed_chains
      << " lc_adv=" << lc_advanced << " lbist_run=" << lbist_running << " lbist_done=" << lbist_done
      << " lbist_pass=" << lbist_pass << " lbist_first_fail=" << lbist_first_fail
      << " lbist_cfg_err=" << lbist_config_error << " mbist_run=" << mbist_running
      << " mbist_done=" << mbist_done << " mbist_pass=" << mbist_pass << " mbist_cfg_err=" << mbist_config_error
      << " dirty=" << repair_dirty << " programming=" << repair_programming << " repair_fault=" << repair_fault
      << " puf_fault=" << puf_fault << " puf_key=" << puf_key_loaded << " enrolling=" << puf_enrolling
      << " load_failed=" << wrapper_load_failed << " wir_failed=" << wrapper_check_failed
      << " wrapper_cfg_err=" << wrapper_config_error;
  return out.str();
}

std::string status_diff(const Status &e, const Status &s, const StatusMask &mask) {
  std::ostringstream out;
  auto cmp = [&](const char *name, unsigned expected, unsigned seen) {
    if (expected != seen) out << name << " expected " << expected << " seen " << seen << "; ";
  };
  cmp("sys_ready", e.sys_ready, s.sys_ready);
  cmp("alarm", e.alarm, s.alarm);
  cmp("keystore_error", e.keystore_error, s.keystore_error);
  cmp("lock_power", e.lock_power, s.lock_power);
  cmp("lock_permanent", e.lock_permanent, s.lock_permanent);
  cmp("log_full", e.log_full, s.log_full);
  cmp("entropy_alarm", e.entropy_alarm, s.entropy_alarm);
  cmp("nonce_pending", e.nonce_pending, s.nonce_pending);
  cmp("granted", e.granted, s.granted);
  cmp("transition_failed", e.transition_failed, s.transition_failed);
  cmp("core_held", e.core_held, s.core_held);
  cmp("quiesce_timeout", e.quiesce_timeout, s.quiesce_timeout);
  cmp("mode", e.mode, s.mode);
  cmp("owner", e.owner, s.owner);
  cmp("level", e.level, s.level);
  cmp("lifecycle", e.lifecycle, s.lifecycle);
  cmp("power_fails", e.power_fails, s.power_fails);
  cmp("lifetime_fails", e.lifetime_fails, s.lifetime_fails);
  cmp("dropped", e.dropped, s.dropped);
  cmp("overrun", e.overrun, s.overrun);
  cmp("cfg_write_refused", e.cfg_write_refused, s.cfg_write_refused);
  cmp("check_failed_chains", e.check_failed_chains, s.check_failed_chains);
  cmp("lc_advanced", e.lc_advanced, s.lc_advanced);
  cmp("lbist_running", e.lbist_running, s.lbist_running);
  cmp("lbist_done", e.lbist_done, s.lbist_done);
  cmp("lbist_pass", e.lbist_pass, s.lbist_pass);
  cmp("lbist_first_fail", e.lbist_first_fail, s.lbist_first_fail);
  cmp("lbist_config_error", e.lbist_config_error, s.lbist_config_error);
  cmp("mbist_running", e.mbist_running, s.mbist_running);
  cmp("mbist_done", e.mbist_done, s.mbist_done);
  cmp("mbist_pass", e.mbist_pass, s.mbist_pass);
  cmp("mbist_config_error", e.mbist_config_error, s.mbist_config_error);
  cmp("repair_dirty", e.repair_dirty, s.repair_dirty);
  cmp("repair_programming", e.repair_programming, s.repair_programming);
  cmp("repair_fault", e.repair_fault, s.repair_fault);
  cmp("puf_fault", e.puf_fault, s.puf_fault);
  cmp("puf_key_loaded", e.puf_key_loaded, s.puf_key_loaded);
  cmp("puf_enrolling", e.puf_enrolling, s.puf_enrolling);
  cmp("wrapper_load_failed", e.wrapper_load_failed, s.wrapper_load_failed);
  cmp("wrapper_check_failed", e.wrapper_check_failed, s.wrapper_check_failed);
  cmp("wrapper_config_error", e.wrapper_config_error, s.wrapper_config_error);
  if (mask.refusal) cmp("refusal", e.refusal, s.refusal);
  if (mask.transient) {
    cmp("boot_busy", e.boot_busy, s.boot_busy);
    cmp("transition_busy", e.transition_busy, s.transition_busy);
    cmp("tap_bank_locked", e.tap_bank_locked, s.tap_bank_locked);
    cmp("cpu_bank_locked", e.cpu_bank_locked, s.cpu_bank_locked);
  }
  return out.str();
}

// crypto

AesBlock aes_cmac(const AesKey &key, const uint8_t *message, size_t length) {
  AesBlock tag{};
  EVP_MAC *mac = EVP_MAC_fetch(nullptr, "CMAC", nullptr);
  if (!mac) throw std::runtime_error("openssl has no CMAC");
  EVP_MAC_CTX *ctx = EVP_MAC_CTX_new(mac);
  char cipher[] = "AES-128-CBC";
  OSSL_PARAM params[] = {OSSL_PARAM_construct_utf8_string(OSSL_MAC_PARAM_CIPHER, cipher, 0),
                         OSSL_PARAM_construct_end()};
  size_t out_length = 0;
  bool ok = EVP_MAC_init(ctx, key.data(), key.size(), params) &&
            EVP_MAC_update(ctx, message, length) &&
            EVP_MAC_final(ctx, tag.data(), &out_length, tag.size());
  EVP_MAC_CTX_free(ctx);
  EVP_MAC_free(mac);
  if (!ok || out_length != 16) throw std::runtime_error("cmac failed");
  return tag;
}

AesBlock expected_response(const AesKey &test_key, const AesBlock &nonce, uint64_t device_id,
                           unsigned level) {
  uint8_t message[25];
  std::copy(nonce.begin(), nonce.end(), message);
  for (int i = 0; i < 8; i++) message[16 + i] = uint8_t(device_id >> (56 - 8 * i));
  message[24] = uint8_t(level);
  return aes_cmac(test_key, message, sizeof message);
}

AesKey session_key(const AesKey &scan_key, const AesBlock &nonce, unsigned level) {
  uint8_t message[17];
  std::copy(nonce.begin(), nonce.end(), message);
  message[16] = uint8_t(level);
  return aes_cmac(scan_key, message, sizeof message);
}

// reed-solomon, field 0x11d, roots alpha^1 to alpha^2t

namespace {

uint8_t gf_mul(uint8_t a, uint8_t b) {
  unsigned product = 0;
  unsigned x = a;
  while (b) {
    if (b & 1) product ^= x;
    x <<= 1;
    if (x & 0x100) x ^= 0x11D;
    b >>= 1;
  }
  return uint8_t(product);
}

std::vector<uint8_t> rs_generator(unsigned parity) {
  std::vector<uint8_t> g{1};
  uint8_t root = 1;
  for (unsigned i = 1; i <= parity; i++) {
    root = gf_mul(root, 2);
    std::vector<uint8_t> next(g.size() + 1, 0);
    for (size_t j = 0; j < g.size(); j++) {
      next[j] ^= g[j];
      next[j + 1] ^= gf_mul(g[j], root);
    }
    g = next;
  }
  return g;
}

// log and antilog tables of alpha = 2
struct GfTables {
  std::array<uint8_t, 512> exp{};
  std::array<unsigned, 256> log{};
  GfTables() {
    uint8_t x = 1;
    for (unsigned i = 0; i < 255; i++) {
      exp[i] = exp[i + 255] = x;
      log[x] = i;
      x = gf_mul(x, 2);
    }
  }
};

const GfTables &gf() {
  static const GfTables tables;
  return tables;
}

uint8_t gf_pow_alpha(int power) { return gf().exp[((power % 255) + 255) % 255]; }

uint8_t gf_inv(uint8_t a) { return gf().exp[255 - gf().log[a]]; }

// polynomials with coefficient i of x^i at index i
uint8_t poly_eval(const std::vector<uint8_t> &p, uint8_t x) {
  uint8_t value = 0;
  for (size_t i = p.size(); i-- > 0;) value = gf_mul(value, x) ^ p[i];
  return value;
}

// syndrome j + 1 at index j, byte 0 is the highest power
std::vector<uint8_t> rs_syndromes(const std::vector<uint8_t> &word, unsigned rs_t) {
  std::vector<uint8_t> syndromes(2 * rs_t, 0);
  for (unsigned j = 0; j < 2 * rs_t; j++) {
    const uint8_t root = gf_pow_alpha(int(j) + 1);
    uint8_t value = 0;
    for (uint8_t byte : word) value = gf_mul(value, root) ^ byte;
    syndromes[j] = value;
  }
  return syndromes;
}

}  // namespace

std::vector<uint8_t> rs_encode(const std::vector<uint8_t> &data, unsigned rs_t) {
  const unsigned parity = 2 * rs_t;
  const std::vector<uint8_t> g = rs_generator(parity);
  std::vector<uint8_t> remainder(parity, 0);
  for (uint8_t byte : data) {
    uint8_t feedback = byte ^ remainder[0];
    for (unsigned j = 0; j + 1 < parity; j++)
      remainder[j] = remainder[j + 1] ^ gf_mul(feedback, g[j + 1]);
    remainder[parity - 1] = gf_mul(feedback, g[parity]);
  }
  std::vector<uint8_t> codeword = data;
  codeword.insert(codeword.end(), remainder.begin(), remainder.end());
  return codeword;
}

RsDecode rs_decode(const std::vector<uint8_t> &received, unsigned rs_t) {
  const unsigned parity = 2 * rs_t;
  const unsigned length = unsigned(received.size());
  RsDecode result;
  result.codeword = received;
  const std::vector<uint8_t> syndromes = rs_syndromes(received, rs_t);
  if (std::all_of(syndromes.begin(), syndromes.end(), [](uint8_t s) { return s == 0; })) {
    result.correctable = true;
    return result;
  }

  // berlekamp-massey
  std::vector<uint8_t> lambda{1}, previous{1};
  unsigned degree = 0, shift = 1;
  uint8_t previous_discrepancy = 1;
  for (unsigned step = 0; step < parity; step++) {
    uint8_t discrepancy = syndromes[step];
    for (unsigned i = 1; i <= degree && i < lambda.size(); i++)
      discrepancy ^= gf_mul(lambda[i], syndromes[step - i]);
    if (discrepancy == 0) {
      shift++;
      continue;
    }
    const uint8_t scale = gf_mul(discrepancy, gf_inv(previous_discrepancy));
    std::vector<uint8_t> updated = lambda;
    if (updated.size() < previous.size() + shift) updated.resize(previous.size() + shift, 0);
    for (size_t i = 0; i < previous.size(); i++) updated[i + shift] ^= gf_mul(scale, previous[i]);
    if (2 * degree <= step) {
      previous = lambda;
      degree = step + 1 - degree;
      previous_discrepancy = discrepancy;
      shift = 1;
    } else {
      shift++;
    }
    lambda = updated;
  }
  while (lambda.size() > 1 && lambda.back() == 0) lambda.pop_back();
  if (lambda.size() - 1 != degree || degree > rs_t) return result;

  // chien search over the shortened length, byte i has power length - 1 - i
  std::vector<unsigned> positions;
  for (unsigned i = 0; i < length; i++)
    if (poly_eval(lambda, gf_pow_alpha(-int(length - 1 - i))) == 0) positions.push_back(i);
  if (positions.size() != degree) return result;

  // forney, first root alpha^1
  std::vector<uint8_t> omega(parity, 0);
  for (unsigned i = 0; i < parity; i++)
    for (unsigned j = 0; j <= i && j < lambda.size(); j++) omega[i] ^= gf_mul(syndromes[i - j], lambda[j]);
  std::vector<uint8_t> derivative;
  for (size_t i = 1; i < lambda.size(); i++) derivative.push_back(i % 2 ? lambda[i] : 0);
  std::vector<uint8_t> corrected = received;
  for (unsigned i : positions) {
    const uint8_t inverse = gf_pow_alpha(-int(length - 1 - i));
    const uint8_t denominator = poly_eval(derivative, inverse);
    if (denominator == 0) return result;
    corrected[i] ^= gf_mul(poly_eval(omega, inverse), gf_inv(denominator));
  }

  // a located word that is not a codeword is a fault of this decoder, never a decision
  const std::vector<uint8_t> check = rs_syndromes(corrected, rs_t);
  if (std::any_of(check.begin(), check.end(), [](uint8_t s) { return s != 0; }))
    throw std::logic_error("rs_decode located errors that leave a non-codeword");
  result.codeword = corrected;
  result.correctable = true;
  result.errors = degree;
  return result;
}

std::vector<uint8_t> record_data(const Personality &p, unsigned record) {
  std::vector<uint8_t> data(32, 0);
  if (record == 0) std::copy(p.test_key.begin(), p.test_key.end(), data.begin());
  if (record == 1) std::copy(p.scan_key.begin(), p.scan_key.end(), data.begin());
  if (record == 2) {
    for (int i = 0; i < 8; i++) data[i] = uint8_t(p.device_id >> (56 - 8 * i));
    data[8] = uint8_t(p.base_lifecycle & 3);
  }
  return data;
}

void put_record(OtpImage &image, unsigned base, const std::vector<uint8_t> &codeword) {
  for (unsigned w = 0; w < (codeword.size() + 3) / 4; w++) image[base + w] = 0;
  for (size_t b = 0; b < codeword.size(); b++)
    image[base + b / 4] |= uint32_t(codeword[b]) << (24 - 8 * (b % 4));
}

std::vector<uint8_t> get_record(const OtpImage &image, unsigned base, unsigned rs_t) {
  std::vector<uint8_t> record;
  for (unsigned b = 0; b < 32 + 2 * rs_t; b++) record.push_back(uint8_t(image[base + b / 4] >> (24 - 8 * (b % 4))));
  return record;
}

void corrupt_scan_key(OtpImage &image, unsigned rs_t) {
  for (unsigned e = 0; e <= rs_t; e++) {
    const unsigned byte = 3 * e;
    image[kOtpScanKey + byte / 4] ^= uint32_t{0x5A} << (24 - 8 * (byte % 4));
  }
}

OtpImage build_otp(const Personality &p, unsigned rs_t) {
  OtpImage image{};
  const unsigned bases[3] = {kOtpTestKey, kOtpScanKey, kOtpDevice};
  for (unsigned r = 0; r < 3; r++) put_record(image, bases[r], rs_encode(record_data(p, r), rs_t));
  return image;
}

// attempt log and lifecycle

LogState parse_log(const OtpImage &image, unsigned slots) {
  LogState state;
  state.next_slot = slots;
  unsigned used = 0;
  for (unsigned s = 0; s < slots; s++) {
    const uint32_t word = image[log_word(s)];
    const bool attempt = word & attempt_bit(s);
    const bool pass = word & pass_bit(s);
    if (attempt) used++;
    if (attempt && !pass) state.lifetime_fails++;
    if (!attempt && state.next_slot == slots) state.next_slot = s;
  }
  state.full = used == slots;
  return state;
}

unsigned effective_lifecycle(unsigned base, uint32_t advance_word) {
  unsigned lc = base & 3;
  if ((advance_word & 1) && lc < kLcPersonalized) lc = kLcPersonalized;
  if ((advance_word & 2) && lc < kLcField) lc = kLcField;
  if ((advance_word & 4) && lc < kLcReturned) lc = kLcReturned;
  return lc;
}

unsigned highest_level(unsigned lifecycle) {
  switch (lifecycle) {
    case kLcManufacturing:
    case kLcPersonalized:
      return 2;
    case kLcField:
      return 1;
    default:
      return 3;
  }
}

bool level_allowed(unsigned level, unsigned lifecycle) {
  if (level == kLevelAdvance) return lifecycle == kLcField;
  return level >= 1 && level <= highest_level(lifecycle);
}

bool tap_mode_allowed(unsigned mode, unsigned level, unsigned lifecycle) {
  switch (mode) {
    case kModeCompressed:
      return level >= 2 && level <= 3 && lifecycle != kLcField;
    case kModeFull:
      return level == 3 && lifecycle == kLcReturned;
    case kModeLbist:
    case kModeMbist:
    case kModeEnroll:
      return level >= 1 && level <= 3;
    default:
      return false;
  }
}

// configuration bank

ConfigBank::ConfigBank(const TopConfig &c) : config(c) { reset(); }

void ConfigBank::reset() {
  words.fill(0);
  words[kCfgScan] = config.max_chain_len | (12u << 16);
  words[kCfgTiming] = 4u | (2u << 8) | (64u << 16);
  words[kCfgLbist] = 1;
  for (unsigned k = 0; k < config.num_cores; k++) words[kCfgWrapper] |= 1u << (3 * k);
  for (unsigned k = 0; k < config.num_cores; k++) words[kCfgSlots] |= (k % config.shift_div) << (kSlotBits * k);
  words[kCfgBudget] = kCfgBudgetMask;
}

unsigned ConfigBank::weight(unsigned core) const {
  if (core >= config.num_cores) return 0;
  return (read(kCfgWeightBase + core / 4) >> (kWeightBits * (core % 4))) & 0xFF;
}

unsigned ConfigBank::total_weight() const { return peak(all_cores(), false); }

unsigned ConfigBank::peak(unsigned cores, bool staggered) const {
  std::array<unsigned, 8> edges{};
  unsigned sum = 0;
  for (unsigned k = 0; k < config.num_cores; k++) {
    if (!((cores >> k) & 1)) continue;
    sum += weight(k);
    edges[edge(k)] += weight(k);
  }
  return staggered ? *std::max_element(edges.begin(), edges.end()) : sum;
}

bool ConfigBank::budget_ok() const {
  const unsigned seeds = std::min(read(kCfgLbist), config.lbist_seeds);
  for (unsigned i = 0; i < seeds; i++) {
    const unsigned cores = all_cores() & ~skip(i);
    if (cores == 0 || peak(cores, stagger()) > budget()) return false;
  }
  return flush_peak() <= budget();
}

std::vector<unsigned> ConfigBank::wir_codes() const {
  std::vector<unsigned> codes;
  for (unsigned k = 0; k < config.num_cores; k++) codes.push_back((words[kCfgWrapper] >> (3 * k)) & 7);
  return codes;
}

uint32_t ConfigBank::mask(unsigned a) const {
  if (a == kCfgMode) return 0x1F;
  if (a == kCfgScan) return 0x00FF1FFF;
  if (a == kCfgTiming) return 0x00FF0F0F;
  if (a == kCfgLbist) return 0x1F;
  if (a == kCfgWrapper) return uint32_t((uint64_t{1} << (3 * config.num_cores)) - 1);
  if (a == kCfgWeightBase || a == kCfgWeightBase + 1) {
    const unsigned first = 4 * (a - kCfgWeightBase);
    const unsigned cores = config.num_cores > first ? std::min(config.num_cores - first, 4u) : 0;
    return uint32_t((uint64_t{1} << (kWeightBits * cores)) - 1);
  }
  if (a == kCfgSlots) return uint32_t((uint64_t{1} << (kSlotBits * config.num_cores)) - 1);
  if (a == kCfgBudget) return kCfgBudgetMask;
  // memory mask bits at and above NUM_MEMS read as zero
  if (a == kCfgMbist) return 0x0F0300F3 | config.mbist.memory_mask() << 8;
  if (a >= kCfgElementBase && a < kCfgElementBase + kMbistElements) return 0xFFFF;
  if (a >= kCfgSeedBase && a < kCfgSeedBase + 2 * config.lbist_seeds) return 0xFFFFFFFF;
  if (a >= kCfgCountBase && a < kCfgCountBase + config.lbist_seeds) return kCountMask | all_cores() << kSkipShift;
  if (a >= kCfgSignatureBase && a < kCfgSignatureBase + 2 * config.lbist_seeds) return 0xFFFFFFFF;
  if (a >= kCfgMaskBase && a < kCfgMaskBase + config.mask_words()) return 0xFFFFFFFF;
  return 0;
}

void ConfigBank::write(unsigned a, uint32_t data) {
  if (a < words.size()) words[a] = data & mask(a);
}

uint32_t ConfigBank::read(unsigned a) const { return a < words.size() ? words[a] & mask(a) : 0; }

// block model

BfsModel::BfsModel(const TopConfig &config, const Personality &personality)
    : tap_bank(config),
      mbist(config.mbist),
      puf(config.puf()),
      config_(config),
      personality_(personality),
      loaded_(personality) {
  system_reset();
}

void BfsModel::system_reset() {
  sys_ready = false;
  keystore_error = false;
  alarm = false;
  lock_power = false;
  lock_permanent = false;
  entropy_alarm = false;
  nonce_pending = false;
  granted = false;
  grant_level = 0;
  owner = kOwnerNone;
  mode = kModeMission;
  bank_locked = false;
  power_fails = 0;
  transition_failed = false;
  core_held = false;
  check_failed_chains = false;
  lc_advanced = false;
  lbist_running = false;
  lbist_done = false;
  lbist_pass = false;
  lbist_first_fail = 0;
  lbist_config_error = false;
  lbist_fail_cores = 0;
  lbist_budget_error = false;
  wrapper_load_cores = 0;
  wrapper_check_cores = 0;
  wrapper_load_failed = false;
  wrapper_check_failed = false;
  wrapper_config_error = false;
  // kept on the system side, as every status bit but 0 and 39
  cfg_write_refused = false;
  refusal = kRefuseNone;
  nonce_live_ = false;
  number_ = 0;
  serial_ = 0;
  draw_.clear();
  last_word_valid_ = false;
  discard_run_ = 0;
  last_check_vector.assign(config_.num_chains, 0);
  tap_bank.reset();
  mbist.system_reset();
  puf.system_reset();
  repair_slots.fill(kSlotBlank);
  boot_repair_loaded = false;
  boot_repair_slot = 0;
}

void BfsModel::boot(const OtpImage &image, bool otp_error) {
  otp = image;
  const unsigned bases[3] = {kOtpTestKey, kOtpScanKey, kOtpDevice};
  bool bad = otp_error;
  std::vector<uint8_t> data[3];
  for (unsigned r = 0; r < 3; r++) {
    const RsDecode decoded = rs_decode(get_record(image, bases[r], config_.rs_t), config_.rs_t);
    if (decoded.correctable) {
      data[r].assign(decoded.codeword.begin(), decoded.codeword.begin() + 32);
    } else {
      // an uncorrectable record loads nothing: zero key, zero ID, base lifecycle 0
      bad = true;
      data[r].assign(32, 0);
    }
  }
  keystore_error = bad;
  alarm = alarm || bad;

  // load the corrected data bytes
  std::copy(data[0].begin(), data[0].begin() + 16, loaded_.test_key.begin());
  std::copy(data[1].begin(), data[1].begin() + 16, loaded_.scan_key.begin());
  loaded_.device_id = 0;
  for (unsigned b = 0; b < 8; b++) loaded_.device_id = loaded_.device_id << 8 | data[2][b];
  loaded_.base_lifecycle = data[2][8] & 3;
  lifecycle = effective_lifecycle(loaded_.base_lifecycle, image[kOtpAdvance]);
  log = parse_log(image, config_.attempt_slots);
  lock_permanent = image[kOtpLock] != 0;
  alarm = alarm || lock_permanent;
  boot_repair(image);
  puf.boot(image, lifecycle);
  alarm = alarm || puf.fault;
  sys_ready = true;
  mode = (keystore_error || lock_permanent) ? kModeLocked : kModeMission;
}

void BfsModel::tap_reset() {
  kill_nonce();
  nonce_pending = false;
  draw_.clear();
  end_grant();
  bank_locked = false;
  dropped = false;
  overrun = false;
  cfg_write_refused = false;
}

void BfsModel::end_grant() {
  granted = false;
  grant_level = 0;
  owner = kOwnerNone;
  if (mode == kModeCompressed || mode == kModeFull || mode == kModeLbist || mode == kModeEnroll) mode = kModeMission;
  // a stopped run leaves lbist_done clear
  lbist_running = false;
  const bool locked = lock_power || lock_permanent || keystore_error;
  if (locked) mode = kModeLocked;
}

unsigned BfsModel::challenge(unsigned level) {
  unsigned code = kRefuseNone;
  if (!sys_ready || lock_power || lock_permanent || keystore_error)
    code = kRefuseLocked;
  else if (owner == kOwnerCpu)
    code = kRefuseOwned;
  else if (!level_allowed(level, lifecycle))
    code = kRefuseNotAllowed;
  else if (log.full)
    code = kRefuseLogFull;
  kill_nonce();
  if (code != kRefuseNone) {
    refusal = code;
    return code;
  }
  refusal = kRefuseNone;
  // an entry that has not opened is aborted, which unlocks the bank
  end_grant();
  bank_locked = false;
  nonce_pending = true;
  pending_level_ = level;
  draw_.clear();
  return kRefuseNone;
}

bool BfsModel::entropy_word(uint32_t word) {
  if (last_word_valid_ && word == last_word_) {
    if (++discard_run_ >= 4) {
      entropy_alarm = true;
      alarm = true;
    }
    return false;
  }
  discard_run_ = 0;
  last_word_valid_ = true;
  last_word_ = word;
  if (!nonce_pending) return false;
  draw_.push_back(word);
  if (draw_.size() < 2) return false;
  nonce_ = next_nonce(draw_[0], draw_[1]);
  draw_.clear();
  number_++;
  serial_ = unsigned(number_ & 0xFF);
  nonce_live_ = true;
  nonce_level_ = pending_level_;
  nonce_pending = false;
  return true;
}

AesBlock BfsModel::next_nonce(uint32_t first, uint32_t second) const {
  return make_nonce(first, second, log.next_slot, number_ + 1);
}

AesBlock make_nonce(uint32_t first, uint32_t second, unsigned slot, uint64_t number) {
  AesBlock nonce{};
  for (int b = 0; b < 4; b++) {
    nonce[b] = uint8_t(first >> (24 - 8 * b));
    nonce[4 + b] = uint8_t(second >> (24 - 8 * b));
  }
  nonce[8] = uint8_t(slot);
  for (int b = 0; b < 7; b++) nonce[9 + b] = uint8_t(number >> (48 - 8 * b));
  return nonce;
}

AesBlock BfsModel::expected_tag() const {
  return expected_response(loaded_.test_key, nonce_, loaded_.device_id, nonce_level_);
}

AesKey BfsModel::expected_session_key() const {
  return session_key(loaded_.scan_key, nonce_, nonce_level_);
}

BfsModel::Attempt BfsModel::response(const AesBlock &tag) {
  Attempt attempt;
  attempt.slot = log.next_slot;
  if (!log.full) attempt.programs.push_back({log_word(attempt.slot), attempt_bit(attempt.slot)});
  attempt.pass = nonce_live_ && !log.full && tag == expected_tag();
  const unsigned level = nonce_level_;
  kill_nonce();
  if (attempt.pass) {
    attempt.programs.push_back({log_word(attempt.slot), pass_bit(attempt.slot)});
    if (level == kLevelAdvance) {
      attempt.advance = true;
      attempt.programs.push_back({kOtpAdvance, 4});
    }
  }
  for (auto &program : attempt.programs) otp[program.first] |= program.second;
  log = parse_log(otp, config_.attempt_slots);
  if (attempt.pass) {
    if (attempt.advance) {
      lc_advanced = true;
      const unsigned before = lifecycle;
      lifecycle = effective_lifecycle(lifecycle, otp[kOtpAdvance]);
      if (before != lifecycle) end_grant();
      if (lifecycle == kLcReturned) puf.returned();
    } else {
      granted = true;
      grant_level = level;
      owner = kOwnerTap;
      bank_locked = true;
    }
    return attempt;
  }
  power_fails = std::min(power_fails + 1, 15u);
  if (power_fails >= config_.power_fail_limit) lock_power = true;
  if (log.lifetime_fails >= config_.lifetime_fail_limit && !lock_permanent) {
    attempt.programs.push_back({kOtpLock, 0xFFFFFFFF});
    otp[kOtpLock] = 0xFFFFFFFF;
    lock_permanent = true;
    alarm = true;
  }
  if (lock_power || lock_permanent) mode = kModeLocked;
  return attempt;
}

bool BfsModel::config_write(unsigned address, uint32_t data) {
  if (bank_locked) {
    cfg_write_refused = true;
    refusal = kRefuseBankLocked;
    return false;
  }
  tap_bank.write(address, data);
  return true;
}

uint32_t BfsModel::config_read(unsigned address) const {
  if (address >= kCfgCheckBase) return check_word(address - kCfgCheckBase);
  // the key valid bit follows the port, so a test compares it on its own
  if (address == kCfgPufStatus) return puf.status_word(false);
  if (address == kCfgWrapperStatus) return wrapper_status_word();
  if (address == kCfgLbistCores) return lbist_cores_word();
  if (address >= kCfgMbistResult) return mbist_word(address);
  return tap_bank.read(address);
}

uint32_t BfsModel::wrapper_status_word() const {
  return (wrapper_load_cores & 0xFF) | (wrapper_check_cores & 0xFF) << 8 | uint32_t(wrapper_load_failed) << 16 |
         uint32_t(wrapper_check_failed) << 17;
}

void BfsModel::wrapper_load_done(unsigned failing_cores) {
  wrapper_load_failed = failing_cores != 0;
  wrapper_load_cores = failing_cores;
}

void BfsModel::wrapper_check_done(unsigned failing_cores) {
  wrapper_check_failed = failing_cores != 0;
  wrapper_check_cores = failing_cores;
}

void BfsModel::abort() {
  end_grant();
  bank_locked = false;
}

void BfsModel::grant_expired() { end_grant(); }

// The change ends a draw in progress, so its words are dropped and the number does not count.
// A challenge that still waits for the end of a session is ended too, because the model does not
// follow that wait.
void BfsModel::lifecycle_changed() {
  kill_nonce();
  nonce_pending = false;
  draw_.clear();
  if (granted) end_grant();
}

BfsModel::Entry BfsModel::entry() const {
  Entry e;
  e.mode = tap_bank.mode();
  if (!granted || owner != kOwnerTap) {
    e.refusal = kRefuseNoGrant;
    e.mode = kModeMission;
    return e;
  }
  if (e.mode == kModeMission) return e;
  if (!tap_mode_allowed(e.mode, grant_level, lifecycle)) {
    e.refusal = kRefuseNotAllowed;
    e.mode = kModeMission;
    return e;
  }
  if (!wrapper_codes_allowed(e.mode, tap_bank.wir_codes())) {
    e.refusal = kRefuseNotAllowed;
    e.mode = kModeMission;
    e.wrapper_config_error = true;
    return e;
  }
  if (e.mode == kModeLbist && (!seed_table_valid(tap_bank) || !tap_bank.budget_ok())) {
    e.refusal = kRefuseNotAllowed;
    e.mode = kModeMission;
    e.lbist_config_error = true;
    e.lbist_budget_error = !tap_bank.budget_ok();
    return e;
  }
  if (e.mode == kModeMbist && !mbist_settings(tap_bank).valid(config_.mbist)) {
    e.refusal = kRefuseNotAllowed;
    e.mode = kModeMission;
    e.mbist_config_error = true;
    return e;
  }
  e.opens = true;
  return e;
}

bool BfsModel::wrapper_codes_allowed(unsigned mode, const std::vector<unsigned> &codes) {
  if (mode != kModeLbist && mode != kModeCompressed && mode != kModeFull) return true;
  for (unsigned code : codes) {
    if (code < 1 || code > 3) return false;
    if (mode == kModeLbist && code == kWpExtest) return false;
  }
  return true;
}

void BfsModel::opened(const Entry &e) {
  bank_locked = false;
  if (e.wrapper_config_error) wrapper_config_error = true;
  if (e.opens) wrapper_config_error = false;
  mode = e.opens ? e.mode : kModeMission;
  if (e.refusal != kRefuseNone) refusal = e.refusal;
  if (e.lbist_config_error) lbist_config_error = true;
  if (e.lbist_budget_error) lbist_budget_error = true;
  if (e.mbist_config_error) mbist.refused();
  if (e.opens && e.mode == kModeLbist) {
    lbist_config_error = false;
    lbist_budget_error = false;
    lbist_fail_cores = 0;
    lbist_running = true;
    lbist_done = false;
    lbist_pass = false;
    lbist_first_fail = 0;
  }
}

void BfsModel::lbist_finished(bool pass, unsigned first_fail, unsigned fail_cores) {
  lbist_fail_cores = pass ? 0 : fail_cores;
  lbist_running = false;
  lbist_done = true;
  lbist_pass = pass;
  lbist_first_fail = pass ? 0 : first_fail;
  if (mode == kModeLbist) mode = kModeMission;
}

MbistSettings BfsModel::mbist_settings(const ConfigBank &bank) {
  std::array<uint32_t, kMbistElements> table{};
  for (unsigned e = 0; e < kMbistElements; e++) table[e] = bank.read(kCfgElementBase + e);
  return MbistSettings::from_words(bank.read(kCfgMbist), table);
}

// slot states, then the highest sealed slot that decodes goes into the repair registers
void BfsModel::boot_repair(const OtpImage &image) {
  boot_repair_loaded = false;
  boot_repair_slot = 0;
  for (unsigned slot = 0; slot < kRepairSlots; slot++) {
    const unsigned base = kOtpRepairBase + kRepairSlotWords * slot;
    bool blank = true;
    for (unsigned w = 0; w < kRepairSlotWords; w++) blank = blank && image[base + w] == 0;
    const unsigned seal_bits = unsigned(__builtin_popcount(image[base + kRepairSlotWords - 1]));
    repair_slots[slot] = seal_bits >= 24 ? kSlotSealed : blank ? kSlotBlank : kSlotTorn;
  }
  for (unsigned slot = kRepairSlots; slot-- > 0;) {
    if (repair_slots[slot] != kSlotSealed) continue;
    const unsigned base = kOtpRepairBase + kRepairSlotWords * slot;
    const RsDecode decoded = rs_decode(get_record(image, base, config_.rs_t), config_.rs_t);
    if (!decoded.correctable) {
      mbist.repair_fault = true;
      alarm = true;
      continue;
    }
    const std::vector<uint8_t> data(decoded.codeword.begin(), decoded.codeword.begin() + 32);
    mbist.boot_load(repair_record_entries(config_.mbist, data));
    boot_repair_loaded = true;
    boot_repair_slot = slot;
    break;
  }
}

void BfsModel::puf_reconstructed(const std::vector<PufRead> &reads, bool otp_error) {
  puf.reconstructed(otp, reads, otp_error);
  alarm = alarm || puf.fault;
}

void BfsModel::mbist_finished() {
  if (mode == kModeMbist) mode = kModeMission;
}

uint32_t BfsModel::mbist_word(unsigned address) const {
  const MbistResults &r = mbist.results();
  switch (address) {
    case kCfgMbistResult:
      return r.result_word();
    case kCfgMbistOutcome:
      return r.outcome_word();
    case kCfgMbistFailCount:
      return r.fail_count;
    case kCfgRepairStatus:
      return mbist.repair_status_word(repair_slots, boot_repair_loaded, boot_repair_slot);
    default:
      if (address >= kCfgFailLogBase && address < kCfgFailLogBase + 2 * kMbistLogEntries)
        return r.log_word(address - kCfgFailLogBase);
      return 0;
  }
}

void BfsModel::flush_failed(const std::vector<uint8_t> &vector) {
  last_check_vector = vector;
  transition_failed = true;
  check_failed_chains = true;
  core_held = true;
  alarm = true;
}

QuiesceWait quiesce_wait(unsigned limit, unsigned ack_cycles) {
  if (ack_cycles + kQuiesceWaitSlack <= limit) return QuiesceWait::kAcknowledged;
  if (ack_cycles > limit + kQuiesceWaitSlack) return QuiesceWait::kTimedOut;
  return QuiesceWait::kEither;
}

const char *quiesce_wait_name(QuiesceWait wait) {
  switch (wait) {
    case QuiesceWait::kAcknowledged:
      return "acknowledged";
    case QuiesceWait::kTimedOut:
      return "timed out";
    default:
      return "either";
  }
}

void BfsModel::flush_passed() {
  last_check_vector.assign(config_.num_chains, 0);
  transition_failed = false;
  check_failed_chains = false;
  core_held = false;
}

std::vector<uint8_t> BfsModel::check_vector(const std::vector<unsigned> &stuck) const {
  std::vector<uint8_t> vector(config_.num_chains, 0);
  for (unsigned chain : stuck)
    if (chain < config_.num_chains) vector[chain] = 1;
  return vector;
}

uint32_t BfsModel::check_word(unsigned word) const {
  uint32_t value = 0;
  for (unsigned b = 0; b < 32; b++) {
    const unsigned chain = 32 * word + b;
    if (chain < last_check_vector.size() && last_check_vector[chain]) value |= uint32_t{1} << b;
  }
  return value;
}

Status BfsModel::expected_status() const {
  Status s;
  s.sys_ready = sys_ready;
  s.alarm = alarm;
  s.keystore_error = keystore_error;
  s.lock_power = lock_power;
  s.lock_permanent = lock_permanent;
  s.log_full = log.full;
  s.entropy_alarm = entropy_alarm;
  s.nonce_pending = nonce_pending;
  s.granted = granted;
  s.transition_failed = transition_failed;
  s.core_held = core_held;
  s.mode = mode;
  s.owner = owner;
  s.level = grant_level;
  s.lifecycle = lifecycle;
  s.power_fails = power_fails;
  s.lifetime_fails = std::min(log.lifetime_fails, 16u);
  s.refusal = sys_ready ? refusal : kRefuseLocked;
  s.dropped = dropped;
  s.overrun = overrun;
  s.cfg_write_refused = cfg_write_refused;
  s.check_failed_chains = check_failed_chains;
  s.lc_advanced = lc_advanced;
  s.lbist_running = lbist_running;
  s.lbist_done = lbist_done;
  s.lbist_pass = lbist_pass;
  s.lbist_first_fail = lbist_first_fail;
  s.lbist_config_error = lbist_config_error;
  const MbistResults &r = mbist.results();
  s.mbist_running = r.running;
  s.mbist_done = r.done;
  s.mbist_pass = r.pass;
  s.mbist_config_error = r.config_error;
  s.repair_dirty = mbist.dirty;
  s.repair_fault = mbist.repair_fault;
  s.puf_fault = puf.fault;
  s.puf_key_loaded = puf.key_loaded;
  s.puf_enrolling = puf.enrolling;
  s.wrapper_load_failed = wrapper_load_failed;
  s.wrapper_check_failed = wrapper_check_failed;
  s.wrapper_config_error = wrapper_config_error;
  return s;
}

// bit helpers

Bits to_bits(uint64_t value, unsigned width) {
  Bits bits(width);
  for (unsigned i = 0; i < width; i++) bits[i] = i < 64 ? (value >> i) & 1 : 0;
  return bits;
}

uint64_t from_bits(const Bits &bits, unsigned offset, unsigned width) {
  uint64_t value = 0;
  for (unsigned i = 0; i < width && i < 64; i++)
    if (offset + i < bits.size() && bits[offset + i]) value |= uint64_t{1} << i;
  return value;
}

Bits block_to_bits(const AesBlock &block) {
  Bits bits(128);
  for (unsigned i = 0; i < 128; i++) bits[i] = (block[15 - i / 8] >> (i % 8)) & 1;
  return bits;
}

AesBlock bits_to_block(const Bits &bits, unsigned offset) {
  AesBlock block{};
  for (unsigned i = 0; i < 128; i++)
    if (offset + i < bits.size() && bits[offset + i]) block[15 - i / 8] |= uint8_t(1u << (i % 8));
  return block;
}

std::string hex(const AesBlock &block) {
  std::string text;
  char digits[3];
  for (uint8_t byte : block) {
    std::snprintf(digits, sizeof digits, "%02x", byte);
    text += digits;
  }
  return text;
}

}  // namespace bfs
