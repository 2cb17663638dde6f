#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <deque>
#include <fstream>
#include <functional>
#include <memory>
#include <random>
#include <sstream>
#include <string>
#include <vector>

#include "../common/unit_suite.h"
#include "Vbfs_repair_tb.h"
#include "bfs_otp_model.h"
#include "verilated.h"

#ifndef TB_MEMS
#error "TB_MEMS must be defined"
#endif
#ifndef TB_SPARES
#error "TB_SPARES must be defined"
#endif
#ifndef TB_STAGES
#error "TB_STAGES must be defined"
#endif
#ifndef TB_RS_T
#error "TB_RS_T must be defined"
#endif

namespace {

constexpr int kMems = TB_MEMS;
constexpr int kSpares = TB_SPARES;
constexpr int kStages = TB_STAGES;
constexpr int kRsT = TB_RS_T;
constexpr int kEntries = kMems * kSpares;
constexpr int kChainLength = 16 * kEntries;
constexpr int kRecordWords = (32 + 2 * kRsT + 3) / 4;
constexpr int kRepairBase = 0x40;
constexpr int kSlotWords = 16;
constexpr int kSealOffset = 15;
constexpr uint32_t kSealPattern = 0xFFFFFFFFu;
constexpr int kProgramBudget = 2000;
constexpr int kWatchdog = 20000;

constexpr int kStatusNone = 0;
constexpr int kStatusDone = 1;
constexpr int kStatusNothing = 2;
constexpr int kStatusNoSlot = 3;
constexpr int kStatusMismatch = 4;
constexpr int kStatusOtpError = 5;
constexpr int kStatusRefused = 6;
constexpr int kStatusAborted = 7;

constexpr int kSlotBlank = 0;
constexpr int kSlotSealed = 1;
constexpr int kSlotTorn = 2;

constexpr int kLifecycleField = 2;
constexpr int kLifecycleReturned = 3;

constexpr uint32_t seed_otp_stalls = 0x0751A11Eu;
constexpr uint32_t seed_other_client = 0x07E4C11Eu;
constexpr uint32_t seed_slot_states = 0x5107E5E7u;

struct Case {
  std::string name;
  std::vector<uint16_t> entries;
  std::vector<uint32_t> words;
};

std::vector<Case> cases;

struct Request {
  uint64_t cycle;
  bool write;
  int addr;
  uint32_t wdata;
};

class Bench {
 public:
  explicit Bench(VerilatedContext* context)
      : dut_(new Vbfs_repair_tb{context}), otp_(seed_otp_stalls), other_rng_(seed_other_client) {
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

  Vbfs_repair_tb& dut() { return *dut_; }
  OtpModel& otp() { return otp_; }
  uint64_t cycle() const { return cycle_; }

  std::vector<Request> accepted;
  int responses = 0;
  int max_outstanding = 0;
  int updates = 0;
  int shifts = 0;
  int captures = 0;
  uint64_t last_update_cycle = 0;
  bool contention = false;
  uint32_t seal_stuck_zero = 0;

  void idle() {
    dut_->boot_valid_i = 0;
    dut_->boot_none_i = 0;
    dut_->program_start_i = 0;
    dut_->abort_i = 0;
    dut_->dirty_set_i = 0;
    dut_->bench_capture_i = 0;
    dut_->bench_shift_i = 0;
    dut_->bench_update_i = 0;
    dut_->bench_si_i = 0;
    dut_->other_req_valid_i = 0;
    dut_->other_req_addr_i = 0;
    dut_->otp_req_ready_i = 0;
    dut_->otp_rsp_valid_i = 0;
    dut_->otp_rsp_rdata_i = 0;
    dut_->otp_rsp_error_i = 0;
    for (int i = 0; i < 8; i++) dut_->boot_entries_i[i] = 0;
  }

  // a reset of the whole chip: programs still in the macro are lost
  void reset() {
    otp_.power_cut();
    pins_.clear();
    other_valid_ = false;
    dut_->rst_n = 0;
    idle();
    for (int i = 0; i < 3; i++) step();
    dut_->rst_n = 1;
    clear_counts();
  }

  void clear_otp() {
    for (int a = 0; a < OtpModel::kWords; a++) {
      otp_.mem[a] = 0;
      otp_.read_error[a] = false;
      otp_.program_error[a] = false;
    }
  }

  void clear_counts() {
    accepted.clear();
    responses = 0;
    max_outstanding = 0;
    updates = 0;
    shifts = 0;
    captures = 0;
  }

  void step() {
    bool live = dut_->rst_n;
    uint32_t rdata = 0;
    bool error = false;
    dut_->otp_req_ready_i = live && otp_.ready();
    dut_->otp_rsp_valid_i = 0;
    if (live && otp_.respond(cycle_, rdata, error)) {
      Pin pin = pins_.front();
      pins_.pop_front();
      if (!pin.write && pin.addr % kSlotWords == kSealOffset && pin.addr >= kRepairBase) rdata &= ~seal_stuck_zero;
      dut_->otp_rsp_valid_i = 1;
      dut_->otp_rsp_rdata_i = rdata;
      dut_->otp_rsp_error_i = error;
    }
    if (live && contention && !other_valid_ && other_rng_() % 3 == 0) {
      other_valid_ = true;
      other_addr_ = static_cast<int>(other_rng_() % 0x40);
    }
    dut_->other_req_valid_i = other_valid_;
    dut_->other_req_addr_i = other_addr_;
    dut_->eval();

    if (live && dut_->repair_req_valid_o && dut_->repair_req_ready_o) {
      accepted.push_back({cycle_, static_cast<bool>(dut_->repair_req_write_o), dut_->repair_req_addr_o,
                          dut_->repair_req_wdata_o});
    }
    if (live && dut_->repair_rsp_valid_o) responses++;
    int outstanding = static_cast<int>(accepted.size()) - responses;
    max_outstanding = std::max(max_outstanding, outstanding);
    if (live && other_valid_ && dut_->other_req_ready_o) other_valid_ = false;
    if (live && dut_->otp_req_valid_o && dut_->otp_req_ready_i) {
      otp_.accept(cycle_, dut_->otp_req_write_o, dut_->otp_req_addr_o, dut_->otp_req_wdata_o);
      pins_.push_back({static_cast<bool>(dut_->otp_req_write_o), dut_->otp_req_addr_o});
    }
    if (dut_->chain_update_o) last_update_cycle = cycle_;
    updates += dut_->chain_update_o;
    shifts += dut_->chain_shift_o;
    captures += dut_->chain_capture_o;

    dut_->clk = 1;
    dut_->eval();
    dut_->clk = 0;
    dut_->eval();
    cycle_++;
  }

  void wait_for(const std::function<bool()>& done, const std::string& what) {
    for (int i = 0; i < kWatchdog; i++) {
      if (done()) return;
      step();
    }
    throw CycleBudgetExceeded("watchdog: no " + what + " within " + std::to_string(kWatchdog) + " cycles");
  }

  uint16_t live_entry(int entry) const {
    return static_cast<uint16_t>(dut_->live_o[entry / 2] >> (16 * (entry % 2)));
  }

  std::vector<uint16_t> live() const {
    std::vector<uint16_t> values;
    for (int i = 0; i < kEntries; i++) values.push_back(live_entry(i));
    return values;
  }

  int status() const { return dut_->status_o & 7; }
  bool dirty() const { return (dut_->status_o >> 4) & 1; }
  bool programming() const { return (dut_->status_o >> 5) & 1; }

  void set_slots(const std::vector<int>& states) {
    dut_->slot_state_i = 0;
    for (int s = 0; s < 4; s++) dut_->slot_state_i |= states[s] << (2 * s);
  }

  int programs() const {
    return static_cast<int>(std::count_if(accepted.begin(), accepted.end(), [](const Request& r) { return r.write; }));
  }

 private:
  struct Pin {
    bool write;
    int addr;
  };
  int errors_ = 0;
  std::unique_ptr<Vbfs_repair_tb> dut_;
  OtpModel otp_;
  std::mt19937 other_rng_;
  std::deque<Pin> pins_;
  bool other_valid_ = false;
  int other_addr_ = 0;
  uint64_t cycle_ = 0;
};

std::vector<uint8_t> from_hex(const std::string& text) {
  std::vector<uint8_t> bytes;
  for (size_t i = 0; i + 1 < text.size(); i += 2) {
    bytes.push_back(static_cast<uint8_t>(std::stoul(text.substr(i, 2), nullptr, 16)));
  }
  return bytes;
}

std::string hex16(uint16_t value) {
  char text[8];
  std::snprintf(text, sizeof(text), "%04x", value);
  return text;
}

std::string hex32(uint32_t value) {
  char text[12];
  std::snprintf(text, sizeof(text), "%08x", value);
  return text;
}

const Case& find_case(const std::string& name) {
  for (const Case& c : cases) {
    if (c.name == name) return c;
  }
  return cases.front();
}

// chain position of bit b of entry i, as the repair chain section places it
int chain_position(int entry, int bit) {
  return (kMems - 1 - entry / kSpares) * 16 * kSpares + (entry % kSpares) * 16 + bit;
}

// live registers after a boot load: of two valid, not retired entries of one memory on one row,
// the higher spare loses its valid bit
std::vector<uint16_t> loaded(const std::vector<uint16_t>& entries) {
  std::vector<uint16_t> result = entries;
  auto replaces = [](uint16_t entry) { return (entry & 0x8000) && !(entry & 0x4000); };
  for (int m = 0; m < kMems; m++) {
    for (int k = 1; k < kSpares; k++) {
      for (int j = 0; j < k; j++) {
        uint16_t lower = entries[m * kSpares + j];
        uint16_t higher = entries[m * kSpares + k];
        if (replaces(lower) && replaces(higher) && (lower & 0x3FFF) == (higher & 0x3FFF)) {
          result[m * kSpares + k] &= 0x7FFF;
        }
      }
    }
  }
  return result;
}

// boot load in the first cycle after reset, checked in the first cycle of boot done
bool boot(Bench& b, const std::vector<uint16_t>& booted, const std::string& tag) {
  std::vector<uint16_t> entries = loaded(booted);
  Vbfs_repair_tb& dut = b.dut();
  b.reset();
  b.clear_otp();
  for (int i = 0; i < kEntries; i++) {
    dut.boot_entries_i[i / 2] |= static_cast<uint32_t>(booted[i]) << (16 * (i % 2));
  }
  dut.boot_valid_i = 1;
  uint64_t start = b.cycle();
  b.step();
  dut.boot_valid_i = 0;
  for (int i = 0; i < 8; i++) dut.boot_entries_i[i] = 0;
  b.wait_for([&] { return dut.boot_done_o != 0; }, "boot done");
  bool ok = true;
  for (int i = 0; i < kEntries; i++) {
    ok &= expect(b, b.live_entry(i) == entries[i],
                 tag + ": memory " + std::to_string(i / kSpares) + " spare " + std::to_string(i % kSpares) +
                     " holds " + hex16(entries[i]) + " at boot done (got " + hex16(b.live_entry(i)) + ")");
  }
  ok &= expect(b, b.shifts == kChainLength && b.updates == 1 && b.captures == 0,
               tag + ": one shift per chain bit and one update");
  ok &= expect(b, b.accepted.empty(), tag + ": no OTP request at boot");
  ok &= expect(b, b.cycle() - b.last_update_cycle == static_cast<uint64_t>(kStages + 1),
               tag + ": boot done S + 1 cycles after the update strobe");
  ok &= expect(b, b.cycle() - start >= static_cast<uint64_t>(kChainLength + 2 + kStages),
               tag + ": boot done after the shifts and the update");
  b.clear_counts();
  return ok;
}

// a chain load by the bench, written from the repair chain section alone
bool bench_chain_load(Bench& b, const std::vector<uint16_t>& entries) {
  Vbfs_repair_tb& dut = b.dut();
  std::vector<int> image(kChainLength, 0);
  for (int i = 0; i < kEntries; i++) {
    for (int bit = 0; bit < 16; bit++) image[chain_position(i, bit)] = (entries[i] >> bit) & 1;
  }
  for (int p = 0; p < kChainLength; p++) {
    dut.bench_shift_i = 1;
    dut.bench_si_i = image[p];
    b.step();
  }
  dut.bench_shift_i = 0;
  dut.bench_si_i = 0;
  dut.bench_update_i = 1;
  b.step();
  dut.bench_update_i = 0;
  for (int i = 0; i <= kStages; i++) b.step();
  b.clear_counts();
  return expect(b, b.live() == entries, "bench chain load reached the live registers");
}

struct Outcome {
  int status = -1;
  int64_t cycles = -1;
};

// program_start for one cycle, optionally an abort when abort_when says so, then wait for done
Outcome program(Bench& b, const std::function<bool(int64_t)>& abort_when = nullptr, bool* abort_seen = nullptr,
                Request* pending_at_abort = nullptr) {
  Vbfs_repair_tb& dut = b.dut();
  Outcome outcome;
  uint64_t start = b.cycle();
  dut.program_start_i = 1;
  bool aborted = false;
  if (abort_when && abort_when(0)) {
    dut.abort_i = 1;
    aborted = true;
  }
  b.step();
  dut.program_start_i = 0;
  dut.abort_i = 0;
  for (int i = 0; i < kWatchdog && !dut.program_done_o; i++) {
    int64_t elapsed = static_cast<int64_t>(b.cycle() - start);
    if (!aborted && abort_when && abort_when(elapsed)) {
      dut.abort_i = 1;
      aborted = true;
      if (pending_at_abort) {
        dut.eval();
        pending_at_abort->cycle = b.cycle();
        pending_at_abort->write = dut.repair_req_valid_o && dut.repair_req_write_o;
        pending_at_abort->addr = dut.repair_req_addr_o;
      }
    }
    b.step();
    dut.abort_i = 0;
  }
  if (!dut.program_done_o) throw CycleBudgetExceeded("watchdog: no program done");
  if (abort_seen) *abort_seen = aborted;
  outcome.status = b.status();
  outcome.cycles = static_cast<int64_t>(b.cycle() - start);
  b.step();
  expect(b, !dut.program_done_o, "program done is a one-cycle pulse");
  return outcome;
}

void set_dirty(Bench& b) {
  b.dut().dirty_set_i = 1;
  b.step();
  b.dut().dirty_set_i = 0;
  b.step();
}

int lowest_blank(const std::vector<int>& states) {
  for (int s = 0; s < 4; s++) {
    if (states[s] == kSlotBlank) return s;
  }
  return -1;
}

bool slot_holds(Bench& b, int slot, const Case& c, const std::string& tag) {
  bool ok = true;
  int base = kRepairBase + kSlotWords * slot;
  for (int w = 0; w < kRecordWords; w++) {
    ok &= expect(b, b.otp().mem[base + w] == c.words[w],
                 tag + ": word " + std::to_string(w) + " is " + hex32(c.words[w]) + " (got " +
                     hex32(b.otp().mem[base + w]) + ")");
  }
  for (int w = kRecordWords; w < kSealOffset; w++) {
    ok &= expect(b, b.otp().mem[base + w] == 0, tag + ": word " + std::to_string(w) + " left blank");
  }
  ok &= expect(b, b.otp().mem[base + kSealOffset] == kSealPattern, tag + ": seal programmed");
  return ok;
}

// requests in order: program then read of each record word, then of the seal
bool request_order(Bench& b, int slot, int words, bool seal, const std::string& tag) {
  std::vector<Request> want;
  int base = kRepairBase + kSlotWords * slot;
  for (int w = 0; w < words; w++) {
    want.push_back({0, true, base + w, 0});
    want.push_back({0, false, base + w, 0});
  }
  if (seal) {
    want.push_back({0, true, base + kSealOffset, 0});
    want.push_back({0, false, base + kSealOffset, 0});
  }
  bool same = b.accepted.size() == want.size();
  for (size_t i = 0; same && i < want.size(); i++) {
    same = b.accepted[i].write == want[i].write && b.accepted[i].addr == want[i].addr;
  }
  return expect(b, same, tag + ": " + std::to_string(want.size()) + " requests in record order (got " +
                             std::to_string(b.accepted.size()) + ")");
}

int64_t worst_program_time = 0;

bool program_case(Bench& b, const Case& c, const std::vector<int>& states, int stall_percent, bool contention,
                  const std::string& tag) {
  bool ok = boot(b, c.entries, tag);
  b.otp().stall_percent = stall_percent;
  b.contention = contention;
  b.set_slots(states);
  set_dirty(b);
  b.clear_counts();
  Outcome outcome = program(b);
  int slot = lowest_blank(states);
  ok &= expect(b, outcome.status == kStatusDone, tag + ": status programmed (got " + std::to_string(outcome.status) + ")");
  ok &= slot_holds(b, slot, c, tag + " slot " + std::to_string(slot));
  ok &= request_order(b, slot, kRecordWords, true, tag);
  ok &= expect(b, !b.dirty() && !b.programming(), tag + ": dirty and programming clear");
  ok &= expect(b, b.live() == c.entries, tag + ": live registers unchanged");
  ok &= expect(b, b.updates == 0 && b.captures == 1 && b.shifts == kChainLength,
               tag + ": one capture, a shift per bit and no update");
  ok &= expect(b, b.max_outstanding <= 2, tag + ": at most two requests outstanding");
  for (int a = kRepairBase; a < kRepairBase + 4 * kSlotWords; a++) {
    if ((a - kRepairBase) / kSlotWords != slot) ok &= expect(b, b.otp().mem[a] == 0, tag + ": other slots untouched");
  }
  if (stall_percent == 0 && !contention) {
    ok &= expect(b, outcome.cycles <= kProgramBudget,
                 tag + ": program time " + std::to_string(outcome.cycles) + " within " + std::to_string(kProgramBudget));
    worst_program_time = std::max(worst_program_time, outcome.cycles);
  }
  return ok;
}

// a record with entries that program to non-zero words
const Case& busy_case() { return find_case("all_valid"); }

// a program of a dirty repair into a blank area, started after a boot
bool start_dirty_program(Bench& b, const Case& c, const std::string& tag) {
  Vbfs_repair_tb& dut = b.dut();
  bool ok = boot(b, c.entries, tag);
  b.set_slots({kSlotBlank, kSlotBlank, kSlotBlank, kSlotBlank});
  set_dirty(b);
  b.clear_counts();
  dut.program_start_i = 1;
  b.step();
  dut.program_start_i = 0;
  return ok;
}

// the same program aborted after its first word, with a response still outstanding
bool abort_first_program(Bench& b, const Case& c, const std::string& tag) {
  Vbfs_repair_tb& dut = b.dut();
  bool ok = start_dirty_program(b, c, tag);
  b.wait_for([&] { return b.programs() >= 1; }, "first program");
  dut.abort_i = 1;
  b.step();
  dut.abort_i = 0;
  b.step();
  ok &= expect(b, static_cast<int>(b.accepted.size()) > b.responses, "a response still outstanding");
  return ok;
}

// abort N cycles after the start, or after the k-th program accepted
bool abort_case(Bench& b, const std::string& tag, const std::function<bool(Bench&, int64_t)>& when,
                bool expect_requests, bool seal_taken = false, int stall_percent = 0) {
  const Case& c = busy_case();
  bool ok = boot(b, c.entries, tag);
  b.otp().stall_percent = stall_percent;
  b.contention = stall_percent != 0;
  std::vector<int> states = {kSlotSealed, kSlotBlank, kSlotBlank, kSlotBlank};
  b.set_slots(states);
  set_dirty(b);
  b.clear_counts();
  bool aborted = false;
  Request pending{0, false, 0, 0};
  Outcome outcome = program(
      b, [&](int64_t elapsed) { return when(b, elapsed); }, &aborted, &pending);
  ok &= expect(b, aborted, tag + ": abort raised before the program ended");
  ok &= expect(b, outcome.status == kStatusAborted, tag + ": status aborted (got " + std::to_string(outcome.status) + ")");
  ok &= expect(b, b.dirty() && !b.programming(), tag + ": dirty kept, programming clear");
  ok &= expect(b, static_cast<int>(b.accepted.size()) == b.responses, tag + ": every response drained before done");
  ok &= expect(b, b.updates == 0, tag + ": no chain update");
  ok &= expect(b, b.live() == c.entries, tag + ": live registers unchanged");
  int late_programs = 0;
  for (const Request& r : b.accepted) {
    if (r.write && r.cycle > pending.cycle) {
      late_programs++;
      ok &= expect(b, pending.write && r.addr == pending.addr, tag + ": program after the abort was offered before it");
    }
  }
  ok &= expect(b, late_programs <= 1, tag + ": at most the program offered at the abort is taken");
  if (!expect_requests) ok &= expect(b, b.accepted.empty(), tag + ": no OTP request");
  int base = kRepairBase + kSlotWords;
  bool any_word = false;
  for (int w = 0; w < kSlotWords; w++) any_word |= b.otp().mem[base + w] != 0;
  if (seal_taken) {
    ok &= expect(b, any_word, tag + ": slot 1 programmed up to its seal");
  } else if (expect_requests) {
    ok &= expect(b, any_word && b.otp().mem[base + kSealOffset] != kSealPattern, tag + ": slot 1 left torn");
  } else {
    ok &= expect(b, !any_word, tag + ": slot 1 left blank");
  }

  // the next program takes the next blank slot and completes
  b.set_slots({kSlotSealed, expect_requests ? kSlotTorn : kSlotBlank, kSlotBlank, kSlotBlank});
  b.clear_counts();
  Outcome again = program(b);
  int slot = expect_requests ? 2 : 1;
  ok &= expect(b, again.status == kStatusDone, tag + ": program after the abort completes");
  ok &= slot_holds(b, slot, c, tag + " after the abort");
  return ok;
}

bool refusal_case(Bench& b, int lifecycle, bool dirty, const std::vector<int>& states, int want,
                  const std::string& tag) {
  const Case& c = busy_case();
  bool ok = boot(b, c.entries, tag);
  b.dut().lifecycle_i = lifecycle;
  b.set_slots(states);
  if (dirty) set_dirty(b);
  b.clear_counts();
  Outcome outcome = program(b);
  ok &= expect(b, outcome.status == want,
               tag + ": status " + std::to_string(want) + " (got " + std::to_string(outcome.status) + ")");
  ok &= expect(b, outcome.cycles <= 2, tag + ": answered at once");
  ok &= expect(b, b.accepted.empty() && b.shifts == 0 && b.captures == 0, tag + ": no request and no chain strobe");
  ok &= expect(b, b.dirty() == dirty && !b.programming(), tag + ": dirty flag kept");
  return ok;
}

}  // namespace

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  context->fatalOnError(false);
  std::printf("repair controller: NUM_MEMS %d, SPARE_ROWS %d, MBIST_BUS_STAGES %d, RS_T %d\n", kMems, kSpares,
              kStages, kRsT);
  if (argc < 2) {
    std::printf("usage: %s VECTORS\n0 passed, 1 failed\n", argv[0]);
    return 1;
  }
  std::ifstream input(argv[1]);
  if (!input) {
    std::printf("cannot open %s\n0 passed, 1 failed\n", argv[1]);
    return 1;
  }
  int unparsed = 0;
  std::string line;
  while (std::getline(input, line)) {
    std::istringstream fields(line);
    std::string kind, entries, words;
    Case c;
    fields >> kind >> c.name >> entries >> words;
    std::vector<uint8_t> entry_bytes = from_hex(entries);
    std::vector<uint8_t> word_bytes = from_hex(words);
    if (kind != "R" || entry_bytes.size() != 2u * kEntries || word_bytes.size() != 4u * kRecordWords) {
      unparsed++;
      continue;
    }
    for (int i = 0; i < kEntries; i++) c.entries.push_back(static_cast<uint16_t>(entry_bytes[2 * i] << 8 | entry_bytes[2 * i + 1]));
    for (int w = 0; w < kRecordWords; w++) {
      c.words.push_back(static_cast<uint32_t>(word_bytes[4 * w]) << 24 | word_bytes[4 * w + 1] << 16 |
                        word_bytes[4 * w + 2] << 8 | word_bytes[4 * w + 3]);
    }
    cases.push_back(c);
  }
  if (unparsed || cases.size() < 6) {
    std::printf("vector file %s: %d unparsed lines, %zu cases\n0 passed, 1 failed\n", argv[1], unparsed, cases.size());
    return 1;
  }

