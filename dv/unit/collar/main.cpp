// Unit testbench of the memory BIST collars, their SRAM models and the bus stages, as
// tb_memories wires them. The expected fails, status, repair registers and chain bits come
// from a reference of the collar and of the SRAM fault behaviour written from the Memory BIST
// and repair section of the interface specification and the testbench memory model section
// of the verification plan.

#include <algorithm>
#include <array>
#include <cstdint>
#include <cstdio>
#include <deque>
#include <map>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vbfs_mbist_collar_tb.h"
#include "verilated.h"
#include "../common/unit_suite.h"

namespace {

struct Shape {
  unsigned addr_bits;
  unsigned width;
  unsigned col_mux;
  unsigned depth() const { return 1u << addr_bits; }
};

#ifdef COLLAR_POINT_STAGED
constexpr unsigned kMems = 2;
constexpr unsigned kSpares = 1;
constexpr unsigned kStages = 2;
constexpr Shape kShape[kMems] = {{8, 8, 8}, {6, 64, 4}};
const char* const kPointName = "staged";
#else
constexpr unsigned kMems = 4;
constexpr unsigned kSpares = 2;
constexpr unsigned kStages = 0;
constexpr Shape kShape[kMems] = {{8, 8, 4}, {9, 64, 8}, {8, 64, 4}, {7, 8, 8}};
const char* const kPointName = "wide";
#endif

constexpr unsigned kFailLatency = 2 * kStages + 2;
constexpr unsigned kSettleLatency = 2 * kStages + 6;
constexpr unsigned kChainBits = 16 * kSpares;

// command codes
constexpr unsigned kOpNone = 0, kOpWrite = 1, kOpRead = 2;
constexpr unsigned kRunPlain = 0, kRunAnalysis = 1, kRunVerify = 2;
constexpr unsigned kStepNone = 0, kStepLoad = 1, kStepApply = 2, kStepCommit = 3, kStepRevert = 4;
enum Spare : unsigned { kFree = 0, kNew = 1, kCommitted = 2, kRetired = 3 };
enum FaultKind : unsigned { kNone = 0, kStuck = 1, kTransition = 2, kInversion = 3, kIdempotent = 4, kAddress = 5 };

// seeds
constexpr uint64_t seed_random_traffic = 0xC011A4'0001ULL;
constexpr uint64_t seed_random_faults = 0xC011A4'0002ULL;
constexpr uint64_t seed_mission_data = 0xC011A4'0003ULL;
constexpr uint64_t seed_chain_data = 0xC011A4'0004ULL;

// the watchdog of every test
constexpr uint64_t kCycleBudget = 2'000'000;

uint64_t word_mask(unsigned width) { return width >= 64 ? ~0ULL : (1ULL << width) - 1; }

struct Cmd {
  unsigned select = 0;
  unsigned op = kOpNone;
  unsigned addr = 0;
  unsigned background = 0;
  bool invert = false;
  unsigned run = kRunPlain;
  unsigned step = kStepNone;
  unsigned step_mask = 0;
  bool capture = false;
  bool shift = false;
  bool update = false;
  bool si = false;

  uint64_t pack() const {
    uint64_t v = 0;
    v |= uint64_t(select & 0xFF) << 38;
    v |= uint64_t(op & 3) << 36;
    v |= uint64_t(addr & 0xFFFF) << 20;
    v |= uint64_t(background & 3) << 18;
    v |= uint64_t(invert) << 17;
    v |= uint64_t(run & 3) << 15;
    v |= uint64_t(step & 7) << 12;
    v |= uint64_t(step_mask & 0xFF) << 4;
    v |= uint64_t(capture) << 3;
    v |= uint64_t(shift) << 2;
    v |= uint64_t(update) << 1;
    v |= uint64_t(si);
    return v;
  }
};

struct Func {
  bool en = false;
  unsigned mem = 0;
  bool write = false;
  unsigned addr = 0;
  uint64_t wdata = 0;
};

struct Fault {
  unsigned kind = kNone;
  bool spare = false;
  unsigned row = 0, column = 0, bit = 0;
  bool value = false;
  bool aggressor_spare = false;
  unsigned aggressor_row = 0, aggressor_column = 0, aggressor_bit = 0;
  bool rising = false;
  unsigned address = 0, target = 0;
};

// background bit of physical row r and physical column c
bool background_bit(unsigned background, unsigned r, unsigned c) {
  switch (background) {
    case 1: return (r + c) % 2;
    case 2: return r % 2;
    case 3: return c % 2;
    default: return false;
  }
}

uint64_t pattern_word(const Shape& shape, unsigned addr, unsigned background, bool invert) {
  const unsigned r = addr / shape.col_mux;
  uint64_t word = 0;
  for (unsigned b = 0; b < shape.width; ++b) {
    const unsigned c = b * shape.col_mux + addr % shape.col_mux;
    if (background_bit(background, r, c) != invert) word |= 1ULL << b;
  }
  return word;
}

// SRAM with spare rows and faults
struct SramRef {
  Shape shape;
  std::vector<uint64_t> cells;
  std::vector<uint64_t> spare_cells;
  std::array<Fault, 8> faults{};

  explicit SramRef(Shape s) : shape(s), cells(s.depth(), 0), spare_cells(kSpares * s.col_mux, 0) {}

  struct Place {
    bool spare;
    unsigned row;
    unsigned column;
  };

  Place locate(unsigned addr, const uint16_t* live) const {
    for (const Fault& f : faults) {
      if (f.kind == kAddress && f.address == addr) {
        addr = f.target % shape.depth();
        break;
      }
    }
    Place p{false, addr / shape.col_mux, addr % shape.col_mux};
    for (unsigned k = 0; k < kSpares; ++k) {
      const bool valid = live[k] >> 15 & 1, retired = live[k] >> 14 & 1;
      if (valid && !retired && (live[k] & 0x3FFF) == p.row) return Place{true, k, p.column};
    }
    return p;
  }

