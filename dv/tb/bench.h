#pragma once

#include <cstdint>
#include <array>
#include <deque>
#include <functional>
#include <map>
#include <memory>
#include <random>
#include <stdexcept>
#include <string>
#include <vector>

#include "Vtb_top.h"
#include "bfs_model.h"
#include "complex_model.h"
#include "power_monitor.h"
#include "scan_model.h"
#include "scan_tester.h"
#include "verilated.h"

namespace bfs {

struct Abort : std::runtime_error {
  using std::runtime_error::runtime_error;
};

struct BenchOptions {
  uint64_t seed = 1;
  unsigned otp_read_latency = 8;
  double otp_ready_probability = 0.75;
  double entropy_valid_probability = 0.6;
  uint64_t watchdog_cycles = 3000000;
};

class Bench;

class OtpAgent {
 public:
  struct Request {
    bool write;
    unsigned addr;
    uint32_t wdata;
    uint64_t due;
    bool error;
  };
  struct Event {
    uint64_t cycle;
    bool response;
    bool write;
    unsigned addr;
    uint32_t wdata;
  };

  OtpImage memory{};
  unsigned read_latency = 8;
  unsigned program_latency = 32;
  double ready_probability = 0.75;
  // index of the accepted request that gets otp_rsp_error, or -1, and the bits of its data
  // that such a program still sets, as a macro that fails part way through can
  long error_request = -1;
  uint32_t error_program_bits = 0;
  // word address of that request once it was accepted
  long error_address = -1;
  uint64_t accepted = 0;
  std::deque<Request> pending;
  std::vector<Event> events;

  void sample(Bench &bench);
  void drive(Bench &bench);

 private:
  bool response_driven_ = false;
};

class EntropyAgent {
 public:
  double valid_probability = 0.6;
  uint64_t stall_until = 0;
  std::deque<uint32_t> script;
  std::vector<uint32_t> taken;
  uint64_t issued = 0;

  // the words to offer next, in order; a raised word is held until taken, outside reset, so it
  // stays in front and is returned first
  std::vector<uint32_t> offer(Bench &bench, const std::vector<uint32_t> &words);

  void sample(Bench &bench);
  void drive(Bench &bench);

 private:
  bool have_word_ = false;
  bool holding_ = false;
  uint32_t word_ = 0;
};

// PUF macro: nominal cells from a named seed, fresh noise at every read
class PufAgent {
 public:
  // nominal value of every cell, and a noise stream of its own, from named seeds
  void load(uint64_t die_seed);
  void noise_seed(uint64_t seed) { noise_.seed(seed); }
  void port_seed(uint64_t seed) { port_.seed(seed); }
  // per-read flip probability q for a read-to-read bit error rate
  void set_rate(double read_to_read_rate);
  // a random set of cells that read 0 or 1 at random, count cells in all
  void add_unstable(unsigned count, uint64_t seed);

  std::array<uint32_t, kPufWords> nominal{};
  std::array<uint32_t, kPufWords> unstable{};
  double flip_probability = 0;
  unsigned latency = 6;
  double ready_probability = 0.8;
  // every word served, with its running read index
  std::vector<PufRead> served;
  uint64_t reads = 0;
  // index of the first read after the last rst_n
  uint64_t reset_mark = 0;
  unsigned outstanding() const { return unsigned(pending_.size()); }
  unsigned max_outstanding = 0;
  std::vector<PufRead> since(uint64_t first_index) const;
  std::vector<PufRead> since_reset() const { return since(reset_mark); }

  void sample(Bench &bench);
  void drive(Bench &bench);

