#include <cstdint>
#include <cstdio>
#include <deque>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vbfs_tap_tb.h"
#include "verilated.h"

namespace {

using Bits = std::vector<int>;

// state codes of the IEEE 1149.1 reference encoding
enum State : int {
  EXIT2_DR = 0x0,
  EXIT1_DR = 0x1,
  SHIFT_DR = 0x2,
  PAUSE_DR = 0x3,
  SELECT_IR = 0x4,
  UPDATE_DR = 0x5,
  CAPTURE_DR = 0x6,
  SELECT_DR = 0x7,
  EXIT2_IR = 0x8,
  EXIT1_IR = 0x9,
  SHIFT_IR = 0xA,
  PAUSE_IR = 0xB,
  RUN_IDLE = 0xC,
  UPDATE_IR = 0xD,
  CAPTURE_IR = 0xE,
  LOGIC_RESET = 0xF,
};

const int kStates[16] = {LOGIC_RESET, RUN_IDLE,  SELECT_DR, CAPTURE_DR, SHIFT_DR, EXIT1_DR,
                         PAUSE_DR,    EXIT2_DR,  UPDATE_DR, SELECT_IR,  CAPTURE_IR, SHIFT_IR,
                         EXIT1_IR,    PAUSE_IR,  EXIT2_IR,  UPDATE_IR};

const char *state_name(int s) {
  switch (s) {
    case LOGIC_RESET: return "Test-Logic-Reset";
    case RUN_IDLE: return "Run-Test/Idle";
    case SELECT_DR: return "Select-DR-Scan";
    case CAPTURE_DR: return "Capture-DR";
    case SHIFT_DR: return "Shift-DR";
    case EXIT1_DR: return "Exit1-DR";
    case PAUSE_DR: return "Pause-DR";
    case EXIT2_DR: return "Exit2-DR";
    case UPDATE_DR: return "Update-DR";
    case SELECT_IR: return "Select-IR-Scan";
    case CAPTURE_IR: return "Capture-IR";
    case SHIFT_IR: return "Shift-IR";
    case EXIT1_IR: return "Exit1-IR";
    case PAUSE_IR: return "Pause-IR";
    case EXIT2_IR: return "Exit2-IR";
    case UPDATE_IR: return "Update-IR";
  }
  return "?";
}

// IEEE 1149.1 state diagram, {next with TMS = 0, next with TMS = 1}
int next_state(int s, int tms) {
  switch (s) {
    case LOGIC_RESET: return tms ? LOGIC_RESET : RUN_IDLE;
    case RUN_IDLE: return tms ? SELECT_DR : RUN_IDLE;
    case SELECT_DR: return tms ? SELECT_IR : CAPTURE_DR;
    case CAPTURE_DR: return tms ? EXIT1_DR : SHIFT_DR;
    case SHIFT_DR: return tms ? EXIT1_DR : SHIFT_DR;
    case EXIT1_DR: return tms ? UPDATE_DR : PAUSE_DR;
    case PAUSE_DR: return tms ? EXIT2_DR : PAUSE_DR;
    case EXIT2_DR: return tms ? UPDATE_DR : SHIFT_DR;
    case UPDATE_DR: return tms ? SELECT_DR : RUN_IDLE;
    case SELECT_IR: return tms ? LOGIC_RESET : CAPTURE_IR;
    case CAPTURE_IR: return tms ? EXIT1_IR : SHIFT_IR;
    case SHIFT_IR: return tms ? EXIT1_IR : SHIFT_IR;
    case EXIT1_IR: return tms ? UPDATE_IR : PAUSE_IR;
    case PAUSE_IR: return tms ? EXIT2_IR : PAUSE_IR;
    case EXIT2_IR: return tms ? UPDATE_IR : SHIFT_IR;
    case UPDATE_IR: return tms ? SELECT_DR : RUN_IDLE;
  }
  return -1;
}

// instructions and registers
constexpr uint32_t kIdcode = 0x1BF51001u;
constexpr int kIrIdcode = 0x01;
constexpr int kIrChallenge = 0x10;
constexpr int kIrResponse = 0x11;
constexpr int kIrStatus = 0x12;
constexpr int kIrConfig = 0x13;
constexpr int kIrBypass = 0xFF;

constexpr int kChallengeLength = 208;
constexpr int kResponseLength = 128;
constexpr int kStatusLength = 64;
constexpr int kConfigLength = 42;

// tap_cmd_t op codes
constexpr int kOpChallenge = 0;
constexpr int kOpResponse = 1;
constexpr int kOpCfgRead = 2;
constexpr int kOpCfgWrite = 3;
constexpr int kOpAbort = 4;
constexpr int kOpApply = 5;

// status word fields
constexpr int kStatusSysReady = 0;
constexpr int kStatusRefusalLsb = 35;
constexpr int kStatusOverrun = 39;
constexpr int kRefusalLocked = 1;

// seeds
constexpr uint64_t seed_command_data = 0x5EED0C0DE0001ull;
constexpr uint64_t seed_trst_walk = 0x7A9E11D0C4ull;
constexpr uint64_t seed_snapshot = 0x51A95407ull;
constexpr int trst_walk_iterations = 300;

int expected_dr_length(int ir) {
  switch (ir) {
    case kIrIdcode: return 32;
    case kIrChallenge: return kChallengeLength;
    case kIrResponse: return kResponseLength;
    case kIrStatus: return kStatusLength;
    case kIrConfig: return kConfigLength;
    default: return 1;
  }
}

struct Command {
  int op;
  int level;
  int addr;
  Bits data;  // 128 bits
};

struct Snapshot {
  uint64_t status = 0;
  Bits nonce = Bits(128, 0);
  uint64_t device_id = 0;
  int nonce_level = 0;
  int nonce_serial = 0;
  int nonce_valid = 0;
  int cfg_read_addr = 0;
  uint32_t cfg_read_data = 0;
  int cfg_read_valid = 0;
};

Bits bits_of(uint64_t value, int width) {
  Bits b(width);
  for (int i = 0; i < width; ++i) b[i] = (i < 64) ? int((value >> i) & 1) : 0;
  return b;
}

uint64_t value_of(const Bits &b, int lsb, int width) {
  uint64_t v = 0;
  for (int i = 0; i < width; ++i) v |= uint64_t(b[lsb + i] & 1) << i;
  return v;
}

Bits random_bits(std::mt19937_64 &rng, int width) {
  Bits b(width);
  for (auto &x : b) x = int(rng() & 1);
  return b;
}

class Harness {
 public:
  explicit Harness(VerilatedContext *context) : top_(new Vbfs_tap_tb{context}) {
    top_->tck = 0;
    top_->tms = 1;
    top_->tdi = 0;
    top_->sys_ready = 1;
    top_->cmd_ready = 1;
    top_->snapshot_valid = 0;
    trst();
  }

