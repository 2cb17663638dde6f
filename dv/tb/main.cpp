#include <algorithm>
#include <cstdio>
#include <cstring>
#include <exception>
#include <fstream>
#include <numeric>
#include <random>
#include <string>
#include <vector>

#include "bench.h"
#include "lbist_dump.h"
#include "repair_env.h"
#include "tests.h"
#include "wrapper_env.h"

using namespace bfs;

namespace {

constexpr uint64_t seed_decode_sweep = 0xDEC0DE5;
constexpr uint64_t seed_puf_records = 0x9F0E5EC0;

// PUF records: the codeword of a secret, then the voted words of reconstructions whose copies
// carry more noise than a boot should see, so that they reach and pass RS_T errors
void write_puf_records(std::ostream &out, unsigned rs_t) {
  std::mt19937_64 rng(seed_puf_records + rs_t);
  const PufGeometry geometry{rs_t, rs_t <= 6 ? 11u : 9u};
  std::vector<uint32_t> cells(kPufWords);
  for (auto &cell : cells) cell = uint32_t(rng());
  PufSecret secret{};
  for (auto &byte : secret) byte = uint8_t(rng());
  const PufEnrollment enrollment = puf_enroll(geometry, secret, cells);
  const std::vector<uint8_t> codeword = rs_encode(std::vector<uint8_t>(secret.begin(), secret.end()), rs_t);
  out << rs_t << ' ';
  for (uint8_t byte : secret) out << std::hex << (byte >> 4) << (byte & 15);
  out << ' ';
  for (uint8_t byte : codeword) out << std::hex << (byte >> 4) << (byte & 15);
  out << std::dec << '\n';
  for (double rate : {0.10, 0.20, 0.25, 0.30})
    for (unsigned n = 0; n < 4; n++) {
      std::bernoulli_distribution flip(puf_flip_probability(rate));
      std::vector<uint32_t> reads = cells;
      for (auto &word : reads)
        for (unsigned bit = 0; bit < 32; bit++)
          if (flip(rng)) word ^= uint32_t{1} << bit;
      const PufReconstruction r = puf_reconstruct(geometry, enrollment.helper, reads, enrollment.check);
      write_decode(out, rs_t, r.voted);
    }
}

// Random records with 0 to 2T + 2 byte errors, and words T + 1 errors away
// from their codeword that lie within T of a neighbour. The neighbour differs
// in one data byte, so the two codewords are exactly 2T + 1 bytes apart.
void write_decode_sweep(std::ostream &out, unsigned rs_t, std::mt19937_64 &rng) {
  const unsigned length = 32 + 2 * rs_t;
  const unsigned patterns = 12;
  auto random_codeword = [&] {
    std::vector<uint8_t> data(32);
    for (auto &byte : data) byte = uint8_t(rng());
    return rs_encode(data, rs_t);
  };
  for (unsigned errors = 0; errors <= 2 * rs_t + 2; errors++)
    for (unsigned n = 0; n < patterns; n++) {
      std::vector<uint8_t> word = random_codeword();
      std::vector<unsigned> positions(length);
      std::iota(positions.begin(), positions.end(), 0u);
      std::shuffle(positions.begin(), positions.end(), rng);
      for (unsigned e = 0; e < errors; e++) word[positions[e]] ^= uint8_t(1 + rng() % 255);
      write_decode(out, rs_t, word);
    }
  for (unsigned errors = rs_t + 1; errors <= 2 * rs_t; errors++)
    for (unsigned n = 0; n < patterns / 2; n++) {
      const std::vector<uint8_t> codeword = random_codeword();
      std::vector<uint8_t> data(codeword.begin(), codeword.begin() + 32);
      data[rng() % 32] ^= uint8_t(1 + rng() % 255);
      const std::vector<uint8_t> neighbour = rs_encode(data, rs_t);
      std::vector<unsigned> differ;
      for (unsigned b = 0; b < length; b++)
        if (codeword[b] != neighbour[b]) differ.push_back(b);
      std::shuffle(differ.begin(), differ.end(), rng);
      std::vector<uint8_t> word = codeword;
      for (unsigned e = 0; e < errors && e < differ.size(); e++) word[differ[e]] = neighbour[differ[e]];
      write_decode(out, rs_t, word);
    }
}

void dump_records(const char *path) {
  std::ofstream out(path);
  std::mt19937_64 rng(seed_decode_sweep);
  const Personality p = default_personality();
  for (unsigned rs_t : {2u, 3u, 4u, 8u}) {
    for (unsigned lifecycle = 0; lifecycle < 4; lifecycle++) {
      Personality q = p;
      q.base_lifecycle = lifecycle;
      for (unsigned record = 0; record < 3; record++) {
        const std::vector<uint8_t> data = record_data(q, record);
        const std::vector<uint8_t> codeword = rs_encode(data, rs_t);
        out << rs_t << ' ';
        for (uint8_t byte : data) out << std::hex << (byte >> 4) << (byte & 15);
        out << ' ';
        for (uint8_t byte : codeword) out << std::hex << (byte >> 4) << (byte & 15);
        out << std::dec << '\n';
      }
    }
    OtpImage image = build_otp(p, rs_t);
    corrupt_scan_key(image, rs_t);
    out << "uncorrectable " << rs_t << ' ';
    for (unsigned b = 0; b < 32 + 2 * rs_t; b++) {
      const unsigned byte = (image[kOtpScanKey + b / 4] >> (24 - 8 * (b % 4))) & 0xFF;
      out << std::hex << (byte >> 4) << (byte & 15);
    }
    out << std::dec << '\n';
    write_decode(out, rs_t, get_record(image, kOtpScanKey, rs_t));
    write_record_faults(out, rs_t);
    write_decode_sweep(out, rs_t, rng);
    write_puf_records(out, rs_t);
  }
}

// cycles from the rise of quiesce_req to the first strobe
int measure_grant_to_open(const BenchOptions &options) {
  Bench b("measure", options, default_personality());
  try {
    b.power_on(build_otp(default_personality(), b.config.rs_t));
    b.wait_boot();
    b.configure_scan(kModeCompressed, std::min(b.config.max_chain_len, 40u));
    b.authenticate(kLevelCompressed);
    b.wait_open(b.config.grant_to_open_limit() + 4000);
    // the first pattern shows whether the FIFO and its butterfly control filled during the flush
    if (b.pins.state() == PinChecker::kOpen)
      b.run_until([&] { return b.pins.patterns >= 1; }, 200000);
  } catch (const std::exception &e) {
    b.fail(e.what());
  }
  const bool opened = b.pins.state() == PinChecker::kOpen && b.pins.patterns >= 1;
  const uint64_t cycles = opened ? b.pins.first_strobe - b.pins.last_quiesce_rise : 0;
  const uint64_t stalls = b.tester.timing.empty() ? 0 : b.tester.timing.front().stall_cycles;
  std::printf("grant-to-open MAX_CHAIN_LEN %u cycles %llu limit %u %s first-pattern-stalls %llu\n",
              b.config.max_chain_len, (unsigned long long)cycles, b.config.grant_to_open_limit(),
              opened && cycles <= b.config.grant_to_open_limit() && b.errors == 0 ? "met" : "missed",
              (unsigned long long)stalls);
  const bool ok = opened && b.errors == 0;
  std::printf("%d passed, %d failed\n", ok ? 1 : 0, ok ? 0 : 1);
  return ok ? 0 : 1;
}

// "K/N" with K below N
bool parse_shard(const char *text, unsigned &shard, unsigned &shards) {
  char extra;
  return std::sscanf(text, "%u/%u%c", &shard, &shards, &extra) == 2 && shard < shards;
}

}  // namespace