 private:
  struct Pending {
    unsigned address;
    uint64_t due;
  };
  uint32_t evaluate(unsigned address);
  std::deque<Pending> pending_;
  std::mt19937_64 noise_{0x9E3779B97F4A7C15ull};
  std::mt19937_64 port_{1};
  bool response_driven_ = false;
};

// device key port against the key rule, sampled in every cycle of every test
class KeyPortChecker {
 public:
  enum class Expect { kNone, kPending, kLoaded };
  // rst_n: a boot may load a key or not; cycles kept from an earlier power cycle that no
  // test resolved are dropped unchecked
  void restart(bool may_load);
  // no key may reach the port
  void expect_none(Bench &bench);
  // the block may load a key that the model has not decided yet; cycles with the key are kept
  void expect_pending();
  // the model's K; every key seen while pending must equal it
  void expect_key(Bench &bench, const AesKey &key);
  Expect expected() const { return expect_; }
  // valid must also be high whenever the rule allows it
  bool converse = true;
  // a lifecycle change in flight: neither direction is checked against the model's lifecycle
  bool lifecycle_settling = false;

  uint64_t valid_cycles = 0;
  uint64_t rises = 0;
  uint64_t last_rise = 0;
  uint64_t last_fall = 0;
  bool valid() const { return previous_valid_; }

  void sample(Bench &bench);

 private:
  Expect expect_ = Expect::kNone;
  AesKey key_{};
  std::vector<std::pair<uint64_t, AesKey>> pending_;
  // quiesce_req and the key port of the last cycles, to see whether a transition started
  std::deque<std::pair<bool, bool>> history_;
  bool previous_valid_ = false;
  unsigned reported_ = 0;
};

class ApbAgent {
 public:
  struct Result {
    bool done = false;
    bool error = false;
    uint32_t data = 0;
    uint64_t cycles = 0;
    // cycles of the setup and access phases
    uint64_t setup = 0;
    uint64_t end = 0;
  };
  void start(bool write, unsigned addr, uint32_t data, unsigned prot, unsigned strobe);
  bool busy() const { return phase_ != 0; }
  Result result;
  // IRQ_ENABLE as last written, zero after rst_n
  uint32_t irq_enable = 0;

  void sample(Bench &bench);
  void drive(Bench &bench);

 private:
  int phase_ = 0;
  bool write_ = false;
  unsigned addr_ = 0, prot_ = 0, strobe_ = 0;
  uint32_t data_ = 0;
  uint64_t start_cycle_ = 0;
};

// functional and fault ports of the testbench memories, and the memory test bus at the block
class MemoryAgent {
 public:
  struct Access {
    bool write = false;
    unsigned memory = 0;
    unsigned address = 0;
    uint64_t data = 0;
  };
  struct Fault {
    unsigned memory = 0;
    unsigned index = 0;
    bool clear = false;
    SramFault fault;
  };
  struct Command {
    uint64_t cycle = 0;
    MbistCommand command;
    unsigned step = 0;
    unsigned step_mask = 0;
  };

  std::deque<Access> accesses;
  std::deque<Fault> faults;
  std::vector<uint64_t> read_data;
  // bus commands with an operation, and those with a repair step
  std::vector<Command> commands;
  std::vector<Command> steps;
  unsigned select = 0;
  uint64_t select_cycles = 0;
  bool idle() const { return accesses.empty() && faults.empty() && !read_due_; }

  void sample(Bench &bench);
  void drive(Bench &bench);

 private:
  bool read_due_ = false;
  uint64_t read_cycle_ = 0;
  bool reported_ = false;
};

class MissionAgent {
 public:
  bool enabled = false;
  std::vector<uint32_t> stimulus;
  size_t next = 0;
  std::vector<uint32_t> results;

  void sample(Bench &bench);
  void drive(Bench &bench);
};

// core ports, quiesce and flush rules, and the scan pins against the model
class PinChecker {
 public:
  enum State { kClosed, kArmed, kOpen, kClosing };

  void arm(unsigned mode, const ConfigBank &bank);
  void closing(uint64_t deadline);
  void close();
  State state() const { return state_; }

  void sample(Bench &bench);