  ~Harness() { top_->final(); }

  Vbfs_tap_tb *top() { return top_.get(); }
  int state() const { return reference_; }

  void check(bool ok, const std::string &what) {
    if (ok) {
      ++passed_;
    } else {
      ++failed_;
      std::printf("FAIL: %s\n", what.c_str());
    }
  }

  int passed() const { return passed_; }
  int failed() const { return failed_; }

  // asynchronous reset with tck low and held
  void trst() {
    top_->trst_n = 0;
    top_->eval();
    reference_ = LOGIC_RESET;
    top_->trst_n = 1;
    top_->eval();
    resync();
  }

  void resync() {
    last_tdo_ = top_->tdo;
    last_oe_ = top_->tdo_oe;
  }

  // one tck period starting and ending low; returns TDO as seen at the rising edge
  int clock(int tms, int tdi) {
    top_->tms = tms;
    top_->tdi = tdi;
    top_->eval();
    if (top_->tdo != last_tdo_ || top_->tdo_oe != last_oe_) ++edge_faults_;
    const int tdo = top_->tdo;
    const int oe = top_->tdo_oe;

    if (top_->cmd_valid) {
      ++valid_pulses_;
      if (reference_ != UPDATE_DR) ++command_faults_;
      if (top_->cmd_ready) commands_.push_back(read_command());
    }

    top_->tck = 1;
    top_->eval();
    if (top_->tdo != tdo || top_->tdo_oe != oe) ++edge_faults_;
    reference_ = next_state(reference_, tms);
    if (int(top_->state) != reference_) {
      if (state_faults_ < 10) {
        std::printf("state mismatch: expected %s, DUT 0x%X\n", state_name(reference_),
                    unsigned(top_->state));
      }
      ++state_faults_;
    }
    if (int(top_->tap_reset) != int(reference_ == LOGIC_RESET)) ++state_faults_;

    top_->tck = 0;
    top_->eval();
    const bool shifting = reference_ == SHIFT_DR || reference_ == SHIFT_IR;
    if (int(top_->tdo_oe) != int(shifting)) ++enable_faults_;
    resync();
    return tdo;
  }