  Suite<Bench> suite{context.get()};

  suite.run("boot load places each entry in its collar and spare", [](Bench& b) {
    bool ok = true;
    for (const Case& c : cases) ok &= boot(b, c.entries, c.name);
    return ok;
  });

  suite.run("boot without a slot that decodes", [](Bench& b) {
    Vbfs_repair_tb& dut = b.dut();
    b.reset();
    dut.boot_none_i = 1;
    b.step();
    dut.boot_none_i = 0;
    bool ok = expect(b, dut.boot_done_o, "boot done a cycle after boot none");
    for (int i = 0; i < 4; i++) b.step();
    ok &= expect(b, dut.boot_done_o && b.shifts == 0 && b.updates == 0, "boot done held, no chain strobe");
    ok &= expect(b, b.live() == std::vector<uint16_t>(kEntries, 0), "memories unrepaired");
    return ok;
  });

  suite.run("reset in mid boot load, then a load in the first cycle", [](Bench& b) {
    Vbfs_repair_tb& dut = b.dut();
    const Case& first = find_case("all_valid");
    const Case& second = find_case("random_1");
    bool ok = true;
    for (int cut : {1, kChainLength / 2, kChainLength + 1}) {
      b.reset();
      for (int i = 0; i < kEntries; i++) {
        dut.boot_entries_i[i / 2] |= static_cast<uint32_t>(first.entries[i]) << (16 * (i % 2));
      }
      dut.boot_valid_i = 1;
      b.step();
      dut.boot_valid_i = 0;
      for (int i = 0; i < cut; i++) b.step();
      ok &= boot(b, second.entries, "after a cut at " + std::to_string(cut));
    }
    return ok;
  });

