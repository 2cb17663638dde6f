// Unit testbench of the register block and the scheduler. The configuration
// bank is the real one. The mode controller, the LBIST engine, the status
// sources and the OTP controller are stand-ins driven from here, so every
// answer the scheduler can get is reachable, also the ones that the top level
// only shows once the LBIST engine runs.

#include <cstdint>
#include <cstdio>
#include <deque>
#include <functional>
#include <memory>
#include <string>
#include <vector>

#include "Vbfs_apb_tb.h"
#include "verilated.h"
#include "../common/unit_suite.h"
#include "../../../sw/include/bfs_regs.h"

namespace {

constexpr uint64_t kCycleBudget = 20000;
constexpr int kOtpProgramLatency = 32;

enum Kind { kEnter = 0, kExit = 1, kAbort = 2 };
enum Result {
  kOpened = 0,
  kMission = 1,
  kRefused = 2,
  kCheckFailed = 3,
  kQuiesceTimeout = 4,
  kTableRefused = 5,
  kWrapperRefused = 6,
  kWrapperFailed = 7
};

struct Access {
  bool error = false;
  uint32_t data = 0;
  int cycles = 0;
  uint64_t access_cycle = 0;
};

// cycles from the access phase of a COMMAND run refused at its request to its error bit
constexpr uint64_t kRefusedRunErrorCycles = 3;

// the WRAPPER word holds a code for each of the 4 cores of the default configuration, and
// resets to WP_INTEST in each
constexpr int kCores = 4;
constexpr uint32_t kWrapperMask = (1u << (BFS_CFG_WRAPPER_CODE_WIDTH * kCores)) - 1;
constexpr uint32_t wrapper_reset() {
  uint32_t word = 0;
  for (int k = 0; k < kCores; k++) word |= BFS_WIR_WP_INTEST << BFS_CFG_WRAPPER_CODE_SHIFT(k);
  return word;
}

// SLOTS resets to edge k mod SHIFT_DIV for core k, at SHIFT_DIV 4
constexpr uint32_t slots_reset() {
  uint32_t word = 0;
  for (int k = 0; k < kCores; k++) word |= uint32_t(k % 4) << BFS_CFG_SLOT_SHIFT(k);
  return word;
}

// WRAPPER_STATUS of the port controller after reset: the override high, nothing failed
constexpr uint32_t kWrapperStatusReset = BFS_WRAPPER_FLUSH_OVERRIDE;

class Bench {
 public:
  explicit Bench(VerilatedContext* context) : top_(new Vbfs_apb_tb{context}) {
    auto* t = top_.get();
    t->rst_n = 0;
    t->otp_req_ready = 1;
    t->status = uint64_t(1) << BFS_STATUS_SYS_READY;
    t->rsp_refusal = BFS_REFUSE_BUSY;
    steps(3);
    t->rst_n = 1;
    steps(2);
  }
  Vbfs_apb_tb* top() { return top_.get(); }
  uint64_t cycle() const { return cycle_; }
  int errors() const { return errors_; }
  void error(const std::string& what) {
    if (errors_ < 20) std::printf("  error at cycle %llu: %s\n", (unsigned long long)cycle_, what.c_str());
    errors_++;
  }

  // the hook runs once per cycle before the edge, after the outputs settled
  std::function<void(Bench&)> hook;

  void settle() {
    auto* t = top_.get();
    if (cycle_ >= kCycleBudget) throw CycleBudgetExceeded("cycle budget exceeded");
    t->clk = 0;
    t->eval();
    if (t->cpu_req_valid) requests_.push_back(t->cpu_req_kind);
    if (t->irq != irq_prev_) irq_changes_++;
    if (t->irq && !irq_prev_) irq_rise_ = cycle_;
    irq_prev_ = t->irq;
    // otp controller stand-in: one program at a time, answered after its latency
    if (t->otp_req_valid && t->otp_req_ready) {
      otp_log_.push_back({t->otp_req_addr, t->otp_req_wdata, t->otp_req_write != 0});
      otp_due_.push_back(cycle_ + kOtpProgramLatency);
    }
    t->otp_rsp_valid = !otp_due_.empty() && otp_due_.front() == cycle_;
    t->otp_rsp_error = t->otp_rsp_valid && otp_error_next_;
    if (t->otp_rsp_valid) {
      otp_due_.pop_front();
      otp_error_next_ = false;
    }
    if (hook) hook(*this);
    t->eval();
  }

  void edge() {
    auto* t = top_.get();
    t->clk = 1;
    t->eval();
    cycle_++;
    t->rsp_accepted = 0;
    t->rsp_refused = 0;
    t->rsp_finished = 0;
    t->rsp_released = 0;
    t->rsp_abort_done = 0;
    t->bank_lock = 0;
    t->bank_unlock = 0;
  }

  void step() {
    settle();
    edge();
  }
  void steps(int n) {
    for (int i = 0; i < n; i++) step();
  }

  // one transfer: setup, then access until pready
  Access apb(bool write, unsigned addr, uint32_t data = 0, unsigned strobe = 0xF, unsigned prot = 0) {
    auto* t = top_.get();
    t->psel = 1;
    t->penable = 0;
    t->pwrite = write;
    t->paddr = addr;
    t->pwdata = data;
    t->pstrb = strobe;
    t->pprot = prot;
    step();
    t->penable = 1;
    Access result;
    for (int i = 0; i < 50; i++) {
      settle();
      result.cycles = i + 2;
      if (t->pready) {
        result.error = t->pslverr;
        result.data = t->prdata;
        result.access_cycle = cycle_;
        edge();
        t->psel = 0;
        t->penable = 0;
        if (result.cycles != 2) error("access took " + std::to_string(result.cycles) + " cycles");
        return result;
      }
      edge();
    }
    error("access never completed");
    t->psel = 0;
    t->penable = 0;
    return result;
  }

  uint32_t read(unsigned addr) {
    Access a = apb(false, addr);
    if (a.error) error("read of " + std::to_string(addr) + " refused");
    return a.data;
  }
  void write(unsigned addr, uint32_t data, unsigned strobe = 0xF) {
    if (apb(true, addr, data, strobe).error) error("write of " + std::to_string(addr) + " refused");
  }

  // waits for the scheduler's next request to the mode controller
  bool wait_request(int kind, int timeout = 20) {
    for (int i = 0; i <= timeout; i++) {
      if (seen_ < requests_.size()) {
        int got = requests_[seen_++];
        if (got == kind) return true;
        error("request " + std::to_string(got) + " instead of " + std::to_string(kind));
        return false;
      }
      if (i < timeout) step();
    }
    error("request " + std::to_string(kind) + " not seen");
    return false;
  }
  bool no_request(int cycles) {
    for (int i = 0; i < cycles; i++) step();
    if (seen_ < requests_.size()) {
      error("unexpected request " + std::to_string(requests_[seen_]));
      seen_ = requests_.size();
      return false;
    }
    return true;
  }

  // one-cycle answer of the mode controller stand-in
  void answer(const std::function<void(Vbfs_apb_tb*)>& set) {
    set(top_.get());
    step();
  }

  uint32_t irq_status() { return read(BFS_IRQ_STATUS_OFFSET); }
  unsigned refusal() { return (read(BFS_RESULT_OFFSET) & BFS_RESULT_REFUSAL_MASK) >> BFS_RESULT_REFUSAL_SHIFT; }
  void clear_irq() { write(BFS_IRQ_STATUS_OFFSET, 0xF); }

  // an accepted run with the bank lock taken over, up to the open
  bool run_to_open() {
    write(BFS_COMMAND_OFFSET, BFS_COMMAND_RUN);
    if (!wait_request(kEnter)) return false;
    answer([](Vbfs_apb_tb* t) { t->rsp_accepted = 1; });
    answer([](Vbfs_apb_tb* t) { t->bank_lock = 1; });
    steps(4);
    answer([](Vbfs_apb_tb* t) { t->bank_unlock = 1; });
    answer([](Vbfs_apb_tb* t) {
      t->rsp_finished = 1;
      t->rsp_result = kOpened;
    });
    return true;
  }

