// Memory BIST engine against behavioural collars written in this harness. Expected
// march orders and fail logs come from a reference written from the memory BIST
// section of the interface specification, never from the engine.

#include <algorithm>
#include <array>
#include <cstdint>
#include <cstdio>
#include <memory>
#include <random>
#include <sstream>
#include <string>
#include <vector>

#include "Vbfs_mbist_tb.h"
#include "verilated.h"
#include "../common/unit_suite.h"
#include "mbist_reference.h"

#ifndef TB_MEMS
#error "TB_MEMS must be defined"
#endif
#ifndef TB_STAGES
#error "TB_STAGES must be defined"
#endif
#ifndef TB_SPARES
#error "TB_SPARES must be defined"
#endif
#ifndef TB_ADDR_BITS
#error "TB_ADDR_BITS must be defined"
#endif
#ifndef TB_REAL_COLLARS
#error "TB_REAL_COLLARS must be defined"
#endif

namespace {

using namespace mbist_reference;

constexpr unsigned kMems = TB_MEMS;
constexpr unsigned kStages = TB_STAGES;
constexpr unsigned kSpares = TB_SPARES;
constexpr uint64_t kAddrBitsPacked = TB_ADDR_BITS;
constexpr unsigned kFailLatency = 2 * kStages + 2;
constexpr unsigned kSettleLatency = 2 * kStages + 6;
constexpr bool kRealCollars = TB_REAL_COLLARS;
constexpr unsigned kModeMbist = 5;
constexpr unsigned kModeLbist = 2;
constexpr unsigned kHistory = 64;

constexpr uint64_t seed_mission_data = 0x3b15'7000'da7a'0001ULL;

enum Op { kOpNone = 0, kOpWrite = 1, kOpRead = 2 };
enum Run { kRunPlain = 0, kRunAnalysis = 1, kRunVerify = 2 };
enum Step { kStepNone = 0, kStepLoad = 1, kStepApply = 2, kStepCommit = 3, kStepRevert = 4 };
enum Outcome { kOutcomeNone = 0, kOutcomePass = 1, kOutcomeRepaired = 2, kOutcomeFail = 3 };

unsigned addr_bits(unsigned m) { return (kAddrBitsPacked >> (5 * m)) & 31; }
unsigned depth(unsigned m) { return 1u << addr_bits(m); }
// the widths and column multiplexers that the testbench gives its memories
unsigned width(unsigned m) { return std::array<unsigned, 4>{32, 64, 16, 8}[m % 4]; }
unsigned col_mux(unsigned m) { return std::array<unsigned, 4>{8, 4, 4, 8}[m % 4]; }
uint64_t word_mask(unsigned m) { return width(m) == 64 ? ~0ULL : (1ULL << width(m)) - 1; }
unsigned all_memories() { return (1u << kMems) - 1; }
Shape shape(unsigned m) { return Shape{addr_bits(m), width(m), col_mux(m)}; }

std::vector<Shape> shapes() {
  std::vector<Shape> v;
  for (unsigned m = 0; m < kMems; ++m) v.push_back(shape(m));
  return v;
}

unsigned range_bits(unsigned memories) {
  unsigned bits = 0;
  for (unsigned m = 0; m < kMems; ++m)
    if ((memories >> m) & 1) bits = std::max(bits, addr_bits(m));
  return bits;
}

// ---- collar stand-in, written from the redundancy analysis rules ----

struct Entry {
  bool valid = false;
  bool retired = false;
  unsigned row = 0;
  bool operator==(const Entry& o) const { return valid == o.valid && retired == o.retired && row == o.row; }
};

enum SpareState { kFree, kNew, kCommitted, kRetired };

struct Cmd {
  unsigned select, op, addr, background, invert, run, step, step_mask, chain;
};

struct Ret {
  bool fail = false, multi = false;
  unsigned bit = 0;
  bool unrepairable = false, spare_free = false, pending = false, verify_failed = false;
};

struct SpareStuck {
  unsigned spare, column, bit, value;
};

struct Collar {
  unsigned index = 0;
  bool select = false;
  std::vector<uint64_t> words;
  std::vector<std::vector<uint64_t>> spare;
  std::vector<Entry> live, saved;
  std::vector<SpareState> state;
  std::vector<unsigned> row;
  bool unrepairable = false;
  bool verify_failed = false;
  std::vector<Stuck> stuck;
  std::vector<SpareStuck> spare_stuck;
  long transient_read = -1;
  int verify_flip_row = -1;
  long reads = 0;
  unsigned ops_without_select = 0;

  explicit Collar(unsigned m, std::mt19937_64& rng)
      : index(m), words(depth(m)), spare(kSpares, std::vector<uint64_t>(col_mux(m))), live(kSpares),
        saved(kSpares), state(kSpares, kFree), row(kSpares, 0) {
    for (auto& w : words) w = rng() & word_mask(m);
  }

  void reset() {
    select = false;
    live.assign(kSpares, Entry{});
    saved.assign(kSpares, Entry{});
    state.assign(kSpares, kFree);
    unrepairable = false;
    verify_failed = false;
  }

  Ret status() const {
    Ret r;
    r.unrepairable = unrepairable;
    r.verify_failed = verify_failed;
    for (unsigned k = 0; k < kSpares; ++k) {
      r.pending |= state[k] == kNew;
      r.spare_free |= state[k] == kFree;
    }
    return r;
  }

  void table_from_live() {
    for (unsigned k = 0; k < kSpares; ++k) {
      state[k] = live[k].retired ? kRetired : live[k].valid ? kCommitted : kFree;
      row[k] = live[k].row;
    }
    unrepairable = false;
    verify_failed = false;
  }

  int allocate(unsigned r) {
    for (unsigned k = 0; k < kSpares; ++k) {
      if (state[k] == kFree) {
        state[k] = kNew;
        row[k] = r;
        return int(k);
      }
    }
    unrepairable = true;
    return -1;
  }

