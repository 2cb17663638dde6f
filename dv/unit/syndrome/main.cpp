#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <deque>
#include <fstream>
#include <memory>
#include <random>
#include <sstream>
#include <string>
#include <tuple>
#include <vector>

#include "Vbfs_syndrome_tb.h"
#include "bfs_otp_model.h"
#include "verilated.h"
#include "../common/vector_check.h"

namespace {

constexpr uint32_t seed_otp_stalls = 0x0751A11Du;
constexpr uint32_t seed_log_images = 0x10C5EED5u;
constexpr uint32_t seed_byte_gaps = 0xB17E6A95u;
constexpr int kDecodeBudget = 160;
constexpr int kBootTimeout = 4000;
constexpr int kLogBase = 0x30;
constexpr int kAdvanceWord = 0x38;
constexpr int kLockWord = 0x39;
constexpr int kSlots = 64;
constexpr int kLifetimeLimit = 16;
constexpr int kKeyRecords = 3;
constexpr int kRepairSlots = 4;
constexpr int kDecodes = kKeyRecords + kRepairSlots;
constexpr int kRepairBase = 0x40;
constexpr int kRepairLast = 0x7F;
constexpr int kSlotWords = 16;
constexpr int kSealWord = 15;
constexpr int kSlotBlank = 0;
constexpr int kSlotSealed = 1;
constexpr int kSlotTorn = 2;

uint8_t wide_byte(const VlWide<4> &value, int index) {
  return static_cast<uint8_t>(value[index / 4] >> (8 * (index % 4)));
}

// big-endian byte string against a packed 128-bit port
bool wide_equals(const VlWide<4> &value, const std::vector<uint8_t> &bytes) {
  for (int i = 0; i < 16; i++) {
    if (wide_byte(value, 15 - i) != bytes[i]) return false;
  }
  return true;
}

struct Image {
  std::vector<std::vector<uint8_t>> records;
  std::vector<int> bad;
  std::vector<std::vector<uint8_t>> decoded;
};

// key records and the 64 words of the repair area, with the outcome the vectors expect
struct RepairImage {
  std::vector<std::vector<uint8_t>> records;
  std::vector<uint32_t> area;
  std::vector<int> states;
  int chosen = -1;
  int fault = 0;
  std::vector<uint8_t> entries;
};

struct CleanRecord {
  std::vector<uint8_t> record;
  std::vector<uint8_t> entries;
};

std::vector<uint32_t> record_to_words(const std::vector<uint8_t> &bytes) {
  std::vector<uint32_t> words((bytes.size() + 3) / 4, 0);
  for (size_t b = 0; b < bytes.size(); b++) words[b / 4] |= static_cast<uint32_t>(bytes[b]) << (24 - 8 * (b % 4));
  return words;
}

int slot_state(const Vbfs_syndrome_tb &dut, int slot) { return (dut.slot_state_o >> (2 * slot)) & 3; }

// entry i as data bytes 2i and 2i + 1
bool entries_equal(const Vbfs_syndrome_tb &dut, const std::vector<uint8_t> &bytes) {
  for (size_t i = 0; i + 1 < bytes.size(); i += 2) {
    int entry = static_cast<int>(i / 2);
    uint32_t word = dut.boot_entries_o[entry / 2] >> (16 * (entry % 2));
    if (((word >> 8) & 0xFF) != bytes[i] || (word & 0xFF) != bytes[i + 1]) return false;
  }
  return true;
}

class Bench {
 public:
  Bench(int rs_t, VerilatedContext *context)
      : rs_t_(rs_t), dut_(new Vbfs_syndrome_tb{context}), otp_(seed_otp_stalls) {
    dut_->clk = 0;
    dut_->rst_n = 0;
    idle_inputs();
    dut_->eval();
  }

  ~Bench() { dut_->final(); }

  Vbfs_syndrome_tb &dut() { return *dut_; }
  OtpModel &otp() { return otp_; }
  uint64_t cycle() const { return cycle_; }

  void idle_inputs() {
    dut_->start_i = 0;
    dut_->byte_valid_i = 0;
    dut_->byte_i = 0;
    dut_->last_i = 0;
    dut_->otp_req_ready_i = 0;
    dut_->otp_rsp_valid_i = 0;
    dut_->otp_rsp_rdata_i = 0;
    dut_->otp_rsp_error_i = 0;
    dut_->program_valid_i = 0;
    dut_->program_addr_i = 0;
    dut_->program_wdata_i = 0;
    dut_->repair_req_valid_i = 0;
    dut_->repair_req_write_i = 0;
    dut_->repair_req_addr_i = 0;
    dut_->repair_req_wdata_i = 0;
    dut_->puf_req_valid_i = 0;
    dut_->puf_req_write_i = 0;
    dut_->puf_req_addr_i = 0;
    dut_->puf_req_wdata_i = 0;
    dut_->puf_program_enable_i = 0;
    dut_->puf_byte_valid_i = 0;
    dut_->puf_byte_i = 0;
  }

