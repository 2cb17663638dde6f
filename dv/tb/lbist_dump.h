#pragma once

#include <cstdint>
#include <fstream>
#include <string>

#include "scan_model.h"
#include "wrapper_model.h"

namespace bfs {

class Bench;

// core 0 of the complex at every clock edge of an LBIST session, for the stuck-at measurement
class LbistDump {
 public:
  LbistDump(const std::string &path, unsigned chains);
  ~LbistDump();

  bool good() const { return out_.good(); }
  void config(const std::string &key, const std::string &value);
  void sample(Bench &bench);
  uint64_t edges = 0;

 private:
  void flush_hold();

  std::ofstream out_;
  unsigned chains_;
  // WIR and bypass flops of wrapper 0, which sit on no chain
  WrapperModel wrapper_;
  std::string side_;
  std::string wir_;
  unsigned hold_scan_enable_ = 0;
  uint64_t hold_count_ = 0;
};

// runs one LBIST session at the top level and records core 0. With one core per seed, seed i
// runs core i alone with the stagger bit set, and seed 0 holds the measured patterns.
int dump_lbist(const char *path, bool one_core_per_seed = false);

}  // namespace bfs