int main(int argc, char **argv) {
  Verilated::commandArgs(argc, argv);
  BenchOptions options;
  // --test-all drops the names given before it from the selection, but each is still checked
  std::vector<std::string> named;
  size_t first_selected = 0;
  std::vector<std::string> known_failures;
  bool list = false;
  bool measure = false;
  bool measure_stalls = false;
  unsigned shard = 0, shards = 1;
  for (int i = 1; i < argc; i++) {
    if (!std::strcmp(argv[i], "--test") && i + 1 < argc) named.push_back(argv[++i]);
    else if (!std::strcmp(argv[i], "--list")) list = true;
    else if (!std::strcmp(argv[i], "--otp-latency") && i + 1 < argc) options.otp_read_latency = std::stoul(argv[++i]);
    else if (!std::strcmp(argv[i], "--repair-vectors") && i + 1 < argc) repair_vector_path = argv[++i];
    else if (!std::strcmp(argv[i], "--known-failure") && i + 1 < argc) known_failures.push_back(argv[++i]);
    else if (!std::strcmp(argv[i], "--measure-grant-to-open")) measure = true;
    else if (!std::strcmp(argv[i], "--measure-keystream-stalls")) measure_stalls = true;
    else if (!std::strcmp(argv[i], "--shard") && i + 1 < argc) {
      if (!parse_shard(argv[++i], shard, shards)) {
        std::printf("bad shard %s, expected K/N with K below N\n0 passed, 1 failed\n", argv[i]);
        return 1;
      }
    } else if (!std::strcmp(argv[i], "--dump-records") && i + 1 < argc) {
      dump_records(argv[++i]);
      return 0;
    } else if (!std::strcmp(argv[i], "--dump-lbist") && i + 1 < argc) {
      return dump_lbist(argv[++i]);
    } else if (!std::strcmp(argv[i], "--dump-lbist-one-core") && i + 1 < argc) {
      return dump_lbist(argv[++i], true);
    } else if (!std::strcmp(argv[i], "--test-all")) {
      first_selected = named.size();
    } else if (argv[i][0] != '+') {
      std::printf("unknown option %s\n0 passed, 1 failed\n", argv[i]);
      return 1;
    }
  }
  // A name that matches no test fails the run, so that a misspelled name in a list cannot leave its
  // test out unnoticed. A renamed test cannot leave the known failures stale either.
  const std::vector<TestCase> tests = all_tests();
  auto registered = [&](const std::string &name) {
    return std::any_of(tests.begin(), tests.end(), [&](const TestCase &test) { return test.name == name; });
  };
  unsigned unknown = 0;
  for (const auto &name : named) {
    if (registered(name)) continue;
    std::printf("--test %s names no test of the harness\n", name.c_str());
    unknown++;
  }
  for (const auto &name : known_failures) {
    if (registered(name)) continue;
    std::printf("known failure %s names no test of the harness\n", name.c_str());
    unknown++;
  }
  if (unknown > 0) {
    std::printf("0 passed, 1 failed\n");
    return 1;
  }

  if (measure) return measure_grant_to_open(options);
  if (measure_stalls) return measure_keystream_stalls(options);

  const std::vector<std::string> selected(named.begin() + first_selected, named.end());
  // shard K takes the chosen tests K, K + N, K + 2N and so on, in the order of registration
  unsigned passed = 0, failed = 0, chosen = 0, in_shard = 0;
  unsigned known_failed = 0, known_passed = 0;
  for (const TestCase &test : tests) {
    if (selected.empty() && !test.in_full_run) continue;
    if (!selected.empty()) {
      bool match = false;
      for (const auto &name : selected) match = match || test.name == name;
      if (!match) continue;
    }
    if (chosen++ % shards != shard) continue;
    in_shard++;
    if (list) {
      std::printf("%s\n", test.name.c_str());
      continue;
    }
    BenchOptions run_options = options;
    run_options.seed = test.seed;
    Bench bench(test.name, run_options, default_personality());
    wrapper_port_checker(bench);
    try {
      test.body(bench);
    } catch (const Abort &) {
    } catch (const std::exception &e) {
      bench.fail(std::string("exception: ") + e.what());
    }
    const bool ok = bench.errors == 0;
    const bool known = std::find(known_failures.begin(), known_failures.end(), test.name) != known_failures.end();
    std::printf("%s %s (seed 0x%llx, %llu cycles, %llu shifts and %llu captures checked)%s\n",
                ok ? "PASS" : "FAIL", test.name.c_str(), (unsigned long long)test.seed,
                (unsigned long long)bench.cycle, (unsigned long long)bench.pins.shifts_checked,
                (unsigned long long)bench.pins.captures_checked,
                !known ? "" : ok ? " known failure passed, take it off the list" : " known failure");
    std::fflush(stdout);
    if (known) (ok ? known_passed : known_failed)++;
    else (ok ? passed : failed)++;
  }
  if (list) return 0;
  if (shards > 1 && in_shard == 0) {
    std::printf("FAIL shard %u/%u holds none of the %u chosen tests\n", shard, shards, chosen);
    failed++;
  }
  // a known failure that fails leaves the run passing, and one that passes fails it
  if (known_failed + known_passed > 0)
    std::printf("%u passed, %u failed, known failures %u failed and %u passed\n", passed, failed, known_failed,
                known_passed);
  else
    std::printf("%u passed, %u failed\n", passed, failed);
  return failed == 0 && known_passed == 0 && passed + known_failed > 0 ? 0 : 1;
}
