#ifndef BFS_VECTOR_CHECK_H
#define BFS_VECTOR_CHECK_H

#include <cstdint>
#include <cstdio>
#include <string>
#include <vector>

// pass and fail counts of a unit test driven by generated vectors
inline int passed = 0;
inline int failed = 0;

inline void check(bool ok, const std::string &what) {
  if (ok) {
    passed++;
  } else {
    failed++;
    std::printf("FAIL %s\n", what.c_str());
  }
}

inline std::vector<uint8_t> from_hex(const std::string &text) {
  std::vector<uint8_t> bytes;
  for (size_t i = 0; i + 1 < text.size(); i += 2) {
    bytes.push_back(static_cast<uint8_t>(std::stoul(text.substr(i, 2), nullptr, 16)));
  }
  return bytes;
}

#endif
