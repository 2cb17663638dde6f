#pragma once

#include <cstdint>
#include <functional>
#include <ostream>
#include <string>
#include <vector>

#include "bfs_model.h"

namespace bfs {

class Bench;
struct BenchOptions;

struct TestCase {
  std::string name;
  uint64_t seed;
  std::function<void(Bench &)> body;
  // false for a test that needs its own build point
  bool in_full_run = true;
};

std::vector<TestCase> all_tests();

// shared steps of the test files
bool boot(Bench &b, unsigned lifecycle, const std::function<void(OtpImage &)> &edit = nullptr);
unsigned session_length(const Bench &b);
unsigned scan_level(unsigned mode);
std::vector<TestCase> scramble_tests();

// stall cycles per compressed pattern against the chain length
int measure_keystream_stalls(const BenchOptions &options);

void add_lbist_tests(std::vector<TestCase> &tests);
// tests where two requests, or a request and a reset, meet
void add_corner_tests(std::vector<TestCase> &tests);
// refused challenges, responses ahead of their CMACs and nonces from repeated entropy
void add_auth_tests(std::vector<TestCase> &tests);
// memory BIST and repair
void add_mbist_tests(std::vector<TestCase> &tests);
// memory repair, boot slots and record programming
void add_repair_tests(std::vector<TestCase> &tests);
// PUF enrollment, boot reconstruction and the key port
void add_puf_tests(std::vector<TestCase> &tests);
// PUF device key: key port, boot, aborts, refusals and corrections around enrollment sessions
void add_puf_session_tests(std::vector<TestCase> &tests);
// core wrappers: sessions with mixed instructions, wrapper port faults, aborts in the load
void add_wrapper_tests(std::vector<TestCase> &tests);
// core wrappers: random codes in both banks, sessions of both owners, exits, cuts of the load and port faults
void add_wrapper_random_tests(std::vector<TestCase> &tests);
// power-aware LBIST: budget refusal, aborts and resets in staggered sessions, peaks and times
void add_power_tests(std::vector<TestCase> &tests);
// power-aware LBIST: stagger, skip masks, diagnosis by core, budget check and its refusals
void add_stagger_tests(std::vector<TestCase> &tests);
// a staggered LBIST session of one core per seed that also runs on the synthesized netlist
void add_gate_stagger_tests(std::vector<TestCase> &tests);
// quiesce limits of the requesting bank, refusals that meet a failed WIR check, run commands back to back
void add_transition_repair_tests(std::vector<TestCase> &tests);
// register block and scheduler tests
std::vector<TestCase> apb_tests();

// the corrupted records of the record tests, for the reedsolo and galois check
void write_record_faults(std::ostream &out, unsigned rs_t);
// one received record with the model's decision and decoded word
void write_decode(std::ostream &out, unsigned rs_t, const std::vector<uint8_t> &received);

}  // namespace bfs