  void analysis_fail(unsigned r) {
    for (unsigned k = 0; k < kSpares; ++k)
      if (state[k] == kNew && row[k] == r) return;
    for (unsigned k = 0; k < kSpares; ++k) {
      if (state[k] == kCommitted && row[k] == r) {
        state[k] = kRetired;
        break;
      }
    }
    allocate(r);
  }

  void verify_fail(unsigned r) {
    for (unsigned k = 0; k < kSpares; ++k)
      if ((state[k] == kNew || state[k] == kCommitted) && row[k] == r) state[k] = kRetired;
    verify_failed = true;
  }

  int spare_of(unsigned addr) const {
    const unsigned r = addr / col_mux(index);
    for (unsigned k = 0; k < kSpares; ++k)
      if (live[k].valid && !live[k].retired && live[k].row == r) return int(k);
    return -1;
  }

  uint64_t read_word(unsigned addr) const {
    const int k = spare_of(addr);
    if (k < 0) return apply_stuck(stuck, index, addr, words[addr]);
    uint64_t w = spare[k][addr % col_mux(index)];
    for (const SpareStuck& s : spare_stuck)
      if (s.spare == unsigned(k) && s.column == addr % col_mux(index))
        w = (w & ~(1ULL << s.bit)) | (uint64_t(s.value) << s.bit);
    return w;
  }

  void write_word(unsigned addr, uint64_t value) {
    const int k = spare_of(addr);
    if (k < 0) words[addr] = value;
    else spare[k][addr % col_mux(index)] = value;
  }

  // one command as it reaches the collar; the operation uses the select registered before it
  Ret apply(const Cmd& cmd) {
    Ret r;
    const bool selected_now = (cmd.select >> index) & 1;
    if (cmd.op != kOpNone && selected_now && !select) ops_without_select++;
    if (cmd.op != kOpNone && select && cmd.addr < depth(index)) {
      const uint64_t expected = background_word(shape(index), cmd.background, cmd.addr, cmd.invert);
      if (cmd.op == kOpWrite) {
        write_word(cmd.addr, expected);
      } else {
        uint64_t got = read_word(cmd.addr);
        if (reads == transient_read) got ^= 1;
        if (cmd.run == kRunVerify && int(cmd.addr / col_mux(index)) == verify_flip_row) got ^= 1;
        reads++;
        const uint64_t diff = got ^ expected;
        if (diff) {
          r.fail = true;
          r.bit = lowest_bit(diff);
          r.multi = ones(diff) > 1;
          const unsigned physical_row = cmd.addr / col_mux(index);
          if (cmd.run == kRunAnalysis) analysis_fail(physical_row);
          if (cmd.run == kRunVerify) verify_fail(physical_row);
        }
      }
    }
    select = selected_now;
    if ((cmd.step_mask >> index) & 1) {
      switch (cmd.step) {
        case kStepLoad:
          saved = live;
          table_from_live();
          break;
        case kStepApply:
          for (unsigned k = 0; k < kSpares; ++k) {
            live[k] = Entry{};
            if (state[k] == kNew || state[k] == kCommitted) live[k] = Entry{true, false, row[k]};
            if (state[k] == kRetired) live[k] = Entry{false, true, row[k]};
          }
          verify_failed = false;
          break;
        case kStepCommit:
          for (auto& s : state)
            if (s == kNew) s = kCommitted;
          saved = live;
          break;
        case kStepRevert:
          live = saved;
          table_from_live();
          break;
        default: break;
      }
    }
    return r;
  }
};

// ---- bench ----

struct Session {
  unsigned algorithm = kMarchCMinus;
  unsigned backgrounds = 1;
  unsigned memories = 0;
  bool repair = false;
  bool program = false;
  std::vector<Element> table;
};

uint32_t mbist_word(const Session& s) {
  return (s.algorithm & 3) | ((s.backgrounds & 15) << 4) | ((s.memories & 0xFF) << 8) | (uint32_t(s.repair) << 16) |
         (uint32_t(s.program) << 17) | (uint32_t(s.table.size()) << 24);
}

uint32_t element_word(const Element& e) {
  uint32_t w = uint32_t(e.ops.size()) | (uint32_t(e.down) << 3);
  for (unsigned k = 0; k < e.ops.size(); ++k) w |= e.ops[k] << (4 + 2 * k);
  return w;
}

std::vector<Element> elements_of(const Session& s) {
  return s.algorithm == kProgrammed ? s.table : builtin(s.algorithm);
}

struct Record {
  uint64_t cycle;
  Cmd cmd;
};

class Bench {
 public:
  explicit Bench(VerilatedContext* context) : top_(new Vbfs_mbist_tb{context}), rng_(seed_mission_data) {
    for (unsigned m = 0; m < kMems; ++m) collars_.emplace_back(m, rng_);
    history_.fill({});
  }

  Vbfs_mbist_tb* top() { return top_.get(); }
  uint64_t cycle() const { return cycle_; }
  int errors() const { return errors_; }
  void error(const std::string& what) {
    if (errors_ < 20) std::printf("  error at cycle %llu: %s\n", (unsigned long long)cycle_, what.c_str());
    errors_++;
  }

  Collar& collar(unsigned m) { return collars_[m]; }

  // live repair register of a memory, from the stand-in or from the testbench memories
  std::vector<Entry> live(unsigned m) const {
    if (!kRealCollars) return collars_[m].live;
    std::vector<Entry> v(kSpares);
    for (unsigned k = 0; k < kSpares; ++k) {
      const unsigned bit = (2 * m + k) * 16;
      const uint32_t entry = (top_->repair_view_o[bit / 32] >> (bit % 32)) & 0xFFFF;
      v[k] = Entry{((entry >> 15) & 1) != 0, ((entry >> 14) & 1) != 0, entry & 0x3FFF};
    }
    return v;
  }

