#pragma once

#include <cstdint>
#include <deque>
#include <random>

// a program sets its bits only when it completes, so a cut before then loses it
class OtpModel {
 public:
  static constexpr int kWords = 512;
  static constexpr int kProgramLatency = 32;
  static constexpr int kMaxOutstanding = 4;

  uint32_t mem[kWords] = {};
  bool read_error[kWords] = {};
  bool program_error[kWords] = {};
  int read_latency = 8;
  int stall_percent = 0;
  int outstanding_violations = 0;
  int programs_done = 0;

  explicit OtpModel(uint32_t seed) : rng_(seed) {}

  // a cut of the whole chip: pending programs are lost
  void power_cut() {
    pending_.clear();
    last_due_ = 0;
  }

  bool ready() {
    if (stall_percent == 0) return true;
    return static_cast<int>(rng_() % 100) >= stall_percent;
  }

  void accept(uint64_t cycle, bool write, uint16_t addr, uint32_t wdata) {
    Pending entry;
    uint64_t due = cycle + (write ? kProgramLatency : read_latency);
    if (due <= last_due_) due = last_due_ + 1;
    last_due_ = due;
    entry.due = due;
    entry.write = write;
    entry.addr = addr;
    entry.wdata = wdata;
    pending_.push_back(entry);
    if (static_cast<int>(pending_.size()) > kMaxOutstanding) outstanding_violations++;
  }

  // response for this cycle, if one is due
  bool respond(uint64_t cycle, uint32_t &rdata, bool &error) {
    if (pending_.empty() || pending_.front().due > cycle) return false;
    Pending entry = pending_.front();
    pending_.pop_front();
    if (entry.write) {
      error = program_error[entry.addr];
      if (!error) mem[entry.addr] |= entry.wdata;
      rdata = 0;
      programs_done++;
    } else {
      error = read_error[entry.addr];
      rdata = mem[entry.addr];
    }
    return true;
  }

  size_t outstanding() const { return pending_.size(); }

 private:
  struct Pending {
    uint64_t due;
    bool write;
    uint16_t addr;
    uint32_t wdata;
  };
  std::deque<Pending> pending_;
  uint64_t last_due_ = 0;
  std::mt19937 rng_;
};