  uint64_t& word(const Place& p) {
    return p.spare ? spare_cells[p.row * shape.col_mux + p.column] : cells[p.row * shape.col_mux + p.column];
  }

  static bool on(bool spare, unsigned row, unsigned column, unsigned bit, const Place& p, unsigned b) {
    return spare == p.spare && row == p.row && column == p.column && bit == b;
  }

  uint64_t read(unsigned addr, const uint16_t* live) {
    const Place p = locate(addr, live);
    uint64_t value = word(p);
    for (unsigned b = 0; b < shape.width; ++b) {
      for (const Fault& f : faults) {
        if (f.kind == kStuck && on(f.spare, f.row, f.column, f.bit, p, b)) {
          value = (value & ~(1ULL << b)) | (uint64_t(f.value) << b);
          break;
        }
      }
    }
    return value;
  }

  void write(unsigned addr, uint64_t data, const uint16_t* live) {
    const Place p = locate(addr, live);
    const uint64_t old_word = word(p);
    uint64_t new_word = data & word_mask(shape.width);
    for (unsigned b = 0; b < shape.width; ++b) {
      const bool o = old_word >> b & 1, n = data >> b & 1;
      for (const Fault& f : faults) {
        if (!on(f.spare, f.row, f.column, f.bit, p, b)) continue;
        const bool keep = f.kind == kStuck || (f.kind == kTransition && o != n && n == f.value);
        if (keep) new_word = (new_word & ~(1ULL << b)) | (uint64_t(o) << b);
      }
    }
    word(p) = new_word;
    for (const Fault& f : faults) {
      if (f.kind != kInversion && f.kind != kIdempotent) continue;
      bool changed = false;
      for (unsigned b = 0; b < shape.width; ++b) {
        const bool o = old_word >> b & 1, n = new_word >> b & 1;
        if (on(f.aggressor_spare, f.aggressor_row, f.aggressor_column, f.aggressor_bit, p, b) && o != n &&
            n == f.rising)
          changed = true;
      }
      if (!changed) continue;
      const Place victim{f.spare, f.row, f.column};
      uint64_t& v = word(victim);
      if (f.kind == kInversion) v ^= 1ULL << f.bit;
      else v = (v & ~(1ULL << f.bit)) | (uint64_t(f.value) << f.bit);
    }
  }
};

// collar state of the specification
struct CollarRef {
  std::array<unsigned, kSpares> state{};
  std::array<unsigned, kSpares> row{};
  std::array<uint16_t, kSpares> live{};
  std::array<uint16_t, kSpares> saved{};
  uint64_t stage = 0;
  bool unrepairable = false;
  bool verify_failed = false;
  bool select = false;
  struct Pending {
    uint64_t cycle;
    bool verify;
    unsigned row;
  };
  std::deque<Pending> pending;

  void reset() { *this = CollarRef{}; }

  bool spare_free() const {
    for (unsigned s : state)
      if (s == kFree) return true;
    return false;
  }
  bool has_new() const {
    for (unsigned s : state)
      if (s == kNew) return true;
    return false;
  }
  unsigned status() const {
    return unsigned(unrepairable) << 3 | unsigned(spare_free()) << 2 | unsigned(has_new()) << 1 |
           unsigned(verify_failed);
  }

  void table_from(const std::array<uint16_t, kSpares>& entries) {
    for (unsigned k = 0; k < kSpares; ++k) {
      const uint16_t e = entries[k];
      state[k] = (e >> 14 & 1) ? kRetired : (e >> 15 & 1) ? kCommitted : kFree;
      row[k] = e & 0x3FFF;
    }
  }

  std::array<uint16_t, kSpares> applied() const {
    std::array<uint16_t, kSpares> out{};
    for (unsigned k = 0; k < kSpares; ++k) {
      if (state[k] == kNew || state[k] == kCommitted) out[k] = 0x8000 | row[k];
      else if (state[k] == kRetired) out[k] = 0x4000 | row[k];
    }
    return out;
  }

  void take_fail(bool verify, unsigned r) {
    int match = -1;
    for (unsigned k = 0; k < kSpares; ++k)
      if ((state[k] == kNew || state[k] == kCommitted) && row[k] == r) match = int(k);
    if (verify) {
      verify_failed = true;
      if (match >= 0) state[match] = kRetired;
      return;
    }
    if (match >= 0 && state[match] == kNew) return;
    if (match >= 0) state[match] = kRetired;
    for (unsigned k = 0; k < kSpares; ++k) {
      if (state[k] == kFree) {
        state[k] = kNew;
        row[k] = r;
        return;
      }
    }
    unrepairable = true;
  }

  // step arriving in collar cycle x, on the values before its edge
  void step(unsigned code, uint64_t x) {
    while (!pending.empty() && pending.front().cycle + 3 >= x && pending.front().cycle < x) pending.pop_front();
    switch (code) {
      case kStepLoad:
        saved = live;
        table_from(live);
        unrepairable = verify_failed = false;
        break;
      case kStepApply:
        live = applied();
        verify_failed = false;
        break;
      case kStepCommit:
        for (unsigned& s : state)
          if (s == kNew) s = kCommitted;
        saved = live;
        break;
      case kStepRevert:
        live = saved;
        table_from(saved);
        unrepairable = verify_failed = false;
        break;
      default: break;
    }
  }

  void settle(uint64_t x) {
    while (!pending.empty() && pending.front().cycle + 3 <= x) {
      if (pending.front().cycle + 3 == x) take_fail(pending.front().verify, pending.front().row);
      pending.pop_front();
    }
  }