  suite.run("records of every vector programmed and sealed", [](Bench& b) {
    std::mt19937 rng(seed_slot_states);
    bool ok = true;
    for (size_t index = 0; index < cases.size(); index++) {
      // a record that the boot load changes is checked by the boot test only
      if (loaded(cases[index].entries) != cases[index].entries) continue;
      std::vector<int> states(4);
      do {
        for (int& s : states) s = static_cast<int>(rng() % 3);
      } while (lowest_blank(states) < 0);
      int stall = index % 3 == 2 ? 30 : 0;
      bool contention = index % 4 == 3;
      ok &= program_case(b, cases[index], states, stall, contention, cases[index].name);
    }
    std::printf("  worst record program time %lld cycles at a 32-cycle program and 8-cycle read (budget %d)\n",
                static_cast<long long>(worst_program_time), kProgramBudget);
    return ok;
  });

  suite.run("program reads the live registers, not the boot entries", [](Bench& b) {
    const Case& booted = find_case("random_2");
    const Case& live = find_case("random_3");
    bool ok = boot(b, booted.entries, "boot");
    ok &= bench_chain_load(b, live.entries);
    b.set_slots({kSlotBlank, kSlotBlank, kSlotBlank, kSlotBlank});
    set_dirty(b);
    b.clear_counts();
    Outcome outcome = program(b);
    ok &= expect(b, outcome.status == kStatusDone, "status programmed");
    ok &= slot_holds(b, 0, live, "live entries");
    ok &= expect(b, b.live() == live.entries, "live registers unchanged");
    return ok;
  });

