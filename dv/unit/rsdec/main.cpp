#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <deque>
#include <fstream>
#include <map>
#include <memory>
#include <random>
#include <sstream>
#include <string>
#include <vector>

#include "Vbfs_rsdec_tb.h"
#include "verilated.h"
#include "../common/vector_check.h"

namespace {

constexpr uint32_t seed_byte_gaps = 0x6A95EED1u;
constexpr uint32_t seed_reset_cut = 0x2E5E7C07u;
constexpr int kPositions = 8;
constexpr int kDrainCycles = 200;

std::string to_hex(const std::vector<uint8_t> &bytes) {
  std::string text;
  char pair[3];
  for (uint8_t b : bytes) {
    std::snprintf(pair, sizeof(pair), "%02x", b);
    text += pair;
  }
  return text;
}

struct Case {
  std::string category;
  int errors = 0;
  std::vector<uint8_t> received;
  bool correctable = false;
  std::vector<uint8_t> expected;
};

struct Tally {
  int cases = 0;
  int reference_failed = 0;
  int decoder_failed = 0;
  int mismatches = 0;
};

struct InFlight {
  size_t index;
  uint64_t last_byte_cycle;
  std::vector<uint8_t> corrected;
};

class Bench {
 public:
  Bench(int rs_t, VerilatedContext *context) : rs_t_(rs_t), dut_(new Vbfs_rsdec_tb{context}) {
    dut_->clk = 0;
    dut_->rst_n = 0;
    idle();
    dut_->eval();
  }

  ~Bench() { dut_->final(); }

  void idle() {
    dut_->start_i = 0;
    dut_->byte_valid_i = 0;
    dut_->byte_i = 0;
    dut_->last_i = 0;
  }

  void reset() {
    idle();
    dut_->rst_n = 0;
    for (int i = 0; i < 3; i++) clock();
    dut_->rst_n = 1;
    flight_.clear();
  }

  // one clock, then the outputs of the new cycle are collected
  void step(const std::vector<Case> &cases, std::map<std::string, Tally> &tally) {
    clock();
    collect(cases, tally);
  }

  void send(const std::vector<Case> &cases, size_t index, std::mt19937 &rng, std::map<std::string, Tally> &tally,
            size_t cut_after = SIZE_MAX) {
    const std::vector<uint8_t> &word = cases[index].received;
    for (size_t position = 0; position < word.size(); position++) {
      if (position == cut_after) return;
      while (rng() % 16 == 0) {
        idle();
        step(cases, tally);
      }
      dut_->byte_valid_i = 1;
      dut_->start_i = position == 0;
      dut_->last_i = position + 1 == word.size();
      dut_->byte_i = word[position];
      if (dut_->last_i) flight_.push_back({index, cycle_, word});
      step(cases, tally);
    }
    idle();
  }

  void drain(const std::vector<Case> &cases, std::map<std::string, Tally> &tally) {
    idle();
    for (int i = 0; i < kDrainCycles && !flight_.empty(); i++) step(cases, tally);
    check(flight_.empty(), "every record reached a decision");
  }

  int worst_latency() const { return worst_latency_; }

 private:
  void clock() {
    dut_->eval();
    dut_->clk = 1;
    dut_->eval();
    dut_->clk = 0;
    dut_->eval();
    cycle_++;
  }