  // shortest TMS path over the reference diagram
  void go(int target) {
    if (reference_ == target) return;
    int previous[16];
    int via[16];
    for (int i = 0; i < 16; ++i) previous[i] = -1;
    std::deque<int> queue{reference_};
    previous[reference_] = reference_;
    while (!queue.empty()) {
      const int s = queue.front();
      queue.pop_front();
      for (int tms = 0; tms < 2; ++tms) {
        const int n = next_state(s, tms);
        if (previous[n] < 0) {
          previous[n] = s;
          via[n] = tms;
          queue.push_back(n);
        }
      }
    }
    std::vector<int> path;
    for (int s = target; s != reference_; s = previous[s]) path.push_back(via[s]);
    for (auto it = path.rbegin(); it != path.rend(); ++it) clock(*it, 0);
  }

  void tms_reset() {
    for (int i = 0; i < 5; ++i) clock(1, 0);
  }

  int scan_ir(int code) {
    go(SHIFT_IR);
    int captured = 0;
    for (int i = 0; i < 8; ++i) captured |= clock(i == 7, (code >> i) & 1) << i;
    go(RUN_IDLE);
    return captured;
  }

  Bits scan_dr(const Bits &in) {
    go(SHIFT_DR);
    Bits out(in.size());
    for (size_t i = 0; i < in.size(); ++i) out[i] = clock(i + 1 == in.size(), in[i]);
    go(RUN_IDLE);
    return out;
  }

  // shift a single one through a field of zeros and count the shifts it takes to reach TDO
  int measure(int shift_state) {
    go(shift_state);
    for (int i = 0; i < 300; ++i) clock(0, 0);
    clock(0, 1);
    int length = -1;
    for (int n = 1; n <= 400; ++n) {
      if (clock(0, 0)) {
        length = n;
        break;
      }
    }
    clock(1, 0);
    go(RUN_IDLE);
    return length;
  }

  void push_snapshot(const Snapshot &s) {
    go(RUN_IDLE);
    auto *t = top_.get();
    t->status = s.status;
    for (int w = 0; w < 4; ++w) t->nonce[w] = uint32_t(value_of(s.nonce, 32 * w, 32));
    t->device_id = s.device_id;
    t->nonce_level = s.nonce_level;
    t->nonce_serial = s.nonce_serial;
    t->nonce_valid = s.nonce_valid;
    t->cfg_read_addr = s.cfg_read_addr;
    t->cfg_read_data = s.cfg_read_data;
    t->cfg_read_valid = s.cfg_read_valid;
    t->snapshot_valid = 1;
    clock(0, 0);
    t->snapshot_valid = 0;
  }

  std::vector<Command> &commands() { return commands_; }
  long &valid_pulses() { return valid_pulses_; }
  long edge_faults() const { return edge_faults_; }
  long enable_faults() const { return enable_faults_; }
  long state_faults() const { return state_faults_; }
  long command_faults() const { return command_faults_; }

 private:
  Command read_command() {
    Command c;
    c.op = top_->cmd_op;
    c.level = top_->cmd_level;
    c.addr = top_->cmd_addr;
    c.data.resize(128);
    for (int i = 0; i < 128; ++i) c.data[i] = (top_->cmd_data[i / 32] >> (i % 32)) & 1;
    return c;
  }