  suite.run("read-back mismatch stops the record", [](Bench& b) {
    const Case& c = busy_case();
    bool ok = boot(b, c.entries, "mismatch");
    int bad_word = std::min(2, kRecordWords - 1);
    int base = kRepairBase + kSlotWords * 2;
    // a stray bit where the record word has a zero
    uint32_t zeros = ~c.words[bad_word];
    ok &= expect(b, zeros != 0, "record word with a zero bit");
    b.otp().mem[base + bad_word] = zeros & (~zeros + 1);
    b.set_slots({kSlotSealed, kSlotTorn, kSlotBlank, kSlotBlank});
    set_dirty(b);
    b.clear_counts();
    Outcome outcome = program(b);
    ok &= expect(b, outcome.status == kStatusMismatch, "status mismatch (got " + std::to_string(outcome.status) + ")");
    ok &= request_order(b, 2, bad_word + 1, false, "mismatch");
    ok &= expect(b, b.otp().mem[base + kSealOffset] == 0, "no seal");
    ok &= expect(b, b.dirty() && !b.programming(), "dirty kept");
    return ok;
  });

  suite.run("seal read-back needs 24 bits set", [](Bench& b) {
    const Case& c = busy_case();
    bool ok = boot(b, c.entries, "seal");
    b.set_slots({kSlotBlank, kSlotBlank, kSlotBlank, kSlotBlank});
    set_dirty(b);
    b.seal_stuck_zero = 0x000000FFu;
    b.clear_counts();
    Outcome outcome = program(b);
    ok &= expect(b, outcome.status == kStatusDone && !b.dirty(), "24 bits read back: sealed");
    b.set_slots({kSlotSealed, kSlotBlank, kSlotBlank, kSlotBlank});
    set_dirty(b);
    b.seal_stuck_zero = 0x000001FFu;
    b.clear_counts();
    outcome = program(b);
    ok &= expect(b, outcome.status == kStatusMismatch && b.dirty(), "23 bits read back: mismatch");
    ok &= request_order(b, 1, kRecordWords, true, "seal mismatch");
    return ok;
  });