  // the faults of the stand-in collars, written into the testbench memories
  void program_faults() {
    auto* t = top_.get();
    t->fault_clear_i = 1;
    for (unsigned m = 0; m < kMems; ++m) {
      t->fault_mem_i = m;
      step();
    }
    t->fault_clear_i = 0;
    for (unsigned m = 0; m < kMems; ++m) {
      unsigned slot = 0;
      auto write = [&](bool spare, unsigned row, unsigned column, unsigned bit, unsigned value) {
        t->fault_mem_i = m;
        t->fault_index_i = slot++;
        t->fault_kind_i = 1;
        t->fault_spare_i = spare;
        t->fault_row_i = row;
        t->fault_column_i = column;
        t->fault_bit_i = bit;
        t->fault_value_i = value;
        t->fault_write_i = 1;
        step();
        t->fault_write_i = 0;
      };
      for (const Stuck& st : collars_[m].stuck) {
        if (st.mem != m) continue;
        if (st.addr < 0) error("a fault on every word cannot be placed in the testbench memories");
        else write(false, unsigned(st.addr) / col_mux(m), unsigned(st.addr) % col_mux(m), st.bit, st.value);
      }
      for (const SpareStuck& st : collars_[m].spare_stuck) write(true, st.spare, st.column, st.bit, st.value);
    }
  }

  Cmd command() const {
    const auto* t = top_.get();
    return Cmd{t->cmd_select_o, t->cmd_op_o,   t->cmd_addr_o,      t->cmd_background_o, t->cmd_invert_o,
               t->cmd_run_o,    t->cmd_step_o, t->cmd_step_mask_o, t->cmd_chain_o};
  }

  void step() {
    auto* t = top_.get();
    if (cycle_ >= budget_) throw CycleBudgetExceeded("cycle budget of " + std::to_string(budget_) + " exceeded");

    if (!kRealCollars) drive_returns();
    t->program_done_i = (program_due_ == cycle_);
    t->clk = 0;
    t->eval();

    // the command of this cycle reaches every collar
    const Cmd cmd = command();
    if (!t->rst_n && (cmd.select || cmd.op || cmd.step || cmd.step_mask || cmd.chain)) error("command in reset");
    if (cmd.chain) error("chain fields set by the engine");
    if (cmd.op != kOpNone && cmd.select != session_.memories) error("operation without the session's selects");
    if (stopped_) {
      if (cmd.op != kOpNone || cmd.select) error("operation or select after the stop");
      if (cmd.step != kStepNone) {
        steps_after_stop_++;
        revert_mask_after_stop_ |= cmd.step == kStepRevert ? cmd.step_mask : 0;
        if (cmd.step != kStepRevert) error("step other than revert after the stop");
      }
    }
    if (cmd.op != kOpNone || cmd.step != kStepNone) records_.push_back({cycle_, cmd});
    if (cmd.select && first_select_ == ~0ULL) first_select_ = cycle_;
    if (cmd.select) last_select_ = cycle_;
    // collars lose their select, repair register, table and returns with rst_n
    if (!t->rst_n) {
      for (auto& c : collars_) c.reset();
      for (auto& h : history_) h.fill(Ret{});
    }
    auto& slot = history_[cycle_ % kHistory];
    for (unsigned m = 0; m < kMems && !kRealCollars; ++m) {
      Ret r = t->rst_n ? collars_[m].apply(cmd) : Ret{};
      const Ret s = collars_[m].status();
      r.unrepairable = s.unrepairable;
      r.spare_free = s.spare_free;
      r.pending = s.pending;
      r.verify_failed = s.verify_failed;
      slot[m] = r;
    }
    if (t->boundary_o) boundaries_++;
    if (t->dirty_set_o) dirty_pulses_++;
    if (t->program_start_o) {
      program_starts_++;
      if (program_delay_ >= 0) program_due_ = cycle_ + uint64_t(program_delay_);
    }
    if (t->program_done_i) program_due_ = ~0ULL;

    t->clk = 1;
    t->eval();
    cycle_++;
  }

  // returns of this cycle: fails after the fail latency, status after the settle latency
  void drive_returns() {
    auto* t = top_.get();
    const auto& fails = history_[(cycle_ + kHistory - kFailLatency) % kHistory];
    const auto& settled = history_[(cycle_ + kHistory - kSettleLatency) % kHistory];
    uint32_t fail = 0, multi = 0, bits = 0, unrepairable = 0, spare_free = 0, pending = 0, verify_failed = 0;
    for (unsigned m = 0; m < kMems; ++m) {
      fail |= uint32_t(fails[m].fail) << m;
      multi |= uint32_t(fails[m].multi) << m;
      bits |= fails[m].bit << (6 * m);
      unrepairable |= uint32_t(settled[m].unrepairable) << m;
      spare_free |= uint32_t(settled[m].spare_free) << m;
      pending |= uint32_t(settled[m].pending) << m;
      verify_failed |= uint32_t(settled[m].verify_failed) << m;
    }
    t->ret_fail_i = fail;
    t->ret_multi_i = multi;
    t->ret_bit_index_i = bits;
    t->ret_unrepairable_i = unrepairable;
    t->ret_spare_free_i = spare_free;
    t->ret_pending_i = pending;
    t->ret_verify_failed_i = verify_failed;
  }

  void steps(uint64_t n) {
    for (uint64_t i = 0; i < n; ++i) step();
  }

  void reset() {
    auto* t = top_.get();
    t->rst_n = 1;
    t->clk = 0;
    t->eval();
    t->rst_n = 0;
    t->eval();
    t->mode_i = 0;
    t->run_i = 0;
    t->stop_i = 0;
    t->table_refused_i = 0;
    t->mbist_word_i = 0;
    steps(3);
    t->rst_n = 1;
    steps(2);
  }

