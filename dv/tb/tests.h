#pragma once

#include <cstdint>
#include <functional>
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

}  // namespace bfs