  // observations
  uint64_t last_quiesce_rise = 0;
  uint64_t last_quiesce_fall = 0;
  uint64_t first_strobe = 0;
  uint64_t strobes = 0;
  uint64_t shift_edges = 0;
  uint64_t shifts_checked = 0;
  uint64_t patterns = 0;
  uint64_t captures_checked = 0;
  bool touched = true;
  bool launch_without_capture = false;
  bool capture_cut = false;
  // quiesce_req must not fall before the enables reach mission, also in its own cycle
  bool strict_release = false;
  uint64_t release_early = 0;
  unsigned last_tick_phase = 0;
  unsigned flush_count = 0;
  unsigned zero_run = 0;
  std::string phase_name() const;
  unsigned phase() const;  // 0 idle, 1 mask, 2 fill, 3 shift, 4 capture
  unsigned tick_in_pattern() const { return tick_in_pattern_; }
  uint64_t last_strobe() const { return last_strobe_cycle_; }
  bool in_capture() const { return in_capture_; }
  bool mission() const { return mission_; }
  uint64_t mission_since = 0;
  // false where a test checks irq_o against its own model
  bool irq_quiet = true;

 private:
  struct Tick {
    Bits expected_chain_in;
    Bits pipe_in;
    Bits scan_out;
    size_t pattern;
    uint64_t cycle;
    // pattern of the grant, for the mismatch count
    uint64_t grant_pattern;
  };
  struct Shift {
    Bits chain_in;
    Bits chain_out;
    uint64_t cycle;
  };
  void tick(Bench &bench, const Bits &scan_in, const Bits &scan_out);
  void match(Bench &bench);
  void capture_done(Bench &bench);

  State state_ = kClosed;
  unsigned mode_ = 0;
  unsigned length_ = 0, fill_ = 0, dead_ = 0, gap_ = 0;
  uint64_t deadline_ = 0;
  std::unique_ptr<ScanModel> scan_;
  std::vector<Bits> mask_ticks_;
  std::vector<Bits> masks_;
  std::vector<Tick> ticks_;
  std::vector<Shift> shifts_;
  size_t matched_ = 0;
  unsigned tick_in_pattern_ = 0;
  Bits pipe_;
  uint64_t last_strobe_cycle_ = 0;
  // p of the compressed pattern in progress, and the strobe-to-shift delay of the session
  uint64_t butterfly_pattern_ = 0;
  uint64_t shift_delay_ = 0;
  unsigned shifts_in_pattern_ = 0;
  bool in_capture_ = false;
  std::vector<unsigned> capture_trace_;
  bool previous_quiesce_ = true;
  bool previous_alarm_ = false;
  bool mission_ = false;
  unsigned reported_ = 0;
};

enum class TapState {
  kReset,
  kIdle,
  kSelectDr,
  kCaptureDr,
  kShiftDr,
  kExit1Dr,
  kPauseDr,
  kExit2Dr,
  kUpdateDr,
  kSelectIr,
  kCaptureIr,
  kShiftIr,
  kExit1Ir,
  kPauseIr,
  kExit2Ir,
  kUpdateIr
};

struct Challenge {
  bool valid = false;
  unsigned serial = 0;
  unsigned level = 0;
  uint64_t device_id = 0;
  AesBlock nonce{};
};

struct ConfigCapture {
  bool valid = false;
  unsigned addr = 0;
  uint32_t data = 0;
};

class Bench {
 public:
  Bench(const std::string &name, const BenchOptions &options, const Personality &personality);
  ~Bench();

  // failures
  void fail(const std::string &message);
  void check(bool condition, const std::string &message) {
    if (!condition) fail(message);
  }
  unsigned errors = 0;
  std::string name;

  // time
  void run(uint64_t cycles);
  bool run_until(const std::function<bool()> &condition, uint64_t limit);
  uint64_t cycle = 0;

  // resets
  void power_on(const OtpImage &image);
  void assert_rst();
  void release_rst();
  void expect_boot_key();
  void trst();
  bool wait_boot(unsigned polls = 200);