  void configure(const Session& s) {
    auto* t = top_.get();
    session_ = s;
    t->mbist_word_i = mbist_word(s);
    for (unsigned e = 0; e < 8; ++e) t->table_i[e] = e < s.table.size() ? element_word(s.table[e]) : 0;
  }

  // the transition opens the run; the harness forgets what it saw before
  void start(const Session& s) {
    configure(s);
    records_.clear();
    boundaries_ = 0;
    dirty_pulses_ = 0;
    program_starts_ = 0;
    first_select_ = ~0ULL;
    stopped_ = false;
    steps_after_stop_ = 0;
    revert_mask_after_stop_ = 0;
    for (auto& c : collars_) c.reads = 0;
    if (kRealCollars) program_faults();
    auto* t = top_.get();
    t->mode_i = kModeMbist;
    t->run_i = 1;
    t->stop_i = 0;
    start_cycle_ = cycle_;
  }

  bool wait_done(uint64_t timeout) {
    for (uint64_t i = 0; i < timeout; ++i) {
      if (top_->done_o) return true;
      step();
    }
    error("run not done");
    return false;
  }

  // the run falls when the transition leaves MBIST
  void leave() {
    auto* t = top_.get();
    t->run_i = 0;
    steps(3);
    t->mode_i = 0;
  }

  void stop() {
    auto* t = top_.get();
    t->run_i = 0;
    t->stop_i = 1;
    step();
    t->stop_i = 0;
    stopped_ = true;
    steps(2 * kSettleLatency + 4);
    t->mode_i = 0;
  }

  unsigned outcome(unsigned m) const { return (top_->outcome_o >> (2 * m)) & 3; }

  LogEntry log_entry(unsigned e) const {
    const uint32_t w0 = top_->log_o[2 * e];
    const uint32_t w1 = top_->log_o[2 * e + 1];
    LogEntry l;
    l.addr = w0 & 0xFFFF;
    l.mem = (w0 >> 16) & 7;
    l.element = (w0 >> 20) & 7;
    l.op = (w0 >> 24) & 7;
    l.invert = (w0 >> 27) & 1;
    l.background = (w0 >> 28) & 3;
    l.bit = w1 & 63;
    l.multi = (w1 >> 8) & 1;
    l.round = (w1 >> 12) & 3;
    l.verify = (w1 >> 14) & 1;
    return l;
  }

  std::vector<Record> records_;
  Session session_;
  unsigned boundaries_ = 0;
  unsigned dirty_pulses_ = 0;
  unsigned program_starts_ = 0;
  int64_t program_delay_ = 40;
  uint64_t program_due_ = ~0ULL;
  uint64_t first_select_ = ~0ULL;
  uint64_t last_select_ = 0;
  uint64_t start_cycle_ = 0;
  uint64_t budget_ = 4'000'000;
  bool stopped_ = false;
  unsigned steps_after_stop_ = 0;
  unsigned revert_mask_after_stop_ = 0;

