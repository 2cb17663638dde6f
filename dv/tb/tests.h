#pragma once

#include <cstdint>
#include <functional>
#include <ostream>
#include <string>
#include <vector>

namespace bfs {

class Bench;

struct TestCase {
  std::string name;
  uint64_t seed;
  std::function<void(Bench &)> body;
  // false for a test that needs its own build point
  bool in_full_run = true;
};

std::vector<TestCase> all_tests();
void add_lbist_tests(std::vector<TestCase> &tests);

// the corrupted records of the record tests, for the reedsolo and galois check
void write_record_faults(std::ostream &out, unsigned rs_t);
// one received record with the model's decision and decoded word
void write_decode(std::ostream &out, unsigned rs_t, const std::vector<uint8_t> &received);

}  // namespace bfs
