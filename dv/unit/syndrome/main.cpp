#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <deque>
#include <fstream>
#include <memory>
#include <random>
#include <sstream>
#include <string>
#include <vector>

#include "Vbfs_syndrome_tb.h"
#include "bfs_otp_model.h"
#include "verilated.h"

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

std::vector<uint8_t> from_hex(const std::string &text) {
  std::vector<uint8_t> bytes;
  for (size_t i = 0; i + 1 < text.size(); i += 2) {
    bytes.push_back(static_cast<uint8_t>(std::stoul(text.substr(i, 2), nullptr, 16)));
  }
  return bytes;
}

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
  }

  void reset() {
    otp_.power_cut();
    dut_->rst_n = 0;
    for (int i = 0; i < 3; i++) step();
    dut_->rst_n = 1;
    first_read_.assign(3, -1);
    decode_time_.assign(3, -1);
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
    program_accepted_ = live && dut_->program_valid_i && dut_->program_ready_o;
    if (live && dut_->otp_req_valid_o && dut_->otp_req_ready_i) {
      int addr = dut_->otp_req_addr_o;
      otp_.accept(cycle_, dut_->otp_req_write_o, addr, dut_->otp_req_wdata_o);
      if (!dut_->otp_req_write_o && (addr & 0xF) == 0 && addr < 0x30) {
        int record = addr >> 4;
        if (first_read_[record] < 0) first_read_[record] = static_cast<int64_t>(cycle_);
      }
    }
    dut_->clk = 1;
    dut_->eval();
    dut_->clk = 0;
    dut_->eval();
    cycle_++;
    if (dut_->verdict_valid_o) {
      int record = dut_->verdict_record_o;
      decode_time_[record] = static_cast<int64_t>(cycle_) - first_read_[record];
    }
  }

  const std::vector<int64_t> &decode_time() const { return decode_time_; }
  bool program_accepted() const { return program_accepted_; }

 private:
  int rs_t_;
  std::unique_ptr<Vbfs_syndrome_tb> dut_;
  OtpModel otp_;
  uint64_t cycle_ = 0;
  bool program_accepted_ = false;
  std::vector<int64_t> first_read_ = std::vector<int64_t>(3, -1);
  std::vector<int64_t> decode_time_ = std::vector<int64_t>(3, -1);
};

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
        uint8_t addr;
        uint32_t wdata;
      };
      std::vector<Program> programs;
      if (log.next_slot < kSlots) {
        programs.push_back({static_cast<uint8_t>(kLogBase + log.next_slot / 16), 1u << (2 * (log.next_slot % 16))});
      }
      programs.push_back({static_cast<uint8_t>(kAdvanceWord), 1u << (rng() % 3)});
      if (rng() % 2) programs.push_back({static_cast<uint8_t>(kLockWord), 0xFFFFFFFFu});
      for (const Program &program : programs) {
        dut.program_valid_i = 1;
        dut.program_addr_i = program.addr;
        dut.program_wdata_i = program.wdata;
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
        check(dut.program_done_o, tag + " program answered");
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
    } else if (!line.empty()) {
      unparsed++;
    }
  }
  check(unparsed == 0, "vector file parsed");
  check(!codewords.empty() && !images.empty(), "vector file has codewords and images");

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

  check(context->errorCount() == 0, "no assertion failed (" + std::to_string(context->errorCount()) + " failures)");
  std::printf("%d passed, %d failed\n", passed, failed);
  return failed == 0 ? 0 : 1;
}
