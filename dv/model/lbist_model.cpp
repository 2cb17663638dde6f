#include "lbist_model.h"

#include <stdexcept>

namespace bfs {

LbistPlan LbistPlan::from_bank(const ConfigBank &bank, unsigned num_chains) {
  LbistPlan plan;
  plan.seeds_in_use = bank.read(kCfgLbist) & 0x1F;
  for (unsigned i = 0; i < kLbistSeeds; i++) {
    plan.seeds[i] = uint64_t(bank.read(kCfgSeedBase + 2 * i + 1)) << 32 | bank.read(kCfgSeedBase + 2 * i);
    plan.counts[i] = bank.read(kCfgCountBase + i) & kCountMask;
    plan.skip[i] = bank.skip(i);
    plan.signatures[i] =
        uint64_t(bank.read(kCfgSignatureBase + 2 * i + 1)) << 32 | bank.read(kCfgSignatureBase + 2 * i);
  }
  plan.mask.assign(num_chains, 0);
  for (unsigned j = 0; j < num_chains; j++) plan.mask[j] = (bank.read(kCfgMaskBase + j / 32) >> (j % 32)) & 1;
  plan.length = bank.chain_length();
  plan.dead = bank.dead_cycles();
  plan.gap = bank.group_gap();
  plan.stagger = bank.stagger();
  for (unsigned k = 0; k < bank.config.num_cores; k++) plan.edges.push_back(bank.edge(k));
  return plan;
}

uint64_t LbistPlan::total() const {
  uint64_t sum = 0;
  for (unsigned i = 0; i < seeds_in_use && i < kLbistSeeds; i++) sum += counts[i];
  return sum;
}

std::vector<std::pair<unsigned, uint32_t>> LbistPlan::table_words(unsigned num_chains) const {
  std::vector<std::pair<unsigned, uint32_t>> words;
  words.push_back({kCfgLbist, seeds_in_use});
  for (unsigned i = 0; i < kLbistSeeds; i++) {
    if (i >= seeds_in_use && !seeds[i] && !counts[i] && !skip[i] && !signatures[i]) continue;
    words.push_back({kCfgSeedBase + 2 * i, uint32_t(seeds[i])});
    words.push_back({kCfgSeedBase + 2 * i + 1, uint32_t(seeds[i] >> 32)});
    words.push_back({kCfgCountBase + i, (counts[i] & kCountMask) | skip[i] << kSkipShift});
    words.push_back({kCfgSignatureBase + 2 * i, uint32_t(signatures[i])});
    words.push_back({kCfgSignatureBase + 2 * i + 1, uint32_t(signatures[i] >> 32)});
  }
  for (unsigned w = 0; w < (num_chains + 31) / 32; w++) {
    uint32_t word = 0;
    for (unsigned b = 0; b < 32; b++) {
      const unsigned j = 32 * w + b;
      if (j < mask.size() && mask[j]) word |= uint32_t{1} << b;
    }
    words.push_back({kCfgMaskBase + w, word});
  }
  return words;
}

bool seed_table_valid(const ConfigBank &bank) {
  const LbistPlan plan = LbistPlan::from_bank(bank, bank.config.num_chains);
  if (plan.seeds_in_use < 1 || plan.seeds_in_use > kLbistSeeds) return false;
  const uint64_t total = plan.total();
  if (total == 0 || total > kLbistMaxTotal) return false;
  for (unsigned i = 0; i < plan.seeds_in_use; i++)
    if (plan.seeds[i] == 0) return false;
  return true;
}

LbistRun::LbistRun(const ScanConfig &scan, const ComplexModel &core, const LbistPlan &plan)
    : scan_(scan), core_(core), plan_(plan) {
  if (plan_.length == 0) throw std::invalid_argument("LBIST run with a chain length of zero");
  if (plan_.mask.size() != scan.num_chains) plan_.mask.resize(scan.num_chains, 0);
  begin_seed(0);
}

void LbistRun::begin_seed(unsigned seed) {
  seed_ = seed;
  if (seed_ >= plan_.seeds_in_use) {
    done_ = true;
    return;
  }
  prpg_ = plan_.seeds[seed_];
  misr_ = 0;
  pattern_ = 0;
  shift_ = 0;
  in_capture_ = false;
  unloading_ = plan_.counts[seed_] == 0;
}

LbistRun::Next LbistRun::next() const {
  if (done_) return Next::kDone;
  return in_capture_ ? Next::kCapture : Next::kShift;
}

unsigned LbistRun::cores() const {
  return done_ ? 0 : plan_.cores(seed_, core_.num_cores());
}

Bits LbistRun::expected_chain_in() const {
  if (unloading_) return Bits(scan_.num_chains(), 0);
  return scan_.phase_shift(prpg_);
}

void LbistRun::shift() {
  if (next() != Next::kShift) throw std::logic_error("LBIST model asked to shift out of order");
  // chains of the cores left out of the seed leave the fold as masked chains
  const unsigned running = cores();
  Bits mask = plan_.mask;
  for (unsigned j = 0; j < mask.size(); j++)
    if (!((running >> (j / core_.chains_per_core())) & 1)) mask[j] = 1;
  misr_ = ScanModel::misr_fold(misr_, core_.chain_out(), mask);
  core_.shift(expected_chain_in(), running);
  if (!unloading_) prpg_ = ScanModel::prpg_step(prpg_);
  shifts_++;
  if (++shift_ < plan_.length) return;
  shift_ = 0;
  if (!unloading_) {
    in_capture_ = true;
    return;
  }
  signatures_.push_back(misr_);
  begin_seed(seed_ + 1);
}

void LbistRun::capture() {
  if (next() != Next::kCapture) throw std::logic_error("LBIST model asked to capture out of order");
  // launch and capture pulse of each group in turn, core by core under stagger
  const unsigned running = cores();
  if (plan_.stagger) {
    for (unsigned k = 0; k < core_.num_cores(); k++) {
      if (!((running >> k) & 1)) continue;
      for (unsigned g = 0; g < ComplexModel::kGroups; g++) {
        core_.pulse(1u << g, 1u << k);
        core_.pulse(1u << g, 1u << k);
      }
    }
  } else {
    for (unsigned g = 0; g < ComplexModel::kGroups; g++) {
      core_.pulse(1u << g, running);
      core_.pulse(1u << g, running);
    }
  }
  captures_++;
  in_capture_ = false;
  if (++pattern_ >= plan_.counts[seed_]) unloading_ = true;
}

void LbistRun::run_to_end() {
  while (next() != Next::kDone) {
    if (next() == Next::kShift)
      shift();
    else
      capture();
  }
}

LbistOutcome lbist_outcome(const ScanConfig &scan, const ComplexModel &flushed, const LbistPlan &plan) {
  LbistRun run(scan, flushed, plan);
  run.run_to_end();
  LbistOutcome outcome;
  outcome.signatures = run.signatures();
  for (unsigned i = 0; i < outcome.signatures.size(); i++) {
    if (outcome.signatures[i] == plan.signatures[i]) continue;
    if (outcome.failed.empty()) outcome.first_fail = i;
    outcome.failed.push_back(i);
    outcome.fail_cores |= plan.cores(i, flushed.num_cores());
  }
  outcome.pass = outcome.failed.empty();
  return outcome;
}

}  // namespace bfs