  void collect(const std::vector<Case> &cases, std::map<std::string, Tally> &tally) {
    if (dut_->error_valid_o) {
      if (flight_.empty()) {
        check(false, "error values without a record");
        return;
      }
      InFlight &head = flight_.front();
      int group = dut_->error_group_o;
      for (int position = 0; position < kPositions; position++) {
        uint8_t value = static_cast<uint8_t>(dut_->errors_o >> (8 * position));
        size_t byte = static_cast<size_t>(group * kPositions + position);
        if (byte < head.corrected.size()) {
          head.corrected[byte] ^= value;
        } else if (value != 0) {
          check(false, "error value outside the record");
        }
      }
    }
    if (dut_->decision_valid_o) {
      if (flight_.empty()) {
        check(false, "decision without a record");
        return;
      }
      InFlight head = flight_.front();
      flight_.pop_front();
      const Case &want = cases[head.index];
      Tally &t = tally[want.category];
      t.cases++;
      if (!want.correctable) t.reference_failed++;
      if (!dut_->correctable_o) t.decoder_failed++;
      bool same = dut_->correctable_o == want.correctable && (!want.correctable || head.corrected == want.expected);
      if (!same) {
        t.mismatches++;
        std::printf("case %zu (%s, %d errors): decoder %s %s, reference %s %s\n", head.index, want.category.c_str(),
                    want.errors, dut_->correctable_o ? "corrected" : "failed", to_hex(head.corrected).c_str(),
                    want.correctable ? "corrected" : "failed", to_hex(want.expected).c_str());
      }
      check(same, "case " + std::to_string(head.index) + " " + want.category + " decision and word");
      int latency = static_cast<int>(cycle_ - head.last_byte_cycle);
      worst_latency_ = std::max(worst_latency_, latency);
    }
  }

  int rs_t_;
  std::unique_ptr<Vbfs_rsdec_tb> dut_;
  uint64_t cycle_ = 0;
  std::deque<InFlight> flight_;
  int worst_latency_ = 0;
};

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
  size_t length = static_cast<size_t>(32 + 2 * rs_t);
  std::ifstream input(argv[1]);
  if (!input) {
    std::printf("cannot open %s\n0 passed, 1 failed\n", argv[1]);
    return 1;
  }
  std::vector<Case> cases;
  std::string line;
  int unparsed = 0;
  while (std::getline(input, line)) {
    if (!line.empty() && line[0] == '#') continue;
    std::istringstream fields(line);
    std::string kind, received, expected;
    Case entry;
    int correctable = -1;
    fields >> kind >> entry.category >> entry.errors >> received >> correctable >> expected;
    entry.received = from_hex(received);
    entry.expected = from_hex(expected);
    entry.correctable = correctable == 1;
    if (kind != "D" || correctable < 0 || entry.received.size() != length || entry.expected.size() != length) {
      unparsed++;
      continue;
    }
    cases.push_back(entry);
  }
  check(unparsed == 0, "vector file parsed");
  check(!cases.empty(), "vector file has cases");

  std::map<std::string, Tally> tally;
  std::mt19937 rng(seed_byte_gaps + rs_t);
  Bench bench(rs_t, context.get());
  bench.reset();
  for (size_t index = 0; index < cases.size(); index++) bench.send(cases, index, rng, tally);
  bench.drain(cases, tally);

  // reset in mid-record with records in flight, then decode again from the first cycle after it
  std::mt19937 cut_rng(seed_reset_cut + rs_t);
  std::map<std::string, Tally> after_reset;
  for (size_t index = 0; index < 6; index++) bench.send(cases, index, rng, after_reset);
  bench.send(cases, 6, rng, after_reset, 1 + cut_rng() % (length - 2));
  bench.reset();
  after_reset.clear();
  for (size_t index = 7; index < 27 && index < cases.size(); index++) bench.send(cases, index, rng, after_reset);
  bench.drain(cases, after_reset);
  int after_total = 0;
  for (const auto &entry : after_reset) after_total += entry.second.cases;
  check(after_total == 20, "twenty decisions after the reset");

  for (const auto &entry : tally) {
    std::printf("RS_T %d %-7s %4d cases, galois failed %4d, decoder failed %4d, mismatches %d\n", rs_t,
                entry.first.c_str(), entry.second.cases, entry.second.reference_failed, entry.second.decoder_failed,
                entry.second.mismatches);
  }
  std::printf("RS_T %d worst latency from last byte to decision %d cycles\n", rs_t, bench.worst_latency());
  // words that only the degree test of omega rejects, at every RS_T
  const Tally &omega = tally["omega"];
  check(omega.cases > 0, "omega degree words present");
  check(omega.decoder_failed == omega.cases, "every omega degree word refused");
  check(context->errorCount() == 0, "no assertion failed (" + std::to_string(context->errorCount()) + " failures)");
  std::printf("%d passed, %d failed\n", passed, failed);
  return failed == 0 ? 0 : 1;
}