  suite.run("OTP error on a program and on a read", [](Bench& b) {
    const Case& c = busy_case();
    bool ok = boot(b, c.entries, "otp error");
    int base = kRepairBase;
    b.otp().program_error[base + 1] = true;
    b.set_slots({kSlotBlank, kSlotBlank, kSlotBlank, kSlotBlank});
    set_dirty(b);
    b.clear_counts();
    Outcome outcome = program(b);
    ok &= expect(b, outcome.status == kStatusOtpError, "program error: status OTP error");
    ok &= request_order(b, 0, 2, false, "program error");
    ok &= expect(b, b.dirty(), "dirty kept");

    base = kRepairBase + kSlotWords;
    b.otp().read_error[base + 3] = true;
    b.set_slots({kSlotTorn, kSlotBlank, kSlotBlank, kSlotBlank});
    b.clear_counts();
    outcome = program(b);
    ok &= expect(b, outcome.status == kStatusOtpError, "read error: status OTP error");
    ok &= request_order(b, 1, std::min(4, kRecordWords), false, "read error");
    return ok;
  });

  suite.run("no blank slot", [](Bench& b) {
    return refusal_case(b, kLifecycleField, true, {kSlotSealed, kSlotTorn, kSlotSealed, kSlotTorn}, kStatusNoSlot,
                        "no slot");
  });

