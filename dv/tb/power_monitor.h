#pragma once

#include <array>
#include <cstdint>
#include <deque>
#include <map>
#include <string>
#include <vector>

namespace bfs {

class Bench;

// the power fields of one configuration bank as a test wrote them, with the budget rules
struct PowerBank {
  static constexpr unsigned kMaxCores = 8;
  static constexpr unsigned kSeeds = 16;

  PowerBank(unsigned num_cores = 4, unsigned shift_div = 4);
  void reset();
  // one bank word with its byte strobes; words outside the power fields are ignored
  void write(unsigned word, uint32_t data, unsigned strobe = 0xF);
  // read-back of the weight, slot and budget words, and the stagger bit of MODE
  uint32_t read(unsigned word) const;

  unsigned all_cores() const { return (1u << num_cores) - 1; }
  unsigned edge(unsigned core) const;
  unsigned total() const { return weight_sum(all_cores()); }
  unsigned weight_sum(unsigned cores) const;
  // largest load of one shift edge with the given cores on their own edges
  unsigned staggered_peak(unsigned cores) const;
  bool flush_staggered() const { return stagger || budget < total(); }
  unsigned flush_peak() const { return flush_staggered() ? staggered_peak(all_cores()) : total(); }
  unsigned seed_cores(unsigned seed) const { return all_cores() & ~skip[seed]; }
  unsigned seed_peak(unsigned seed) const;
  // the commit check of the budget, for a seed count S of 1 to 16
  bool budget_accepts() const;

  unsigned num_cores;
  unsigned shift_div;
  bool stagger = false;
  unsigned seeds_in_use = 1;
  unsigned budget = 0x7FF;
  std::array<unsigned, kMaxCores> weights{};
  std::array<unsigned, kMaxCores> slots{};
  std::array<unsigned, kSeeds> skip{};
};

// Load of every clk edge from the per-core clock enables and the weights of the bank the test
// wrote: the sum of the weights of the cores with any enable bit high. A watched transition is
// checked edge by edge from its entry flush until the core is back in mission.
class PowerMonitor {
 public:
  enum State { kIdle, kBoot, kWaiting, kEntryFlush, kSession, kAbortFlush };

  struct Peak {
    unsigned load = 0;
    unsigned cores = 0;
    uint64_t cycle = 0;
    uint64_t edges = 0;
  };
  struct CoreShifts {
    uint64_t count = 0;
    uint64_t first = 0;
    uint64_t last = 0;
    uint64_t min_gap = ~uint64_t(0);
    uint64_t max_gap = 0;
  };
  // zero shifts of each core in one flush
  struct FlushShape {
    std::vector<CoreShifts> cores;
    // first and last zero shift of any core
    uint64_t first = 0;
    uint64_t last = 0;
    void add(unsigned core, uint64_t cycle);
    uint64_t shifts() const;
  };
  struct Pulse {
    uint64_t cycle = 0;
    unsigned cores = 0;
    unsigned groups = 0;
  };
  // cycles with core_scan_enable low inside a session, and their pulses
  struct CapturePhase {
    uint64_t start = 0;
    uint64_t end = 0;
    bool complete = false;
    std::vector<Pulse> pulses;
  };
  struct Window {
    std::string label;
    PowerBank bank;
    bool accepted = false;
    unsigned limit = 0;
    std::map<std::string, Peak> peaks;
    FlushShape entry_flush;
    FlushShape abort_flush;
    FlushShape trailing;
    std::vector<CapturePhase> captures;
    uint64_t entry_start = 0;
    uint64_t session_start = 0;
    uint64_t mission_cycle = 0;
    // every core had finished its entry flush and no pattern had run when the abort came
    bool flushed_at_abort = false;
    bool ended = false;
    unsigned violations = 0;
  };

  PowerBank tap;
  PowerBank cpu;
  std::deque<Window> windows;
  Peak boot_peak;
  FlushShape boot_flush;

  void configure(unsigned num_cores, unsigned shift_div, unsigned flush_length);
  void tap_write(unsigned word, uint32_t data) { tap.write(word, data); }

  // The next transition: its entry flush is decided by the bank, and accepted tells that the
  // commit takes the bank into an LBIST session, whose every edge is then held to the budget.
  // Called inside a session, the session keeps its limit until the new entry flush starts.
  Window &watch(const PowerBank &bank, bool accepted, const std::string &label);
  // the abort reaches the system side now
  void abort();
  Window &window() { return windows.back(); }
  State state() const { return state_; }
  static const char *state_name(State state);

  // problems with a flush whose cores shift on their own edges, an empty text when none
  // every_core false: cores that had finished before an abort may be left out
  static std::string staggered_shape(const FlushShape &shape, const PowerBank &bank, uint64_t count,
                                     bool every_core = true);
  // problems with a flush of every core on every cycle
  static std::string full_rate_shape(const FlushShape &shape, unsigned num_cores, uint64_t count);

  void sample(Bench &bench);

 private:
  static void merge(Peak &into, const Peak &from);
  void record(Window &w, const std::string &phase, unsigned load, unsigned cores, uint64_t cycle);
  void check(Bench &bench, Window &w, const std::string &phase, unsigned load, unsigned limit, uint64_t enables);
  void end_capture(Window &w, bool complete, uint64_t cycle);

  State state_ = kIdle;
  unsigned num_cores_ = 4;
  unsigned shift_div_ = 4;
  unsigned flush_length_ = 0;
  // limit of a session that runs until a new entry flush starts
  unsigned waiting_limit_ = 0;
  bool waiting_checked_ = false;
  size_t waiting_window_ = 0;
  bool watch_after_boot_ = false;
  bool in_capture_ = false;
  bool shifted_ = false;
  Peak trailing_peak_;
  unsigned reported_ = 0;
};

}  // namespace bfs
