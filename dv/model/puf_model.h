#pragma once

#include <array>
#include <cstdint>
#include <string>
#include <utility>
#include <vector>

#include "scan_model.h"

namespace bfs {

// otp image with the two PUF slots at 0x100 to 0x1FF
constexpr unsigned kOtpWords = 512;
using OtpImage = std::array<uint32_t, kOtpWords>;

// PUF macro and slots
constexpr unsigned kPufWords = 128;
constexpr unsigned kPufSlots = 2;
constexpr unsigned kPufSlotWords = 128;
constexpr unsigned kPufSealWord = kPufSlotWords - 1;
constexpr unsigned kPufCheckWords = 4;
constexpr unsigned kPufSealThreshold = 24;
constexpr uint32_t kPufSealValue = 0xFFFFFFFF;
constexpr unsigned kPufSecretBytes = 32;
constexpr unsigned kPufSecretWords = 8;
constexpr unsigned kPufMaxOutstanding = 4;
constexpr unsigned kOtpPufBase = 0x100;
constexpr unsigned kOtpPufLast = 0x1FF;
constexpr unsigned kCfgPufStatus = 0xC4;

// conditioning message: domain byte, then the label's 15 ASCII bytes
constexpr uint8_t kPufDomainByte = 0x01;
constexpr char kPufLabel[] = "BFS PUF DEVKEY1";

enum PufOutcome : unsigned {
  kPufPending = 0,
  kPufNotEnrolled = 1,
  kPufKeyLoaded = 2,
  kPufUncorrectable = 3,
  kPufCheckMismatch = 4,
  kPufTwoSealed = 5,
  kPufReturned = 6,
  kPufOtpError = 7
};

enum EnrollStatus : unsigned {
  kEnrollNone = 0,
  kEnrollDone = 1,
  kEnrollAlready = 2,
  kEnrollNoSlot = 3,
  kEnrollRefused = 4,
  kEnrollMismatch = 5,
  kEnrollOtpError = 6,
  kEnrollEntropy = 7,
  kEnrollSealIssued = 8,
  kEnrollUnstable = 9,
  kEnrollAborted = 10
};

// slot state as PUF_STATUS shows it; blank also stands for not yet scanned
enum PufSlotState : unsigned { kPufSlotBlank = 0, kPufSlotSealed = 1, kPufSlotTorn = 2 };

using PufSecret = std::array<uint8_t, kPufSecretBytes>;

struct PufGeometry {
  unsigned rs_t = 4;
  unsigned repeat = 11;