  suite.run("nothing to program", [](Bench& b) {
    bool ok = refusal_case(b, kLifecycleField, false, {kSlotBlank, kSlotBlank, kSlotBlank, kSlotBlank},
                           kStatusNothing, "dirty clear");
    ok &= refusal_case(b, kLifecycleField, false, {kSlotSealed, kSlotSealed, kSlotSealed, kSlotSealed},
                       kStatusNothing, "dirty clear before no slot");
    // a second program after a sealed record
    const Case& c = busy_case();
    ok &= program_case(b, c, {kSlotBlank, kSlotBlank, kSlotBlank, kSlotBlank}, 0, false, "first record");
    b.set_slots({kSlotSealed, kSlotBlank, kSlotBlank, kSlotBlank});
    b.clear_counts();
    Outcome outcome = program(b);
    ok &= expect(b, outcome.status == kStatusNothing && b.accepted.empty(), "second program: nothing to program");
    return ok;
  });

  suite.run("refused in the returned state", [](Bench& b) {
    bool ok = refusal_case(b, kLifecycleReturned, true, {kSlotBlank, kSlotBlank, kSlotBlank, kSlotBlank},
                           kStatusRefused, "returned");
    ok &= refusal_case(b, kLifecycleReturned, false, {kSlotSealed, kSlotSealed, kSlotSealed, kSlotSealed},
                       kStatusRefused, "returned before the other checks");
    return ok;
  });