  void reset() {
    otp_.power_cut();
    dut_->rst_n = 0;
    for (int i = 0; i < 3; i++) step();
    dut_->rst_n = 1;
    first_read_.assign(kDecodes, -1);
    decode_time_.assign(kDecodes, -1);
    released_ = cycle_;
    boot_outcomes_ = 0;
    edge_outcomes_ = 0;
    boot_time_ = -1;
  }

  // one clock: drive the otp pins, take the request, then the rising edge
  void step() {
    uint32_t rdata = 0;
    bool error = false;
    bool live = dut_->rst_n;
    dut_->otp_req_ready_i = live && otp_.ready();
    dut_->otp_rsp_valid_i = 0;
    if (live && otp_.respond(cycle_, rdata, error)) {
      dut_->otp_rsp_valid_i = 1;
      dut_->otp_rsp_rdata_i = rdata;
      dut_->otp_rsp_error_i = error;
    }
    dut_->eval();
    // the repair controller samples the outcome at this edge, the first one after a reset included
    if (live && (dut_->boot_valid_o || dut_->boot_none_o)) edge_outcomes_++;
    program_accepted_ = live && dut_->program_valid_i && dut_->program_ready_o;
    repair_accepted_ = live && dut_->repair_req_valid_i && dut_->repair_req_ready_o;
    pin_request_ = live && dut_->otp_req_valid_o && dut_->otp_req_ready_i;
    if (pin_request_) {
      int addr = dut_->otp_req_addr_o;
      pin_addr_ = addr;
      otp_.accept(cycle_, dut_->otp_req_write_o, addr, dut_->otp_req_wdata_o);
      // a record is timed from the read of its first word
      int record = -1;
      if (!dut_->otp_req_write_o && (addr & 0xF) == 0 && addr < 0x30) record = addr >> 4;
      if (!dut_->otp_req_write_o && (addr & 0xF) == 0 && addr >= kRepairBase && addr <= kRepairLast) {
        record = kKeyRecords + ((addr - kRepairBase) >> 4);
      }
      if (record >= 0 && first_read_[record] < 0) first_read_[record] = static_cast<int64_t>(cycle_);
    }
    dut_->clk = 1;
    dut_->eval();
    dut_->clk = 0;
    dut_->eval();
    cycle_++;
    if (dut_->verdict_valid_o && dut_->verdict_record_o < kDecodes) {
      int record = dut_->verdict_record_o;
      decode_time_[record] = static_cast<int64_t>(cycle_) - first_read_[record];
    }
    if (dut_->rst_n && (dut_->boot_valid_o || dut_->boot_none_o)) {
      boot_outcomes_ += dut_->boot_valid_o + dut_->boot_none_o;
      if (boot_time_ < 0) boot_time_ = static_cast<int64_t>(cycle_ - released_);
    }
  }

  const std::vector<int64_t> &decode_time() const { return decode_time_; }
  bool program_accepted() const { return program_accepted_; }
  bool repair_accepted() const { return repair_accepted_; }
  bool pin_request() const { return pin_request_; }
  int pin_addr() const { return pin_addr_; }
  int boot_outcomes() const { return boot_outcomes_; }
  int edge_outcomes() const { return edge_outcomes_; }
  int64_t boot_time() const { return boot_time_; }