  uint64_t live_bits() const {
    uint64_t v = 0;
    for (unsigned k = 0; k < kSpares; ++k) v |= uint64_t(live[k]) << (16 * k);
    return v;
  }
};

struct Expected {
  unsigned fail_fields = 0;  // fail, multi, bit index
};

class Bench {
 public:
  explicit Bench(VerilatedContext* context) : top_(new Vbfs_mbist_collar_tb{context}) {
    for (unsigned m = 0; m < kMems; ++m) srams_.emplace_back(kShape[m]);
    collars_.resize(kMems);
  }
  ~Bench() { top_->final(); }

  int errors() const { return errors_; }
  void error(const std::string& what) {
    if (errors_ < 20) std::printf("  error at cycle %llu: %s\n", (unsigned long long)cycle_, what.c_str());
    errors_++;
  }
  uint64_t cycle() const { return cycle_; }
  const CollarRef& collar(unsigned m) const { return collars_[m]; }
  SramRef& sram(unsigned m) { return srams_[m]; }
  uint64_t fails_seen(unsigned m) const { return fails_seen_[m]; }
  std::mt19937_64& rng() { return rng_; }

  // port value of memory m, the status fields in bits 3:0
  unsigned ret_of(unsigned m) const {
    const uint64_t all = uint64_t(top_->mbist_ret);
    return (all >> (12 * m)) & 0xFFF;
  }
  unsigned status_of(unsigned m) const { return ret_of(m) & 0xF; }
  uint16_t repair_view(unsigned m, unsigned k) const {
    const unsigned bit = 32 * m + 16 * k;
    return (top_->repair_view[bit / 32] >> (bit % 32)) & 0xFFFF;
  }

  void reset() {
    auto* t = top_.get();
    t->rst_n = 1;
    t->clk = 0;
    t->eval();
    t->rst_n = 0;
    t->mbist_cmd = 0;
    t->func_en = 0;
    t->fault_write = 0;
    t->fault_clear = 0;
    t->eval();
    for (auto& c : collars_) c.reset();
    queue_.assign(kStages, Cmd{});
    expected_.clear();
    func_expected_.clear();
    for (int i = 0; i < 3; ++i) edge();
    t->rst_n = 1;
    t->eval();
    quiet_from_ = cycle_ + kSettleLatency;
    checks_from_ = cycle_ + kStages + 1;
    chain_history_.clear();
  }

  // one clock cycle: drive, check, advance the reference, edge
  void cycle(const Cmd& cmd, const Func& func = Func{}) {
    if (cycle_ >= kCycleBudget) throw CycleBudgetExceeded("cycle budget exceeded");
    auto* t = top_.get();
    t->mbist_cmd = cmd.pack();
    t->func_en = func.en;
    t->func_mem = func.mem;
    t->func_write = func.write;
    t->func_addr = func.addr;
    t->func_wdata = func.wdata;
    t->clk = 0;
    t->eval();
    check_outputs();

    // status moves for every step and every analysis or verify read
    for (unsigned m = 0; m < kMems; ++m) {
      if ((cmd.step != kStepNone && (cmd.step_mask >> m & 1)) ||
          (cmd.op == kOpRead && cmd.run != kRunPlain && (cmd.select >> m & 1)))
        quiet_from_ = std::max(quiet_from_, cycle_ + kSettleLatency + 1);
    }

    queue_.push_back(cmd);
    const Cmd arriving = queue_.front();
    queue_.pop_front();
    advance(arriving, func);
    edge();
    t->fault_write = 0;
    t->fault_clear = 0;
  }

  void idle(unsigned n) {
    for (unsigned i = 0; i < n; ++i) cycle(hold());
  }

  // command with only the current selection
  Cmd hold() const {
    Cmd c;
    c.select = selection_;
    return c;
  }

  void select(unsigned mask) {
    selection_ = mask;
    Cmd c = hold();
    cycle(c);
    idle(kStages + 1);
  }

  void deselect() {
    selection_ = 0;
    idle(kStages + 2);
  }

  void program_fault(unsigned m, unsigned index, const Fault& f) {
    auto* t = top_.get();
    t->fault_mem = m;
    t->fault_index = index;
    t->fault_write = 1;
    for (unsigned w = 0; w < 3; ++w) t->fault[w] = 0;
    put(0, 16, f.target);
    put(16, 16, f.address);
    put(32, 1, f.rising);
    put(33, 6, f.aggressor_bit);
    put(39, 3, f.aggressor_column);
    put(42, 14, f.aggressor_row);
    put(56, 1, f.aggressor_spare);
    put(57, 1, f.value);
    put(58, 6, f.bit);
    put(64, 3, f.column);
    put(67, 14, f.row);
    put(81, 1, f.spare);
    put(82, 3, f.kind);
    pending_fault_ = {true, false, m, index, f};
    cycle(hold());
  }

  void clear_faults(unsigned m) {
    auto* t = top_.get();
    t->fault_mem = m;
    t->fault_clear = 1;
    pending_fault_ = {false, true, m, 0, Fault{}};
    cycle(hold());
  }

  void write(unsigned addr, unsigned background, bool invert) {
    Cmd c = hold();
    c.op = kOpWrite;
    c.addr = addr;
    c.background = background;
    c.invert = invert;
    cycle(c);
  }

  void read(unsigned addr, unsigned background, bool invert, unsigned run = kRunPlain) {
    Cmd c = hold();
    c.op = kOpRead;
    c.addr = addr;
    c.background = background;
    c.invert = invert;
    c.run = run;
    cycle(c);
  }

  void step(unsigned code, unsigned mask) {
    Cmd c = hold();
    c.step = code;
    c.step_mask = mask;
    cycle(c);
  }

  // wait until every status of the port is final
  void settle() { idle(kSettleLatency + 2); }

