#pragma once

#include <array>
#include <cstdint>
#include <utility>
#include <vector>

#include "bfs_model.h"
#include "complex_model.h"
#include "scan_model.h"

namespace bfs {

constexpr unsigned kLbistSeeds = 16;
constexpr uint64_t kLbistMaxTotal = uint64_t{1} << 20;

// seed table and settings of one run, as the configuration bank holds them
struct LbistPlan {
  unsigned seeds_in_use = 1;
  std::array<uint64_t, kLbistSeeds> seeds{};
  std::array<uint32_t, kLbistSeeds> counts{};
  // cores left out of each seed, bit k for core k
  std::array<unsigned, kLbistSeeds> skip{};
  std::array<uint64_t, kLbistSeeds> signatures{};
  Bits mask;  // a set bit removes its chain from the fold
  unsigned length = 32;
  unsigned dead = 4;
  unsigned gap = 2;
  // stagger bit and the shift edge of each core; no edges means the reset slots
  bool stagger = false;
  std::vector<unsigned> edges;

  static LbistPlan from_bank(const ConfigBank &bank, unsigned num_chains);
  uint64_t total() const;
  unsigned edge(unsigned core, unsigned shift_div) const {
    const unsigned slot = core < edges.size() ? edges[core] : core % shift_div;
    return slot < shift_div ? slot : shift_div - 1;
  }
  // cores that run in seed i
  unsigned cores(unsigned seed, unsigned num_cores) const { return ((1u << num_cores) - 1) & ~skip[seed]; }
  // bank words of the seed table, signatures and mask
  std::vector<std::pair<unsigned, uint32_t>> table_words(unsigned num_chains) const;
};

// the commit check of the seed table
bool seed_table_valid(const ConfigBank &bank);

// the run order of one LBIST session, step by step, on a copy of the core complex
class LbistRun {
 public:
  enum class Next { kShift, kCapture, kDone };

  LbistRun(const ScanConfig &scan, const ComplexModel &core, const LbistPlan &plan);

  Next next() const;
  unsigned seed() const { return seed_; }
  uint64_t pattern() const { return pattern_; }
  unsigned shift_in_pattern() const { return shift_; }
  bool unloading() const { return unloading_; }
  // chain_in of the next shift
  Bits expected_chain_in() const;
  // chain_out the core shows before the next shift
  Bits expected_chain_out() const { return core_.chain_out(); }
  // cores of the current seed, bit k for core k
  unsigned cores() const;
  const LbistPlan &plan() const { return plan_; }

  void shift();
  void capture();
  void run_to_end();

  const ComplexModel &core() const { return core_; }
  ComplexModel &core() { return core_; }
  const std::vector<uint64_t> &signatures() const { return signatures_; }
  uint64_t shifts() const { return shifts_; }
  uint64_t captures() const { return captures_; }

 private:
  void begin_seed(unsigned seed);

  ScanModel scan_;
  ComplexModel core_;
  LbistPlan plan_;
  unsigned seed_ = 0;
  uint64_t pattern_ = 0;
  unsigned shift_ = 0;
  bool unloading_ = false;
  bool in_capture_ = false;
  bool done_ = false;
  uint64_t prpg_ = 0;
  uint64_t misr_ = 0;
  uint64_t shifts_ = 0;
  uint64_t captures_ = 0;
  std::vector<uint64_t> signatures_;
};

struct LbistOutcome {
  std::vector<uint64_t> signatures;
  std::vector<unsigned> failed;
  bool pass = true;
  unsigned first_fail = 0;
  // lbist_fail_cores: the cores that ran in a failed seed
  unsigned fail_cores = 0;
};

// runs the plan from a flushed core complex and compares with the plan's signatures
LbistOutcome lbist_outcome(const ScanConfig &scan, const ComplexModel &flushed, const LbistPlan &plan);

}  // namespace bfs