 private:
  int rs_t_;
  std::unique_ptr<Vbfs_syndrome_tb> dut_;
  OtpModel otp_;
  uint64_t cycle_ = 0;
  bool program_accepted_ = false;
  bool repair_accepted_ = false;
  bool pin_request_ = false;
  int pin_addr_ = 0;
  uint64_t released_ = 0;
  int boot_outcomes_ = 0;
  int edge_outcomes_ = 0;
  int64_t boot_time_ = -1;
  std::vector<int64_t> first_read_ = std::vector<int64_t>(kDecodes, -1);
  std::vector<int64_t> decode_time_ = std::vector<int64_t>(kDecodes, -1);
};

// one program of the otp port, held until taken; false when it is not answered
bool program_word(Bench &bench, int addr, uint32_t wdata) {
  Vbfs_syndrome_tb &dut = bench.dut();
  dut.program_valid_i = 1;
  dut.program_addr_i = addr;
  dut.program_wdata_i = wdata;
  int guard = 0;
  do {
    bench.step();
    guard++;
  } while (!bench.program_accepted() && guard < 100);
  dut.program_valid_i = 0;
  guard = 0;
  while (!dut.program_done_o && guard < 200) {
    bench.step();
    guard++;
  }
  return dut.program_done_o;
}

// syndrome unit alone: records back to back, with gaps now and then
void run_syndromes(Bench &bench, const std::vector<std::pair<std::vector<uint8_t>, std::vector<uint8_t>>> &cases) {
  std::mt19937 rng(seed_byte_gaps);
  Vbfs_syndrome_tb &dut = bench.dut();
  std::deque<size_t> expected;
  size_t checked = 0;
  bench.reset();

  auto collect = [&]() {
    if (!dut.done_o) return;
    if (expected.empty()) {
      check(false, "syndrome done without a record");
      return;
    }
    size_t index = expected.front();
    expected.pop_front();
    const std::vector<uint8_t> &want = cases[index].second;
    bool same = true;
    for (size_t lane = 0; lane < want.size(); lane++) {
      if (wide_byte(dut.syndromes_o, static_cast<int>(lane)) != want[lane]) same = false;
    }
    check(same, "syndromes of codeword " + std::to_string(index));
    checked++;
  };

  for (size_t index = 0; index < cases.size(); index++) {
    const std::vector<uint8_t> &codeword = cases[index].first;
    for (size_t position = 0; position < codeword.size(); position++) {
      while (rng() % 8 == 0) {
        dut.byte_valid_i = 0;
        bench.step();
        collect();
      }
      dut.byte_valid_i = 1;
      dut.start_i = position == 0;
      dut.last_i = position + 1 == codeword.size();
      dut.byte_i = codeword[position];
      if (dut.last_i) expected.push_back(index);
      bench.step();
      collect();
    }
  }
  dut.byte_valid_i = 0;
  dut.start_i = 0;
  dut.last_i = 0;
  for (int i = 0; i < 4; i++) {
    bench.step();
    collect();
  }
  check(checked == cases.size(), "every codeword produced syndromes");
}

struct LogExpect {
  int next_slot;
  int lifetime;
  bool full;
};

LogExpect summarize(const OtpModel &otp) {
  LogExpect result{kSlots, 0, true};
  for (int slot = kSlots - 1; slot >= 0; slot--) {
    uint32_t word = otp.mem[kLogBase + slot / 16];
    bool attempt = (word >> (2 * (slot % 16))) & 1;
    bool pass = (word >> (2 * (slot % 16) + 1)) & 1;
    if (!attempt) {
      result.next_slot = slot;
      result.full = false;
    }
    if (attempt && !pass) result.lifetime++;
  }
  result.lifetime = std::min(result.lifetime, kLifetimeLimit);
  return result;
}

int effective_lifecycle(int base, uint32_t advance) {
  int advanced = (advance & 4) ? 3 : (advance & 2) ? 2 : (advance & 1) ? 1 : 0;
  return std::max(base, advanced);
}

void fill_log(std::mt19937 &rng, OtpModel &otp) {
  int used = static_cast<int>(rng() % (kSlots + 1));
  if (rng() % 6 == 0) used = kSlots;
  for (int word = 0; word < 4; word++) otp.mem[kLogBase + word] = 0;
  for (int slot = 0; slot < used; slot++) {
    uint32_t bits = 1u;
    if (rng() % 3 == 0) bits |= 2u;
    otp.mem[kLogBase + slot / 16] |= bits << (2 * (slot % 16));
  }
  // an attempt bit beyond a hole still counts as a failure
  if (used + 2 < kSlots && rng() % 2) {
    int slot = used + 1 + static_cast<int>(rng() % (kSlots - used - 1));
    otp.mem[kLogBase + slot / 16] |= 1u << (2 * (slot % 16));
  }
  otp.mem[kAdvanceWord] = (rng() % 3 == 0) ? static_cast<uint32_t>(rng() % 8) : 0;
  otp.mem[kLockWord] = (rng() % 5 == 0) ? (1u << (rng() % 32)) : 0;
}

void run_keystore(Bench &bench, const std::vector<Image> &images, int read_latency, int stall_percent,
                  std::vector<int64_t> &worst_decode) {
  std::mt19937 rng(seed_log_images + read_latency * 7 + stall_percent);
  Vbfs_syndrome_tb &dut = bench.dut();
  OtpModel &otp = bench.otp();
  otp.read_latency = read_latency;
  otp.stall_percent = stall_percent;

  for (size_t index = 0; index < images.size(); index++) {
    const Image &image = images[index];
    std::string tag = "latency " + std::to_string(read_latency) + " stall " + std::to_string(stall_percent) +
                      " image " + std::to_string(index);
    for (int addr = 0; addr < OtpModel::kWords; addr++) {
      otp.mem[addr] = 0;
      otp.read_error[addr] = false;
      otp.program_error[addr] = false;
    }
    for (int record = 0; record < 3; record++) {
      const std::vector<uint8_t> &bytes = image.records[record];
      for (size_t b = 0; b < bytes.size(); b++) {
        otp.mem[16 * record + b / 4] |= static_cast<uint32_t>(bytes[b]) << (24 - 8 * (b % 4));
      }
    }
    fill_log(rng, otp);
    bool read_fault = index % 11 == 5;
    if (read_fault) otp.read_error[rng() % 2 ? 0x13 : kLogBase + 2] = true;

    // a reset in mid-load first, then the load that counts
    if (index % 5 == 3) {
      bench.reset();
      int cut = 1 + static_cast<int>(rng() % 150);
      for (int i = 0; i < cut; i++) bench.step();
    }
    bench.reset();
    int waited = 0;
    while (!dut.done_flag_o && waited < kBootTimeout) {
      bench.step();
      waited++;
    }
    check(dut.done_flag_o, tag + " load finished");
    if (!dut.done_flag_o) continue;

    bool any_bad = image.bad[0] || image.bad[1] || image.bad[2];
    check(dut.error_flag_o == (any_bad || read_fault), tag + " error flag");
    std::vector<uint8_t> zero(16, 0);
    std::vector<uint8_t> test_key(image.decoded[0].begin(), image.decoded[0].begin() + 16);
    std::vector<uint8_t> scan_key(image.decoded[1].begin(), image.decoded[1].begin() + 16);
    check(wide_equals(dut.test_key_o, image.bad[0] ? zero : test_key), tag + " test key");
    check(wide_equals(dut.scan_key_o, image.bad[1] ? zero : scan_key), tag + " scan key");
    uint64_t device = 0;
    int base = 0;
    if (!image.bad[2]) {
      for (int i = 0; i < 8; i++) device = (device << 8) | image.decoded[2][i];
      base = image.decoded[2][8] & 3;
    }
    check(dut.device_id_o == device, tag + " device id");
    check(dut.lifecycle_o == effective_lifecycle(base, otp.mem[kAdvanceWord]), tag + " lifecycle");
    LogExpect log = summarize(otp);
    check(dut.log_next_slot_o == log.next_slot, tag + " next slot");
    check(dut.log_lifetime_fails_o == log.lifetime, tag + " lifetime failures");
    check(dut.log_full_o == log.full, tag + " log full");
    check(dut.lock_permanent_o == (otp.mem[kLockWord] != 0), tag + " permanent lock");
    check(dut.slot_state_o == 0 && dut.boot_none_o == 1 && dut.boot_valid_o == 0 && dut.repair_fault_o == 0 &&
              bench.boot_outcomes() == 1,
          tag + " blank repair area boots with no repair");

    if (stall_percent == 0) {
      for (int record = 0; record < 3; record++) {
        int64_t time = bench.decode_time()[record];
        check(time > 0 && time <= kDecodeBudget, tag + " record " + std::to_string(record) + " decode time " +
                                                    std::to_string(time));
        worst_decode[record] = std::max(worst_decode[record], time);
      }
    }

    // later programs through another client keep the live copy current
    if (index % 4 == 1) {
      struct Program {
        int addr;
        uint32_t wdata;
      };
      std::vector<Program> programs;
      if (log.next_slot < kSlots) {
        programs.push_back({kLogBase + log.next_slot / 16, 1u << (2 * (log.next_slot % 16))});
      }
      programs.push_back({kAdvanceWord, 1u << (rng() % 3)});
      if (rng() % 2) programs.push_back({kLockWord, 0xFFFFFFFFu});
      for (const Program &program : programs) {
        check(program_word(bench, program.addr, program.wdata), tag + " program answered");
      }
      for (int i = 0; i < 8; i++) bench.step();
      LogExpect after = summarize(otp);
      check(dut.log_next_slot_o == after.next_slot, tag + " next slot after program");
      check(dut.log_lifetime_fails_o == after.lifetime, tag + " lifetime failures after program");
      check(dut.log_full_o == after.full, tag + " log full after program");
      check(dut.lifecycle_o == effective_lifecycle(base, otp.mem[kAdvanceWord]), tag + " lifecycle after program");
      check(dut.lock_permanent_o == (otp.mem[kLockWord] != 0), tag + " lock after program");
    }
    check(otp.outstanding_violations == 0, tag + " at most four otp requests outstanding");
  }
}

void clear_otp(OtpModel &otp) {
  for (int addr = 0; addr < OtpModel::kWords; addr++) {
    otp.mem[addr] = 0;
    otp.read_error[addr] = false;
    otp.program_error[addr] = false;
  }
}

bool boot(Bench &bench) {
  bench.reset();
  int waited = 0;
  while (!bench.dut().done_flag_o && waited < kBootTimeout) {
    bench.step();
    waited++;
  }
  // the outcome pulse comes with done
  for (int i = 0; i < 2; i++) bench.step();
  return bench.dut().done_flag_o;
}

void load_repair_image(OtpModel &otp, const RepairImage &image) {
  clear_otp(otp);
  for (int record = 0; record < kKeyRecords; record++) {
    std::vector<uint32_t> words = record_to_words(image.records[record]);
    for (size_t w = 0; w < words.size(); w++) otp.mem[16 * record + w] = words[w];
  }
  for (int w = 0; w < kRepairSlots * kSlotWords; w++) otp.mem[kRepairBase + w] = image.area[w];
}

void check_repair_outcome(Bench &bench, const RepairImage &image, const std::string &tag) {
  Vbfs_syndrome_tb &dut = bench.dut();
  for (int slot = 0; slot < kRepairSlots; slot++) {
    check(slot_state(dut, slot) == image.states[slot], tag + " slot " + std::to_string(slot) + " state");
  }
  check(bench.boot_outcomes() == 1, tag + " one repair outcome per boot");
  check(bench.edge_outcomes() == 1, tag + " one repair outcome at the clock edges since the reset");
  check(dut.repair_fault_o == image.fault, tag + " repair fault");
  if (image.chosen < 0) {
    std::vector<uint8_t> zero(image.entries.size(), 0);
    check(entries_equal(dut, zero), tag + " no entries without a slot");
  } else {
    check(dut.boot_slot_o == image.chosen, tag + " boot slot");
    check(entries_equal(dut, image.entries), tag + " boot entries");
  }
}

// boot on each repair image; outcome pulses are counted by the bench
void run_repair(Bench &bench, const std::vector<RepairImage> &images, int read_latency, int stall_percent,
                int64_t &worst_decode, int64_t &worst_boot) {
  Vbfs_syndrome_tb &dut = bench.dut();
  OtpModel &otp = bench.otp();
  otp.read_latency = read_latency;
  otp.stall_percent = stall_percent;
  for (size_t index = 0; index < images.size(); index++) {
    const RepairImage &image = images[index];
    std::string tag = "repair latency " + std::to_string(read_latency) + " stall " + std::to_string(stall_percent) +
                      " image " + std::to_string(index);
    load_repair_image(otp, image);
    // an OTP error on a repair read is a key store error and leaves the data as read
    bool read_fault = index % 7 == 4;
    if (read_fault) otp.read_error[kRepairBase + 16 * (index % 4) + static_cast<int>(index % 16)] = true;
    bool early_outcome = false;
    bench.reset();
    int waited = 0;
    while (!dut.done_flag_o && waited < kBootTimeout) {
      bench.step();
      waited++;
      if (!dut.done_flag_o && (dut.boot_valid_o || dut.boot_none_o)) early_outcome = true;
    }
    check(dut.done_flag_o, tag + " load finished");
    if (!dut.done_flag_o) continue;
    check(!early_outcome, tag + " outcome not before done");
    check(dut.boot_valid_o == (image.chosen >= 0) && dut.boot_none_o == (image.chosen < 0),
          tag + " outcome pulse with done");
    for (int i = 0; i < 2; i++) bench.step();
    check(dut.boot_valid_o == 0 && dut.boot_none_o == 0, tag + " outcome is a pulse");
    check(dut.error_flag_o == read_fault, tag + " uncorrectable repair records leave no key store error");
    check_repair_outcome(bench, image, tag);
    if (stall_percent == 0) {
      for (int record = kKeyRecords; record < kDecodes; record++) {
        int64_t time = bench.decode_time()[record];
        check(time > 0 && time <= kDecodeBudget,
              tag + " slot " + std::to_string(record - kKeyRecords) + " decode time " + std::to_string(time));
        worst_decode = std::max(worst_decode, time);
      }
      worst_boot = std::max(worst_boot, bench.boot_time());
    }
    check(otp.outstanding_violations == 0, tag + " at most four otp requests outstanding");
  }
}

struct RepairAnswer {
  bool error;
  uint32_t rdata;
};

// requests of the repair port back to back; answers in the order they return
std::vector<RepairAnswer> repair_requests(Bench &bench, const std::vector<std::tuple<bool, int, uint32_t>> &requests,
                                          bool &outside_at_pins) {
  Vbfs_syndrome_tb &dut = bench.dut();
  std::vector<RepairAnswer> answers;
  size_t next = 0;
  int guard = 0;
  while ((next < requests.size() || answers.size() < requests.size()) && guard < 2000) {
    if (next < requests.size()) {
      dut.repair_req_valid_i = 1;
      dut.repair_req_write_i = std::get<0>(requests[next]);
      dut.repair_req_addr_i = std::get<1>(requests[next]);
      dut.repair_req_wdata_i = std::get<2>(requests[next]);
    } else {
      dut.repair_req_valid_i = 0;
    }
    bench.step();
    guard++;
    if (bench.pin_request() && (bench.pin_addr() < kRepairBase || bench.pin_addr() > kRepairLast)) {
      outside_at_pins = true;
    }
    if (bench.repair_accepted()) next++;
    if (dut.repair_rsp_valid_o) answers.push_back({static_cast<bool>(dut.repair_rsp_error_o), dut.repair_rsp_rdata_o});
  }
  dut.repair_req_valid_i = 0;
  return answers;
}

// program a record and seal into a blank slot through the repair port, word by word with read-back
void run_repair_programs(Bench &bench, const RepairImage &blank, const std::vector<CleanRecord> &clean) {
  Vbfs_syndrome_tb &dut = bench.dut();
  OtpModel &otp = bench.otp();
  otp.read_latency = 8;
  otp.stall_percent = 0;
  load_repair_image(otp, blank);
  check(boot(bench), "programs: load finished");
  check(dut.boot_none_o == 0 && bench.boot_outcomes() == 1 && dut.slot_state_o == 0,
        "programs: blank area boots with no repair");
  bool outside_at_pins = false;

  auto settle = [&]() {
    for (int i = 0; i < 4; i++) bench.step();
  };

  // slot 0: each record word, then the full seal
  std::vector<uint32_t> words = record_to_words(clean[0].record);
  bool written = false;
  for (size_t w = 0; w < words.size(); w++) {
    int addr = kRepairBase + static_cast<int>(w);
    std::vector<RepairAnswer> answers = repair_requests(bench, {{true, addr, words[w]}, {false, addr, 0}}, outside_at_pins);
    check(answers.size() == 2 && !answers[0].error && !answers[1].error && answers[1].rdata == words[w],
          "programs: slot 0 word " + std::to_string(w) + " read back");
    settle();
    written = written || words[w] != 0;
    check(slot_state(dut, 0) == (written ? kSlotTorn : kSlotBlank),
          "programs: slot 0 torn while its record is written");
  }
  repair_requests(bench, {{true, kRepairBase + kSealWord, 0xFFFFFFFFu}}, outside_at_pins);
  settle();
  check(slot_state(dut, 0) == kSlotSealed, "programs: slot 0 sealed by its seal");

  // slot 1: the record, then a seal of 23 bits that the next program brings to 24
  words = record_to_words(clean[1].record);
  std::vector<std::tuple<bool, int, uint32_t>> batch;
  for (size_t w = 0; w < words.size(); w++) batch.push_back({true, kRepairBase + 16 + static_cast<int>(w), words[w]});
  std::vector<RepairAnswer> answers = repair_requests(bench, batch, outside_at_pins);
  check(answers.size() == words.size(), "programs: slot 1 record answered");
  repair_requests(bench, {{true, kRepairBase + 16 + kSealWord, 0x007FFFFFu}}, outside_at_pins);
  settle();
  check(slot_state(dut, 1) == kSlotTorn, "programs: a seal of 23 bits leaves slot 1 torn");
  repair_requests(bench, {{true, kRepairBase + 16 + kSealWord, 0x01000000u}}, outside_at_pins);
  settle();
  check(slot_state(dut, 1) == kSlotSealed, "programs: a seal of 24 bits seals slot 1");
  check(slot_state(dut, 2) == kSlotBlank && slot_state(dut, 3) == kSlotBlank, "programs: slots 2 and 3 blank");

  // the window: requests outside the repair area are answered with an error in order and never reach the pins
  uint32_t lock_before = otp.mem[kLockWord];
  answers = repair_requests(bench,
                            {{false, kRepairBase, 0},
                             {false, kRepairBase + 16 + kSealWord, 0},
                             {true, kLockWord, 0xFFFFFFFFu},
                             {false, kRepairBase - 1, 0},
                             {false, kRepairBase + 1, 0},
                             {false, kRepairLast + 1, 0},
                             {false, 0x00, 0},
                             {false, kRepairLast, 0}},
                            outside_at_pins);
  bool order = answers.size() == 8;
  if (order) {
    order = !answers[0].error && answers[0].rdata == otp.mem[kRepairBase] && !answers[1].error &&
            answers[1].rdata == otp.mem[kRepairBase + 16 + kSealWord] && answers[2].error && answers[3].error &&
            !answers[4].error && answers[4].rdata == otp.mem[kRepairBase + 1] && answers[5].error && answers[6].error &&
            !answers[7].error && answers[7].rdata == otp.mem[kRepairLast];
  }
  check(order, "window: answers in request order, errors outside the repair area");
  check(!outside_at_pins, "window: no repair request outside the repair area at the pins");
  settle();
  check(otp.mem[kLockWord] == lock_before && !dut.lock_permanent_o, "window: a refused program leaves the lock word");
  check(!dut.otp_error_o, "window: a refusal is no otp error");

  // a failed program may have set some of its bits, so its slot is torn in this power cycle
  otp.program_error[kRepairBase + 32] = true;
  answers = repair_requests(bench, {{true, kRepairBase + 32, 0x12345678u}}, outside_at_pins);
  settle();
  check(answers.size() == 1 && answers[0].error && slot_state(dut, 2) == kSlotTorn,
        "programs: a program with an OTP error leaves slot 2 torn");
  otp.program_error[kRepairBase + 32] = false;

  // a failed seal program seals nothing
  otp.program_error[kRepairBase + 48 + kSealWord] = true;
  answers = repair_requests(bench, {{true, kRepairBase + 48 + kSealWord, 0xFFFFFFFFu}}, outside_at_pins);
  settle();
  check(answers.size() == 1 && answers[0].error && slot_state(dut, 3) == kSlotTorn,
        "programs: a seal program with an OTP error leaves slot 3 torn");
  otp.program_error[kRepairBase + 48 + kSealWord] = false;
  check(slot_state(dut, 0) == kSlotSealed && slot_state(dut, 1) == kSlotSealed,
        "programs: slots 0 and 1 stay sealed");

  // a failed program of the lock word leaves the key store's copy as a boot would read it
  otp.program_error[kLockWord] = true;
  const bool answered = program_word(bench, kLockWord, 0xFFFFFFFFu);
  settle();
  check(answered, "programs: lock program answered");
  check(!dut.lock_permanent_o && otp.mem[kLockWord] == lock_before,
        "programs: a lock program with an OTP error leaves the lock copy clear");
  otp.program_error[kLockWord] = false;

  // the next boot loads the highest sealed slot
  RepairImage expected;
  expected.states = {kSlotSealed, kSlotSealed, kSlotBlank, kSlotBlank};
  expected.chosen = 1;
  expected.fault = 0;
  expected.entries = clean[1].entries;
  bench.otp().power_cut();
  check(boot(bench), "programs: reboot finished");
  check(dut.boot_valid_o == 0 && !dut.error_flag_o, "programs: reboot without a key store error");
  check_repair_outcome(bench, expected, "programs: reboot");
}

// resets before and in the middle of the repair area read; no outcome in the first cycle after each
void run_repair_resets(Bench &bench, const RepairImage &blank) {
  Vbfs_syndrome_tb &dut = bench.dut();
  OtpModel &otp = bench.otp();
  otp.read_latency = 8;
  otp.stall_percent = 0;
  load_repair_image(otp, blank);
  for (int cut : {0, 1, 150, 300}) {
    std::string tag = "reset after " + std::to_string(cut) + " cycles of boot";
    bench.reset();
    for (int i = 0; i < cut; i++) bench.step();
    bool finished = dut.done_flag_o;
    check(finished || bench.edge_outcomes() == 0, tag + ": no outcome before the load ends");
    bench.reset();
    dut.eval();
    check(dut.boot_valid_o == 0 && dut.boot_none_o == 0, tag + ": no outcome in the first cycle after the reset");
    int waited = 0;
    while (!dut.done_flag_o && waited < kBootTimeout) {
      bench.step();
      waited++;
    }
    for (int i = 0; i < 2; i++) bench.step();
    check(dut.done_flag_o, tag + ": load finished");
    check(bench.edge_outcomes() == 1 && bench.boot_outcomes() == 1, tag + ": one boot_none at the load end");
    check(dut.slot_state_o == 0 && !dut.repair_fault_o, tag + ": blank slots, no repair fault");
  }
}

}  // namespace