  // every memory's whole range through the functional port, against the reference
  void check_contents(unsigned m) {
    for (unsigned a = 0; a < kShape[m].depth(); ++a) {
      Func f;
      f.en = true;
      f.mem = m;
      f.addr = a;
      cycle(hold(), f);
    }
    idle(2);
  }

  uint64_t read_before_write() const { return top_->read_before_write; }
  bool chain_ret() const { return top_->mbist_chain_ret; }

 private:
  void put(unsigned lsb, unsigned width, uint64_t value) {
    for (unsigned b = 0; b < width; ++b) {
      const unsigned bit = lsb + b;
      if (value >> b & 1) top_->fault[bit / 32] |= 1u << (bit % 32);
    }
  }

  void edge() {
    top_->clk = 1;
    top_->eval();
    top_->clk = 0;
    top_->eval();
    cycle_++;
  }

  void check_outputs() {
    // the last stage bit before this edge, seen at the port S cycles later
    chain_history_[cycle_] = collars_[kMems - 1].stage & 1;
    if (cycle_ >= checks_from_) {
      for (unsigned m = 0; m < kMems; ++m) {
        auto it = expected_.find(key(m, cycle_));
        const unsigned want = it == expected_.end() ? 0 : it->second;
        const unsigned got = ret_of(m) >> 4;
        if (want != got) {
          char text[160];
          std::snprintf(text, sizeof text, "memory %u fail fields %03x, expected %03x", m, got, want);
          error(text);
        }
        if (got & 0x80) fails_seen_[m]++;
        if (it != expected_.end()) expected_.erase(it);
      }
      const uint64_t at = cycle_ - kStages;
      auto h = chain_history_.find(at);
      const bool want_chain = h == chain_history_.end() ? false : h->second;
      if (chain_ret() != want_chain) error("chain return bit differs");
      chain_history_.erase(at);
    }
    if (cycle_ >= quiet_from_) {
      for (unsigned m = 0; m < kMems; ++m) {
        if (status_of(m) != collars_[m].status()) {
          char text[160];
          std::snprintf(text, sizeof text, "memory %u status %x, expected %x", m, status_of(m),
                        collars_[m].status());
          error(text);
        }
      }
    }
    for (unsigned m = 0; m < 8; ++m) {
      for (unsigned k = 0; k < 2; ++k) {
        const uint16_t want = (m < kMems && k < kSpares) ? collars_[m].live[k] : 0;
        if (repair_view(m, k) != want) {
          char text[160];
          std::snprintf(text, sizeof text, "memory %u repair entry %u %04x, expected %04x", m, k,
                        repair_view(m, k), want);
          error(text);
        }
      }
    }
    auto f = func_expected_.find(cycle_);
    if (f != func_expected_.end()) {
      if (top_->func_rdata != f->second) {
        char text[160];
        std::snprintf(text, sizeof text, "functional read %016llx, expected %016llx",
                      (unsigned long long)top_->func_rdata, (unsigned long long)f->second);
        error(text);
      }
      func_expected_.erase(f);
    }
    if (top_->read_before_write != 0) error("read before write counted");
  }

  static uint64_t key(unsigned m, uint64_t c) { return c * 16 + m; }

  // collar cycle x: memory access, table, steps, chain and select, as at the edge
  void advance(const Cmd& cmd, const Func& func) {
    const uint64_t x = cycle_;
    std::array<bool, kMems> chain_in{};
    chain_in[0] = cmd.si;
    for (unsigned m = 1; m < kMems; ++m) chain_in[m] = collars_[m - 1].stage & 1;

    for (unsigned m = 0; m < kMems; ++m) {
      CollarRef& c = collars_[m];
      SramRef& s = srams_[m];
      const Shape& shape = kShape[m];
      const bool in_range = cmd.addr < shape.depth();

      // memory access
      if (c.select) {
        if (in_range && cmd.op == kOpWrite) {
          s.write(cmd.addr, pattern_word(shape, cmd.addr, cmd.background, cmd.invert), c.live.data());
        } else if (in_range && cmd.op == kOpRead) {
          const uint64_t data = s.read(cmd.addr, c.live.data());
          const uint64_t diff = data ^ pattern_word(shape, cmd.addr, cmd.background, cmd.invert);
          if (diff) {
            unsigned lowest = 0;
            while (!(diff >> lowest & 1)) lowest++;
            const bool multi = __builtin_popcountll(diff) > 1;
            expected_[key(m, x + kStages + 2)] = 0x80 | unsigned(multi) << 6 | lowest;
            if (cmd.run == kRunAnalysis || cmd.run == kRunVerify)
              c.pending.push_back({x, cmd.run == kRunVerify, cmd.addr / shape.col_mux});
          }
        }
      } else if (func.en && func.mem == m) {
        const unsigned a = func.addr % shape.depth();
        if (func.write) s.write(a, func.wdata & word_mask(shape.width), c.live.data());
        else func_expected_[x + 1] = s.read(a, c.live.data());
      }

      // table and steps
      const auto live_before = c.live;
      const bool stepped = cmd.step != kStepNone && (cmd.step_mask >> m & 1);
      if (stepped) c.step(cmd.step, x);
      else c.settle(x);

      // chain
      const uint64_t stage_before = c.stage;
      if (cmd.capture) {
        c.stage = 0;
        for (unsigned k = 0; k < kSpares; ++k) c.stage |= uint64_t(live_before[k]) << (16 * k);
      } else if (cmd.shift) {
        c.stage = (stage_before >> 1) | (uint64_t(chain_in[m]) << (kChainBits - 1));
      }
      if (cmd.update && !(stepped && (cmd.step == kStepApply || cmd.step == kStepRevert))) {
        for (unsigned k = 0; k < kSpares; ++k) c.live[k] = (stage_before >> (16 * k)) & 0xFFFF;
      }

      c.select = cmd.select >> m & 1;
    }

    if (pending_fault_.write) srams_[pending_fault_.mem].faults[pending_fault_.index] = pending_fault_.fault;
    if (pending_fault_.clear) srams_[pending_fault_.mem].faults = {};
    pending_fault_ = {};
  }

