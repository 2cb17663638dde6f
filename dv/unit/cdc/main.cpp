#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vbfs_cdc_handshake_tb.h"
#include "verilated.h"

namespace {

// clock periods in picoseconds
constexpr uint64_t kTckPeriod = 20000;  // 50 MHz
constexpr uint64_t kClkPeriod = 2222;   // 450 MHz

// seeds
constexpr uint64_t seed_back_to_back = 0xB2B0001ull;
constexpr uint64_t seed_random_ratio = 0x4A710000ull;
constexpr uint64_t seed_reset_storm = 0x5E7500ull;
constexpr uint64_t seed_reset_storm_ratios = 0x5E75A7105ull;
constexpr uint64_t seed_no_accept = 0xD15CA4Dull;
constexpr uint64_t seed_replay = 0x4E91A7ull;
constexpr uint64_t seed_first_cycle = 0xF1457ull;

enum class Accept { kAlways, kRandom, kNever };

// one command from the moment the source takes it until the source takes the next
struct Window {
  uint32_t payload = 0;
  bool source_reset = false;
  int destination_resets = 0;
  int delivered = 0;
  int dropped = 0;
  uint32_t delivered_payload = 0;
  long issue_edge = 0;
  bool early = false;
  std::string log;
};

class Crossing {
 public:
  Crossing(VerilatedContext *context, uint64_t src_period, uint64_t dst_period, uint64_t seed)
      : top_(new Vbfs_cdc_handshake_tb{context}),
        rng_(seed),
        src_half_(std::max<uint64_t>(src_period / 2, 1)),
        dst_half_(std::max<uint64_t>(dst_period / 2, 1)) {
    src_next_ = 1 + rng_() % src_half_;
    dst_next_ = 1 + rng_() % dst_half_;
    top_->src_clk = 0;
    top_->dst_clk = 0;
    top_->src_rst_n = 0;
    top_->dst_rst_n = 0;
    top_->src_valid = 0;
    top_->src_payload = 0;
    top_->dst_accept = 1;
    top_->eval();
    run_time(3 * (src_half_ + dst_half_));
    top_->src_rst_n = 1;
    top_->eval();
    run_time(rng_() % (2 * dst_half_ + 1));
    top_->dst_rst_n = 1;
    top_->eval();
  }

  ~Crossing() { top_->final(); }

  // traffic controls
  void set_traffic(bool on, int busy_percent) {
    traffic_ = on;
    busy_percent_ = busy_percent;
  }
  void set_accept(Accept mode) { accept_mode_ = mode; }
  void stop_source_clock() { src_running_ = false; }
  void start_source_clock() {
    src_running_ = true;
    src_next_ = time_ + 1 + rng_() % src_half_;
  }

  void source_reset(bool asserted) {
    if (asserted && !windows_.empty()) windows_.back().source_reset = true;
    note(asserted ? "src reset" : "src release");
    top_->src_rst_n = !asserted;
    if (!asserted && traffic_ && !top_->src_valid) {
      top_->src_valid = 1;
      top_->src_payload = next_payload();
    }
    top_->eval();
  }

  void destination_reset(bool asserted) {
    if (asserted && !windows_.empty()) windows_.back().destination_resets++;
    note(asserted ? "dst reset" : "dst release");
    top_->dst_rst_n = !asserted;
    top_->eval();
  }

  void run_time(uint64_t duration) {
    const uint64_t end = time_ + duration;
    for (;;) {
      const uint64_t src_at = src_running_ ? src_next_ : UINT64_MAX;
      const uint64_t at = std::min(src_at, dst_next_);
      if (at > end) break;
      time_ = at;
      // coincident edges are taken in a random order
      if (src_at == dst_next_) {
        if (rng_() & 1) {
          source_edge();
          destination_edge();
        } else {
          destination_edge();
          source_edge();
        }
      } else if (src_at == at) {
        source_edge();
      } else {
        destination_edge();
      }
    }
    time_ = end;
  }

  void run_source_cycles(uint64_t n) { run_time(2 * src_half_ * n); }
  void run_destination_cycles(uint64_t n) { run_time(2 * dst_half_ * n); }
  uint64_t slow_period() const { return 2 * std::max(src_half_, dst_half_); }
  uint64_t fast_period() const { return 2 * std::min(src_half_, dst_half_); }

  // wait for the source to go idle with traffic off
  bool drain(uint64_t limit_cycles) {
    set_traffic(false, 0);
    for (uint64_t i = 0; i < limit_cycles; ++i) {
      run_time(slow_period());
      if (top_->src_ready && !top_->src_valid) return true;
    }
    return false;
  }

