#pragma once

#include <cstdint>
#include <memory>
#include <set>
#include <vector>

#include "bfs_model.h"
#include "scan_model.h"

namespace bfs {

class Bench;

struct PatternTiming {
  bool compressed = true;
  unsigned ticks = 0;
  uint64_t first_strobe = 0;
  uint64_t last_strobe = 0;
  // cycles inside the pattern in which a due tick was withheld
  uint64_t stall_cycles = 0;
};

// The tester at the scan pins. It computes the session key of each grant
// from the nonce it captured, encrypts its own plain scan-in data and
// decrypts scan-out with its own keystream.
class ScanTester {
 public:
  // a tester holding a wrong scan key
  bool wrong_scan_key = false;
  // pin mismatches are counted per pattern instead of failing the test
  bool count_mismatches = false;

  // once per cycle after the clock edge
  void drive(Bench &b, bool strobed);

  bool keyed() const { return session_ && session_->keyed(); }
  ScrambleSession &session() { return *session_; }
  uint64_t grants() const { return grants_; }
  const AesKey &key() const { return session_->key(); }

  // one strobed tick as the checker sees it
  Bits decrypt_in(const Bits &pins) const;
  Bits decrypt_out(const Bits &pins) const;

  // timing of every pattern since the last grant
  std::vector<PatternTiming> timing;
  void pattern_started(bool compressed, uint64_t cycle);
  void ticked(uint64_t cycle);
  void withheld();
  uint64_t stall_cycles = 0;

  // patterns under a wrong key that showed a mismatch, and the patterns checked
  std::set<uint64_t> mismatched_patterns;
  std::set<uint64_t> checked_patterns;
  uint64_t mismatched_ticks = 0;

 private:
  void start(Bench &b);

  std::unique_ptr<ScrambleSession> session_;
  Bits plain_;
  bool granted_ = false;
  uint64_t grants_ = 0;
};

}  // namespace bfs
