#include <cstdint>
#include <cstdio>
#include <fstream>
#include <memory>
#include <random>
#include <sstream>
#include <string>
#include <vector>

#include "Vbfs_encoder_tb.h"
#include "verilated.h"
#include "../common/vector_check.h"

namespace {

constexpr uint32_t seed_byte_gaps = 0x6A9E4C0Du;
constexpr uint32_t seed_reset_cut = 0x2E5E7E4Cu;
constexpr uint32_t seed_clear_cut = 0xC1EA4C07u;
constexpr int kDataBytes = 32;

struct Case {
  std::string name;
  std::vector<uint8_t> data;
  std::vector<uint8_t> parity;
};

class Bench {
 public:
  Bench(int rs_t, VerilatedContext *context) : rs_t_(rs_t), dut_(new Vbfs_encoder_tb{context}) {
    dut_->clk = 0;
    dut_->rst_n = 0;
    idle();
    dut_->eval();
  }

  ~Bench() { dut_->final(); }

  Vbfs_encoder_tb &dut() { return *dut_; }
  uint64_t cycle() const { return cycle_; }

  void idle() {
    dut_->start_i = 0;
    dut_->clear_i = 0;
    dut_->valid_i = 0;
    dut_->byte_i = 0;
  }

  void reset() {
    dut_->rst_n = 0;
    idle();
    for (int i = 0; i < 3; i++) step();
    dut_->rst_n = 1;
  }

  void step() {
    dut_->eval();
    dut_->clk = 1;
    dut_->eval();
    dut_->clk = 0;
    dut_->eval();
    cycle_++;
  }

  std::vector<uint8_t> parity() const {
    std::vector<uint8_t> bytes;
    for (int i = 0; i < 2 * rs_t_; i++) {
      bytes.push_back(static_cast<uint8_t>(dut_->parity_o[i / 4] >> (8 * (i % 4))));
    }
    return bytes;
  }