  const std::vector<Window> &windows() const { return windows_; }
  long stray_events() const { return stray_events_; }
  long early_accepts() const { return early_accepts_; }
  Vbfs_cdc_handshake_tb *top() { return top_.get(); }
  std::mt19937_64 &rng() { return rng_; }

 private:
  void source_edge() {
    src_level_ = !src_level_;
    src_next_ += src_half_;
    if (!src_level_) {
      top_->src_clk = 0;
      top_->eval();
      return;
    }
    const bool taken = top_->src_rst_n && top_->src_valid && top_->src_ready;
    if (top_->src_rst_n) {
      src_edges_since_reset_++;
    } else {
      src_edges_since_reset_ = 0;
    }
    top_->src_clk = 1;
    top_->eval();
    if (taken) {
      // the source must wait a full round trip after its own reset
      if (src_edges_since_reset_ <= 2) early_accepts_++;
      Window w;
      w.payload = top_->src_payload;
      w.issue_edge = dst_edges_;
      windows_.push_back(w);
      note("issued");
      top_->src_valid = 0;
    }
    if (top_->src_rst_n && traffic_ && !top_->src_valid &&
        int(rng_() % 100) < busy_percent_) {
      top_->src_valid = 1;
      top_->src_payload = next_payload();
    }
    top_->eval();
  }

  void destination_edge() {
    dst_level_ = !dst_level_;
    dst_next_ += dst_half_;
    if (!dst_level_) {
      top_->dst_clk = 0;
      top_->eval();
      return;
    }
    top_->dst_clk = 1;
    dst_edges_++;
    top_->eval();
    if (top_->dst_valid || top_->dst_dropped) {
      if (windows_.empty()) {
        stray_events_++;
      } else {
        Window &w = windows_.back();
        if (top_->dst_valid) {
          // the request needs two destination edges to pass the synchronizer
          if (dst_edges_ - w.issue_edge < 3) w.early = true;
          w.delivered++;
          w.delivered_payload = top_->dst_payload;
        }
        if (top_->dst_dropped) w.dropped++;
        note(top_->dst_valid ? "delivered" : "dropped");
      }
    }
    switch (accept_mode_) {
      case Accept::kAlways: top_->dst_accept = 1; break;
      case Accept::kNever: top_->dst_accept = 0; break;
      case Accept::kRandom: top_->dst_accept = (rng_() % 100) < 80; break;
    }
    top_->eval();
  }

  void note(const char *what) {
    if (windows_.empty()) return;
    windows_.back().log += " " + std::to_string(time_) + ":" + what;
  }

  uint32_t next_payload() {
    sequence_++;
    return (sequence_ << 12) | uint32_t(rng_() & 0xFFF);
  }

  std::unique_ptr<Vbfs_cdc_handshake_tb> top_;
  std::mt19937_64 rng_;
  uint64_t src_half_;
  uint64_t dst_half_;
  uint64_t src_next_ = 0;
  uint64_t dst_next_ = 0;
  uint64_t time_ = 0;
  bool src_level_ = false;
  bool dst_level_ = false;
  bool src_running_ = true;
  bool traffic_ = false;
  int busy_percent_ = 100;
  Accept accept_mode_ = Accept::kAlways;
  uint32_t sequence_ = 0;
  long src_edges_since_reset_ = 0;
  long stray_events_ = 0;
  long early_accepts_ = 0;
  long dst_edges_ = 0;
  std::vector<Window> windows_;
};

class Checker {
 public:
  void check(bool ok, const std::string &what) {
    if (ok) {
      ++passed_;
    } else {
      ++failed_;
      std::printf("FAIL: %s\n", what.c_str());
    }
  }