  unsigned record_bytes() const { return 32 + 2 * rs_t; }
  unsigned record_words() const { return (record_bytes() + 3) / 4; }
  unsigned helper_words() const { return repeat * record_words(); }
  // PUF word and slot word of copy r of code word w
  unsigned index(unsigned copy, unsigned word) const { return copy * record_words() + word; }
  unsigned check_base() const { return helper_words(); }
  bool valid() const { return repeat % 2 == 1 && helper_words() + kPufCheckWords <= kPufSlotWords - 1; }
  static unsigned slot_base(unsigned slot) { return kOtpPufBase + kPufSlotWords * slot; }
};

// one word served by the PUF macro
struct PufRead {
  uint64_t index = 0;
  uint64_t cycle = 0;
  unsigned address = 0;
  uint32_t value = 0;
};

// fuzzy extractor
PufSecret puf_secret(const std::vector<uint32_t> &words);
std::vector<uint32_t> puf_code_words(const PufSecret &secret, unsigned rs_t);
AesKey puf_device_key(const PufSecret &secret);
AesBlock puf_check_value(const AesKey &key);
// q per read for a read-to-read bit error rate, 2q(1 - q) = rate
double puf_flip_probability(double read_to_read_rate);

struct PufEnrollment {
  PufSecret secret{};
  std::vector<uint32_t> code;
  std::vector<uint32_t> helper;
  AesKey key{};
  AesBlock check{};
};
// helper words from the PUF words read at enrollment, reads[i] for PUF word i
PufEnrollment puf_enroll(const PufGeometry &geometry, const PufSecret &secret, const std::vector<uint32_t> &reads);

struct PufReconstruction {
  std::vector<uint8_t> voted;
  bool correctable = false;
  unsigned corrected = 0;
  PufSecret secret{};
  AesKey key{};
  AesBlock check{};
  bool check_match = false;
  bool passed() const { return correctable && check_match; }
};
// vote, decode and condition; reads[i] and helper[i] for slot word i, stored_check as read from the slot
PufReconstruction puf_reconstruct(const PufGeometry &geometry, const std::vector<uint32_t> &helper,
                                  const std::vector<uint32_t> &reads, const AesBlock &stored_check);
// the order of the reconstruction's reads: word w in order, then copies 0 to R - 1
std::vector<unsigned> puf_reconstruction_order(const PufGeometry &geometry);

// slots in an otp image
bool puf_slot_sealed(const OtpImage &image, unsigned slot);
bool puf_slot_blank(const OtpImage &image, unsigned slot);
unsigned puf_slot_state(const OtpImage &image, unsigned slot);
std::vector<uint32_t> puf_slot_helper(const OtpImage &image, const PufGeometry &geometry, unsigned slot);
AesBlock puf_slot_check(const OtpImage &image, const PufGeometry &geometry, unsigned slot);
// helper words, V and, when sealed, the seal of one enrollment
void put_puf_slot(OtpImage &image, const PufGeometry &geometry, unsigned slot, const PufEnrollment &enrollment,
                  bool sealed = true);
// the programs of an enrollment in order: helper words, V, seal
std::vector<std::pair<unsigned, uint32_t>> puf_slot_programs(const PufGeometry &geometry, unsigned slot,
                                                              const PufEnrollment &enrollment);

// what an enrollment session saw at the ports
struct EnrollInputs {
  unsigned lifecycle = 0;
  // effective lifecycle when the seal step runs, for an advance during a CPU enrollment
  unsigned lifecycle_at_seal = 0;
  // words accepted on the entropy port and PUF words served, in order, during the session
  std::vector<uint32_t> entropy;
  std::vector<PufRead> reads;
  // the slots as the OTP macro held them when the session started
  OtpImage otp{};
  // the first PUF-area OTP request of the session whose response carried an error, counted from 0 in
  // the order the port accepted them, or -1
  long otp_error_request = -1;
};

struct EnrollResult {
  unsigned status = kEnrollNone;
  // slot chosen by the scan, or -1 when none was
  int slot = -1;
  std::array<unsigned, kPufSlots> slots{};
  bool seal_issued = false;
  bool entropy_alarm = false;
  // the session ended on an OTP error response, so the block's OTP error rule applies
  bool otp_error = false;
  // entropy words accepted for s, after discards, and the words the draw took in all
  std::vector<uint32_t> secret_words;
  size_t entropy_used = 0;
  PufEnrollment enrollment;
  PufReconstruction check;
  bool check_ran = false;
  // programs in order, and the slot reads of the scan
  std::vector<std::pair<unsigned, uint32_t>> programs;
  std::vector<unsigned> scanned;
  std::string note;
};

// the PUF controller as its ports and PUF_STATUS show it
class PufModel {
 public:
  explicit PufModel(const PufGeometry &geometry = PufGeometry{});

  const PufGeometry &geometry() const { return geometry_; }

  void system_reset();
  // decision at the end of the key store's load; true when a reconstruction of boot_slot runs
  bool boot(const OtpImage &image, unsigned lifecycle);
  // the boot reconstruction with the PUF words the block read since rst_n
  void reconstructed(const OtpImage &image, const std::vector<PufRead> &reads, bool otp_error);
  bool reconstructing() const { return outcome == kPufPending && boot_slot >= 0; }

  // enrollment session: the steps as the specification orders them
  EnrollResult enroll(const EnrollInputs &inputs) const;
  // takes the result of a session that ended
  void enrolled(const EnrollResult &result);
  // the session was aborted; seal_program_accepted when the seal program was accepted before the abort
  void aborted(const std::array<unsigned, kPufSlots> &slots_after, bool seal_program_accepted);

  // an advance of the effective lifecycle to returned clears the key
  void returned();

  // the key port rule, with the state the bench sees
  bool key_allowed(unsigned lifecycle, unsigned mode, bool transition, bool quiesce_req) const;

  uint32_t status_word(bool key_valid) const;

  unsigned outcome = kPufPending;
  bool fault = false;
  unsigned enroll_status = kEnrollNone;
  std::array<unsigned, kPufSlots> slots{};
  bool enrolling = false;
  bool seal_issued = false;
  unsigned corrected = 0;
  bool key_loaded = false;
  AesKey key{};
  int boot_slot = -1;
  PufReconstruction last_reconstruction;

 private:
  PufGeometry geometry_;
};

// PUF_STATUS fields
struct PufStatus {
  unsigned outcome = 0;
  bool fault = false;
  unsigned enroll_status = 0;
  std::array<unsigned, kPufSlots> slots{};
  bool enrolling = false;
  bool seal_issued = false;
  unsigned corrected = 0;
  bool key_valid = false;
  unsigned reserved = 0;

  static PufStatus decode(uint32_t word);
  uint32_t encode() const;
  std::string describe() const;
};

std::string puf_status_diff(uint32_t expected, uint32_t seen);

}  // namespace bfs