  suite.run("abort in the cycle of the program start", [](Bench& b) {
    return abort_case(b, "abort at start", [](Bench&, int64_t elapsed) { return elapsed == 0; }, false);
  });

  suite.run("abort at several points of the chain shift", [](Bench& b) {
    bool ok = true;
    for (int64_t at : {int64_t{1}, int64_t{2}, int64_t{kChainLength / 2}, int64_t{kChainLength},
                       int64_t{kChainLength + 2 * kStages + 1}}) {
      ok &= abort_case(
          b, "abort at " + std::to_string(at), [at](Bench&, int64_t elapsed) { return elapsed == at; }, false);
    }
    return ok;
  });

  suite.run("abort during the encoding", [](Bench& b) {
    int64_t at = kChainLength + 2 * kStages + 12;
    return abort_case(b, "abort in encoding", [at](Bench&, int64_t elapsed) { return elapsed == at; }, false);
  });

  suite.run("abort at several points of the word programs", [](Bench& b) {
    bool ok = true;
    struct Point {
      int programs;
      int delay;
    };
    for (Point point : {Point{1, 0}, Point{1, 3}, Point{2, 20}, Point{3, 37}, Point{kRecordWords, 5},
                        Point{kRecordWords + 1, 0}, Point{kRecordWords + 1, 30}}) {
      int64_t armed = -1;
      ok &= abort_case(
          b, "abort " + std::to_string(point.delay) + " cycles after program " + std::to_string(point.programs),
          [point, &armed](Bench& bench, int64_t elapsed) {
            if (armed < 0 && bench.programs() >= point.programs) armed = elapsed;
            return armed >= 0 && elapsed == armed + point.delay;
          },
          true, point.programs > kRecordWords);
    }
    return ok;
  });

