#ifndef BFS_UNIT_SUITE_H
#define BFS_UNIT_SUITE_H

#include <cstdio>
#include <functional>
#include <stdexcept>
#include <string>

#include "verilated.h"

struct CycleBudgetExceeded : std::runtime_error {
  using std::runtime_error::runtime_error;
};

// runs each test on a fresh bench; a failed assertion of the design counts against the test
template <typename Bench>
struct Suite {
  VerilatedContext* context;
  int passed = 0;
  int failed = 0;

  void run(const std::string& name, const std::function<bool(Bench&)>& body) {
    Bench bench(context);
    context->gotError(false);
    bool ok = false;
    try {
      ok = body(bench) && bench.errors() == 0;
    } catch (const CycleBudgetExceeded& stop) {
      std::printf("  %s\n", stop.what());
    }
    if (context->gotError()) {
      std::printf("  assertion failed in the design\n");
      ok = false;
    }
    std::printf("%-48s %s\n", name.c_str(), ok ? "pass" : "FAIL");
    ok ? passed++ : failed++;
  }
};

template <typename Bench>
bool expect(Bench& b, bool cond, const std::string& what) {
  if (!cond) b.error("expected " + what);
  return cond;
}

#endif