  // every command is delivered once, discarded with dst_dropped, or lost to a source reset
  void audit(const Crossing &c, const std::string &name, bool must_deliver) {
    long lost = 0, wrong = 0, duplicated = 0, silent = 0, stray_drops = 0, not_delivered = 0;
    long delivered = 0, dropped = 0, early = 0;
    for (const Window &w : c.windows()) {
      delivered += w.delivered;
      dropped += w.dropped;
      if (w.delivered > 1) duplicated++;
      if (w.early) early++;
      const bool bad = w.delivered > 1 || (w.delivered == 1 && w.delivered_payload != w.payload) ||
                       (w.delivered == 0 && w.dropped == 0 && !w.source_reset) ||
                       (w.dropped > 0 && w.delivered == 1 && w.destination_resets == 0) ||
                       (w.dropped > 1 + w.destination_resets) || w.early;
      if (bad && std::getenv("CDC_DEBUG")) {
        const size_t k = &w - &c.windows()[0];
        for (size_t j = (k > 1 ? k - 2 : 0); j < std::min(c.windows().size(), k + 3); ++j) {
          std::printf("  %s window %08x:%s\n", j == k ? "*" : " ", c.windows()[j].payload,
                      c.windows()[j].log.c_str());
        }
      }
      if (w.delivered == 1 && w.delivered_payload != w.payload) wrong++;
      if (w.delivered == 0 && w.dropped == 0) {
        if (w.source_reset) {
          lost++;
        } else {
          silent++;
        }
      }
      if (w.dropped > 0 && w.delivered == 1 && w.destination_resets == 0) stray_drops++;
      if (w.dropped > 1 + w.destination_resets) stray_drops++;
      if (must_deliver && w.delivered != 1 && !w.source_reset && w.destination_resets == 0) {
        not_delivered++;
      }
    }
    std::printf("%s: %zu commands, %ld delivered, %ld discarded, %ld lost to a source reset\n",
                name.c_str(), c.windows().size(), delivered, dropped, lost);
    check(!c.windows().empty(), name + ": traffic flowed");
    check(duplicated == 0, name + ": no command delivered twice (" + std::to_string(duplicated) +
                               ")");
    check(early == 0, name + ": no delivery sooner than the synchronizer allows (" +
                          std::to_string(early) + ")");
    check(wrong == 0, name + ": delivered payloads match, in order (" + std::to_string(wrong) +
                          " wrong)");
    check(silent == 0, name + ": no command lost without a discard or source reset (" +
                           std::to_string(silent) + ")");
    check(stray_drops == 0,
          name + ": discards only where expected (" + std::to_string(stray_drops) + ")");
    check(c.stray_events() == 0, name + ": no delivery or discard before any command");
    check(c.early_accepts() == 0, name + ": source takes nothing in the first edges after reset");
    if (must_deliver) {
      check(not_delivered == 0, name + ": every command delivered while accepting (" +
                                    std::to_string(not_delivered) + " not)");
    }
  }

  int passed() const { return passed_; }
  int failed() const { return failed_; }