  suite.run("abort while a program waits for the OTP controller", [](Bench& b) {
    bool ok = true;
    for (int programs : {1, 3}) {
      ok &= abort_case(
          b, "abort with program " + std::to_string(programs) + " held",
          [programs](Bench& bench, int64_t) {
            Vbfs_repair_tb& dut = bench.dut();
            return bench.programs() >= programs && dut.repair_req_valid_o && dut.repair_req_write_o &&
                   !dut.repair_req_ready_o;
          },
          true, false, 85);
    }
    return ok;
  });

  suite.run("reset in mid program, then a boot load in the first cycle", [](Bench& b) {
    Vbfs_repair_tb& dut = b.dut();
    const Case& c = busy_case();
    bool ok = start_dirty_program(b, c, "before the reset");
    b.wait_for([&] { return b.programs() >= 3; }, "third program");
    for (int i = 0; i < 10; i++) b.step();
    dut.rst_n = 0;
    b.step();
    ok &= expect(b, b.status() == kStatusNone && !b.dirty() && !b.programming() && !dut.boot_done_o,
                 "status, dirty and boot done cleared by reset");
    ok &= expect(b, b.live() == std::vector<uint16_t>(kEntries, 0), "memories unrepaired in reset");
    const Case& next = find_case("random_0");
    ok &= boot(b, next.entries, "after the reset");
    b.set_slots({kSlotTorn, kSlotBlank, kSlotBlank, kSlotBlank});
    b.clear_counts();
    Outcome outcome = program(b);
    ok &= expect(b, outcome.status == kStatusNothing && b.accepted.empty(), "dirty clear after the reset");
    return ok;
  });

  // An OTP macro can take longer to program than the block takes to leave an aborted session and
  // run the next one, so the next start can meet responses that are still outstanding.
  suite.run("program start while an aborted program drains", [](Bench& b) {
    Vbfs_repair_tb& dut = b.dut();
    const Case& c = busy_case();
    bool ok = abort_first_program(b, c, "drain");

    int dones = 0;
    int last_status = -1;
    b.set_slots({kSlotTorn, kSlotBlank, kSlotBlank, kSlotBlank});
    dut.program_start_i = 1;
    b.step();
    dut.program_start_i = 0;
    for (int i = 0; i < kWatchdog && dones < 2; i++) {
      if (dut.program_done_o) {
        dones++;
        last_status = b.status();
      }
      b.step();
    }
    ok &= expect(b, dones == 2, "a done for the aborted program and one for the next start (got " +
                                    std::to_string(dones) + ")");
    ok &= expect(b, last_status == kStatusDone,
                 "the next start programmed and sealed (status " + std::to_string(last_status) + ")");
    ok &= slot_holds(b, 1, c, "next start");
    return ok;
  });

  suite.run("abort of a start that waits for a drain", [](Bench& b) {
    Vbfs_repair_tb& dut = b.dut();
    const Case& c = busy_case();
    bool ok = abort_first_program(b, c, "held abort");
    const size_t taken = b.accepted.size();

    // a start, then its abort, both while the drain waits
    b.set_slots({kSlotTorn, kSlotBlank, kSlotBlank, kSlotBlank});
    dut.program_start_i = 1;
    b.step();
    dut.program_start_i = 0;
    b.step();
    dut.abort_i = 1;
    b.step();
    dut.abort_i = 0;
    int dones = 0;
    std::vector<int> statuses;
    for (int i = 0; i < kWatchdog && dones < 2; i++) {
      if (dut.program_done_o) {
        dones++;
        statuses.push_back(b.status());
      }
      b.step();
    }
    for (int i = 0; i < 100; i++) {
      if (dut.program_done_o) dones++;
      b.step();
    }
    ok &= expect(b, dones == 2, "one done for each of the two starts (got " + std::to_string(dones) + ")");
    ok &= expect(b, statuses.size() == 2 && statuses[0] == kStatusAborted && statuses[1] == kStatusAborted,
                 "both starts answered as aborted");
    ok &= expect(b, b.accepted.size() == taken, "no request for the aborted held start");
    ok &= expect(b, b.captures == 1, "no chain capture for the aborted held start");
    ok &= expect(b, b.dirty() && !b.programming(), "dirty kept, programming clear");

    // the next start takes the next blank slot
    b.clear_counts();
    Outcome outcome = program(b);
    ok &= expect(b, outcome.status == kStatusDone, "next start programmed and sealed");
    ok &= slot_holds(b, 1, c, "after the held abort");
    return ok;
  });

  std::printf("%d passed, %d failed\n", suite.passed, suite.failed);
  return suite.failed ? 1 : 0;
}