  struct FaultWrite {
    bool write = false;
    bool clear = false;
    unsigned mem = 0;
    unsigned index = 0;
    Fault fault;
  };

  std::unique_ptr<Vbfs_mbist_collar_tb> top_;
  std::vector<SramRef> srams_;
  std::vector<CollarRef> collars_;
  std::deque<Cmd> queue_;
  std::map<uint64_t, unsigned> expected_;
  std::map<uint64_t, uint64_t> func_expected_;
  std::map<uint64_t, bool> chain_history_;
  std::array<uint64_t, kMems> fails_seen_{};
  FaultWrite pending_fault_;
  unsigned selection_ = 0;
  uint64_t cycle_ = 0;
  uint64_t quiet_from_ = 0;
  uint64_t checks_from_ = 0;
  int errors_ = 0;
  std::mt19937_64 rng_{seed_random_traffic};
};

unsigned all_mems() { return (1u << kMems) - 1; }
unsigned rows_of(unsigned m) { return kShape[m].depth() / kShape[m].col_mux; }

// an element over the whole range of the selected memories
unsigned range_words(unsigned mask) {
  unsigned words = 0;
  for (unsigned m = 0; m < kMems; ++m)
    if (mask >> m & 1) words = std::max(words, kShape[m].depth());
  return words;
}

void write_all(Bench& b, unsigned mask, unsigned background, bool invert) {
  for (unsigned a = 0; a < range_words(mask); ++a) b.write(a, background, invert);
}

void read_all(Bench& b, unsigned mask, unsigned background, bool invert, unsigned run = kRunPlain) {
  for (unsigned a = 0; a < range_words(mask); ++a) b.read(a, background, invert, run);
}

// MATS+ with the background, in the run mode given
void mats_plus(Bench& b, unsigned mask, unsigned background, unsigned run) {
  const unsigned words = range_words(mask);
  for (unsigned a = 0; a < words; ++a) b.write(a, background, false);
  for (unsigned a = 0; a < words; ++a) {
    b.read(a, background, false, run);
    b.write(a, background, true);
  }
  for (unsigned a = words; a-- > 0;) {
    b.read(a, background, true, run);
    b.write(a, background, false);
  }
  b.settle();
}

// March C- with the background, in the run mode given
void march_c_minus(Bench& b, unsigned mask, unsigned background, unsigned run) {
  const unsigned words = range_words(mask);
  for (unsigned a = 0; a < words; ++a) b.write(a, background, false);
  for (unsigned a = 0; a < words; ++a) {
    b.read(a, background, false, run);
    b.write(a, background, true);
  }
  for (unsigned a = 0; a < words; ++a) {
    b.read(a, background, true, run);
    b.write(a, background, false);
  }
  for (unsigned a = words; a-- > 0;) {
    b.read(a, background, false, run);
    b.write(a, background, true);
  }
  for (unsigned a = words; a-- > 0;) {
    b.read(a, background, true, run);
    b.write(a, background, false);
  }
  for (unsigned a = 0; a < words; ++a) b.read(a, background, false, run);
  b.settle();
}

Fault stuck(unsigned row, unsigned column, unsigned bit, bool value, bool spare = false) {
  Fault f;
  f.kind = kStuck;
  f.spare = spare;
  f.row = row;
  f.column = column;
  f.bit = bit;
  f.value = value;
  return f;
}

unsigned entries_in(const CollarRef& c, unsigned state) {
  unsigned n = 0;
  for (unsigned s : c.state) n += s == state;
  return n;
}

bool port_status(Bench& b, unsigned m, bool unrepairable, bool spare_free, bool pending, bool verify_failed) {
  const unsigned want =
      unsigned(unrepairable) << 3 | unsigned(spare_free) << 2 | unsigned(pending) << 1 | unsigned(verify_failed);
  if (b.status_of(m) != want) {
    char text[120];
    std::snprintf(text, sizeof text, "memory %u status %x, the test expects %x", m, b.status_of(m), want);
    b.error(text);
    return false;
  }
  return true;
}

}  // namespace

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  context->fatalOnError(false);
  Suite<Bench> suite{context.get()};
  std::printf("memory BIST collars, point %s: %u memories, SPARE_ROWS %u, MBIST_BUS_STAGES %u\n", kPointName, kMems,
              kSpares, kStages);

  suite.run("every background and polarity", [](Bench& b) {
    b.reset();
    b.select(all_mems());
    for (unsigned background = 0; background < 4; ++background) {
      for (bool invert : {false, true}) {
        write_all(b, all_mems(), background, invert);
        read_all(b, all_mems(), background, invert);
        read_all(b, all_mems(), background, !invert);
        for (unsigned other = 0; other < 4; ++other) {
          if (other != background) read_all(b, all_mems(), other, invert);
        }
      }
    }
    b.settle();
    b.deselect();
    for (unsigned m = 0; m < kMems; ++m) b.check_contents(m);
    bool ok = true;
    for (unsigned m = 0; m < kMems; ++m) ok &= expect(b, b.fails_seen(m) > 0, "fails of the complement reads");
    return ok;
  });

  suite.run("addresses at and above DEPTH ignored", [](Bench& b) {
    b.reset();
    b.select(all_mems());
    write_all(b, all_mems(), 1, false);
    // the whole 16-bit range above the smallest memory, with the opposite data
    for (unsigned a = 0; a < 0x10000; a += 61) b.write(a | 0x8000, 1, true);
    for (unsigned a = 0; a < 0x10000; a += 67) b.read(a | 0x8000, 0, true, kRunAnalysis);
    read_all(b, all_mems(), 1, false, kRunAnalysis);
    b.settle();
    bool ok = true;
    for (unsigned m = 0; m < kMems; ++m) {
      ok &= expect(b, b.fails_seen(m) == 0, "no fail above DEPTH");
      ok &= expect(b, entries_in(b.collar(m), kNew) == 0, "no spare taken");
    }
    b.deselect();
    for (unsigned m = 0; m < kMems; ++m) b.check_contents(m);
    return ok;
  });

  suite.run("fault classes of the SRAM model", [](Bench& b) {
    b.reset();
    bool ok = true;
    for (unsigned m = 0; m < kMems; ++m) {
      const Shape& s = kShape[m];
      const unsigned top_bit = s.width - 1;
      std::vector<std::pair<const char*, std::vector<Fault>>> cases;
      cases.push_back({"stuck at 0", {stuck(1, 0, 0, false)}});
      cases.push_back({"stuck at 1", {stuck(2, s.col_mux - 1, top_bit, true)}});
      Fault rise;
      rise.kind = kTransition;
      rise.row = 3;
      rise.column = 1;
      rise.bit = 2;
      rise.value = true;
      Fault fall = rise;
      fall.value = false;
      fall.row = 4;
      cases.push_back({"rising transition", {rise}});
      cases.push_back({"falling transition", {fall}});
      Fault inversion;
      inversion.kind = kInversion;
      inversion.row = 5;
      inversion.column = 2;
      inversion.bit = 1;
      inversion.aggressor_row = 2;
      inversion.aggressor_column = 3;
      inversion.aggressor_bit = 4;
      inversion.rising = true;
      cases.push_back({"inversion coupling", {inversion}});
      Fault idempotent = inversion;
      idempotent.kind = kIdempotent;
      idempotent.value = true;
      idempotent.rising = false;
      idempotent.row = 1;
      idempotent.aggressor_row = 6;
      cases.push_back({"idempotent coupling", {idempotent}});
      Fault same_word = inversion;
      same_word.row = same_word.aggressor_row;
      same_word.column = same_word.aggressor_column;
      same_word.bit = 0;
      cases.push_back({"coupling within one word", {same_word}});
      Fault address;
      address.kind = kAddress;
      address.address = 5;
      address.target = 9;
      cases.push_back({"address fault", {address}});
      cases.push_back({"two faults on one cell", {stuck(1, 1, 1, true), stuck(1, 1, 1, false)}});

      for (auto& [name, faults] : cases) {
        b.clear_faults(m);
        for (unsigned i = 0; i < faults.size(); ++i) b.program_fault(m, i, faults[i]);
        const uint64_t before = b.fails_seen(m);
        b.select(1u << m);
        march_c_minus(b, 1u << m, 0, kRunPlain);
        march_c_minus(b, 1u << m, 1, kRunPlain);
        b.deselect();
        if (b.fails_seen(m) == before) {
          std::printf("  memory %u: %s was not detected\n", m, name);
          ok = false;
        }
      }
      b.clear_faults(m);
    }
    return ok;
  });

  suite.run("analysis: a new entry covers its row", [](Bench& b) {
    b.reset();
    b.program_fault(0, 0, stuck(3, 0, 0, true));
    b.program_fault(0, 1, stuck(3, 1, 0, true));
    b.select(all_mems());
    b.step(kStepLoad, all_mems());
    mats_plus(b, all_mems(), 0, kRunAnalysis);
    bool ok = expect(b, entries_in(b.collar(0), kNew) == 1, "one new entry");
    ok &= port_status(b, 0, false, kSpares > 1, true, false);
    ok &= expect(b, b.collar(0).row[0] == 3, "entry 0 on row 3");
    b.deselect();
    return ok;
  });

  suite.run("analysis: two fails of one row in consecutive cycles", [](Bench& b) {
    b.reset();
    // adjacent words of row 6 fail in consecutive read cycles of the plain read element
    b.program_fault(0, 0, stuck(6, 0, 0, true));
    b.program_fault(0, 1, stuck(6, 1, 0, true));
    b.program_fault(0, 2, stuck(6, 2, 0, true));
    b.select(1);
    b.step(kStepLoad, 1);
    write_all(b, 1, 0, false);
    read_all(b, 1, 0, false, kRunAnalysis);
    b.settle();
    bool ok = expect(b, entries_in(b.collar(0), kNew) == 1, "one spare for the row");
    ok &= port_status(b, 0, false, kSpares > 1, true, false);
    b.deselect();
    return ok;
  });

  suite.run("analysis: a failing committed entry is retired", [](Bench& b) {
    b.reset();
    b.program_fault(0, 0, stuck(2, 1, 0, true));
    b.select(1);
    b.step(kStepLoad, 1);
    mats_plus(b, 1, 0, kRunAnalysis);
    b.step(kStepApply, 1);
    mats_plus(b, 1, 0, kRunVerify);
    b.step(kStepCommit, 1);
    b.settle();
    bool ok = port_status(b, 0, false, kSpares > 1, false, false);
    ok &= expect(b, b.repair_view(0, 0) == (0x8000 | 2), "row 2 on spare 0");
    // the spare row itself fails
    b.program_fault(0, 1, stuck(0, 1, 0, true, true));
    b.step(kStepLoad, 1);
    mats_plus(b, 1, 0, kRunAnalysis);
    ok &= expect(b, b.collar(0).state[0] == kRetired, "spare 0 retired");
    if (kSpares > 1) {
      ok &= expect(b, b.collar(0).state[1] == kNew && b.collar(0).row[1] == 2, "row 2 on spare 1");
      ok &= port_status(b, 0, false, false, true, false);
    } else {
      ok &= port_status(b, 0, true, false, false, false);
    }
    b.step(kStepApply, 1);
    b.settle();
    ok &= expect(b, b.repair_view(0, 0) == (0x4000 | 2), "spare 0 retired in the live register");
    b.deselect();
    return ok;
  });

  suite.run("analysis: no free spare is unrepairable", [](Bench& b) {
    b.reset();
    for (unsigned i = 0; i <= kSpares; ++i) b.program_fault(0, i, stuck(1 + 2 * i, 0, 0, true));
    b.select(1);
    b.step(kStepLoad, 1);
    mats_plus(b, 1, 0, kRunAnalysis);
    bool ok = port_status(b, 0, true, false, true, false);
    b.step(kStepRevert, 1);
    b.settle();
    ok &= port_status(b, 0, false, true, false, false);
    ok &= expect(b, b.repair_view(0, 0) == 0, "reverted to no repair");
    b.deselect();
    return ok;
  });

  suite.run("verify retires and sets verify_failed", [](Bench& b) {
    b.reset();
    b.program_fault(0, 0, stuck(4, 2, 0, true));
    b.select(1);
    b.step(kStepLoad, 1);
    mats_plus(b, 1, 1, kRunAnalysis);
    b.step(kStepApply, 1);
    b.program_fault(0, 1, stuck(0, 2, 0, false, true));
    mats_plus(b, 1, 1, kRunVerify);
    bool ok = port_status(b, 0, false, kSpares > 1, false, true);
    ok &= expect(b, b.collar(0).state[0] == kRetired, "spare 0 retired by the verify run");
    b.step(kStepApply, 1);
    b.settle();
    ok &= port_status(b, 0, false, kSpares > 1, false, false);
    b.deselect();
    return ok;
  });

  suite.run("load, apply, commit and revert", [](Bench& b) {
    b.reset();
    bool ok = true;
    const unsigned m = kMems - 1;
    b.program_fault(m, 0, stuck(1, 0, 0, true));
    b.select(1u << m);
    b.step(kStepLoad, 1u << m);
    mats_plus(b, 1u << m, 2, kRunAnalysis);
    ok &= port_status(b, m, false, kSpares > 1, true, false);
    ok &= expect(b, b.repair_view(m, 0) == 0, "live untouched before apply");
    b.step(kStepApply, 1u << m);
    b.settle();
    ok &= expect(b, b.repair_view(m, 0) == (0x8000 | 1), "applied");
    mats_plus(b, 1u << m, 2, kRunVerify);
    ok &= port_status(b, m, false, kSpares > 1, true, false);
    b.step(kStepCommit, 1u << m);
    b.settle();
    ok &= port_status(b, m, false, kSpares > 1, false, false);
    // a second round that is reverted returns to the committed repair
    b.program_fault(m, 1, stuck(rows_of(m) - 1, 1, 0, false));
    b.step(kStepLoad, 1u << m);
    mats_plus(b, 1u << m, 2, kRunAnalysis);
    b.step(kStepApply, 1u << m);
    b.settle();
    b.step(kStepRevert, 1u << m);
    b.settle();
    ok &= expect(b, b.repair_view(m, 0) == (0x8000 | 1), "revert keeps the committed entry");
    if (kSpares > 1) ok &= expect(b, b.repair_view(m, 1) == 0, "revert drops the new entry");
    // steps outside the mask change nothing
    b.step(kStepRevert, all_mems() & ~(1u << m));
    b.settle();
    ok &= expect(b, b.repair_view(m, 0) == (0x8000 | 1), "other masks leave the memory");
    b.deselect();
    return ok;
  });

  suite.run("a step drops the table updates in flight", [](Bench& b) {
    b.reset();
    for (unsigned gap = 1; gap <= 4; ++gap) b.program_fault(0, gap - 1, stuck(gap, 0, 0, true));
    b.select(1);
    b.step(kStepLoad, 1);
    write_all(b, 1, 0, false);
    // the read of row g meets a commit g cycles later
    for (unsigned gap = 1; gap <= 4; ++gap) {
      b.read(gap * kShape[0].col_mux, 0, false, kRunAnalysis);
      b.idle(gap - 1);
      b.step(kStepCommit, 1);
      b.settle();
    }
    bool ok = expect(b, entries_in(b.collar(0), kCommitted) == 1 && b.collar(0).row[0] == 4,
                     "only the fail four cycles ahead of its step is taken");
    ok &= port_status(b, 0, false, kSpares > 1, false, false);
    b.deselect();
    return ok;
  });

  suite.run("repair chain capture, shift and update", [](Bench& b) {
    b.reset();
    bool ok = true;
    std::mt19937_64 rng(seed_chain_data);
    const unsigned length = kMems * kChainBits;
    std::vector<bool> load(length);
    for (unsigned i = 0; i < length; ++i) load[i] = rng() & 1;
    // shift a load in, live untouched until the update
    for (unsigned i = 0; i < length; ++i) {
      Cmd c;
      c.shift = true;
      c.si = load[i];
      b.cycle(c);
    }
    b.idle(kStages + 2);
    for (unsigned m = 0; m < kMems; ++m) ok &= expect(b, b.repair_view(m, 0) == 0, "live untouched by shifts");
    Cmd update;
    update.update = true;
    b.cycle(update);
    b.idle(kStages + 2);
    // the bit shifted in first sits at chain position 0, bit 0 of the last collar
    const unsigned last = kMems - 1;
    ok &= expect(b, (b.repair_view(last, 0) & 1) == load[0], "first bit at position 0");
    // capture and read out the same order
    Cmd capture;
    capture.capture = true;
    b.cycle(capture);
    std::vector<bool> out;
    for (unsigned i = 0; i < length + 2 * kStages; ++i) {
      Cmd c;
      c.shift = i < length;
      if (i >= 2 * kStages) out.push_back(b.chain_ret());
      b.cycle(c);
    }
    for (unsigned i = 0; i < length; ++i) {
      if (out[i] != load[i]) {
        ok = false;
        b.error("chain read-out differs at position " + std::to_string(i));
        break;
      }
    }
    // capture and shift together capture; update and apply together apply
    Cmd both;
    both.capture = true;
    both.shift = true;
    b.cycle(both);
    Cmd meet;
    meet.update = true;
    meet.step = kStepApply;
    meet.step_mask = 1;
    b.cycle(meet);
    b.idle(kSettleLatency);
    return ok;
  });

  suite.run("mission multiplexing with select low", [](Bench& b) {
    b.reset();
    std::mt19937_64 rng(seed_mission_data);
    for (unsigned i = 0; i < 3000; ++i) {
      Func f;
      f.en = rng() % 4 != 0;
      f.mem = rng() % kMems;
      f.write = (rng() & 1) || i < 600;
      f.addr = rng() % kShape[f.mem].depth();
      f.wdata = rng();
      // test commands without select reach no memory
      Cmd c;
      c.op = rng() % 3;
      c.addr = rng() % 512;
      c.background = rng() % 4;
      b.cycle(c, f);
    }
    b.idle(4);
    // the command that raises select finds the select register low, so it writes nothing
    Cmd first;
    first.select = all_mems();
    first.op = kOpWrite;
    first.background = 3;
    first.invert = true;
    b.cycle(first);
    b.idle(kStages + 2);
    for (unsigned m = 0; m < kMems; ++m) b.check_contents(m);
    bool ok = true;
    for (unsigned m = 0; m < kMems; ++m) ok &= expect(b, b.fails_seen(m) == 0, "no fail in mission");
    // the first command with select has no access, as the select is registered
    b.select(all_mems());
    write_all(b, all_mems(), 3, false);
    Func f;
    f.en = true;
    f.write = true;
    f.wdata = ~0ULL;
    b.cycle(b.hold(), f);
    read_all(b, all_mems(), 3, false);
    b.settle();
    for (unsigned m = 0; m < kMems; ++m) ok &= expect(b, b.fails_seen(m) == 0, "functional port ignored in test");
    b.deselect();
    return ok;
  });

  suite.run("reset in mid-run and an access in the first cycle after", [](Bench& b) {
    b.reset();
    b.program_fault(1 % kMems, 0, stuck(1, 0, 0, true));
    b.select(all_mems());
    b.step(kStepLoad, all_mems());
    write_all(b, all_mems(), 0, false);
    for (unsigned a = 0; a < 40; ++a) b.read(a, 0, false, kRunAnalysis);
    b.step(kStepApply, all_mems());
    for (unsigned a = 0; a < 5; ++a) b.read(a, 0, false, kRunAnalysis);
    b.reset();
    bool ok = true;
    for (unsigned m = 0; m < kMems; ++m) {
      ok &= expect(b, b.repair_view(m, 0) == 0, "repair cleared by reset");
      ok &= port_status(b, m, false, false, false, false);
    }
    Func f;
    f.en = true;
    f.mem = 0;
    f.write = true;
    f.addr = 3;
    f.wdata = 0x5A;
    b.cycle(b.hold(), f);
    f.write = false;
    b.cycle(b.hold(), f);
    b.idle(kSettleLatency);
    return ok;
  });

  suite.run("random traffic against the reference", [](Bench& b) {
    b.reset();
    std::mt19937_64 rng(seed_random_traffic);
    std::mt19937_64 fault_rng(seed_random_faults);
    for (unsigned round = 0; round < 12; ++round) {
      for (unsigned m = 0; m < kMems; ++m) {
        b.clear_faults(m);
        for (unsigned i = 0; i < 1 + fault_rng() % 4; ++i) {
          Fault f;
          f.kind = 1 + fault_rng() % 5;
          f.row = fault_rng() % rows_of(m);
          f.column = fault_rng() % kShape[m].col_mux;
          f.bit = fault_rng() % kShape[m].width;
          f.value = fault_rng() & 1;
          f.spare = fault_rng() % 6 == 0;
          if (f.spare) f.row = fault_rng() % kSpares;
          f.aggressor_row = fault_rng() % rows_of(m);
          f.aggressor_column = fault_rng() % kShape[m].col_mux;
          f.aggressor_bit = fault_rng() % kShape[m].width;
          f.rising = fault_rng() & 1;
          f.address = fault_rng() % kShape[m].depth();
          f.target = fault_rng() % kShape[m].depth();
          b.program_fault(m, i, f);
        }
      }
      const unsigned mask = 1 + rng() % all_mems();
      b.select(mask);
      b.step(kStepLoad, mask);
      // write every address first, then random operations
      write_all(b, mask, rng() % 4, rng() & 1);
      bool captured = false;
      for (unsigned i = 0; i < 3000; ++i) {
        Cmd c = b.hold();
        c.op = 1 + rng() % 2;
        c.addr = rng() % (range_words(mask) + 64);
        c.background = rng() % 4;
        c.invert = rng() & 1;
        c.run = rng() % 3;
        if (rng() % 40 == 0) {
          c.step = 1 + rng() % 4;
          c.step_mask = rng() % 256;
        }
        if (rng() % 50 == 0) c.capture = true;
        if (rng() % 10 == 0) {
          c.shift = true;
          c.si = rng() & 1;
        }
        // an update loads a captured copy only, as shifted data may hold two entries on one row
        if (rng() % 30 == 0 && captured) c.update = true;
        if (c.capture) captured = true;
        else if (c.shift) captured = false;
        b.cycle(c);
      }
      b.settle();
      b.deselect();
    }
    return true;
  });

  std::printf("%d passed, %d failed\n", suite.passed, suite.failed);
  return suite.failed ? 1 : 0;
}