  // jtag
  int tck_cycle(int tms, int tdi);
  void tlr();
  unsigned ir_scan(unsigned ir);
  Bits dr_scan(const Bits &in, bool update = true);
  void dr_update();
  void select(unsigned ir);
  uint32_t read_idcode();
  Status read_status();
  Challenge read_challenge(bool request = false, unsigned level = 0, bool update = true);
  Challenge request_challenge(unsigned level);
  bool poll_challenge(unsigned old_serial, Challenge &out, unsigned polls = 400);
  void send_response(const AesBlock &tag, bool update = true);
  ConfigCapture config_op(unsigned op, unsigned addr, uint32_t data, bool update = true);
  bool config_read(unsigned addr, uint32_t &data, unsigned polls = 20);
  void config_write(unsigned addr, uint32_t data) { config_op(kCfgOpWrite, addr, data); }
  TapState tap_state = TapState::kReset;
  unsigned current_ir = kIrIdcode;
  uint64_t last_update = 0;
  // tck half periods without jitter, and the next tck edge placed this many
  // picoseconds after a clk rising edge, for a crossing that must land on a cycle
  bool tck_jitter = true;
  void align_to_clk(uint64_t offset);

  // flows
  bool authenticate(unsigned level, bool expect_pass = true, const AesBlock *tag = nullptr);
  bool check_status(const std::string &where, const StatusMask &mask = {});
  bool wait_status(const std::function<bool(const Status &)> &condition, Status &seen,
                   unsigned polls = 100);
  bool wait_mission(uint64_t limit);
  bool wait_open(uint64_t limit);
  void configure_scan(unsigned mode, unsigned length, unsigned fill = 0);
  void apb_start(bool write, unsigned addr, uint32_t data, unsigned prot, unsigned strobe);

  // The block sees quiesce_ack no earlier than this many cycles after quiesce_req rises, as from a
  // core that finishes its work first. Zero leaves the core's own acknowledge.
  void set_quiesce_ack_delay(unsigned cycles);
  unsigned quiesce_ack_delay() const { return ack_delay_; }
  // cycles from the last rise of quiesce_req to the acknowledge that the block saw, 0 for none
  uint64_t last_ack_cycles = 0;

  // harness parts
  std::unique_ptr<VerilatedContext> context;
  std::unique_ptr<Vtb_top> top;
  TopConfig config;
  BenchOptions options;
  BfsModel model;
  std::mt19937_64 rng;
  OtpAgent otp;
  EntropyAgent entropy;
  ApbAgent apb;
  MissionAgent mission;
  MemoryAgent memories;
  PufAgent puf;
  KeyPortChecker key_port;
  PinChecker pins;
  // load of every edge against the budget of the watched transition
  PowerMonitor power;
  ScanTester tester;
  Challenge last_challenge;
  // agents of a test, driven after the built-in ones
  std::vector<std::function<void()>> drivers;
  unsigned core_chain_length = 0;
  // further checkers, sampled after the pins in every cycle
  std::vector<std::function<void(Bench &)>> monitors;

  // wide port helpers
  Bits chain_in() const;
  Bits chain_out() const;
  Bits scan_out() const;
  Bits scan_in() const;
  void set_scan_in(const Bits &bits);
  void set_stuck(const std::vector<unsigned> &chains);
  // the block's core ports and the testbench's mission inputs as the core complex takes them
  ComplexModel::Inputs complex_inputs() const;
  ComplexFaults complex_faults() const;
  void set_complex_faults(const ComplexFaults &faults);
  std::vector<RepairRegister> repair_view() const;
  AesKey device_key() const;
  double uniform() { return std::uniform_real_distribution<double>(0, 1)(rng); }

 private:
  void clock_rise();
  void advance(uint64_t picoseconds);
  uint64_t tck_half();
  void eval();
  std::map<std::string, unsigned> reported_;
  void delay_ack();
  void sample_ack();
  unsigned ack_delay_ = 0;
  bool ack_request_ = false;
  bool ack_seen_ = false;
  uint64_t ack_request_rise_ = 0;
  uint64_t now_ = 0;
  uint64_t next_edge_ = 1111;
  bool clk_high_ = false;
};

Personality default_personality();

}  // namespace bfs