int main(int argc, char **argv) {
  const std::unique_ptr<VerilatedContext> context{new VerilatedContext};
  context->commandArgs(argc, argv);
  context->fatalOnError(false);
  if (argc < 3) {
    std::printf("usage: %s VECTORS RS_T\n0 passed, 1 failed\n", argv[0]);
    return 1;
  }
  int rs_t = std::atoi(argv[2]);
  std::ifstream input(argv[1]);
  if (!input) {
    std::printf("cannot open %s\n0 passed, 1 failed\n", argv[1]);
    return 1;
  }
  std::vector<std::pair<std::vector<uint8_t>, std::vector<uint8_t>>> codewords;
  std::vector<Image> images;
  std::vector<RepairImage> repair_images;
  std::vector<CleanRecord> clean_records;
  std::string line;
  int unparsed = 0;
  while (std::getline(input, line)) {
    std::istringstream fields(line);
    std::string kind;
    fields >> kind;
    if (kind == "S") {
      std::string codeword, syndromes;
      fields >> codeword >> syndromes;
      codewords.push_back({from_hex(codeword), from_hex(syndromes)});
      if (codewords.back().first.size() != static_cast<size_t>(32 + 2 * rs_t) ||
          codewords.back().second.size() != static_cast<size_t>(2 * rs_t)) {
        unparsed++;
      }
    } else if (kind == "K") {
      Image image;
      for (int record = 0; record < 3; record++) {
        std::string text;
        fields >> text;
        image.records.push_back(from_hex(text));
        if (image.records.back().size() != static_cast<size_t>(32 + 2 * rs_t)) unparsed++;
      }
      for (int record = 0; record < 3; record++) {
        int bad = -1;
        fields >> bad;
        if (bad < 0) unparsed++;
        image.bad.push_back(bad);
      }
      for (int record = 0; record < 3; record++) {
        std::string text;
        fields >> text;
        image.decoded.push_back(from_hex(text));
        if (image.decoded.back().size() != static_cast<size_t>(32 + 2 * rs_t)) unparsed++;
      }
      images.push_back(image);
    } else if (kind == "R") {
      RepairImage image;
      for (int record = 0; record < kKeyRecords; record++) {
        std::string text;
        fields >> text;
        image.records.push_back(from_hex(text));
        if (image.records.back().size() != static_cast<size_t>(32 + 2 * rs_t)) unparsed++;
      }
      std::string area, states, entries;
      fields >> area >> states >> image.chosen >> image.fault >> entries;
      std::vector<uint8_t> bytes = from_hex(area);
      if (bytes.size() != static_cast<size_t>(4 * kRepairSlots * kSlotWords) || states.size() != kRepairSlots) {
        unparsed++;
      } else {
        for (size_t w = 0; w < bytes.size() / 4; w++) {
          image.area.push_back(static_cast<uint32_t>(bytes[4 * w]) << 24 | static_cast<uint32_t>(bytes[4 * w + 1]) << 16 |
                               static_cast<uint32_t>(bytes[4 * w + 2]) << 8 | bytes[4 * w + 3]);
        }
        for (char state : states) image.states.push_back(state - '0');
      }
      image.entries = from_hex(entries);
      if (fields.fail() || image.entries.empty()) unparsed++;
      repair_images.push_back(image);
    } else if (kind == "P") {
      CleanRecord record;
      std::string text, entries;
      fields >> text >> entries;
      record.record = from_hex(text);
      record.entries = from_hex(entries);
      if (record.record.size() != static_cast<size_t>(32 + 2 * rs_t) || record.entries.empty()) unparsed++;
      clean_records.push_back(record);
    } else if (!line.empty()) {
      unparsed++;
    }
  }
  check(unparsed == 0, "vector file parsed");
  check(!codewords.empty() && !images.empty(), "vector file has codewords and images");
  check(!repair_images.empty() && clean_records.size() == 2 && repair_images[0].chosen < 0 &&
            repair_images[0].states == std::vector<int>(kRepairSlots, kSlotBlank),
        "vector file has repair images, a blank one first, and two clean records");

  Bench bench(rs_t, context.get());
  run_syndromes(bench, codewords);

  for (int latency : {8, 23}) {
    std::vector<int64_t> worst(3, 0);
    run_keystore(bench, images, latency, 0, worst);
    std::printf("RS_T %d read latency %d: worst decode time per record %lld %lld %lld cycles (budget %d)\n", rs_t,
                latency, static_cast<long long>(worst[0]), static_cast<long long>(worst[1]),
                static_cast<long long>(worst[2]), kDecodeBudget);
  }
  std::vector<int64_t> unused(3, 0);
  run_keystore(bench, images, 8, 30, unused);

  for (int latency : {8, 23}) {
    int64_t worst_decode = 0;
    int64_t worst_boot = 0;
    run_repair(bench, repair_images, latency, 0, worst_decode, worst_boot);
    std::printf("RS_T %d read latency %d: worst slot record decode time %lld cycles (budget %d), "
                "worst boot to the repair outcome %lld cycles\n",
                rs_t, latency, static_cast<long long>(worst_decode), kDecodeBudget, static_cast<long long>(worst_boot));
  }
  int64_t unused_decode = 0;
  int64_t unused_boot = 0;
  run_repair(bench, repair_images, 8, 30, unused_decode, unused_boot);
  if (!repair_images.empty()) run_repair_resets(bench, repair_images[0]);
  if (!repair_images.empty() && clean_records.size() == 2) run_repair_programs(bench, repair_images[0], clean_records);

  check(context->errorCount() == 0, "no assertion failed (" + std::to_string(context->errorCount()) + " failures)");
  std::printf("%d passed, %d failed\n", passed, failed);
  return failed == 0 ? 0 : 1;
}
