#include "puf_model.h"

#include <openssl/evp.h>

#include <algorithm>
#include <cmath>
#include <map>
#include <sstream>
#include <stdexcept>

#include "bfs_model.h"

namespace bfs {

namespace {

uint32_t pack_word(const std::vector<uint8_t> &bytes, unsigned word) {
  uint32_t value = 0;
  for (unsigned b = 0; b < 4; b++) {
    const unsigned index = 4 * word + b;
    value |= uint32_t(index < bytes.size() ? bytes[index] : 0) << (24 - 8 * b);
  }
  return value;
}

AesBlock aes_encrypt(const AesKey &key, const AesBlock &input) {
  AesBlock output{};
  EVP_CIPHER_CTX *context = EVP_CIPHER_CTX_new();
  int length = 0;
  const bool ok = context != nullptr &&
                  EVP_EncryptInit_ex(context, EVP_aes_128_ecb(), nullptr, key.data(), nullptr) == 1 &&
                  EVP_CIPHER_CTX_set_padding(context, 0) == 1 &&
                  EVP_EncryptUpdate(context, output.data(), &length, input.data(), 16) == 1 && length == 16;
  EVP_CIPHER_CTX_free(context);
  if (!ok) throw std::runtime_error("AES-128 encryption failed in libcrypto");
  return output;
}

// the value of each PUF word in its first and second read of a session
struct ReadsByAddress {
  std::vector<uint32_t> first;
  std::vector<uint32_t> second;
  std::vector<unsigned> first_count;
  std::vector<unsigned> second_count;
};

ReadsByAddress split_reads(const std::vector<PufRead> &reads) {
  ReadsByAddress out;
  out.first.assign(kPufWords, 0);
  out.second.assign(kPufWords, 0);
  std::vector<unsigned> seen(kPufWords, 0);
  for (const PufRead &read : reads) {
    if (read.address >= kPufWords) continue;
    const unsigned n = seen[read.address]++;
    if (n == 0) out.first[read.address] = read.value;
    if (n == 1) out.second[read.address] = read.value;
  }
  for (unsigned a = 0; a < kPufWords; a++) {
    out.first_count.push_back(seen[a] >= 1);
    out.second_count.push_back(seen[a] >= 2);
  }
  return out;
}

}  // namespace

// fuzzy extractor

PufSecret puf_secret(const std::vector<uint32_t> &words) {
  PufSecret secret{};
  for (unsigned w = 0; w < kPufSecretWords && w < words.size(); w++)
    for (unsigned b = 0; b < 4; b++) secret[4 * w + b] = uint8_t(words[w] >> (24 - 8 * b));
  return secret;
}

std::vector<uint32_t> puf_code_words(const PufSecret &secret, unsigned rs_t) {
  const std::vector<uint8_t> codeword = rs_encode(std::vector<uint8_t>(secret.begin(), secret.end()), rs_t);
  std::vector<uint32_t> words;
  for (unsigned w = 0; w < (codeword.size() + 3) / 4; w++) words.push_back(pack_word(codeword, w));
  return words;
}

AesKey puf_device_key(const PufSecret &secret) {
  static_assert(sizeof kPufLabel == 16, "the label is 15 bytes");
  std::array<uint8_t, 48> message{};
  message[0] = kPufDomainByte;
  for (unsigned i = 0; i < 15; i++) message[1 + i] = uint8_t(kPufLabel[i]);
  std::copy(secret.begin(), secret.end(), message.begin() + 16);
  return aes_cmac(AesKey{}, message.data(), message.size());
}

AesBlock puf_check_value(const AesKey &key) { return aes_encrypt(key, AesBlock{}); }

double puf_flip_probability(double rate) {
  if (rate <= 0) return 0;
  return (1 - std::sqrt(std::max(0.0, 1 - 2 * rate))) / 2;
}

PufEnrollment puf_enroll(const PufGeometry &g, const PufSecret &secret, const std::vector<uint32_t> &reads) {
  PufEnrollment e;
  e.secret = secret;
  e.code = puf_code_words(secret, g.rs_t);
  e.helper.assign(g.helper_words(), 0);
  for (unsigned r = 0; r < g.repeat; r++)
    for (unsigned w = 0; w < g.record_words(); w++) {
      const unsigned i = g.index(r, w);
      e.helper[i] = e.code[w] ^ (i < reads.size() ? reads[i] : 0);
    }
  e.key = puf_device_key(secret);
  e.check = puf_check_value(e.key);
  return e;
}

std::vector<unsigned> puf_reconstruction_order(const PufGeometry &g) {
  std::vector<unsigned> order;
  for (unsigned w = 0; w < g.record_words(); w++)
    for (unsigned r = 0; r < g.repeat; r++) order.push_back(g.index(r, w));
  return order;
}

PufReconstruction puf_reconstruct(const PufGeometry &g, const std::vector<uint32_t> &helper,
                                  const std::vector<uint32_t> &reads, const AesBlock &stored_check) {
  PufReconstruction out;
  std::vector<uint8_t> bytes;
  for (unsigned w = 0; w < g.record_words(); w++) {
    std::array<unsigned, 32> ones{};
    for (unsigned r = 0; r < g.repeat; r++) {
      const unsigned i = g.index(r, w);
      const uint32_t copy = (i < reads.size() ? reads[i] : 0) ^ (i < helper.size() ? helper[i] : 0);
      for (unsigned bit = 0; bit < 32; bit++) ones[bit] += (copy >> bit) & 1;
    }
    uint32_t voted = 0;
    for (unsigned bit = 0; bit < 32; bit++)
      if (2 * ones[bit] > g.repeat) voted |= uint32_t{1} << bit;
    for (unsigned b = 0; b < 4; b++) bytes.push_back(uint8_t(voted >> (24 - 8 * b)));
  }
  // pad bytes of the last word never reach the decoder
  bytes.resize(g.record_bytes());
  out.voted = bytes;
  const RsDecode decoded = rs_decode(bytes, g.rs_t);
  out.correctable = decoded.correctable;
  if (!decoded.correctable) return out;
  out.corrected = decoded.errors;
  std::copy(decoded.codeword.begin(), decoded.codeword.begin() + kPufSecretBytes, out.secret.begin());
  out.key = puf_device_key(out.secret);
  out.check = puf_check_value(out.key);
  out.check_match = out.check == stored_check;
  return out;
}

// slots

bool puf_slot_sealed(const OtpImage &image, unsigned slot) {
  return unsigned(__builtin_popcount(image[PufGeometry::slot_base(slot) + kPufSealWord])) >= kPufSealThreshold;
}

bool puf_slot_blank(const OtpImage &image, unsigned slot) {
  for (unsigned w = 0; w < kPufSlotWords; w++)
    if (image[PufGeometry::slot_base(slot) + w]) return false;
  return true;
}

unsigned puf_slot_state(const OtpImage &image, unsigned slot) {
  if (puf_slot_sealed(image, slot)) return kPufSlotSealed;
  return puf_slot_blank(image, slot) ? kPufSlotBlank : kPufSlotTorn;
}

std::vector<uint32_t> puf_slot_helper(const OtpImage &image, const PufGeometry &g, unsigned slot) {
  const unsigned base = PufGeometry::slot_base(slot);
  return std::vector<uint32_t>(image.begin() + base, image.begin() + base + g.helper_words());
}

AesBlock puf_slot_check(const OtpImage &image, const PufGeometry &g, unsigned slot) {
  AesBlock check{};
  const unsigned base = PufGeometry::slot_base(slot) + g.check_base();
  for (unsigned w = 0; w < kPufCheckWords; w++)
    for (unsigned b = 0; b < 4; b++) check[4 * w + b] = uint8_t(image[base + w] >> (24 - 8 * b));
  return check;
}

std::vector<std::pair<unsigned, uint32_t>> puf_slot_programs(const PufGeometry &g, unsigned slot,
                                                              const PufEnrollment &e) {
  std::vector<std::pair<unsigned, uint32_t>> programs;
  const unsigned base = PufGeometry::slot_base(slot);
  for (unsigned i = 0; i < g.helper_words(); i++) programs.push_back({base + i, e.helper[i]});
  for (unsigned w = 0; w < kPufCheckWords; w++) {
    uint32_t word = 0;
    for (unsigned b = 0; b < 4; b++) word |= uint32_t(e.check[4 * w + b]) << (24 - 8 * b);
    programs.push_back({base + g.check_base() + w, word});
  }
  programs.push_back({base + kPufSealWord, kPufSealValue});
  return programs;
}

void put_puf_slot(OtpImage &image, const PufGeometry &g, unsigned slot, const PufEnrollment &e, bool sealed) {
  const unsigned base = PufGeometry::slot_base(slot);
  for (unsigned w = 0; w < kPufSlotWords; w++) image[base + w] = 0;
  for (const auto &program : puf_slot_programs(g, slot, e))
    if (sealed || program.first != base + kPufSealWord) image[program.first] = program.second;
}

// controller

PufModel::PufModel(const PufGeometry &geometry) : geometry_(geometry) { system_reset(); }

void PufModel::system_reset() {
  outcome = kPufPending;
  fault = false;
  enroll_status = kEnrollNone;
  slots.fill(kPufSlotBlank);
  enrolling = false;
  seal_issued = false;
  corrected = 0;
  key_loaded = false;
  key = AesKey{};
  boot_slot = -1;
  last_reconstruction = PufReconstruction{};
}

bool PufModel::boot(const OtpImage &image, unsigned lifecycle) {
  unsigned sealed = 0;
  for (unsigned s = 0; s < kPufSlots; s++) {
    slots[s] = puf_slot_sealed(image, s) ? kPufSlotSealed : kPufSlotBlank;
    if (slots[s] == kPufSlotSealed) {
      sealed++;
      boot_slot = int(s);
    }
  }
  if (lifecycle == kLcReturned) {
    outcome = kPufReturned;
    boot_slot = -1;
  } else if (sealed == 0) {
    outcome = kPufNotEnrolled;
  } else if (sealed == 2) {
    outcome = kPufTwoSealed;
    fault = true;
    boot_slot = -1;
  }
  return reconstructing();
}

void PufModel::reconstructed(const OtpImage &image, const std::vector<PufRead> &reads, bool otp_error) {
  if (!reconstructing()) return;
  const unsigned slot = unsigned(boot_slot);
  if (otp_error) {
    outcome = kPufOtpError;
    fault = true;
    return;
  }
  const ReadsByAddress split = split_reads(reads);
  last_reconstruction = puf_reconstruct(geometry_, puf_slot_helper(image, geometry_, slot), split.first,
                                        puf_slot_check(image, geometry_, slot));
  if (!last_reconstruction.correctable) {
    outcome = kPufUncorrectable;
    fault = true;
    return;
  }
  corrected = last_reconstruction.corrected;
  if (!last_reconstruction.check_match) {
    outcome = kPufCheckMismatch;
    fault = true;
    return;
  }
  outcome = kPufKeyLoaded;
  key_loaded = true;
  key = last_reconstruction.key;
}

EnrollResult PufModel::enroll(const EnrollInputs &in) const {
  const PufGeometry &g = geometry_;
  EnrollResult r;
  r.slots = slots;
  r.seal_issued = seal_issued;

  // checks
  if (in.lifecycle != kLcManufacturing) {
    r.status = kEnrollRefused;
    return r;
  }
  if (seal_issued) {
    r.status = kEnrollSealIssued;
    return r;
  }
  if (slots[0] == kPufSlotSealed || slots[1] == kPufSlotSealed) {
    r.status = kEnrollAlready;
    return r;
  }

  // An OTP error ends the session in the step whose requests hold the errored one. Every step issues
  // a fixed number of PUF-area requests, so the step follows from the request's position.
  long requests = 0;
  auto otp_error_in = [&](unsigned count) {
    const bool hit = in.otp_error_request >= requests && in.otp_error_request < requests + long(count);
    requests += count;
    if (hit) {
      r.status = kEnrollOtpError;
      r.otp_error = true;
    }
    return hit;
  };

  // slot scan, a slot known torn is skipped
  for (unsigned s = 0; s < kPufSlots && r.slot < 0; s++) {
    if (r.slots[s] == kPufSlotTorn) continue;
    r.scanned.push_back(s);
    if (otp_error_in(kPufSlotWords)) return r;
    if (puf_slot_blank(in.otp, s))
      r.slot = int(s);
    else
      r.slots[s] = kPufSlotTorn;
  }
  if (r.slot < 0) {
    r.status = kEnrollNoSlot;
    return r;
  }
  const unsigned slot = unsigned(r.slot);

  // secret, with the repetition test inside this draw
  unsigned discards = 0;
  for (uint32_t word : in.entropy) {
    if (r.secret_words.size() == kPufSecretWords) break;
    r.entropy_used++;
    if (!r.secret_words.empty() && word == r.secret_words.back()) {
      if (++discards >= 4) {
        r.entropy_alarm = true;
        r.status = kEnrollEntropy;
        return r;
      }
      continue;
    }
    discards = 0;
    r.secret_words.push_back(word);
  }
  if (r.secret_words.size() < kPufSecretWords) {
    r.note = "the session took " + std::to_string(r.secret_words.size()) + " entropy words for s";
    return r;
  }
  // a word taken beyond the draw is reported, and the enrollment is followed on
  if (in.entropy.size() > r.entropy_used)
    r.note = "the session took " + std::to_string(in.entropy.size()) + " entropy words, the draw needs " +
             std::to_string(r.entropy_used);

  // helper words from the first read of each PUF word, then V; the first program tears the slot
  r.slots[slot] = kPufSlotTorn;
  if (otp_error_in(2 * g.helper_words())) return r;
  const ReadsByAddress split = split_reads(in.reads);
  for (unsigned i = 0; i < g.helper_words(); i++)
    if (!split.first_count[i]) {
      r.note = "PUF word " + std::to_string(i) + " was never read";
      return r;
    }
  r.enrollment = puf_enroll(g, puf_secret(r.secret_words), split.first);
  r.programs = puf_slot_programs(g, slot, r.enrollment);
  r.programs.pop_back();
  if (otp_error_in(2 * kPufCheckWords)) return r;

  // check reconstruction with the second read of each PUF word, and the helper and V words read back
  if (otp_error_in(g.helper_words() + kPufCheckWords)) return r;
  for (unsigned i = 0; i < g.helper_words(); i++)
    if (!split.second_count[i]) {
      r.note = "PUF word " + std::to_string(i) + " was not read again for the check";
      return r;
    }
  r.check = puf_reconstruct(g, r.enrollment.helper, split.second, r.enrollment.check);
  r.check_ran = true;
  if (!r.check.passed() || r.check.corrected > g.rs_t / 2) {
    r.status = kEnrollUnstable;
    return r;
  }

  // seal
  if (in.lifecycle_at_seal != kLcManufacturing) {
    r.status = kEnrollRefused;
    return r;
  }
  r.programs.push_back({PufGeometry::slot_base(slot) + kPufSealWord, kPufSealValue});
  r.seal_issued = true;
  if (otp_error_in(2)) return r;
  r.slots[slot] = kPufSlotSealed;
  r.status = kEnrollDone;
  return r;
}

void PufModel::enrolled(const EnrollResult &r) {
  enrolling = false;
  enroll_status = r.status;
  slots = r.slots;
  seal_issued = r.seal_issued;
  if (r.check_ran && r.check.correctable) corrected = r.check.corrected;
  if (r.status == kEnrollDone) {
    outcome = kPufKeyLoaded;
    key_loaded = true;
    key = r.enrollment.key;
  }
}

void PufModel::aborted(const std::array<unsigned, kPufSlots> &slots_after, bool seal_program_accepted) {
  enrolling = false;
  enroll_status = kEnrollAborted;
  slots = slots_after;
  seal_issued = seal_issued || seal_program_accepted;
}

void PufModel::returned() {
  outcome = kPufReturned;
  key_loaded = false;
  key = AesKey{};
}

bool PufModel::key_allowed(unsigned lifecycle, unsigned mode, bool transition, bool quiesce_req) const {
  return key_loaded && lifecycle != kLcReturned && (mode == kModeMission || mode == kModeLocked) && !transition &&
         !quiesce_req;
}

uint32_t PufModel::status_word(bool key_valid) const {
  PufStatus s;
  s.outcome = outcome;
  s.fault = fault;
  s.enroll_status = enroll_status;
  s.slots = slots;
  s.enrolling = enrolling;
  s.seal_issued = seal_issued;
  s.corrected = corrected;
  s.key_valid = key_valid;
  return s.encode();
}

// status word

PufStatus PufStatus::decode(uint32_t word) {
  PufStatus s;
  s.outcome = word & 7;
  s.fault = (word >> 3) & 1;
  s.enroll_status = (word >> 4) & 0xF;
  s.slots[0] = (word >> 8) & 3;
  s.slots[1] = (word >> 10) & 3;
  s.enrolling = (word >> 12) & 1;
  s.seal_issued = (word >> 13) & 1;
  s.corrected = (word >> 16) & 0xF;
  s.key_valid = (word >> 20) & 1;
  s.reserved = word & 0xFFE0C000;
  return s;
}

uint32_t PufStatus::encode() const {
  return (outcome & 7) | uint32_t(fault) << 3 | (enroll_status & 0xF) << 4 | (slots[0] & 3) << 8 |
         (slots[1] & 3) << 10 | uint32_t(enrolling) << 12 | uint32_t(seal_issued) << 13 | (corrected & 0xF) << 16 |
         uint32_t(key_valid) << 20;
}

std::string PufStatus::describe() const {
  std::ostringstream out;
  out << "outcome=" << outcome << " fault=" << fault << " enroll=" << enroll_status << " slots=" << slots[0] << ","
      << slots[1] << " enrolling=" << enrolling << " seal_issued=" << seal_issued << " corrected=" << corrected
      << " key_valid=" << key_valid;
  if (reserved) out << " reserved=0x" << std::hex << reserved;
  return out.str();
}

std::string puf_status_diff(uint32_t expected, uint32_t seen) {
  if (expected == seen) return "";
  return "PUF_STATUS " + PufStatus::decode(seen).describe() + ", model " + PufStatus::decode(expected).describe();
}

}  // namespace bfs