 private:
  int rs_t_;
  std::unique_ptr<Vbfs_encoder_tb> dut_;
  uint64_t cycle_ = 0;
};

// one record; start with the first byte or alone before it, gaps between bytes
bool send_record(Bench &bench, const Case &record, std::mt19937 &rng, int gap_percent, bool &early_done) {
  Vbfs_encoder_tb &dut = bench.dut();
  bool start_alone = rng() % 2;
  early_done = false;
  if (start_alone) {
    dut.start_i = 1;
    dut.valid_i = 0;
    bench.step();
    early_done |= dut.done_o;
    dut.start_i = 0;
  }
  for (int position = 0; position < kDataBytes; position++) {
    while (static_cast<int>(rng() % 100) < gap_percent) {
      dut.valid_i = 0;
      dut.start_i = 0;
      bench.step();
      early_done |= dut.done_o;
    }
    dut.valid_i = 1;
    dut.start_i = !start_alone && position == 0;
    dut.byte_i = record.data[position];
    bench.step();
    if (position < kDataBytes - 1) early_done |= dut.done_o;
  }
  bench.idle();
  return start_alone;
}

void run_stream(Bench &bench, const std::vector<Case> &cases, int gap_percent, const std::string &tag) {
  std::mt19937 rng(seed_byte_gaps + gap_percent);
  Vbfs_encoder_tb &dut = bench.dut();
  bench.reset();
  int matched = 0;
  for (const Case &record : cases) {
    bool early_done = false;
    send_record(bench, record, rng, gap_percent, early_done);
    check(!early_done, tag + " " + record.name + " no done before the last byte");
    check(dut.done_o, tag + " " + record.name + " done a cycle after the last byte");
    bool same = bench.parity() == record.parity;
    check(same, tag + " " + record.name + " parity");
    matched += same;
    // parity holds until the next start
    int hold = 1 + static_cast<int>(rng() % 4);
    for (int i = 0; i < hold; i++) {
      bench.step();
      check(!dut.done_o, tag + " " + record.name + " one done per record");
    }
    check(bench.parity() == record.parity, tag + " " + record.name + " parity held");
  }
  std::printf("%s: %d of %zu records encoded as reedsolo\n", tag.c_str(), matched, cases.size());
}

// reset in mid-record, then a record in the first cycle after reset
void run_reset_cut(Bench &bench, const std::vector<Case> &cases) {
  std::mt19937 rng(seed_reset_cut);
  Vbfs_encoder_tb &dut = bench.dut();
  for (int round = 0; round < 8; round++) {
    const Case &cut = cases[rng() % cases.size()];
    const Case &next = cases[rng() % cases.size()];
    std::string tag = "reset cut " + std::to_string(round);
    bench.reset();
    int bytes = 1 + static_cast<int>(rng() % (kDataBytes - 1));
    dut.start_i = 1;
    for (int position = 0; position < bytes; position++) {
      dut.valid_i = 1;
      dut.byte_i = cut.data[position];
      bench.step();
      dut.start_i = 0;
    }
    dut.rst_n = 0;
    bench.idle();
    bench.step();
    check(!dut.done_o, tag + " no done in reset");
    check(bench.parity() == std::vector<uint8_t>(cut.parity.size(), 0), tag + " remainder cleared by reset");
    dut.rst_n = 1;
    for (int position = 0; position < kDataBytes; position++) {
      dut.start_i = position == 0;
      dut.valid_i = 1;
      dut.byte_i = next.data[position];
      bench.step();
    }
    bench.idle();
    check(dut.done_o && bench.parity() == next.parity, tag + " record after reset");
  }
}

bool parity_zero(const Bench &bench) {
  std::vector<uint8_t> parity = bench.parity();
  return parity == std::vector<uint8_t>(parity.size(), 0);
}

// a clear after the parity was taken, in mid-record, with the last byte and with a start;
// each is followed by a whole record in the next cycle
void run_clear(Bench &bench, const std::vector<Case> &cases) {
  std::mt19937 rng(seed_clear_cut);
  Vbfs_encoder_tb &dut = bench.dut();
  bench.reset();
  const char *kinds[] = {"after done", "mid-record", "with the last byte", "with the start"};
  for (int round = 0; round < 16; round++) {
    int kind = round % 4;
    const Case &cleared = cases[rng() % cases.size()];
    const Case &next = cases[rng() % cases.size()];
    std::string tag = std::string("clear ") + kinds[kind] + " " + std::to_string(round);
    int bytes = kind == 0 || kind == 2 ? kDataBytes : kind == 1 ? 1 + static_cast<int>(rng() % (kDataBytes - 1)) : 0;
    bool done_seen = false;
    for (int position = 0; position < bytes; position++) {
      dut.start_i = position == 0;
      dut.valid_i = 1;
      dut.byte_i = cleared.data[position];
      dut.clear_i = kind == 2 && position == kDataBytes - 1;
      bench.step();
      done_seen |= dut.done_o != 0;
    }
    bench.idle();
    if (kind == 0) {
      check(dut.done_o && bench.parity() == cleared.parity, tag + " parity before the clear");
      for (int i = 0; i < static_cast<int>(rng() % 3); i++) bench.step();
      dut.clear_i = 1;
      bench.step();
      dut.clear_i = 0;
    } else if (kind == 1) {
      dut.clear_i = 1;
      bench.step();
      dut.clear_i = 0;
    } else if (kind == 3) {
      dut.start_i = 1;
      dut.clear_i = 1;
      bench.step();
      bench.idle();
    }
    check(!done_seen || kind == 0, tag + " no done from a cleared record");
    check(!dut.done_o, tag + " no done after the clear");
    check(parity_zero(bench), tag + " parity zero after the clear");
    bench.step();
    check(parity_zero(bench) && !dut.done_o, tag + " parity still zero a cycle later");
    for (int position = 0; position < kDataBytes; position++) {
      dut.start_i = position == 0;
      dut.valid_i = 1;
      dut.byte_i = next.data[position];
      bench.step();
    }
    bench.idle();
    check(dut.done_o && bench.parity() == next.parity, tag + " record after the clear");
    bench.step();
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
  std::vector<Case> cases;
  std::string line;
  int unparsed = 0;
  while (std::getline(input, line)) {
    std::istringstream fields(line);
    std::string kind, data, parity;
    Case record;
    fields >> kind >> record.name >> data >> parity;
    record.data = from_hex(data);
    record.parity = from_hex(parity);
    if (kind != "E" || record.data.size() != kDataBytes || record.parity.size() != static_cast<size_t>(2 * rs_t)) {
      unparsed++;
      continue;
    }
    cases.push_back(record);
  }
  check(unparsed == 0, "vector file parsed");
  check(cases.size() >= 20, "vector file has fixed and random records");

  Bench bench(rs_t, context.get());
  run_stream(bench, cases, 0, "back to back");
  run_stream(bench, cases, 25, "with gaps");
  run_reset_cut(bench, cases);
  run_clear(bench, cases);

  check(context->errorCount() == 0, "no assertion failed (" + std::to_string(context->errorCount()) + " failures)");
  std::printf("%d passed, %d failed\n", passed, failed);
  return failed == 0 ? 0 : 1;
}