 private:
  std::unique_ptr<Vbfs_mbist_tb> top_;
  std::mt19937_64 rng_;
  std::vector<Collar> collars_;
  std::array<std::array<Ret, 8>, kHistory> history_;
  uint64_t cycle_ = 0;
  int errors_ = 0;
};

uint64_t run_budget(const Session& s) {
  uint64_t ops = 0;
  for (const Element& e : elements_of(s)) ops += e.ops.size();
  const uint64_t runs = s.repair ? 2 * (kSpares + 1) : 1;
  return runs * (ops << range_bits(s.memories)) * ones(s.backgrounds) + 200 * runs + 400;
}

// Operations split into runs: a step, a change of run kind or a pause of more than 3 cycles
// ends a run. Returns the nth run of the given kind, empty when there is none.
std::vector<Record> run_operations(const std::vector<Record>& records, unsigned run, unsigned nth = 0) {
  std::vector<std::pair<unsigned, std::vector<Record>>> runs;
  for (const Record& r : records) {
    if (r.cmd.op == kOpNone) {
      runs.push_back({~0u, {}});
      continue;
    }
    if (runs.empty() || runs.back().first != r.cmd.run || runs.back().second.empty() ||
        r.cycle > runs.back().second.back().cycle + 3)
      runs.push_back({r.cmd.run, {}});
    runs.back().second.push_back(r);
  }
  unsigned seen = 0;
  for (const auto& [kind, ops] : runs) {
    if (kind != run) continue;
    if (seen++ == nth) return ops;
  }
  return {};
}

// bus order and pacing of one run against the reference march
bool check_order(Bench& b, const std::vector<Record>& ops, const std::vector<MarchOp>& ref, const std::string& what) {
  bool ok = expect(b, ops.size() == ref.size(),
                   what + ": " + std::to_string(ops.size()) + " operations, expected " + std::to_string(ref.size()));
  const std::size_t n = std::min(ops.size(), ref.size());
  for (std::size_t i = 0; i < n && ok; ++i) {
    const Cmd& c = ops[i].cmd;
    const MarchOp& r = ref[i];
    const bool same = c.addr == r.addr && c.op == (r.read ? kOpRead : kOpWrite) && c.invert == unsigned(r.invert) &&
                      c.background == r.background;
    ok &= expect(b, same, what + ": operation " + std::to_string(i) + " differs (addr " + std::to_string(c.addr) +
                              ", expected " + std::to_string(r.addr) + ")");
    if (i == 0) continue;
    const uint64_t gap = ops[i].cycle - ops[i - 1].cycle;
    const bool same_element = r.element == ref[i - 1].element && r.background == ref[i - 1].background;
    if (same_element) ok &= expect(b, gap == 1, what + ": gap inside an element at operation " + std::to_string(i));
    else ok &= expect(b, gap >= 1 && gap <= 3, what + ": more than 2 idle cycles between elements");
  }
  return ok;
}

bool check_log(Bench& b, const FailReference& ref, const std::string& what) {
  auto* t = b.top();
  bool ok = expect(b, t->fail_count_o == std::min<uint64_t>(ref.total, 0xFFFF),
                   what + ": fail count " + std::to_string(t->fail_count_o) + ", expected " +
                       std::to_string(std::min<uint64_t>(ref.total, 0xFFFF)));
  ok &= expect(b, t->log_count_o == ref.log.size(), what + ": log entries " + std::to_string(t->log_count_o));
  for (unsigned e = 0; e < kLogEntries; ++e) {
    const LogEntry got = b.log_entry(e);
    const LogEntry want = e < ref.log.size() ? ref.log[e] : LogEntry{};
    ok &= expect(b, got == want, what + ": log entry " + std::to_string(e) + " is " + got.text() + ", expected " +
                                     want.text());
  }
  return ok;
}

// one plain run: bus order, pacing, select, fail log, outcomes and flags
bool plain_run(Bench& b, const Session& s, const std::vector<Stuck>& stuck, const std::string& what) {
  for (unsigned m = 0; m < kMems; ++m) b.collar(m).stuck = stuck;
  b.start(s);
  bool ok = b.wait_done(run_budget(s));
  auto* t = b.top();
  const auto elements = elements_of(s);
  const auto ref = march_reference(elements, s.backgrounds, range_bits(s.memories));
  const FailReference fails = fail_reference(ref, s.memories, shapes(), stuck);
  ok &= check_order(b, run_operations(b.records_, kRunPlain), ref, what);
  ok &= check_log(b, fails, what);
  ok &= expect(b, t->finished_o && !t->running_o, what + ": done and not running");
  ok &= expect(b, t->pass_o == (fails.total == 0), what + ": pass flag");
  for (unsigned m = 0; m < kMems; ++m) {
    const unsigned want = !((s.memories >> m) & 1) ? kOutcomeNone : ((fails.failed >> m) & 1) ? kOutcomeFail
                                                                                              : kOutcomePass;
    ok &= expect(b, b.outcome(m) == want, what + ": outcome of memory " + std::to_string(m));
  }
  ok &= expect(b, b.boundaries_ == elements.size() * ones(s.backgrounds), what + ": element boundaries");
  ok &= expect(b, !b.records_.empty() && b.first_select_ + 2 <= b.records_.front().cycle,
               what + ": select two cycles before the first command");
  for (unsigned m = 0; m < kMems; ++m)
    ok &= expect(b, b.collar(m).ops_without_select == 0, what + ": operation before the collar's select");
  ok &= expect(b, t->read_before_write_o == 0, what + ": read of a word not written under this select");
  ok &= expect(b, t->cmd_select_o == 0, what + ": select low once done");
  b.leave();
  ok &= expect(b, !t->done_o && t->finished_o, what + ": done output falls with run, status keeps done");
  for (unsigned m = 0; m < kMems; ++m) b.collar(m).stuck.clear();
  return ok;
}

Session plain(unsigned algorithm, unsigned backgrounds, unsigned memories) {
  Session s;
  s.algorithm = algorithm;
  s.backgrounds = backgrounds;
  s.memories = memories;
  return s;
}

// memories of this configuration that exist, by position
unsigned mem_or_first(unsigned m) { return m < kMems ? m : 0; }

// a committed row and its expected repair register
std::vector<Entry> entries(std::initializer_list<Entry> list) {
  std::vector<Entry> v(list);
  v.resize(kSpares);
  return v;
}

}  // namespace

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  context->fatalOnError(false);
  Suite<Bench> suite{context.get()};
  std::printf("memory BIST engine with %s: %u memories, %u bus stages, %u spare rows, address bits",
              kRealCollars ? "the testbench memories" : "stand-in collars", kMems, kStages, kSpares);
  for (unsigned m = 0; m < kMems; ++m) std::printf(" %u", addr_bits(m));
  std::printf("\n");

  const unsigned every = all_memories();

  suite.run("MATS+ on every memory, every background", [&](Bench& b) {
    b.reset();
    return plain_run(b, plain(kMatsPlus, 0xF, every), {}, "MATS+");
  });

  suite.run("March C- on every memory", [&](Bench& b) {
    b.reset();
    return plain_run(b, plain(kMarchCMinus, 0x1, every), {}, "March C-");
  });

  suite.run("March SS on every memory, two backgrounds", [&](Bench& b) {
    b.reset();
    return plain_run(b, plain(kMarchSs, 0x6, every), {}, "March SS");
  });

  suite.run("each background alone", [&](Bench& b) {
    b.reset();
    bool ok = true;
    for (unsigned bg = 0; bg < 4; ++bg)
      ok &= plain_run(b, plain(kMatsPlus, 1u << bg, every), {{mem_or_first(kMems - 1), 3, 2, 1}},
                      "background " + std::to_string(bg));
    return ok;
  });

  suite.run("programmed table of eight elements", [&](Bench& b) {
    b.reset();
    Session s = plain(kProgrammed, 0x9, every);
    s.table = parse_march("u(w1); d(r1,w0,r0,w1,r1,w0); u(r0,w0); d(r0); u(w1,r1); d(r1,w1,r1); u(r1,w0); d(r0)");
    bool ok = plain_run(b, s, {}, "programmed");
    ok &= plain_run(b, s, {{0, 7, 5, 0}, {mem_or_first(2), 2, 1, 1}}, "programmed with faults");
    Session one = plain(kProgrammed, 0x2, 1);
    one.table = parse_march("d(w0,w1,w0,w1,w0,w1)");
    ok &= plain_run(b, one, {}, "programmed single element");
    return ok;
  });

  suite.run("smaller memories alone, up and down", [&](Bench& b) {
    b.reset();
    bool ok = true;
    for (unsigned m = 0; m < kMems; ++m)
      ok &= plain_run(b, plain(kMarchCMinus, 0x1, 1u << m), {{m, int(depth(m) - 2), 0, 1}},
                      "memory " + std::to_string(m));
    return ok;
  });

  suite.run("full fail log across memories", [&](Bench& b) {
    b.reset();
    // the same cell stuck in two memories fails in one cycle, and the log keeps memory order
    std::vector<Stuck> stuck = {{mem_or_first(1), 5, 3, 1}, {mem_or_first(3), 5, 3, 1}, {0, 40, 0, 1},
                                {0, 40, 9, 1},           {0, 63, 15, 0},           {mem_or_first(2), 17, 4, 0}};
    bool ok = plain_run(b, plain(kMarchCMinus, 0x3, every), stuck, "stuck cells");
    ok &= plain_run(b, plain(kMatsPlus, 0x8, every), stuck, "stuck cells, column stripe");
    ok &= plain_run(b, plain(kMarchCMinus, 0x1, every), {}, "log cleared by the next run");
    return ok;
  });

  // Saturation needs 65,536 failing reads in one run, which a single memory of 512 words cannot
  // give, so the case runs in the configurations of four memories only.
  const uint64_t largest_run = 2 * 13 * (uint64_t(kMems) << range_bits(every));
  if (kRealCollars) std::printf("fail count saturates: not run, the testbench memories have no fault on every word\n");
  else if (largest_run <= 0xFFFF) std::printf("fail count saturates: not run, at most %llu failing reads here\n",
                                         (unsigned long long)largest_run);
  else suite.run("fail count saturates", [&](Bench& b) {
    b.reset();
    std::vector<Stuck> stuck;
    for (unsigned m = 0; m < kMems; ++m) {
      stuck.push_back({m, -1, 0, 1});
      stuck.push_back({m, -1, 7, 0});
    }
    const Session s = plain(kMarchSs, 0x5, every);
    const auto ref = fail_reference(march_reference(builtin(kMarchSs), s.backgrounds, range_bits(every)), every, shapes(), stuck);
    bool ok = expect(b, ref.total > 0xFFFF, "reference fail total above the count range");
    return ok && plain_run(b, s, stuck, "every word failing");
  });

  // run time over a 4,096-word memory, from the first command to done
  for (unsigned m = 0; m < kMems; ++m) {
    if (addr_bits(m) != 12) continue;
    suite.run("March C- run time over 4,096 words", [m](Bench& b) {
      b.reset();
      const Session s = plain(kMarchCMinus, 0x1, 1u << m);
      b.start(s);
      bool ok = b.wait_done(run_budget(s));
      ok &= expect(b, !b.records_.empty(), "commands seen");
      if (!ok) return false;
      const uint64_t cycles = b.cycle() - b.records_.front().cycle;
      std::printf("  March C- over 4,096 words: %llu cycles from the first command to done (limit %u)\n",
                  (unsigned long long)cycles, 10 * 4096 + 64);
      ok &= expect(b, cycles <= 10 * 4096 + 64, "March C- within 10 x 4,096 + 64 cycles");
      b.leave();
      return ok;
    });
    break;
  }

  suite.run("repair outcomes", [&](Bench& b) {
    b.reset();
    Session s = plain(kMarchCMinus, 0x1, every);
    s.repair = true;
    // memory 0 clean with a repair from boot, 1 one bad row, 2 more bad rows than spares, 3 a bad spare
    const unsigned r1 = 3, r3 = 5;
    // the stand-in starts memory 0 with a repair as from boot; the testbench memories start unrepaired
    const Entry boot = kRealCollars ? Entry{} : Entry{true, false, 9};
    b.collar(0).live = entries({boot});
    if (kMems > 1) b.collar(1).stuck = {{1, int(r1 * col_mux(1) + 2), 6, 1}};
    if (kMems > 2) {
      for (unsigned k = 0; k <= kSpares; ++k) b.collar(2).stuck.push_back({2, int((2 + 4 * k) * col_mux(2)), 1, 0});
    }
    if (kMems > 3) {
      b.collar(3).stuck = {{3, int(r3 * col_mux(3)), 2, 1}};
      b.collar(3).spare_stuck = {{0, 1, 5, 0}};
    }
    b.start(s);
    bool ok = b.wait_done(run_budget(s));
    auto* t = b.top();
    const unsigned want[4] = {kOutcomePass, kOutcomeRepaired, kOutcomeFail, kOutcomeRepaired};
    for (unsigned m = 0; m < kMems && m < 4; ++m)
      ok &= expect(b, b.outcome(m) == want[m], "outcome of memory " + std::to_string(m) + " is " +
                                                   std::to_string(b.outcome(m)));
    ok &= expect(b, t->finished_o && t->pass_o == (kMems < 3), "pass flag");
    ok &= expect(b, b.live(0) == entries({boot}), "memory 0 keeps its boot repair");
    if (kMems > 1) ok &= expect(b, b.live(1) == entries({Entry{true, false, r1}}), "memory 1 repaired");
    if (kMems > 2) ok &= expect(b, b.live(2) == entries({}), "memory 2 reverted");
    if (kMems > 3) {
      ok &= expect(b, b.live(3) == entries({Entry{false, true, r3}, Entry{true, false, r3}}),
                   "memory 3 repaired by its second spare");
      ok &= expect(b, b.dirty_pulses_ == 2, "one dirty pulse per commit, " + std::to_string(b.dirty_pulses_));
    }
    if (kMems == 1) ok &= expect(b, b.dirty_pulses_ == 0, "no commit for a clean memory");
    // the analysis run of round 0 sees exactly the plain run's fails
    const auto ref = march_reference(builtin(kMarchCMinus), 1, range_bits(every));
    std::vector<Stuck> stuck;
    for (unsigned m = 0; m < kMems; ++m)
      for (const Stuck& st : b.collar(m).stuck) stuck.push_back(st);
    const FailReference first = fail_reference(ref, every, shapes(), stuck);
    if (first.total >= kLogEntries) {
      for (unsigned e = 0; e < kLogEntries; ++e)
        ok &= expect(b, b.log_entry(e) == first.log[e], "log entry " + std::to_string(e) + " from round 0");
    }
    ok &= check_order(b, run_operations(b.records_, kRunAnalysis), ref, "analysis run");
    b.leave();
    for (unsigned m = 0; m < kMems; ++m) {
      b.collar(m).stuck.clear();
      b.collar(m).spare_stuck.clear();
    }
    return ok;
  });

  suite.run("repair retries exhausted", [&](Bench& b) {
    b.reset();
    const unsigned m = kMems - 1;
    Session s = plain(kMatsPlus, 0x2, 1u << m);
    s.repair = true;
    b.collar(m).stuck = {{m, int(6 * col_mux(m) + 1), 0, 1}};
    for (unsigned k = 0; k < kSpares; ++k) b.collar(m).spare_stuck.push_back({k, 1, 0, 0});
    b.start(s);
    bool ok = b.wait_done(run_budget(s));
    unsigned verify_runs = 0;
    while (!run_operations(b.records_, kRunVerify, verify_runs).empty()) verify_runs++;
    ok &= expect(b, b.outcome(m) == kOutcomeFail, "outcome fail");
    ok &= expect(b, verify_runs == kSpares, "one verify run per spare, " + std::to_string(verify_runs));
    ok &= expect(b, b.live(m) == entries({}), "repair register reverted, entry 0 " + std::to_string(b.live(m)[0].valid) +
                                                  std::to_string(b.live(m)[0].retired) + " row " +
                                                  std::to_string(b.live(m)[0].row));
    ok &= expect(b, b.dirty_pulses_ == 0, "no commit");
    b.leave();
    return ok;
  });

  // a row that fails only in verify runs, and a single flipped read, exist in the stand-in only
  if (kRealCollars) std::printf("verify fails in every round, unrepairable from the last read of a run: not run, "
                                "the testbench memories have no transient fault\n");
  if (!kRealCollars) suite.run("verify fails in every round", [&](Bench& b) {
    b.reset();
    const unsigned m = 0;
    Session s = plain(kMatsPlus, 0x1, 1u << m);
    s.repair = true;
    // one bad row takes a spare; a row that fails only in verify runs keeps a spare free
    b.collar(m).stuck = {{m, int(2 * col_mux(m)), 5, 0}};
    b.collar(m).verify_flip_row = 7;
    b.start(s);
    bool ok = b.wait_done(run_budget(s));
    unsigned verify_runs = 0;
    while (!run_operations(b.records_, kRunVerify, verify_runs).empty()) verify_runs++;
    ok &= expect(b, verify_runs == kSpares + 1, "SPARE_ROWS + 1 rounds, " + std::to_string(verify_runs));
    ok &= expect(b, b.outcome(m) == kOutcomeFail && b.live(m) == entries({}), "reverted after the last round");
    b.leave();
    b.collar(m).stuck.clear();
    b.collar(m).verify_flip_row = -1;
    return ok;
  });

  if (!kRealCollars) suite.run("unrepairable from the last read of a run", [&](Bench& b) {
    b.reset();
    const unsigned m = 0;
    // March C- ends with a read, so the flipped read is the last command of the run
    Session s = plain(kMarchCMinus, 0x1, 1u << m);
    s.repair = true;
    const auto ref = march_reference(builtin(kMarchCMinus), 1, range_bits(1u << m));
    long reads = 0;
    for (const MarchOp& op : ref) reads += op.read;
    // spares taken by two bad rows, then a single flipped bit on the run's last read
    for (unsigned k = 0; k < kSpares; ++k) b.collar(m).stuck.push_back({m, int((1 + 2 * k) * col_mux(m)), 4, 1});
    b.collar(m).transient_read = reads - 1;
    b.start(s);
    bool ok = b.wait_done(run_budget(s));
    ok &= expect(b, b.outcome(m) == kOutcomeFail, "outcome fail, seen only at the settle latency");
    ok &= expect(b, b.live(m) == entries({}), "repair register reverted");
    b.leave();
    b.collar(m).stuck.clear();
    b.collar(m).transient_read = -1;
    b.start(s);
    b.collar(m).transient_read = reads - 1;
    ok &= b.wait_done(run_budget(s));
    ok &= expect(b, b.outcome(m) == kOutcomeRepaired, "a fail on the last read alone is repaired");
    b.leave();
    return ok;
  });

  suite.run("stop in the middle of a plain run", [&](Bench& b) {
    b.reset();
    const Session s = plain(kMarchCMinus, 0x1, every);
    b.start(s);
    b.steps(300);
    bool ok = expect(b, b.top()->running_o && !b.records_.empty(), "running");
    b.stop();
    auto* t = b.top();
    ok &= expect(b, !t->running_o && !t->finished_o && !t->done_o, "stopped, not done");
    ok &= expect(b, b.steps_after_stop_ == 0, "no step without repair");
    ok &= plain_run(b, plain(kMatsPlus, 0x1, every), {}, "run after the stop");
    return ok;
  });

  suite.run("stop during a verify run reverts the loop", [&](Bench& b) {
    b.reset();
    Session s = plain(kMarchCMinus, 0x1, every);
    s.repair = true;
    const Entry boot = kRealCollars ? Entry{} : Entry{true, false, 2};
    b.collar(0).live = entries({boot});
    b.collar(0).stuck = {{0, 12 * int(col_mux(0)), 3, 1}};
    if (kMems > 1) b.collar(1).stuck = {{1, 4 * int(col_mux(1)), 3, 1}};
    b.start(s);
    bool ok = true;
    for (uint64_t i = 0; i < run_budget(s); ++i) {
      if (!b.records_.empty() && b.records_.back().cmd.run == kRunVerify) break;
      b.step();
    }
    b.steps(50);
    b.stop();
    const unsigned loop = kMems > 1 ? 3u : 1u;
    ok &= expect(b, b.steps_after_stop_ == 1 && b.revert_mask_after_stop_ == loop,
                 "one revert of the memories in the loop, mask " + std::to_string(b.revert_mask_after_stop_));
    ok &= expect(b, b.live(0) == entries({boot}), "memory 0 back to its old repair");
    if (kMems > 1) ok &= expect(b, b.live(1) == entries({}), "memory 1 back to no repair");
    ok &= expect(b, !b.top()->finished_o && b.dirty_pulses_ == 0, "not done, nothing committed");
    for (unsigned m = 0; m < kMems; ++m) b.collar(m).stuck.clear();
    return ok;
  });

  suite.run("reset in the middle of a run", [&](Bench& b) {
    b.reset();
    b.start(plain(kMarchSs, 0x1, every));
    b.steps(500);
    auto* t = b.top();
    t->rst_n = 0;
    b.steps(3);
    bool ok = expect(b, t->cmd_select_o == 0 && t->cmd_op_o == 0 && !t->running_o, "bus idle in reset");
    t->rst_n = 1;
    // run is still high, so the first cycle after the reset starts a new session
    b.start(plain(kMatsPlus, 0x1, every));
    ok &= b.wait_done(run_budget(plain(kMatsPlus, 0x1, every)));
    ok &= expect(b, b.top()->pass_o, "session after the reset passes");
    b.leave();
    return ok;
  });

  suite.run("program after the run", [&](Bench& b) {
    b.reset();
    Session s = plain(kMatsPlus, 0x1, every);
    s.repair = true;
    s.program = true;
    b.collar(0).stuck = {{0, 8, 1, 1}};
    b.start(s);
    bool ok = true;
    uint64_t start_seen = 0;
    for (uint64_t i = 0; i < run_budget(s) && !b.program_starts_; ++i) b.step();
    start_seen = b.cycle();
    ok &= expect(b, b.program_starts_ == 1 && !b.top()->done_o, "program requested before done");
    const unsigned boundaries = b.boundaries_;
    ok &= b.wait_done(200);
    b.step();
    ok &= expect(b, b.cycle() >= start_seen + 40, "done waits for the program");
    ok &= expect(b, b.boundaries_ == boundaries + 1, "boundary at the end of the program");
    ok &= expect(b, b.top()->pass_o && b.outcome(0) == kOutcomeRepaired, "repaired and passed");
    ok &= expect(b, b.dirty_pulses_ == 1, "dirty pulse before the program");
    b.leave();
    // a stop while the program runs ends the session without done
    b.program_delay_ = -1;
    b.start(s);
    for (uint64_t i = 0; i < run_budget(s) && !b.program_starts_; ++i) b.step();
    b.steps(10);
    b.stop();
    ok &= expect(b, !b.top()->finished_o && !b.top()->running_o, "stopped while programming");
    b.collar(0).stuck.clear();
    return ok;
  });

  suite.run("program start waits for the done of a stopped session", [&](Bench& b) {
    b.reset();
    Session s = plain(kMatsPlus, 0x1, every);
    s.program = true;
    b.program_delay_ = -1;
    b.start(s);
    for (uint64_t i = 0; i < run_budget(s) && !b.program_starts_; ++i) b.step();
    bool ok = expect(b, b.program_starts_ == 1, "first session asks for a program");
    b.steps(10);
    b.stop();

    // the second run ends while the first start is still unanswered
    b.start(s);
    b.steps(run_budget(s));
    auto* t = b.top();
    ok &= expect(b, b.program_starts_ == 0 && t->running_o && !t->done_o,
                 "no program start while the first one is unanswered");
    const unsigned boundaries = b.boundaries_;
    b.program_delay_ = 40;
    b.program_due_ = b.cycle();
    b.steps(4);
    ok &= expect(b, b.program_starts_ == 1 && !t->done_o && b.boundaries_ == boundaries,
                 "the late done is taken as the first start's, then the second start leaves");
    const uint64_t asked = b.cycle();
    ok &= b.wait_done(200);
    ok &= expect(b, b.cycle() >= asked + 38, "done waits for the second start's own done");
    b.step();
    ok &= expect(b, b.boundaries_ == boundaries + 1, "one boundary, at the end of the program");
    ok &= expect(b, t->finished_o && t->pass_o, "second session finished and passed");
    b.leave();
    return ok;
  });

  suite.run("config error", [&](Bench& b) {
    b.reset();
    auto* t = b.top();
    t->table_refused_i = 1;
    b.step();
    t->table_refused_i = 0;
    b.step();
    bool ok = expect(b, t->config_error_o && !t->running_o && t->cmd_select_o == 0, "config error set, no run");
    // LBIST does not start the engine
    t->mode_i = kModeLbist;
    t->run_i = 1;
    b.steps(20);
    ok &= expect(b, !t->running_o && t->cmd_select_o == 0, "no run outside MBIST");
    t->run_i = 0;
    b.steps(2);
    ok &= plain_run(b, plain(kMatsPlus, 0x1, every), {}, "run after a refusal");
    ok &= expect(b, !t->config_error_o, "config error cleared by the next run");
    return ok;
  });

  std::printf("%d passed, %d failed\n", suite.passed, suite.failed);
  return suite.failed ? 1 : 0;
}
