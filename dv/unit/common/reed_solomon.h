#pragma once

#include <array>
#include <cstdint>
#include <vector>

// systematic RS encoder over GF(2^8) with 0x11D, roots alpha^1 to alpha^2T
class ReedSolomon {
 public:
  explicit ReedSolomon(int nsym) : nsym_(nsym) {
    int value = 1;
    for (int i = 0; i < 255; i++) {
      exp_[i] = static_cast<uint8_t>(value);
      log_[value] = static_cast<uint8_t>(i);
      value <<= 1;
      if (value & 0x100) value ^= 0x11D;
    }
    generator_ = {1};
    for (int root = 1; root <= nsym; root++) {
      std::vector<uint8_t> next(generator_.size() + 1, 0);
      for (size_t i = 0; i < generator_.size(); i++) {
        next[i] ^= generator_[i];
        next[i + 1] ^= multiply(generator_[i], exp_[root % 255]);
      }
      generator_ = next;
    }
  }

  std::vector<uint8_t> encode(const std::vector<uint8_t> &data) const {
    std::vector<uint8_t> remainder(nsym_, 0);
    for (uint8_t byte : data) {
      uint8_t feedback = byte ^ remainder[0];
      for (int i = 0; i < nsym_ - 1; i++) remainder[i] = remainder[i + 1] ^ multiply(feedback, generator_[i + 1]);
      remainder[nsym_ - 1] = multiply(feedback, generator_[nsym_]);
    }
    std::vector<uint8_t> codeword = data;
    codeword.insert(codeword.end(), remainder.begin(), remainder.end());
    return codeword;
  }

 private:
  uint8_t multiply(uint8_t a, uint8_t b) const {
    if (a == 0 || b == 0) return 0;
    return exp_[(log_[a] + log_[b]) % 255];
  }
  int nsym_;
  std::array<uint8_t, 256> exp_{};
  std::array<uint8_t, 256> log_{};
  std::vector<uint8_t> generator_;
};