  struct OtpRequest {
    unsigned addr;
    uint32_t wdata;
    bool write;
  };
  std::vector<OtpRequest> otp_log_;
  bool otp_error_next_ = false;
  int irq_changes_ = 0;
  uint64_t irq_rise_ = 0;

 private:
  std::unique_ptr<Vbfs_apb_tb> top_;
  uint64_t cycle_ = 0;
  int errors_ = 0;
  std::vector<int> requests_;
  size_t seen_ = 0;
  std::deque<uint64_t> otp_due_;
  bool irq_prev_ = false;
};

}  // namespace

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  context->fatalOnError(false);
  Suite<Bench> suite{context.get()};

  suite.run("access during reset waits and completes after", [](Bench& b) {
    auto* t = b.top();
    t->rst_n = 0;
    t->psel = 1;
    t->penable = 0;
    t->pwrite = 0;
    t->paddr = BFS_ID_OFFSET;
    t->pprot = 0;
    b.step();
    t->penable = 1;
    bool ok = true;
    for (int i = 0; i < 6; i++) {
      b.settle();
      ok &= expect(b, !t->pready && !t->pslverr && !t->irq, "pready, pslverr and irq low in reset");
      b.edge();
    }
    t->rst_n = 1;
    int waited = 0;
    for (; waited < 4; waited++) {
      b.settle();
      if (t->pready) break;
      b.edge();
    }
    ok &= expect(b, t->pready && !t->pslverr && t->prdata == BFS_ID_VALUE, "waiting read completes with the ID");
    ok &= expect(b, waited == 1, "completes in the second cycle after reset (" + std::to_string(waited) + ")");
    b.edge();
    t->psel = 0;
    t->penable = 0;
    b.step();
    // an access in the first cycle after another reset
    t->rst_n = 0;
    b.step();
    t->rst_n = 1;
    ok &= expect(b, b.read(BFS_ID_OFFSET) == BFS_ID_VALUE, "first access after reset");
    return ok;
  });

  suite.run("register map, errors and write-only reads", [](Bench& b) {
    struct Case {
      bool write;
      unsigned addr;
      unsigned prot;
      bool error;
    };
    const Case cases[] = {
        {false, BFS_ID_OFFSET, 0, false},          {false, BFS_ID_OFFSET, 2, true},
        {false, BFS_ID_OFFSET, 1, false},          {false, BFS_ID_OFFSET, 4, false},
        {true, BFS_ID_OFFSET, 0, true},            {true, BFS_STATUS_LO_OFFSET, 0, true},
        {true, BFS_STATUS_HI_OFFSET, 0, true},     {true, BFS_RESULT_OFFSET, 0, true},
        {true, BFS_FAULT_OFFSET, 0, true},         {false, BFS_COMMAND_OFFSET, 0, false},
        {false, BFS_LC_ADVANCE_OFFSET, 0, false},  {false, BFS_PUF_STATUS_OFFSET, 0, false},
        {true, BFS_PUF_STATUS_OFFSET, 0, true},    {false, BFS_WRAPPER_STATUS_OFFSET, 0, false},
        {true, BFS_WRAPPER_STATUS_OFFSET, 0, true}, {false, 0x02C, 0, true},
        {false, 0x3FC, 0, true},
        {false, 0x002, 0, true},                   {true, BFS_IRQ_ENABLE_OFFSET + 1, 0, true},
        {false, 0x7C0, 0, true},                   {false, 0x800, 0, true},
        {false, 0xFFC, 0, true},                   {false, bfs_cfg_address(BFS_CFG_WRAPPER), 0, false},
        {false, bfs_cfg_address(0x06), 0, false},  {false, bfs_cfg_address(0x07), 0, false},  {false, bfs_cfg_address(0x04), 0, false},
        {false, bfs_cfg_address(0x0F), 0, false},  {false, bfs_cfg_address(0xBF), 0, true},
        {false, bfs_cfg_address(0xC0), 0, false},  {false, bfs_cfg_address(0xC3), 0, false},
        {false, bfs_cfg_address(0xC4), 0, false},  {true, bfs_cfg_address(0xC4), 0, true},
        {false, bfs_cfg_address(BFS_CFG_WRAPPER_STATUS), 0, false},
        {true, bfs_cfg_address(BFS_CFG_WRAPPER_STATUS), 0, true},
        {false, bfs_cfg_address(0xC6), 0, false},  {true, bfs_cfg_address(0xC6), 0, true},
        {false, bfs_cfg_address(0xC7), 0, true},   {false, bfs_cfg_address(0xCF), 0, true},
        {false, bfs_cfg_address(0xD0), 0, false},  {false, bfs_cfg_address(0xDF), 0, false},
        {true, bfs_cfg_address(0xC0), 0, true},    {true, bfs_cfg_address(0xC3), 0, true},
        {true, bfs_cfg_address(0xD0), 0, true},    {true, bfs_cfg_address(0xDF), 0, true},
        {false, bfs_cfg_address(0x70), 0, false},  {false, bfs_cfg_address(0x71), 0, false},
        {false, bfs_cfg_address(0x72), 0, true},   {false, bfs_cfg_address(0xE8), 0, true},
        {true, bfs_cfg_address(0xE0), 0, true},    {true, bfs_cfg_address(0xE7), 0, true},
        {false, bfs_cfg_address(0xE7), 0, false},  {false, bfs_cfg_address(0x67), 0, false},
        {false, bfs_cfg_address(0x5F), 0, false},  {true, BFS_IRQ_ENABLE_OFFSET, 2, true},
        {true, bfs_cfg_address(0x10), 2, true}};
    auto reset_value = [](unsigned addr) -> uint32_t {
      if (addr == bfs_cfg_address(BFS_CFG_WRAPPER)) return wrapper_reset();
      if (addr == bfs_cfg_address(BFS_CFG_SLOTS)) return slots_reset();
      if (addr == bfs_cfg_address(BFS_CFG_BUDGET)) return 0x7FFu;
      if (addr == BFS_WRAPPER_STATUS_OFFSET || addr == bfs_cfg_address(BFS_CFG_WRAPPER_STATUS))
        return kWrapperStatusReset;
      return 0;
    };
    b.top()->wrapper_status = kWrapperStatusReset;
    b.step();
    bool ok = true;
    for (const Case& c : cases) {
      Access a = b.apb(c.write, c.addr, 0xFFFFFFFF, 0xF, c.prot);
      const std::string what = std::string(c.write ? "write " : "read ") + std::to_string(c.addr) +
                               " prot " + std::to_string(c.prot);
      ok &= expect(b, a.error == c.error, what + (c.error ? " refused" : " accepted"));
      ok &= expect(b, c.write || a.error || c.addr == BFS_ID_OFFSET || a.data == reset_value(c.addr),
                   what + " reads its reset value (read " + std::to_string(a.data) + ")");
      ok &= expect(b, !a.error || a.data == 0, what + " error without data");
    }
    // refused writes changed nothing
    ok &= expect(b, b.read(BFS_IRQ_ENABLE_OFFSET) == 0, "enable untouched by refused writes");
    ok &= expect(b, b.read(bfs_cfg_address(0x10)) == 0, "seed untouched by a non-secure write");
    ok &= expect(b, b.read(bfs_cfg_address(BFS_CFG_SCAN)) == (12u << 16 | 1024u), "SCAN reset value");
    ok &= expect(b, b.read(bfs_cfg_address(BFS_CFG_TIMING)) == (64u << 16 | 2u << 8 | 4u), "TIMING reset value");
    ok &= expect(b, b.read(bfs_cfg_address(BFS_CFG_LBIST)) == 1, "LBIST reset value");
    ok &= expect(b, b.read(bfs_cfg_address(BFS_CFG_WRAPPER)) == 0x249u, "WRAPPER reset value at 4 cores");
    b.top()->wrapper_status = 0;
    return ok;
  });

  suite.run("status, result, fault and check words", [](Bench& b) {
    auto* t = b.top();
    t->status = 0x0005'5AA5'1234'56F9ull;
    t->lbist_running = 1;
    t->lbist_done = 0;
    t->lbist_pass = 1;
    t->lbist_first_fail = 0xA;
    t->lbist_config_error = 1;
    t->keystore_error = 1;
    t->check_vector[3] = 0xDEADBEEF;
    t->check_vector[7] = 0x80000001;
    b.step();
    bool ok = expect(b, b.read(BFS_STATUS_LO_OFFSET) == 0x123456F9u, "STATUS_LO");
    ok &= expect(b, b.read(BFS_STATUS_HI_OFFSET) == 0x00055AA5u, "STATUS_HI");
    uint32_t result = b.read(BFS_RESULT_OFFSET);
    ok &= expect(b, result == (BFS_RESULT_RUNNING | BFS_RESULT_PASS | BFS_RESULT_CONFIG_ERROR |
                               (0xAu << BFS_RESULT_FIRST_FAIL_SHIFT)),
                 "RESULT " + std::to_string(result));
    // the status word above carries the entropy alarm and a failed check, no quiesce timeout
    uint32_t fault = b.read(BFS_FAULT_OFFSET);
    ok &= expect(b, fault == (BFS_FAULT_KEYSTORE | BFS_FAULT_ENTROPY | BFS_FAULT_FLUSH_CHECK), "FAULT " + std::to_string(fault));
    t->status = (uint64_t(1) << BFS_STATUS_QUIESCE_TIMEOUT) | (uint64_t(1) << BFS_STATUS_CHECK_FAILED_CHAINS) |
                (uint64_t(1) << BFS_STATUS_SYS_READY);
    t->keystore_error = 0;
    t->otp_error = 1;
    b.step();
    fault = b.read(BFS_FAULT_OFFSET);
    ok &= expect(b, fault == (BFS_FAULT_OTP | BFS_FAULT_QUIESCE | BFS_FAULT_FLUSH_CHECK), "FAULT " + std::to_string(fault));
    ok &= expect(b, b.read(bfs_cfg_address(BFS_CFG_CHECK_VECTOR(3))) == 0xDEADBEEFu, "check word 3");
    ok &= expect(b, b.read(bfs_cfg_address(BFS_CFG_CHECK_VECTOR(7))) == 0x80000001u, "check word 7");
    ok &= expect(b, b.read(bfs_cfg_address(BFS_CFG_CHECK_VECTOR(0))) == 0, "check word 0");

    // the budget error and the failing cores in RESULT and in word 0xC6
    t->lbist_budget_error = 1;
    t->lbist_fail_cores = 0x0A;
    b.step();
    result = b.read(BFS_RESULT_OFFSET);
    ok &= expect(b, result == (BFS_RESULT_RUNNING | BFS_RESULT_PASS | BFS_RESULT_CONFIG_ERROR |
                               (0xAu << BFS_RESULT_FIRST_FAIL_SHIFT) | BFS_RESULT_BUDGET_ERROR |
                               (0x0Au << BFS_RESULT_FAIL_CORES_SHIFT)),
                 "RESULT with budget error and cores " + std::to_string(result));
    ok &= expect(b, b.read(bfs_cfg_address(BFS_CFG_LBIST_CORES)) == (0x0Au | BFS_LBIST_CORES_BUDGET_ERROR),
                 "word 0xC6");
    t->lbist_budget_error = 0;
    t->lbist_fail_cores = 0x05;
    b.step();
    result = b.read(BFS_RESULT_OFFSET);
    ok &= expect(b, (result & (BFS_RESULT_BUDGET_ERROR | BFS_RESULT_FAIL_CORES_MASK)) ==
                        (0x05u << BFS_RESULT_FAIL_CORES_SHIFT),
                 "RESULT follows " + std::to_string(result));
    ok &= expect(b, b.read(bfs_cfg_address(BFS_CFG_LBIST_CORES)) == 0x05u, "word 0xC6 follows");
    for (unsigned strobe : {0xFu, 0x1u}) {
      Access a = b.apb(true, bfs_cfg_address(BFS_CFG_LBIST_CORES), 0xFFFF'FFFFu, strobe);
      ok &= expect(b, a.error && a.data == 0, "write to word 0xC6 refused");
    }
    t->lbist_fail_cores = 0;
    return ok;
  });

  suite.run("power-aware words in the bank window", [](Bench& b) {
    const unsigned mode = bfs_cfg_address(BFS_CFG_MODE);
    const unsigned weight0 = bfs_cfg_address(BFS_CFG_WEIGHT(0));
    const unsigned weight1 = bfs_cfg_address(BFS_CFG_WEIGHT(4));
    const unsigned slots = bfs_cfg_address(BFS_CFG_SLOTS);
    const unsigned budget = bfs_cfg_address(BFS_CFG_BUDGET);
    const unsigned count = bfs_cfg_address(BFS_CFG_COUNT(5));
    bool ok = expect(b, b.read(weight0) == 0 && b.read(weight1) == 0, "weights reset to zero");
    ok &= expect(b, b.read(slots) == slots_reset(), "SLOTS reset value");
    ok &= expect(b, b.read(budget) == 0x7FFu, "BUDGET reset value");

    // four cores: every weight byte of WEIGHT0, none of WEIGHT1, 12 slot bits, 4 skip bits
    b.write(weight0, 0xFFFF'FFFFu);
    b.write(weight1, 0xFFFF'FFFFu);
    b.write(slots, 0xFFFF'FFFFu);
    b.write(budget, 0xFFFF'FFFFu);
    b.write(count, 0xFFFF'FFFFu);
    ok &= expect(b, b.read(weight0) == 0xFFFF'FFFFu, "WEIGHT0 holds four cores");
    ok &= expect(b, b.read(weight1) == 0, "WEIGHT1 holds no core");
    ok &= expect(b, b.read(slots) == 0xFFFu, "SLOTS holds four cores");
    ok &= expect(b, b.read(budget) == 0x7FFu, "BUDGET holds 11 bits");
    ok &= expect(b, b.read(count) == 0x0F1F'FFFFu, "count word keeps four skip bits");

    // byte strobes
    b.write(weight0, 0x1122'3344u, 0x5);
    ok &= expect(b, b.read(weight0) == 0xFF22'FF44u, "WEIGHT0 bytes 0 and 2");
    b.write(budget, 0x0000'0012u, 0x1);
    ok &= expect(b, b.read(budget) == 0x712u, "BUDGET byte 0");
    b.write(count, 0x0500'0000u, 0x8);
    ok &= expect(b, b.read(count) == 0x051F'FFFFu, "skip byte alone");
    b.write(slots, 0u, 0x2);
    ok &= expect(b, b.read(slots) == 0x0FFu, "SLOTS byte 1");
    b.write(mode, BFS_CFG_MODE_STAGGER | BFS_MODE_LBIST);
    ok &= expect(b, b.read(mode) == (BFS_CFG_MODE_STAGGER | BFS_MODE_LBIST), "stagger bit");

    // locked: refused and unchanged, then writable again
    b.answer([](Vbfs_apb_tb* t) { t->bank_lock = 1; });
    for (unsigned address : {weight0, weight1, slots, budget, count, mode}) {
      ok &= expect(b, b.apb(true, address, 0).error, "write refused while locked");
    }
    ok &= expect(b, b.read(weight0) == 0xFF22'FF44u && b.read(budget) == 0x712u && b.read(slots) == 0x0FFu,
                 "locked words unchanged and readable");
    b.answer([](Vbfs_apb_tb* t) { t->bank_unlock = 1; });
    b.write(budget, 0);
    ok &= expect(b, b.read(budget) == 0, "BUDGET writable after the unlock");
    return ok;
  });

  suite.run("memory BIST result words, fail log and repair fault", [](Bench& b) {
    auto* t = b.top();
    // mbist_status_t from its top bit: running, done, pass, config error, outcome of memories 7
    // to 0, fail count, log entries
    const uint64_t outcomes = 0xC000 | (BFS_OUTCOME_FAIL << 6) | (BFS_OUTCOME_REPAIRED << 4) |
                              (BFS_OUTCOME_PASS << 2) | BFS_OUTCOME_FAIL;
    t->mbist_status = (uint64_t(0xB) << 36) | (outcomes << 20) | (uint64_t(0x1234) << 4) | 3;
    t->repair_status = 0x0029'0397u;
    for (int w = 0; w < 16; w++) t->mbist_log[w] = 0xA000'0000u + 0x0101u * w;
    b.step();
    bool ok = expect(b, b.read(bfs_cfg_address(BFS_CFG_MBIST_RESULT)) ==
                            (BFS_MBIST_RESULT_RUNNING | BFS_MBIST_RESULT_PASS | BFS_MBIST_RESULT_CONFIG_ERROR |
                             3u << BFS_MBIST_RESULT_LOG_SHIFT),
                     "MBIST_RESULT");
    // memories 4 to 7 are not in the default configuration
    ok &= expect(b, b.read(bfs_cfg_address(BFS_CFG_MBIST_OUTCOME)) == (outcomes & 0xFF), "MBIST_OUTCOME");
    ok &= expect(b, b.read(bfs_cfg_address(BFS_CFG_MBIST_FAIL_COUNT)) == 0x1234, "MBIST_FAIL_COUNT");
    ok &= expect(b, b.read(bfs_cfg_address(BFS_CFG_REPAIR_STATUS)) == 0x0029'0397u, "REPAIR_STATUS");
    for (int e = 0; e < 8; e++) {
      for (int w = 0; w < 2; w++) {
        const uint32_t expected = e < 3 ? 0xA000'0000u + 0x0101u * (2 * e + w) : 0;
        ok &= expect(b, b.read(bfs_cfg_address(BFS_CFG_FAIL_LOG(e) + w)) == expected,
                     "fail log entry " + std::to_string(e) + " word " + std::to_string(w));
      }
    }
    ok &= expect(b, b.apb(true, bfs_cfg_address(BFS_CFG_FAIL_LOG(0)), 0).error, "fail log read only");
    ok &= expect(b, b.read(BFS_FAULT_OFFSET) == 0, "no repair fault yet");
    t->status = (uint64_t(1) << BFS_STATUS_REPAIR_FAULT) | (uint64_t(1) << BFS_STATUS_SYS_READY);
    b.step();
    ok &= expect(b, b.read(BFS_FAULT_OFFSET) == BFS_FAULT_REPAIR, "FAULT repair bit");
    return ok;
  });

  suite.run("PUF status word, FAULT bit 6 and the release in ID", [](Bench& b) {
    auto* t = b.top();
    // release 1.4 of the part "BFS"
    bool ok = expect(b, b.read(BFS_ID_OFFSET) == 0x4246'5314u, "ID");
    ok &= expect(b, b.read(BFS_PUF_STATUS_OFFSET) == 0, "PUF_STATUS after reset");
    t->puf_status = 0x0015'1A92u;
    b.step();
    ok &= expect(b, b.read(BFS_PUF_STATUS_OFFSET) == 0x0015'1A92u, "PUF_STATUS");
    ok &= expect(b, b.read(bfs_cfg_address(BFS_CFG_PUF_STATUS)) == 0x0015'1A92u, "word 0xC4 in the bank window");
    Access a = b.apb(true, BFS_PUF_STATUS_OFFSET, 0);
    ok &= expect(b, a.error, "PUF_STATUS is read only");
    a = b.apb(true, bfs_cfg_address(BFS_CFG_PUF_STATUS), 0);
    ok &= expect(b, a.error, "word 0xC4 is read only");
    ok &= expect(b, b.read(BFS_PUF_STATUS_OFFSET) == 0x0015'1A92u, "unchanged by the refused writes");
    ok &= expect(b, b.read(BFS_FAULT_OFFSET) == 0, "no PUF fault yet");
    t->status = (uint64_t(1) << BFS_STATUS_PUF_FAULT) | (uint64_t(1) << BFS_STATUS_SYS_READY);
    b.step();
    ok &= expect(b, b.read(BFS_FAULT_OFFSET) == BFS_FAULT_PUF, "FAULT PUF bit");
    t->status = (uint64_t(1) << BFS_STATUS_PUF_KEY_LOADED) | (uint64_t(1) << BFS_STATUS_PUF_ENROLLING) |
                (uint64_t(1) << BFS_STATUS_SYS_READY);
    b.step();
    ok &= expect(b, b.read(BFS_FAULT_OFFSET) == 0, "other PUF bits set no fault");
    ok &= expect(b, b.read(BFS_STATUS_HI_OFFSET) == (3u << (BFS_STATUS_PUF_KEY_LOADED - 32)), "STATUS_HI PUF bits");
    return ok;
  });

  suite.run("wrapper status word, FAULT bit 7 and the WRAPPER word", [](Bench& b) {
    auto* t = b.top();
    const uint32_t word = 0x0006'A5C3u;
    bool ok = expect(b, b.read(BFS_WRAPPER_STATUS_OFFSET) == 0, "WRAPPER_STATUS after reset");
    t->wrapper_status = word;
    b.step();
    ok &= expect(b, b.read(BFS_WRAPPER_STATUS_OFFSET) == word, "WRAPPER_STATUS");
    ok &= expect(b, b.read(bfs_cfg_address(BFS_CFG_WRAPPER_STATUS)) == word, "word 0xC5 in the bank window");
    t->wrapper_status = 0x0001'0081u;
    b.step();
    ok &= expect(b, b.read(BFS_WRAPPER_STATUS_OFFSET) == 0x0001'0081u, "WRAPPER_STATUS follows its source");
    ok &= expect(b, b.read(bfs_cfg_address(BFS_CFG_WRAPPER_STATUS)) == 0x0001'0081u, "word 0xC5 follows");
    for (unsigned address : {BFS_WRAPPER_STATUS_OFFSET, bfs_cfg_address(BFS_CFG_WRAPPER_STATUS)}) {
      for (unsigned strobe : {0xFu, 0x1u}) {
        Access a = b.apb(true, address, 0xFFFF'FFFFu, strobe);
        ok &= expect(b, a.error && a.data == 0, "write to " + std::to_string(address) + " refused");
      }
    }
    ok &= expect(b, b.read(BFS_WRAPPER_STATUS_OFFSET) == 0x0001'0081u, "unchanged by the refused writes");

    // FAULT bit 7 is the OR of STATUS bits 61 and 62, and bit 63 is no fault
    const uint64_t ready = uint64_t(1) << BFS_STATUS_SYS_READY;
    struct Case {
      int bit;
      uint32_t fault;
    };
    for (const Case c : {Case{BFS_STATUS_WRAPPER_LOAD_FAILED, BFS_FAULT_WRAPPER},
                         Case{BFS_STATUS_WRAPPER_CHECK_FAILED, BFS_FAULT_WRAPPER},
                         Case{BFS_STATUS_WRAPPER_CONFIG_ERROR, 0}}) {
      t->status = ready | uint64_t(1) << c.bit;
      b.step();
      const std::string name = "status bit " + std::to_string(c.bit);
      ok &= expect(b, b.read(BFS_FAULT_OFFSET) == c.fault, name + " in FAULT");
      ok &= expect(b, b.read(BFS_STATUS_HI_OFFSET) == 1u << (c.bit - 32), name + " in STATUS_HI");
    }
    t->status = ready | uint64_t(1) << BFS_STATUS_WRAPPER_LOAD_FAILED | uint64_t(1) << BFS_STATUS_WRAPPER_CHECK_FAILED |
                uint64_t(1) << BFS_STATUS_PUF_FAULT;
    b.step();
    ok &= expect(b, b.read(BFS_FAULT_OFFSET) == (BFS_FAULT_WRAPPER | BFS_FAULT_PUF), "both wrapper bits and the PUF bit");
    t->status = ready;
    b.step();
    ok &= expect(b, b.read(BFS_FAULT_OFFSET) == 0, "FAULT clear with the status bits");

    // the WRAPPER word is writable, with its strobes, until the bank locks; reserved codes are
    // kept, and the bits of cores beyond the configuration read as zero
    const unsigned wrapper = bfs_cfg_address(BFS_CFG_WRAPPER);
    ok &= expect(b, b.read(wrapper) == wrapper_reset(), "WRAPPER reset value");
    ok &= expect(b, !b.apb(true, wrapper, 0x0000'0ADBu).error, "WRAPPER written");
    ok &= expect(b, b.read(wrapper) == 0x0ADBu, "WRAPPER reads back its codes");
    ok &= expect(b, !b.apb(true, wrapper, 0x0000'0249u, 0x2).error, "WRAPPER written with one strobe");
    Access a = b.apb(false, wrapper);
    ok &= expect(b, !a.error && a.data == 0x02DBu,
                 "WRAPPER takes the strobed byte alone (read " + std::to_string(a.data) + ")");
    b.answer([](Vbfs_apb_tb* t) { t->bank_lock = 1; });
    ok &= expect(b, b.apb(true, wrapper, 0).error, "WRAPPER write refused while the bank is locked");
    a = b.apb(false, wrapper);
    ok &= expect(b, !a.error && a.data == 0x02DBu, "WRAPPER readable while locked and unchanged");
    b.answer([](Vbfs_apb_tb* t) { t->bank_unlock = 1; });
    ok &= expect(b, !b.apb(true, wrapper, 0).error, "WRAPPER writable after the unlock");
    ok &= expect(b, b.read(wrapper) == 0, "WRAPPER cleared");
    b.write(wrapper, 0xFFFF'FFFFu);
    ok &= expect(b, b.read(wrapper) == kWrapperMask, "WRAPPER keeps the bits of 4 cores alone");
    t->wrapper_status = 0;
    return ok;
  });

  suite.run("memory BIST words in the bank window", [](Bench& b) {
    b.write(bfs_cfg_address(BFS_CFG_MBIST), 0xFFFF'FFFFu);
    b.write(bfs_cfg_address(BFS_CFG_ELEMENT(0)), 0xFFFF'FFFFu);
    b.write(bfs_cfg_address(BFS_CFG_ELEMENT(7)), 0x0000'0A53u, 0x1);
    // four memories in the default configuration
    bool ok = expect(b, b.read(bfs_cfg_address(BFS_CFG_MBIST)) == 0x0F03'0FF3u, "MBIST word fields");
    ok &= expect(b, b.read(bfs_cfg_address(BFS_CFG_ELEMENT(0))) == 0xFFFFu, "element word fields");
    ok &= expect(b, b.read(bfs_cfg_address(BFS_CFG_ELEMENT(7))) == 0x53u, "element byte strobe");
    ok &= expect(b, b.read(bfs_cfg_address(BFS_CFG_ELEMENT(3))) == 0, "other elements untouched");
    return ok;
  });

  suite.run("interrupt status, enable and level", [](Bench& b) {
    auto* t = b.top();
    t->alarm = 1;
    b.step();
    bool ok = expect(b, b.irq_status() == BFS_IRQ_ALARM, "alarm rise sets its bit");
    ok &= expect(b, !t->irq, "irq low while disabled");
    b.write(BFS_IRQ_ENABLE_OFFSET, BFS_IRQ_ALARM | BFS_IRQ_DONE);
    b.step();
    ok &= expect(b, t->irq, "irq high once enabled");
    b.write(BFS_IRQ_STATUS_OFFSET, BFS_IRQ_DONE, 0x1);
    ok &= expect(b, t->irq && b.irq_status() == BFS_IRQ_ALARM, "clearing another bit keeps alarm");
    b.write(BFS_IRQ_STATUS_OFFSET, BFS_IRQ_ALARM, 0x2);
    ok &= expect(b, b.irq_status() == BFS_IRQ_ALARM, "no strobe on byte 0, no clear");
    b.clear_irq();
    ok &= expect(b, !t->irq && b.irq_status() == 0, "write one clears");
    t->alarm = 0;
    b.step();

    // an event in the decode cycle of the clearing write wins
    b.hook = [](Bench& bench) {
      auto* top = bench.top();
      if (top->psel && !top->penable && top->pwrite) top->alarm = 1;
    };
    b.write(BFS_IRQ_STATUS_OFFSET, BFS_IRQ_ALARM);
    b.hook = nullptr;
    ok &= expect(b, b.irq_status() == BFS_IRQ_ALARM && t->irq, "alarm rise in the clearing cycle kept");
    b.write(BFS_IRQ_ENABLE_OFFSET, 0);
    ok &= expect(b, !t->irq, "disable drops irq");
    ok &= expect(b, b.irq_status() == BFS_IRQ_ALARM, "status kept while disabled");
    ok &= expect(b, b.read(BFS_IRQ_ENABLE_OFFSET) == 0, "enable read back");
    b.write(BFS_IRQ_ENABLE_OFFSET, 0xFFFFFFFF);
    ok &= expect(b, b.read(BFS_IRQ_ENABLE_OFFSET) == 0xF, "four enable bits");
    return ok;
  });

  suite.run("bank strobes and the transition lock", [](Bench& b) {
    const unsigned seed = bfs_cfg_address(BFS_CFG_SEED(3));
    b.write(seed, 0x11223344);
    b.write(seed, 0xAABBCCDD, 0x5);
    bool ok = expect(b, b.read(seed) == 0x11BB33DDu, "bytes 0 and 2 merged");
    b.write(seed, 0xFFFFFFFF, 0x0);
    ok &= expect(b, b.read(seed) == 0x11BB33DDu, "no strobes, no change");
    b.write(bfs_cfg_address(BFS_CFG_MODE), 0xFFFFFFFF, 0x1);
    ok &= expect(b, b.read(bfs_cfg_address(BFS_CFG_MODE)) == 0x1F, "MODE fields");
    b.write(bfs_cfg_address(BFS_CFG_COUNT(15)), 0xFFFFFFFF, 0xC);
    // byte 3 holds the skip bits of the four cores
    ok &= expect(b, b.read(bfs_cfg_address(BFS_CFG_COUNT(15))) == 0x0F1F'0000u, "count bytes 2 and 3 only");

    // a lock pulse in the decode cycle refuses the write, as does the held lock
    b.hook = [](Bench& bench) {
      auto* top = bench.top();
      if (top->psel && !top->penable) top->bank_lock = 1;
    };
    Access a = b.apb(true, seed, 0);
    b.hook = nullptr;
    ok &= expect(b, a.error, "write refused in the cycle the lock arrives");
    ok &= expect(b, b.top()->bank_locked, "bank locked");
    ok &= expect(b, b.apb(true, seed, 0).error, "write refused while locked");
    ok &= expect(b, b.read(seed) == 0x11BB33DDu, "locked bank unchanged and readable");
    b.answer([](Vbfs_apb_tb* t) { t->bank_unlock = 1; });
    b.write(seed, 0);
    ok &= expect(b, b.read(seed) == 0, "write lands after the unlock");
    return ok;
  });

  suite.run("run to done through open, engine and exit", [](Bench& b) {
    auto* t = b.top();
    b.write(BFS_IRQ_ENABLE_OFFSET, 0xF);
    b.write(BFS_COMMAND_OFFSET, BFS_COMMAND_RUN);
    bool ok = b.wait_request(kEnter, 2);
    // the bank is held from the command until the transition locks it
    ok &= expect(b, b.apb(true, bfs_cfg_address(BFS_CFG_SEED(0)), 1).error, "bank write refused after the run");
    b.answer([](Vbfs_apb_tb* t) { t->rsp_accepted = 1; });
    ok &= expect(b, b.apb(true, bfs_cfg_address(BFS_CFG_SEED(0)), 1).error, "bank write refused once accepted");
    b.answer([](Vbfs_apb_tb* t) { t->bank_lock = 1; });
    b.steps(3);
    ok &= expect(b, !t->bank_hold && t->bank_locked, "hold handed to the transition lock");
    b.answer([](Vbfs_apb_tb* t) { t->bank_unlock = 1; });
    b.answer([](Vbfs_apb_tb* t) {
      t->rsp_finished = 1;
      t->rsp_result = kOpened;
    });
    ok &= expect(b, !b.apb(true, bfs_cfg_address(BFS_CFG_SEED(0)), 1).error, "bank open after the commit");

    // a second run while this one runs is an error, and nothing is asked
    b.write(BFS_COMMAND_OFFSET, BFS_COMMAND_RUN);
    ok &= expect(b, b.irq_status() == BFS_IRQ_ERROR, "second run refused");
    b.clear_irq();
    t->lbist_running = 1;
    ok &= b.no_request(50);
    t->lbist_running = 0;
    t->lbist_done = 1;
    t->lbist_pass = 1;
    ok &= b.wait_request(kExit, 4);
    ok &= expect(b, b.irq_status() == 0 && !t->irq, "no interrupt before the exit");
    b.steps(30);
    b.answer([](Vbfs_apb_tb* t) {
      t->rsp_finished = 1;
      t->rsp_result = kMission;
    });
    ok &= expect(b, b.irq_status() == 0, "no interrupt before the release");
    b.answer([](Vbfs_apb_tb* t) { t->rsp_released = 1; });
    b.step();
    ok &= expect(b, t->irq && b.irq_status() == BFS_IRQ_DONE, "done interrupt");
    // the second run command's reason stays until the next accepted run
    ok &= expect(b, b.read(BFS_RESULT_OFFSET) == (BFS_RESULT_DONE | BFS_RESULT_PASS |
                                                  BFS_REFUSE_BUSY << BFS_RESULT_REFUSAL_SHIFT),
                 "result");
    // exit result and release in the same cycle
    b.clear_irq();
    ok &= b.run_to_open();
    t->lbist_running = 1;
    b.steps(5);
    t->lbist_running = 0;
    ok &= b.wait_request(kExit, 4);
    b.answer([](Vbfs_apb_tb* t) {
      t->rsp_finished = 1;
      t->rsp_result = kMission;
      t->rsp_released = 1;
    });
    b.step();
    ok &= expect(b, b.irq_status() == BFS_IRQ_DONE, "done with the release in the exit cycle");
    return ok;
  });

  suite.run("run command in the release cycle of a finishing run", [](Bench& b) {
    auto* t = b.top();
    b.write(BFS_IRQ_ENABLE_OFFSET, 0xF);
    bool ok = b.run_to_open();
    t->lbist_running = 1;
    b.steps(5);
    t->lbist_running = 0;
    t->lbist_done = 1;
    t->lbist_pass = 1;
    ok &= b.wait_request(kExit, 4);
    b.answer([](Vbfs_apb_tb* t) {
      t->rsp_finished = 1;
      t->rsp_result = kMission;
    });

    // the release lands in the access phase of the next run command
    bool released = false;
    b.hook = [&released](Bench& bench) {
      auto* top = bench.top();
      if (!released && top->psel && top->penable) {
        top->rsp_released = 1;
        released = true;
      }
    };
    Access command = b.apb(true, BFS_COMMAND_OFFSET, BFS_COMMAND_RUN);
    b.hook = nullptr;
    ok &= expect(b, released && !command.error, "command written in the release cycle");
    b.steps(2);
    ok &= expect(b, b.irq_status() == (BFS_IRQ_DONE | BFS_IRQ_ERROR), "done of the run and error of the command");
    ok &= expect(b, b.refusal() == BFS_REFUSE_BUSY, "command refused as busy");
    ok &= b.no_request(20);
    return ok;
  });

  suite.run("run refused or failed gives the error interrupt", [](Bench& b) {
    auto* t = b.top();
    b.write(BFS_IRQ_ENABLE_OFFSET, BFS_IRQ_ERROR);
    b.write(BFS_COMMAND_OFFSET, BFS_COMMAND_RUN);
    bool ok = b.wait_request(kEnter, 2);
    b.answer([](Vbfs_apb_tb* t) { t->rsp_refused = 1; });
    b.step();
    ok &= expect(b, t->irq && b.irq_status() == BFS_IRQ_ERROR, "refusal raises error");
    ok &= expect(b, !t->bank_hold, "hold dropped on the refusal");
    ok &= expect(b, !b.apb(true, bfs_cfg_address(BFS_CFG_SEED(0)), 1).error, "bank writable again");
    b.clear_irq();

    const int failures[] = {kRefused, kCheckFailed, kQuiesceTimeout, kMission};
    for (int result : failures) {
      b.write(BFS_COMMAND_OFFSET, BFS_COMMAND_RUN);
      ok &= b.wait_request(kEnter, 2);
      b.answer([](Vbfs_apb_tb* t) { t->rsp_accepted = 1; });
      b.steps(10);
      b.answer([result](Vbfs_apb_tb* t) {
        t->rsp_finished = 1;
        t->rsp_result = result;
      });
      ok &= b.wait_request(kExit, 3);
      ok &= expect(b, b.irq_status() == 0, "no interrupt until the release");
      b.answer([](Vbfs_apb_tb* t) { t->rsp_released = 1; });
      b.step();
      ok &= expect(b, b.irq_status() == BFS_IRQ_ERROR, "entry result " + std::to_string(result) + " is an error");
      b.clear_irq();
    }

    // a failed exit flush
    ok &= b.run_to_open();
    t->lbist_running = 1;
    b.steps(3);
    t->lbist_running = 0;
    ok &= b.wait_request(kExit, 3);
    b.answer([](Vbfs_apb_tb* t) {
      t->rsp_finished = 1;
      t->rsp_result = kCheckFailed;
    });
    b.answer([](Vbfs_apb_tb* t) { t->rsp_released = 1; });
    b.step();
    ok &= expect(b, b.irq_status() == BFS_IRQ_ERROR, "failed exit flush is an error");
    return ok;
  });

  suite.run("wrapper results 6 and 7 end a run with the error interrupt", [](Bench& b) {
    auto* t = b.top();
    b.write(BFS_IRQ_ENABLE_OFFSET, BFS_IRQ_ERROR | BFS_IRQ_DONE);
    bool ok = true;

    // refused codes and a failed load or WIR check in the entry
    for (int result : {kWrapperRefused, kWrapperFailed}) {
      const std::string name = "entry result " + std::to_string(result);
      b.write(BFS_COMMAND_OFFSET, BFS_COMMAND_RUN);
      ok &= b.wait_request(kEnter, 2);
      b.answer([](Vbfs_apb_tb* t) { t->rsp_accepted = 1; });
      b.answer([](Vbfs_apb_tb* t) { t->bank_lock = 1; });
      b.steps(8);
      b.answer([](Vbfs_apb_tb* t) { t->bank_unlock = 1; });
      b.answer([result](Vbfs_apb_tb* t) {
        t->rsp_finished = 1;
        t->rsp_result = result;
      });
      ok &= b.wait_request(kExit, 3);
      ok &= expect(b, b.irq_status() == 0 && !t->irq, name + ": no interrupt until the release");
      b.answer([](Vbfs_apb_tb* t) { t->rsp_released = 1; });
      b.step();
      ok &= expect(b, t->irq && b.irq_status() == BFS_IRQ_ERROR, name + ": error interrupt");
      ok &= expect(b, b.refusal() == BFS_REFUSE_NONE, name + ": no refusal reason");
      ok &= expect(b, !t->bank_hold && !b.apb(true, bfs_cfg_address(BFS_CFG_WRAPPER), 0).error,
                   name + ": bank writable again");
      b.clear_irq();
    }

    // a WIR check that fails in the exit flush after the engine stopped
    ok &= b.run_to_open();
    t->lbist_running = 1;
    b.steps(5);
    t->lbist_running = 0;
    ok &= b.wait_request(kExit, 3);
    b.answer([](Vbfs_apb_tb* t) {
      t->rsp_finished = 1;
      t->rsp_result = kWrapperFailed;
    });
    b.answer([](Vbfs_apb_tb* t) { t->rsp_released = 1; });
    b.step();
    ok &= expect(b, b.irq_status() == BFS_IRQ_ERROR, "failed WIR check of the exit flush is an error");
    b.clear_irq();

    // a session left by the block on its own with a failed WIR check
    ok &= b.run_to_open();
    b.steps(10);
    b.answer([](Vbfs_apb_tb* t) {
      t->rsp_finished = 1;
      t->rsp_result = kWrapperFailed;
    });
    ok &= b.wait_request(kExit, 3);
    b.answer([](Vbfs_apb_tb* t) { t->rsp_released = 1; });
    b.step();
    ok &= expect(b, b.irq_status() == BFS_IRQ_ERROR, "failed WIR check of a session's own exit is an error");
    b.clear_irq();
    ok &= b.no_request(10);
    return ok;
  });

  suite.run("run refused at its request: error three cycles after the access phase", [](Bench& b) {
    auto* t = b.top();
    t->status = uint64_t(1) << BFS_STATUS_SYS_READY | uint64_t(BFS_OWNER_TAP) << BFS_STATUS_OWNER_SHIFT;
    b.write(BFS_IRQ_ENABLE_OFFSET, BFS_IRQ_ERROR);

    // the mode controller stand-in refuses every enter request in the cycle after it
    bool refuse_next = false;
    b.hook = [&refuse_next](Bench& b) {
      auto* t = b.top();
      t->rsp_refused = refuse_next;
      refuse_next = t->cpu_req_valid && t->cpu_req_kind == kEnter;
    };

    // back to back: the next access still reads the bit clear, the one after reads it set
    b.irq_rise_ = 0;
    const Access run = b.apb(true, BFS_COMMAND_OFFSET, BFS_COMMAND_RUN);
    const uint32_t next = b.irq_status();
    const uint32_t after = b.irq_status();
    const uint32_t status = b.read(BFS_STATUS_LO_OFFSET);
    bool ok = expect(b, !run.error, "run write accepted");
    ok &= expect(b, next == 0, "error bit clear in the access that follows");
    ok &= expect(b, after == BFS_IRQ_ERROR, "error bit set in the second access");
    ok &= expect(b, b.irq_rise_ == run.access_cycle + kRefusedRunErrorCycles,
                 "irq rose " + std::to_string(b.irq_rise_ - run.access_cycle) + " cycles after the access phase");
    ok &= expect(b, (status >> BFS_STATUS_OWNER_SHIFT & 3u) == BFS_OWNER_TAP, "status shows the TAP as owner");
    ok &= b.wait_request(kEnter, 0);
    b.clear_irq();

    // with idle cycles after the write the bit is set from the same cycle on
    b.irq_rise_ = 0;
    const Access idle_run = b.apb(true, BFS_COMMAND_OFFSET, BFS_COMMAND_RUN);
    b.steps(int(kRefusedRunErrorCycles) - 1);
    const Access read = b.apb(false, BFS_IRQ_STATUS_OFFSET);
    ok &= expect(b, read.access_cycle == idle_run.access_cycle + kRefusedRunErrorCycles + 1, "read placed");
    ok &= expect(b, read.data == BFS_IRQ_ERROR, "error bit read in the cycle it is set");
    ok &= expect(b, b.irq_rise_ == idle_run.access_cycle + kRefusedRunErrorCycles, "irq bound with idle cycles");
    ok &= b.wait_request(kEnter, 0);
    b.clear_irq();

    // a run command in the next access finds the first run in progress, in the cycle that the
    // refusal of the first arrives, and the reason is 6
    b.irq_rise_ = 0;
    const Access first = b.apb(true, BFS_COMMAND_OFFSET, BFS_COMMAND_RUN);
    const Access second = b.apb(true, BFS_COMMAND_OFFSET, BFS_COMMAND_RUN);
    const Access result = b.apb(false, BFS_RESULT_OFFSET);
    ok &= expect(b, second.access_cycle == first.access_cycle + 2, "run commands back to back");
    ok &= expect(b, b.irq_rise_ == first.access_cycle + kRefusedRunErrorCycles, "irq bound of the first run");
    ok &= expect(b, (result.data & BFS_RESULT_REFUSAL_MASK) >> BFS_RESULT_REFUSAL_SHIFT == BFS_REFUSE_BUSY,
                 "reason 6 in the access that follows");
    ok &= expect(b, b.irq_status() == BFS_IRQ_ERROR, "error bit set");
    ok &= b.wait_request(kEnter, 0) && b.no_request(5);
    b.clear_irq();

    // an abort in the access that follows cancels the error with the run
    b.write(BFS_IRQ_ENABLE_OFFSET, BFS_IRQ_ERROR | BFS_IRQ_ABORT_DONE);
    b.write(BFS_COMMAND_OFFSET, BFS_COMMAND_RUN);
    b.write(BFS_COMMAND_OFFSET, BFS_COMMAND_ABORT);
    ok &= expect(b, b.irq_status() == 0, "no error with the abort behind the run");
    b.hook = nullptr;
    ok &= b.wait_request(kEnter, 0) && b.wait_request(kAbort, 4);
    b.answer([](Vbfs_apb_tb* t) { t->rsp_abort_done = 1; });
    b.step();
    ok &= expect(b, b.irq_status() == BFS_IRQ_ABORT_DONE, "abort done only");
    b.clear_irq();
    t->status = uint64_t(1) << BFS_STATUS_SYS_READY;
    return ok;
  });

  suite.run("refused run leaves its reason in RESULT until a run is accepted", [](Bench& b) {
    auto* t = b.top();
    b.write(BFS_IRQ_ENABLE_OFFSET, BFS_IRQ_ERROR);
    bool ok = expect(b, b.refusal() == BFS_REFUSE_NONE, "no reason after reset");

    // every reason the mode controller gives a cpu run
    unsigned reason = BFS_REFUSE_NONE;
    bool refuse_next = false;
    b.hook = [&reason, &refuse_next](Bench& b) {
      auto* t = b.top();
      t->rsp_refused = refuse_next;
      t->rsp_refusal = reason;
      refuse_next = t->cpu_req_valid && t->cpu_req_kind == kEnter;
    };
    unsigned previous = BFS_REFUSE_NONE;
    for (const unsigned code : {BFS_REFUSE_LOCKED, BFS_REFUSE_BUSY, BFS_REFUSE_OWNED}) {
      const std::string name = "reason " + std::to_string(code);
      reason = code;
      b.irq_rise_ = 0;
      const Access run = b.apb(true, BFS_COMMAND_OFFSET, BFS_COMMAND_RUN);
      const Access early = b.apb(false, BFS_RESULT_OFFSET);
      const Access late = b.apb(false, BFS_RESULT_OFFSET);
      ok &= expect(b, (early.data & BFS_RESULT_REFUSAL_MASK) >> BFS_RESULT_REFUSAL_SHIFT == previous,
                   name + ": earlier reason in the access that follows the run");
      ok &= expect(b, (late.data & BFS_RESULT_REFUSAL_MASK) >> BFS_RESULT_REFUSAL_SHIFT == code,
                   name + ": new reason in the second access");
      ok &= expect(b, b.irq_rise_ == run.access_cycle + kRefusedRunErrorCycles, name + ": with the error bit");
      ok &= b.wait_request(kEnter, 0);
      // clearing the error bit keeps the reason
      b.clear_irq();
      ok &= expect(b, b.refusal() == code, name + ": kept after the error bit is cleared");
      previous = code;
    }

    // an abort in the access behind the run cancels the error and leaves the reason
    reason = BFS_REFUSE_LOCKED;
    b.write(BFS_COMMAND_OFFSET, BFS_COMMAND_RUN);
    b.write(BFS_COMMAND_OFFSET, BFS_COMMAND_ABORT);
    b.hook = nullptr;
    ok &= b.wait_request(kEnter, 0) && b.wait_request(kAbort, 4);
    ok &= expect(b, b.irq_status() == 0 && b.refusal() == BFS_REFUSE_OWNED, "abort behind the run");

    // a run while the abort runs is refused by the scheduler as busy
    b.write(BFS_COMMAND_OFFSET, BFS_COMMAND_RUN);
    ok &= expect(b, b.irq_status() == BFS_IRQ_ERROR && b.refusal() == BFS_REFUSE_BUSY, "run during the abort");
    b.answer([](Vbfs_apb_tb* t) { t->rsp_abort_done = 1; });
    b.clear_irq();

    // an accepted run clears the reason, a second run command sets it again, and the
    // error of the failed run writes none
    t->rsp_refusal = BFS_REFUSE_OWNED;
    b.write(BFS_COMMAND_OFFSET, BFS_COMMAND_RUN);
    ok &= b.wait_request(kEnter, 2);
    b.answer([](Vbfs_apb_tb* t) { t->rsp_refused = 1; });
    b.step();
    ok &= expect(b, b.refusal() == BFS_REFUSE_OWNED, "refused as owned");
    b.clear_irq();
    b.write(BFS_COMMAND_OFFSET, BFS_COMMAND_RUN);
    ok &= b.wait_request(kEnter, 2);
    b.answer([](Vbfs_apb_tb* t) { t->rsp_accepted = 1; });
    ok &= expect(b, b.refusal() == BFS_REFUSE_NONE, "accepted run clears the reason");
    b.write(BFS_COMMAND_OFFSET, BFS_COMMAND_RUN);
    ok &= expect(b, b.irq_status() == BFS_IRQ_ERROR && b.refusal() == BFS_REFUSE_BUSY, "run while one runs");
    b.clear_irq();
    b.steps(10);
    b.answer([](Vbfs_apb_tb* t) {
      t->rsp_finished = 1;
      t->rsp_result = kCheckFailed;
    });
    ok &= b.wait_request(kExit, 3);
    b.answer([](Vbfs_apb_tb* t) { t->rsp_released = 1; });
    b.step();
    ok &= expect(b, b.irq_status() == BFS_IRQ_ERROR && b.refusal() == BFS_REFUSE_NONE, "failed run writes none");
    b.clear_irq();
    t->rsp_refusal = BFS_REFUSE_BUSY;
    return ok;
  });

  suite.run("abort wins over a run and ends a session", [](Bench& b) {
    auto* t = b.top();
    b.write(BFS_IRQ_ENABLE_OFFSET, BFS_IRQ_ABORT_DONE);
    b.write(BFS_COMMAND_OFFSET, BFS_COMMAND_RUN | BFS_COMMAND_ABORT);
    bool ok = b.wait_request(kAbort, 2);
    b.answer([](Vbfs_apb_tb* t) { t->rsp_abort_done = 1; });
    b.step();
    ok &= expect(b, t->irq && b.irq_status() == BFS_IRQ_ABORT_DONE, "abort done, no run");
    ok &= b.no_request(10);
    b.clear_irq();

    // an abort of a running session
    ok &= b.run_to_open();
    t->lbist_running = 1;
    b.steps(10);
    b.write(BFS_COMMAND_OFFSET, BFS_COMMAND_ABORT);
    ok &= b.wait_request(kAbort, 2);
    // a second abort while the first runs is ignored, a run is refused
    b.write(BFS_COMMAND_OFFSET, BFS_COMMAND_ABORT);
    b.write(BFS_COMMAND_OFFSET, BFS_COMMAND_RUN);
    ok &= b.no_request(5);
    t->lbist_running = 0;
    b.steps(20);
    b.answer([](Vbfs_apb_tb* t) {
      t->rsp_finished = 1;
      t->rsp_result = kMission;
    });
    b.answer([](Vbfs_apb_tb* t) { t->rsp_released = 1; });
    ok &= expect(b, b.irq_status() == BFS_IRQ_ERROR, "only the refused run so far");
    b.answer([](Vbfs_apb_tb* t) { t->rsp_abort_done = 1; });
    b.step();
    ok &= expect(b, b.irq_status() == (BFS_IRQ_ERROR | BFS_IRQ_ABORT_DONE), "abort done once");
    b.clear_irq();

    // an abort while the run waits for its answer
    b.write(BFS_COMMAND_OFFSET, BFS_COMMAND_RUN);
    ok &= b.wait_request(kEnter, 2);
    b.write(BFS_COMMAND_OFFSET, BFS_COMMAND_ABORT);
    ok &= b.wait_request(kAbort, 2);
    b.answer([](Vbfs_apb_tb* t) { t->rsp_accepted = 1; });
    b.answer([](Vbfs_apb_tb* t) { t->rsp_abort_done = 1; });
    b.step();
    ok &= expect(b, b.irq_status() == BFS_IRQ_ABORT_DONE && !t->bank_hold, "abort ends the pending run");
    return ok;
  });

  suite.run("lifecycle advance over the otp client", [](Bench& b) {
    auto* t = b.top();
    const uint64_t ready = uint64_t(1) << BFS_STATUS_SYS_READY;
    t->status = ready | (uint64_t(BFS_LC_PERSONALIZED) << BFS_STATUS_LIFECYCLE_SHIFT);
    b.step();
    bool ok = expect(b, b.apb(true, BFS_LC_ADVANCE_OFFSET, 0).error, "code zero refused");
    ok &= expect(b, b.apb(true, BFS_LC_ADVANCE_OFFSET, BFS_LC_PERSONALIZED).error, "code at the lifecycle refused");
    ok &= expect(b, !b.apb(true, BFS_LC_ADVANCE_OFFSET, 0, 0xE).error, "no strobe on the code, no error");
    ok &= expect(b, b.otp_log_.empty(), "nothing programmed yet");
    ok &= expect(b, !b.apb(true, BFS_LC_ADVANCE_OFFSET, 0xFFFFFF00u | BFS_LC_FIELD).error, "advance to field");
    ok &= expect(b, b.apb(true, BFS_LC_ADVANCE_OFFSET, BFS_LC_RETURNED).error, "second advance while programming");
    b.steps(2);
    ok &= expect(b, b.otp_log_.size() == 1 && b.otp_log_[0].write && b.otp_log_[0].addr == 0x38 &&
                        b.otp_log_[0].wdata == 0x2,
                 "program of advance bit 1");
    b.steps(kOtpProgramLatency);
    ok &= expect(b, b.apb(true, BFS_LC_ADVANCE_OFFSET, BFS_LC_RETURNED).error, "refused until the lifecycle shows");
    t->status = ready | (uint64_t(BFS_LC_FIELD) << BFS_STATUS_LIFECYCLE_SHIFT);
    b.steps(2);
    ok &= expect(b, b.apb(true, BFS_LC_ADVANCE_OFFSET, BFS_LC_FIELD).error, "field again refused");
    ok &= expect(b, !b.apb(true, BFS_LC_ADVANCE_OFFSET, BFS_LC_RETURNED).error, "advance to returned");
    b.otp_error_next_ = true;
    b.steps(kOtpProgramLatency + 4);
    ok &= expect(b, b.otp_log_.size() == 2 && b.otp_log_[1].wdata == 0x4, "program of advance bit 2");
    ok &= expect(b, !b.apb(true, BFS_LC_ADVANCE_OFFSET, BFS_LC_RETURNED).error, "a failed program can be repeated");
    b.steps(kOtpProgramLatency + 4);
    t->status = 0;
    b.step();
    ok &= expect(b, b.apb(true, BFS_LC_ADVANCE_OFFSET, BFS_LC_RETURNED).error, "refused while not ready");
    ok &= expect(b, b.otp_log_.size() == 3, "three programs in all");
    return ok;
  });

  std::printf("%d passed, %d failed\n", suite.passed, suite.failed);
  return suite.failed ? 1 : 0;
}