  std::unique_ptr<Vbfs_tap_tb> top_;
  int reference_ = LOGIC_RESET;
  int last_tdo_ = 0;
  int last_oe_ = 0;
  int passed_ = 0;
  int failed_ = 0;
  long edge_faults_ = 0;
  long enable_faults_ = 0;
  long state_faults_ = 0;
  long command_faults_ = 0;
  long valid_pulses_ = 0;
  std::vector<Command> commands_;
};

std::string hex(uint64_t v) {
  char buffer[32];
  std::snprintf(buffer, sizeof buffer, "0x%llX", static_cast<unsigned long long>(v));
  return buffer;
}

void test_state_table(Harness &h) {
  for (int s : kStates) {
    for (int tms = 0; tms < 2; ++tms) {
      h.trst();
      h.go(s);
      const bool reached = int(h.top()->state) == s;
      h.clock(tms, 0);
      const int expected = next_state(s, tms);
      h.check(reached && int(h.top()->state) == expected,
              std::string(state_name(s)) + " with TMS=" + std::to_string(tms) + " goes to " +
                  state_name(expected));
    }
  }
  for (int s : kStates) {
    h.trst();
    h.go(s);
    h.tms_reset();
    h.check(int(h.top()->state) == LOGIC_RESET && h.top()->tap_reset,
            std::string("five TMS-high edges from ") + state_name(s) + " reach Test-Logic-Reset");
  }
}

void test_instruction_register(Harness &h) {
  h.trst();
  const int captured = h.scan_ir(kIrBypass);
  h.check(captured == 0x01, "Capture-IR loads 0b00000001, saw " + hex(captured));
  h.check(h.measure(SHIFT_IR) == 8, "instruction register is 8 bits long");
}

void test_dr_lengths(Harness &h) {
  h.trst();
  h.top()->sys_ready = 0;
  int wrong = 0;
  for (int code = 0; code < 256; ++code) {
    h.scan_ir(code);
    const int length = h.measure(SHIFT_DR);
    if (length != expected_dr_length(code)) {
      if (wrong < 8) {
        std::printf("IR %s: DR length %d, expected %d\n", hex(code).c_str(), length,
                    expected_dr_length(code));
      }
      ++wrong;
    }
    h.check(length == expected_dr_length(code), "DR length for IR " + hex(code));
  }
  h.top()->sys_ready = 1;
  h.trst();
}

void test_idcode(Harness &h) {
  h.trst();
  uint64_t id = value_of(h.scan_dr(Bits(32, 0)), 0, 32);
  h.check(id == kIdcode, "IDCODE after TRST reads " + hex(id));

  h.scan_ir(kIrBypass);
  h.tms_reset();
  id = value_of(h.scan_dr(Bits(32, 0)), 0, 32);
  h.check(id == kIdcode, "Test-Logic-Reset by TMS selects IDCODE, read " + hex(id));

  h.scan_ir(kIrBypass);
  h.scan_ir(kIrIdcode);
  id = value_of(h.scan_dr(Bits(32, 0)), 0, 32);
  h.check(id == kIdcode, "IDCODE instruction reads " + hex(id));
}

void test_bypass(Harness &h) {
  std::mt19937_64 rng(seed_command_data);
  const int codes[] = {kIrBypass, 0x00, 0x02, 0x0F, 0x14, 0x7F, 0x80, 0xFE};
  for (int code : codes) {
    h.trst();
    h.scan_ir(code);
    const Bits in = random_bits(rng, 64);
    const Bits out = h.scan_dr(in);
    bool ok = out[0] == 0;
    for (int i = 1; i < 64; ++i) ok = ok && out[i] == in[i - 1];
    h.check(ok, "BYPASS for IR " + hex(code) + " captures 0 and delays TDI by one");
  }
}

void test_trst_random(Harness &h) {
  std::mt19937_64 rng(seed_trst_walk);
  int bad = 0;
  for (int iteration = 0; iteration < trst_walk_iterations; ++iteration) {
    const int steps = 1 + int(rng() % 60);
    for (int i = 0; i < steps; ++i) h.clock(int(rng() & 1), int(rng() & 1));
    const bool tck_high = rng() & 1;
    auto *t = h.top();
    if (tck_high) {
      const int tms = int(rng() & 1);
      t->tms = tms;
      t->tck = 1;
      t->eval();
    }
    t->trst_n = 0;
    t->eval();
    bool ok = t->state == LOGIC_RESET && t->tap_reset && !t->tdo_oe;
    t->tms = 1;
    t->trst_n = 1;
    t->eval();
    if (tck_high) {
      t->tck = 0;
      t->eval();
    }
    h.trst();
    h.clock(1, 0);
    ok = ok && t->state == LOGIC_RESET;
    const uint64_t id = value_of(h.scan_dr(Bits(32, 0)), 0, 32);
    ok = ok && id == kIdcode;
    if (!ok) ++bad;
  }
  h.check(bad == 0, "TRST at " + std::to_string(trst_walk_iterations) +
                        " random points returns to Test-Logic-Reset with IDCODE (" +
                        std::to_string(bad) + " bad)");
}

void test_trst_with_tck_stopped(Harness &h) {
  for (int tck_level = 0; tck_level < 2; ++tck_level) {
    h.trst();
    h.scan_ir(kIrBypass);
    h.go(SHIFT_DR);
    auto *t = h.top();
    if (tck_level) {
      t->tms = 0;
      t->tck = 1;
      t->eval();
    }
    t->trst_n = 0;
    t->eval();
    t->trst_n = 1;
    t->eval();
    if (tck_level) {
      t->tck = 0;
      t->eval();
    }
    h.trst();
    const int path[] = {0, 1, 0, 0};
    for (int tms : path) h.clock(tms, 0);
    const bool in_shift = t->state == SHIFT_DR;
    uint64_t id = 0;
    for (int i = 0; i < 32; ++i) id |= uint64_t(h.clock(i == 31, 0)) << i;
    h.go(RUN_IDLE);
    h.check(in_shift && id == kIdcode,
            std::string("TRST pulse with TCK stopped ") + (tck_level ? "high" : "low") +
                ", first edges TMS 0,1,0,0 reach Shift-DR and shift IDCODE " + hex(id));
  }
}

bool same_command(const Command &c, int op, int level, int addr, const Bits &data) {
  return c.op == op && c.level == level && c.addr == addr && c.data == data;
}

uint64_t read_status(Harness &h) {
  h.scan_ir(kIrStatus);
  return value_of(h.scan_dr(Bits(kStatusLength, 0)), 0, kStatusLength);
}

void test_commands(Harness &h) {
  std::mt19937_64 rng(seed_command_data);
  h.trst();
  h.top()->sys_ready = 1;
  h.top()->cmd_ready = 1;

  // challenge request
  h.scan_ir(kIrChallenge);
  for (int level = 0; level < 8; ++level) {
    Bits in = random_bits(rng, kChallengeLength);
    in[0] = 1;
    for (int b = 0; b < 3; ++b) in[1 + b] = (level >> b) & 1;
    h.commands().clear();
    h.valid_pulses() = 0;
    h.scan_dr(in);
    h.check(h.commands().size() == 1 && h.valid_pulses() == 1 &&
                same_command(h.commands()[0], kOpChallenge, level, 0, Bits(128, 0)),
            "CHALLENGE with the request bit sends one challenge at level " +
                std::to_string(level));
  }
  {
    Bits in = random_bits(rng, kChallengeLength);
    in[0] = 0;
    h.commands().clear();
    h.valid_pulses() = 0;
    h.scan_dr(in);
    h.check(h.valid_pulses() == 0, "CHALLENGE without the request bit sends nothing");
  }

  // response
  h.scan_ir(kIrResponse);
  for (int i = 0; i < 4; ++i) {
    const Bits in = random_bits(rng, kResponseLength);
    h.commands().clear();
    h.valid_pulses() = 0;
    h.scan_dr(in);
    h.check(h.commands().size() == 1 && h.valid_pulses() == 1 &&
                same_command(h.commands()[0], kOpResponse, 0, 0, in),
            "RESPONSE sends the 128-bit register");
  }

  // configuration
  h.scan_ir(kIrConfig);
  const int config_ops[4] = {kOpCfgRead, kOpCfgWrite, kOpAbort, kOpApply};
  for (int op = 0; op < 4; ++op) {
    const int addr = int(rng() & 0xFF);
    const uint32_t data = uint32_t(rng());
    Bits in = bits_of(uint64_t(op) | uint64_t(addr) << 2 | uint64_t(data) << 10, kConfigLength);
    h.commands().clear();
    h.valid_pulses() = 0;
    h.scan_dr(in);
    h.check(h.commands().size() == 1 && h.valid_pulses() == 1 &&
                same_command(h.commands()[0], config_ops[op], 0, addr, bits_of(data, 128)),
            "CONFIG op " + std::to_string(op) + " sends the matching command");
  }

  // registers without a command
  const int quiet[] = {kIrIdcode, kIrStatus, kIrBypass, 0x42};
  for (int code : quiet) {
    h.scan_ir(code);
    h.valid_pulses() = 0;
    h.scan_dr(random_bits(rng, kChallengeLength));
    h.check(h.valid_pulses() == 0, "update of IR " + hex(code) + " sends no command");
  }

  // overrun while the crossing is busy
  h.top()->cmd_ready = 0;
  h.scan_ir(kIrResponse);
  h.commands().clear();
  h.valid_pulses() = 0;
  h.scan_dr(random_bits(rng, kResponseLength));
  h.check(h.valid_pulses() == 1 && h.commands().empty(), "busy crossing takes no command");
  uint64_t status = read_status(h);
  h.check((status >> kStatusOverrun) & 1, "command into a busy crossing sets overrun");
  h.top()->cmd_ready = 1;
  h.scan_ir(kIrResponse);
  h.scan_dr(random_bits(rng, kResponseLength));
  status = read_status(h);
  h.check((status >> kStatusOverrun) & 1, "overrun is sticky");
  h.tms_reset();
  status = read_status(h);
  h.check(!((status >> kStatusOverrun) & 1), "Test-Logic-Reset clears overrun");

  // refused while the system is not ready
  h.top()->sys_ready = 0;
  h.scan_ir(kIrConfig);
  h.commands().clear();
  h.valid_pulses() = 0;
  h.scan_dr(bits_of(1, kConfigLength));
  h.check(h.valid_pulses() == 0, "no command while sys_ready is 0");
  status = read_status(h);
  h.check(((status >> kStatusSysReady) & 1) == 0 &&
              ((status >> kStatusRefusalLsb) & 7) == kRefusalLocked &&
              !((status >> kStatusOverrun) & 1),
          "STATUS shows sys_ready 0 and refusal 1, read " + hex(status));
  h.top()->sys_ready = 1;
  status = read_status(h);
  h.check(((status >> kStatusSysReady) & 1) == 1 &&
              ((status >> kStatusRefusalLsb) & 7) == kRefusalLocked,
          "refusal stays after sys_ready returns, read " + hex(status));
  h.scan_ir(kIrConfig);
  h.commands().clear();
  h.scan_dr(bits_of(0, kConfigLength));
  status = read_status(h);
  h.check(h.commands().size() == 1 && ((status >> kStatusRefusalLsb) & 7) == 0,
          "a command that reaches the crossing clears the TCK-side refusal");
  h.top()->sys_ready = 0;
  h.scan_ir(kIrConfig);
  h.scan_dr(bits_of(0, kConfigLength));
  h.top()->sys_ready = 1;
  h.tms_reset();
  status = read_status(h);
  h.check(((status >> kStatusRefusalLsb) & 7) == 0, "Test-Logic-Reset clears the refusal");
}

Bits challenge_bits(const Snapshot &s, int valid) {
  Bits b(kChallengeLength, 0);
  b[0] = valid;
  for (int i = 0; i < 8; ++i) b[1 + i] = (s.nonce_serial >> i) & 1;
  for (int i = 0; i < 3; ++i) b[9 + i] = (s.nonce_level >> i) & 1;
  for (int i = 0; i < 64; ++i) b[16 + i] = int((s.device_id >> i) & 1);
  for (int i = 0; i < 128; ++i) b[80 + i] = s.nonce[i];
  return b;
}

Bits read_challenge(Harness &h) {
  h.scan_ir(kIrChallenge);
  return h.scan_dr(Bits(kChallengeLength, 0));
}

void test_snapshot(Harness &h) {
  std::mt19937_64 rng(seed_snapshot);
  h.trst();
  h.top()->sys_ready = 1;
  h.top()->cmd_ready = 1;

  // status word
  for (int i = 0; i < 8; ++i) {
    Snapshot s;
    s.status = rng();
    h.push_snapshot(s);
    const uint64_t status = read_status(h);
    const uint64_t tck_bits = (1ull << kStatusSysReady) | (1ull << kStatusOverrun);
    const uint64_t expected = (s.status & ~tck_bits) | (1ull << kStatusSysReady);
    h.check(status == expected, "STATUS " + hex(status) + " expected " + hex(expected));
  }

  // challenge fields and the nonce-valid copy
  Snapshot s;
  s.nonce = random_bits(rng, 128);
  s.device_id = rng();
  s.nonce_level = 3;
  s.nonce_serial = 0x5A;
  s.nonce_valid = 1;
  h.push_snapshot(s);
  h.check(read_challenge(h) == challenge_bits(s, 1), "CHALLENGE capture carries the snapshot");

  h.scan_ir(kIrChallenge);
  Bits request(kChallengeLength, 0);
  request[0] = 1;
  request[1] = 1;
  h.commands().clear();
  h.scan_dr(request);
  h.check(h.commands().size() == 1, "challenge request sent");
  h.check(read_challenge(h) == challenge_bits(s, 0),
          "CHALLENGE read right after the request shows valid 0");

  s.nonce = random_bits(rng, 128);
  s.nonce_serial = 0x5B;
  s.nonce_level = 1;
  h.push_snapshot(s);
  h.check(read_challenge(h) == challenge_bits(s, 1), "a later snapshot sets nonce valid again");

  h.tms_reset();
  h.check(read_challenge(h) == challenge_bits(s, 0), "Test-Logic-Reset clears nonce valid");

  // configuration read-back
  for (int i = 0; i < 4; ++i) {
    Snapshot c;
    c.cfg_read_addr = int(rng() & 0xFF);
    c.cfg_read_data = uint32_t(rng());
    c.cfg_read_valid = i & 1;
    h.push_snapshot(c);
    h.scan_ir(kIrConfig);
    const Bits out = h.scan_dr(Bits(kConfigLength, 0));
    const uint64_t expected =
        uint64_t(c.cfg_read_valid) | uint64_t(c.cfg_read_addr) << 2 | uint64_t(c.cfg_read_data)
                                                                           << 10;
    h.check(value_of(out, 0, kConfigLength) == expected, "CONFIG capture carries read-back");
  }
}

}  // namespace

int main(int argc, char **argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  context->fatalOnError(false);
  Harness h(context.get());

  test_state_table(h);
  test_instruction_register(h);
  test_dr_lengths(h);
  test_idcode(h);
  test_bypass(h);
  test_trst_random(h);
  test_trst_with_tck_stopped(h);
  test_commands(h);
  test_snapshot(h);

  h.check(h.edge_faults() == 0,
          "TDO and tdo_oe change on the falling edge only (" + std::to_string(h.edge_faults()) +
              " faults)");
  h.check(h.enable_faults() == 0, "tdo_oe is high exactly in Shift-IR and Shift-DR (" +
                                      std::to_string(h.enable_faults()) + " faults)");
  h.check(h.state_faults() == 0, "controller state follows the IEEE 1149.1 diagram (" +
                                     std::to_string(h.state_faults()) + " faults)");
  h.check(h.command_faults() == 0, "cmd_valid only in Update-DR");
  h.check(!context->gotError(), "no assertion failed");

  std::printf("%d passed, %d failed\n", h.passed(), h.failed());
  return h.failed() ? 1 : 0;
}