 private:
  int passed_ = 0;
  int failed_ = 0;
};

std::string ratio_name(uint64_t src, uint64_t dst) {
  return "src " + std::to_string(src) + " ps / dst " + std::to_string(dst) + " ps";
}

void back_to_back(VerilatedContext *context, Checker &check, uint64_t src, uint64_t dst) {
  Crossing c(context, src, dst, seed_back_to_back);
  c.set_traffic(true, 100);
  c.run_time(3000 * 12 * std::max(src, dst));
  check.check(c.drain(200), "back-to-back " + ratio_name(src, dst) + ": source returns to idle");
  check.audit(c, "back-to-back " + ratio_name(src, dst), true);
}

void random_ratios(VerilatedContext *context, Checker &check) {
  std::mt19937_64 rng(seed_random_ratio);
  for (int run = 0; run < 12; ++run) {
    const uint64_t src = 1000 + rng() % 30000;
    const uint64_t dst = 1000 + rng() % 30000;
    Crossing c(context, src, dst, rng());
    c.set_traffic(true, 20 + int(rng() % 81));
    c.set_accept(Accept::kRandom);
    c.run_time(600 * 12 * std::max(src, dst));
    const std::string name = "random ratio " + ratio_name(src, dst);
    check.check(c.drain(200), name + ": source returns to idle");
    check.audit(c, name, false);
  }
}

void reset_storm(VerilatedContext *context, Checker &check, uint64_t src, uint64_t dst,
                 uint64_t seed) {
  Crossing c(context, src, dst, seed);
  std::mt19937_64 &rng = c.rng();
  c.set_traffic(true, 100);
  for (int event = 0; event < 400; ++event) {
    c.run_time(rng() % (30 * c.slow_period()));
    const int kind = int(rng() % 3);
    uint64_t width;
    switch (rng() % 3) {
      case 0: width = 1 + rng() % (c.fast_period() / 2); break;
      case 1: width = 1 + rng() % (3 * c.slow_period()); break;
      default: width = 1 + rng() % (10 * c.slow_period()); break;
    }
    if (kind != 1) c.source_reset(true);
    if (kind != 0) c.destination_reset(true);
    c.run_time(width);
    if (kind != 1) c.source_reset(false);
    if (kind != 0) c.destination_reset(false);
  }
  const std::string name = "resets " + ratio_name(src, dst);
  check.check(c.drain(400), name + ": source returns to idle");
  check.audit(c, name, false);
}

void no_accept(VerilatedContext *context, Checker &check, uint64_t src, uint64_t dst) {
  Crossing c(context, src, dst, seed_no_accept);
  c.set_accept(Accept::kNever);
  c.set_traffic(true, 100);
  c.run_time(200 * 12 * std::max(src, dst));
  const std::string name = "not accepting " + ratio_name(src, dst);
  check.check(c.drain(200), name + ": source returns to idle");
  long delivered = 0, dropped = 0;
  for (const Window &w : c.windows()) {
    delivered += w.delivered;
    dropped += w.dropped;
  }
  check.check(!c.windows().empty() && delivered == 0 &&
                  dropped == long(c.windows().size()),
              name + ": every command discarded with dst_dropped (" + std::to_string(dropped) +
                  " of " + std::to_string(c.windows().size()) + ")");
}

// a request delivered, the source clock stopped, the destination reset and back
void replay(VerilatedContext *context, Checker &check, uint64_t src, uint64_t dst) {
  const std::string name = "replay " + ratio_name(src, dst);
  Crossing c(context, src, dst, seed_replay);
  c.set_traffic(true, 100);
  for (int i = 0; i < 100000 && (c.windows().empty() || c.windows().back().delivered == 0); ++i) {
    c.run_time(c.fast_period() / 2);
  }
  c.set_traffic(false, 0);
  c.stop_source_clock();
  check.check(c.windows().size() == 1 && c.windows()[0].delivered == 1,
              name + ": first request delivered");
  c.run_destination_cycles(5);
  c.destination_reset(true);
  c.run_destination_cycles(3);
  c.destination_reset(false);
  c.set_accept(Accept::kAlways);
  c.run_destination_cycles(500);
  check.check(c.windows()[0].delivered == 1, name + ": the old request is not delivered again");
  check.check(c.windows()[0].dropped == 1, name + ": the request found high is discarded");

  c.start_source_clock();
  check.check(c.drain(200), name + ": source finishes the handshake once its clock runs");
  c.set_traffic(true, 100);
  for (int i = 0; i < 100000 && c.windows().size() < 2; ++i) c.run_time(c.fast_period() / 2);
  check.check(c.drain(200), name + ": next command completes");
  check.check(c.windows().size() == 2 && c.windows()[1].delivered == 1 &&
                  c.windows()[1].dropped == 0,
              name + ": next command delivered once");
  check.audit(c, name, false);
}

// source presents a command in the first cycle after each reset
void first_cycle(VerilatedContext *context, Checker &check, uint64_t src, uint64_t dst) {
  const std::string name = "first cycle after reset " + ratio_name(src, dst);
  Crossing c(context, src, dst, seed_first_cycle);
  c.set_traffic(true, 100);
  for (int round = 0; round < 50; ++round) {
    c.run_time(c.rng()() % (20 * c.slow_period()));
    c.source_reset(true);
    c.run_time(1 + c.rng()() % (2 * c.slow_period()));
    c.source_reset(false);
    c.run_time(c.rng()() % (20 * c.slow_period()));
    c.destination_reset(true);
    c.run_time(1 + c.rng()() % (2 * c.slow_period()));
    c.destination_reset(false);
  }
  check.check(c.drain(400), name + ": source returns to idle");
  check.audit(c, name, false);
}

}  // namespace

int main(int argc, char **argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  context->fatalOnError(false);
  Checker check;

  back_to_back(context.get(), check, kTckPeriod, kClkPeriod);
  back_to_back(context.get(), check, kClkPeriod, kTckPeriod);
  back_to_back(context.get(), check, kClkPeriod, kClkPeriod);
  random_ratios(context.get(), check);
  reset_storm(context.get(), check, kTckPeriod, kClkPeriod, seed_reset_storm);
  reset_storm(context.get(), check, kClkPeriod, kTckPeriod, seed_reset_storm + 1);
  reset_storm(context.get(), check, 7000, 6400, seed_reset_storm + 2);
  std::mt19937_64 storm_ratios(seed_reset_storm_ratios);
  for (int run = 0; run < 24; ++run) {
    const uint64_t src = 1000 + storm_ratios() % 30000;
    const uint64_t dst = 1000 + storm_ratios() % 30000;
    reset_storm(context.get(), check, src, dst, storm_ratios());
  }
  no_accept(context.get(), check, kTckPeriod, kClkPeriod);
  no_accept(context.get(), check, kClkPeriod, kTckPeriod);
  replay(context.get(), check, kTckPeriod, kClkPeriod);
  replay(context.get(), check, kClkPeriod, kTckPeriod);
  first_cycle(context.get(), check, kTckPeriod, kClkPeriod);
  first_cycle(context.get(), check, kClkPeriod, kTckPeriod);

  check.check(!context->gotError(), "no assertion failed");
  std::printf("%d passed, %d failed\n", check.passed(), check.failed());
  return check.failed() ? 1 : 0;
}
