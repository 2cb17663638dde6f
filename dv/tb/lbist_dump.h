#pragma once

#include <cstdint>
#include <fstream>
#include <string>

#include "scan_model.h"

namespace bfs {

class Bench;

// core inputs at every clock edge of an LBIST session, for the stuck-at measurement
class LbistDump {
 public:
  explicit LbistDump(const std::string &path);
  ~LbistDump();

  bool good() const { return out_.good(); }
  void config(const std::string &key, const std::string &value);
  void sample(Bench &bench);
  uint64_t edges = 0;

 private:
  void flush_hold();

  std::ofstream out_;
  std::string side_;
  unsigned hold_scan_enable_ = 0;
  uint64_t hold_count_ = 0;
};

// runs one LBIST session at the top level and records it
int dump_lbist(const char *path);

}  // namespace bfs
