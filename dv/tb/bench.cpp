#include "bench.h"

#include <algorithm>
#include <cstdio>
#include <sstream>

namespace bfs {

namespace {

constexpr uint64_t kClkHalf = 1111;
constexpr uint64_t kTckHalf = 10000;
constexpr uint64_t kTckJitter = 1000;

// nominal cells of the PUF macro unless a test loads its own die, and the mix of the bench seed
// into the macro's port stalls, which keeps them off the bench's own random stream
constexpr uint64_t kPufDefaultDie = 0xD1E0000000000001ull;
constexpr uint64_t kPufPortSeedMix = 0x9F0F0000F0F0F00Full;

template <size_t N>
Bits wide_bits(const VlWide<N> &wide, unsigned width) {
  Bits bits(width);
  for (unsigned i = 0; i < width; i++) bits[i] = (wide[i / 32] >> (i % 32)) & 1;
  return bits;
}

bool any(const Bits &bits) {
  for (auto b : bits)
    if (b) return true;
  return false;
}

std::string bits_text(const Bits &bits) {
  std::string text;
  for (size_t i = bits.size(); i-- > 0;) text += bits[i] ? '1' : '0';
  return text;
}

TapState next_state(TapState s, int tms) {
  switch (s) {
    case TapState::kReset:
      return tms ? TapState::kReset : TapState::kIdle;
    case TapState::kIdle:
      return tms ? TapState::kSelectDr : TapState::kIdle;
    case TapState::kSelectDr:
      return tms ? TapState::kSelectIr : TapState::kCaptureDr;
    case TapState::kCaptureDr:
      return tms ? TapState::kExit1Dr : TapState::kShiftDr;
    case TapState::kShiftDr:
      return tms ? TapState::kExit1Dr : TapState::kShiftDr;
    case TapState::kExit1Dr:
      return tms ? TapState::kUpdateDr : TapState::kPauseDr;
    case TapState::kPauseDr:
      return tms ? TapState::kExit2Dr : TapState::kPauseDr;
    case TapState::kExit2Dr:
      return tms ? TapState::kUpdateDr : TapState::kShiftDr;
    case TapState::kUpdateDr:
      return tms ? TapState::kSelectDr : TapState::kIdle;
    case TapState::kSelectIr:
      return tms ? TapState::kReset : TapState::kCaptureIr;
    case TapState::kCaptureIr:
      return tms ? TapState::kExit1Ir : TapState::kShiftIr;
    case TapState::kShiftIr:
      return tms ? TapState::kExit1Ir : TapState::kShiftIr;
    case TapState::kExit1Ir:
      return tms ? TapState::kUpdateIr : TapState::kPauseIr;
    case TapState::kPauseIr:
      return tms ? TapState::kExit2Ir : TapState::kPauseIr;
    case TapState::kExit2Ir:
      return tms ? TapState::kUpdateIr : TapState::kShiftIr;
    case TapState::kUpdateIr:
      return tms ? TapState::kSelectDr : TapState::kIdle;
  }
  return TapState::kReset;
}

}  // namespace

Personality default_personality() {
  Personality p;
  const uint8_t test_key[16] = {0x2b, 0x7e, 0x15, 0x16, 0x28, 0xae, 0xd2, 0xa6,
                                0xab, 0xf7, 0x15, 0x88, 0x09, 0xcf, 0x4f, 0x3c};
  for (int i = 0; i < 16; i++) {
    p.test_key[i] = test_key[i];
    p.scan_key[i] = uint8_t(0xA5 ^ (17 * i));
  }
  p.device_id = 0x0123456789ABCDEFull;
  p.base_lifecycle = kLcManufacturing;
  return p;
}

// otp

void OtpAgent::sample(Bench &b) {
  auto &top = *b.top;
  if (!top.rst_n) {
    if (top.otp_req_valid) b.fail("otp_req_valid high in reset");
    // a power cut loses every access in flight
    pending.clear();
    response_driven_ = false;
    return;
  }
  if (response_driven_ && !pending.empty()) {
    Request r = pending.front();
    pending.pop_front();
    if (r.write) memory[r.addr] |= r.error ? r.wdata & error_program_bits : r.wdata;
    events.push_back({b.cycle, true, r.write, r.addr, r.wdata});
  }
  if (top.otp_req_valid && top.otp_req_ready) {
    if (pending.size() >= 4) b.fail("more than four otp requests outstanding");
    const bool write = top.otp_req_write;
    Request r{write, top.otp_req_addr, top.otp_req_wdata,
              b.cycle + (write ? program_latency : read_latency),
              long(accepted) == error_request};
    pending.push_back(r);
    if (r.error) error_address = long(r.addr);
    events.push_back({b.cycle, false, write, r.addr, r.wdata});
    accepted++;
  }
}

void OtpAgent::drive(Bench &b) {
  auto &top = *b.top;
  response_driven_ = false;
  top.otp_rsp_valid = 0;
  top.otp_rsp_rdata = 0;
  top.otp_rsp_error = 0;
  if (!top.rst_n) {
    top.otp_req_ready = b.uniform() < 0.5;
    return;
  }
  if (!pending.empty() && pending.front().due <= b.cycle + 1) {
    const Request &r = pending.front();
    top.otp_rsp_valid = 1;
    top.otp_rsp_rdata = r.write ? 0 : memory[r.addr];
    top.otp_rsp_error = r.error;
    response_driven_ = true;
  }
  top.otp_req_ready = b.uniform() < ready_probability;
}

// entropy

void EntropyAgent::sample(Bench &b) {
  auto &top = *b.top;
  if (!top.rst_n) {
    if (top.entropy_ready) b.fail("entropy_ready high in reset");
    return;
  }
  if (top.entropy_valid && top.entropy_ready) {
    const uint32_t word = top.entropy_data;
    taken.push_back(word);
    if (b.model.puf.enrolling) {
      // the secret of an enrollment, checked by its session
    } else {
      if (!b.model.nonce_pending) b.fail("entropy word taken without a pending challenge");
      if (b.model.entropy_word(word)) issued++;
    }
    have_word_ = false;
    holding_ = false;
  }
}

std::vector<uint32_t> EntropyAgent::offer(Bench &b, const std::vector<uint32_t> &words) {
  std::vector<uint32_t> order;
  if (holding_ && b.top->rst_n)
    order.push_back(word_);
  else
    have_word_ = holding_ = false;
  script.assign(words.begin(), words.end());
  order.insert(order.end(), words.begin(), words.end());
  return order;
}

void EntropyAgent::drive(Bench &b) {
  auto &top = *b.top;
  // a raised word is held until it is taken
  if (holding_ && top.rst_n) return;
  if (!have_word_) {
    if (!script.empty()) {
      word_ = script.front();
      script.pop_front();
    } else {
      word_ = uint32_t(b.rng());
    }
    have_word_ = true;
  }
  const bool valid = b.cycle >= stall_until && b.uniform() < valid_probability;
  top.entropy_valid = valid;
  top.entropy_data = valid ? word_ : uint32_t(b.rng());
  holding_ = valid;
}

// puf macro

void PufAgent::load(uint64_t die_seed) {
  std::mt19937_64 cells(die_seed);
  for (auto &word : nominal) word = uint32_t(cells());
  unstable.fill(0);
}

void PufAgent::set_rate(double read_to_read_rate) { flip_probability = puf_flip_probability(read_to_read_rate); }

void PufAgent::add_unstable(unsigned count, uint64_t seed) {
  std::mt19937_64 pick(seed);
  unsigned added = 0;
  while (added < count && added < kPufWords * 32) {
    const unsigned cell = unsigned(pick() % (kPufWords * 32));
    const uint32_t bit = uint32_t{1} << (cell % 32);
    if (unstable[cell / 32] & bit) continue;
    unstable[cell / 32] |= bit;
    added++;
  }
}

uint32_t PufAgent::evaluate(unsigned address) {
  uint32_t value = nominal[address];
  if (flip_probability > 0) {
    std::bernoulli_distribution flip(flip_probability);
    for (unsigned bit = 0; bit < 32; bit++)
      if (flip(noise_)) value ^= uint32_t{1} << bit;
  }
  if (unstable[address]) value = (value & ~unstable[address]) | (uint32_t(noise_()) & unstable[address]);
  return value;
}

std::vector<PufRead> PufAgent::since(uint64_t first_index) const {
  std::vector<PufRead> out;
  for (const PufRead &read : served)
    if (read.index >= first_index) out.push_back(read);
  return out;
}

void PufAgent::sample(Bench &b) {
  auto &top = *b.top;
  if (!top.rst_n) {
    if (top.puf_req_valid) b.fail("puf_req_valid high in reset");
    // the macro is reset with rst_n and drops every read in flight
    pending_.clear();
    response_driven_ = false;
    reset_mark = reads;
    return;
  }
  if (response_driven_ && !pending_.empty()) {
    served.push_back({reads++, b.cycle, pending_.front().address, top.puf_rsp_data});
    pending_.pop_front();
  }
  if (top.puf_req_valid && top.puf_req_ready) {
    if (pending_.size() >= kPufMaxOutstanding) b.fail("more than four PUF reads outstanding");
    pending_.push_back({unsigned(top.puf_req_addr), b.cycle + latency});
    max_outstanding = std::max(max_outstanding, unsigned(pending_.size()));
  }
}

void PufAgent::drive(Bench &b) {
  auto &top = *b.top;
  std::uniform_real_distribution<double> uniform(0, 1);
  response_driven_ = false;
  top.puf_rsp_valid = 0;
  top.puf_rsp_data = uint32_t(port_());
  if (!top.rst_n) {
    top.puf_req_ready = uniform(port_) < 0.5;
    return;
  }
  if (!pending_.empty() && pending_.front().due <= b.cycle + 1) {
    top.puf_rsp_valid = 1;
    top.puf_rsp_data = evaluate(pending_.front().address);
    response_driven_ = true;
  }
  top.puf_req_ready = uniform(port_) < ready_probability;
}

// device key port

void KeyPortChecker::restart(bool may_load) {
  pending_.clear();
  expect_ = may_load ? Expect::kPending : Expect::kNone;
  key_ = AesKey{};
}

void KeyPortChecker::expect_none(Bench &b) {
  if (!pending_.empty())
    b.fail("device_key_valid_o was high for " + std::to_string(pending_.size()) + " cycles from cycle " +
           std::to_string(pending_.front().first) + ", and the model loads no key");
  pending_.clear();
  expect_ = Expect::kNone;
  key_ = AesKey{};
}

void KeyPortChecker::expect_pending() {
  if (expect_ != Expect::kPending) pending_.clear();
  expect_ = Expect::kPending;
}

void KeyPortChecker::expect_key(Bench &b, const AesKey &key) {
  for (const auto &seen : pending_)
    if (seen.second != key) {
      b.fail("device_key_o " + hex(seen.second) + " at cycle " + std::to_string(seen.first) + ", model K " + hex(key));
      break;
    }
  pending_.clear();
  expect_ = Expect::kLoaded;
  key_ = key;
}

void KeyPortChecker::sample(Bench &b) {
  auto &top = *b.top;
  const bool valid = top.device_key_valid_o;
  const AesKey key = b.device_key();
  const bool zero = key == AesKey{};
  auto report = [&](const std::string &message) {
    if (reported_++ < 8) b.fail(message);
  };
  if (!top.rst_n) {
    if (valid || !zero) report("device key port not zero in reset");
    history_.clear();
    previous_valid_ = false;
    return;
  }
  if (!valid && !zero) report("device_key_o " + hex(key) + " while device_key_valid_o is low");
  if (valid) {
    valid_cycles++;
    if (!previous_valid_) {
      rises++;
      last_rise = b.cycle;
    }
    if (top.quiesce_req) report("device_key_valid_o high while quiesce_req is high");
    if (top.core_scan_enable || (top.core_clock_enable & 0xF) != 0xF || top.scan_strobe)
      report("device_key_valid_o high while the core is not in mission");
    if (!lifecycle_settling && b.model.lifecycle == kLcReturned)
      report("device_key_valid_o high in the returned state");
    if (expect_ == Expect::kNone) report("device_key_valid_o high while the model holds no key");
    if (expect_ == Expect::kLoaded && key != key_) report("device_key_o " + hex(key) + ", model K " + hex(key_));
    // a key that the model has not decided yet: the first cycle, and every cycle with another value
    if (expect_ == Expect::kPending && (pending_.empty() || pending_.back().second != key) && pending_.size() < 64)
      pending_.push_back({b.cycle, key});
  } else if (previous_valid_) {
    last_fall = b.cycle;
  }
  previous_valid_ = valid;

  // A transition raises quiesce_req within two cycles of its start, so a cycle with quiesce_req low
  // in it and the three after it had no transition running. The key must be on the port one cycle later.
  history_.push_back({bool(top.quiesce_req), valid});
  if (history_.size() > 4) history_.pop_front();
  if (history_.size() < 4 || !converse || expect_ != Expect::kLoaded || lifecycle_settling) return;
  if (b.model.lifecycle == kLcReturned) return;
  for (const auto &cycle : history_)
    if (cycle.first) return;
  if (!history_[1].second)
    report("device_key_valid_o low at cycle " + std::to_string(b.cycle - 2) + " with the key loaded, quiesce_req low "
           "and no transition");
}

// apb

void ApbAgent::start(bool write, unsigned addr, uint32_t data, unsigned prot, unsigned strobe) {
  write_ = write;
  addr_ = addr;
  data_ = data;
  prot_ = prot;
  strobe_ = strobe;
  phase_ = 1;
  result = Result{};
}

void ApbAgent::sample(Bench &b) {
  auto &top = *b.top;
  if (!top.rst_n && top.pready) b.fail("pready high in reset");
  if (phase_ == 1) {
    start_cycle_ = b.cycle;
    phase_ = 2;
  } else if (phase_ == 2 && top.pready) {
    result.done = true;
    result.error = top.pslverr;
    result.data = top.prdata;
    result.cycles = b.cycle - start_cycle_ + 1;
    result.setup = start_cycle_;
    result.end = b.cycle;
    phase_ = 0;
    if (write_ && !result.error && addr_ == 0x014 && (strobe_ & 1)) irq_enable = data_ & 0xF;
  }
  if (!top.rst_n) irq_enable = 0;
}

void ApbAgent::drive(Bench &b) {
  auto &top = *b.top;
  top.psel = phase_ != 0;
  top.penable = phase_ == 2;
  top.pwrite = write_;
  top.paddr = addr_;
  top.pwdata = data_;
  top.pprot = prot_;
  top.pstrb = strobe_;
  if (phase_ == 0) {
    top.pwrite = 0;
    top.paddr = uint32_t(b.rng()) & 0xFFF;
    top.pwdata = uint32_t(b.rng());
  }
}

// memories

void MemoryAgent::sample(Bench &b) {
  auto &top = *b.top;
  if (read_due_ && b.cycle == read_cycle_ + 1) {
    read_data.push_back(top.func_rdata);
    read_due_ = false;
  }
  if (top.read_before_write && !reported_) {
    reported_ = true;
    b.fail("read_before_write " + std::to_string(top.read_before_write));
  }
  const uint64_t bus = top.mbist_bus;
  Command c;
  c.cycle = b.cycle;
  c.command.select = unsigned(bus >> 38) & 0xFF;
  c.command.op = unsigned(bus >> 36) & 3;
  c.command.address = unsigned(bus >> 20) & 0xFFFF;
  c.command.background = unsigned(bus >> 18) & 3;
  c.command.invert = (bus >> 17) & 1;
  c.command.run = unsigned(bus >> 15) & 3;
  c.step = unsigned(bus >> 12) & 7;
  c.step_mask = unsigned(bus >> 4) & 0xFF;
  if (!top.rst_n && bus) b.fail("mbist_cmd not zero in reset");
  select = c.command.select;
  if (select && top.rst_n) {
    select_cycles++;
    const bool held = top.quiesce_req && top.core_scan_enable && (top.core_clock_enable & 0xF) == 0;
    if (!held) b.fail("test select high while the core is not held in memory BIST");
  }
  if (c.command.op) commands.push_back(c);
  if (c.step) steps.push_back(c);
}

void MemoryAgent::drive(Bench &b) {
  auto &top = *b.top;
  top.func_en = 0;
  top.func_write = 0;
  top.fault_write = 0;
  top.fault_clear = 0;
  if (!faults.empty()) {
    const Fault f = faults.front();
    faults.pop_front();
    top.fault_mem = f.memory;
    top.fault_index = f.index;
    top.fault_clear = f.clear;
    top.fault_write = !f.clear;
    const auto words = f.fault.pack();
    for (unsigned w = 0; w < 3; w++) top.fault_word[w] = words[w];
  }
  if (!accesses.empty() && !read_due_) {
    const Access a = accesses.front();
    accesses.pop_front();
    top.func_en = 1;
    top.func_write = a.write;
    top.func_mem = a.memory;
    top.func_addr = a.address;
    top.func_wdata = a.data;
    if (!a.write) {
      read_due_ = true;
      read_cycle_ = b.cycle;
    }
  }
}

// mission traffic

void MissionAgent::sample(Bench &b) {
  auto &top = *b.top;
  if (enabled && top.mission_result_valid) results.push_back(top.mission_result);
  if (enabled && top.mission_valid && top.mission_ready) next++;
}

void MissionAgent::drive(Bench &b) {
  auto &top = *b.top;
  top.mission_valid = enabled && next < stimulus.size();
  top.mission_data = next < stimulus.size() ? stimulus[next] : 0;
}

// pins and core ports

void PinChecker::arm(unsigned mode, const ConfigBank &bank) {
  state_ = kArmed;
  mode_ = mode;
  length_ = bank.chain_length();
  fill_ = bank.fill();
  dead_ = bank.dead_cycles();
  gap_ = bank.group_gap();
}

void PinChecker::closing(uint64_t deadline) {
  if (state_ == kOpen || state_ == kArmed) state_ = kClosing;
  deadline_ = deadline;
}

void PinChecker::close() { state_ = kClosed; }

unsigned PinChecker::phase() const {
  if (state_ != kOpen && state_ != kClosing) return 0;
  if (in_capture_) return 4;
  if (!scan_) return 0;
  const unsigned m = scan_->chains_per_channel();
  if (mode_ == kModeFull) return 3;
  if (tick_in_pattern_ < m) return 1;
  if (tick_in_pattern_ < m + fill_) return 2;
  return 3;
}

std::string PinChecker::phase_name() const {
  static const char *names[] = {"idle", "mask", "fill", "shift", "capture"};
  return names[phase()];
}

void PinChecker::sample(Bench &b) {
  auto &top = *b.top;
  const TopConfig &c = b.config;
  const bool rst = top.rst_n;
  const bool strobe = top.scan_strobe;
  const Bits scan_out = b.scan_out();
  const bool cse = top.core_scan_enable;
  const unsigned cce = top.core_clock_enable & 0xF;
  const bool quiesce = top.quiesce_req;

  if (!rst) {
    b.check(!strobe && !any(scan_out), "scan pins active in reset");
    b.check(!any(b.chain_in()), "chain_in non-zero in reset");
    b.check(!cse && cce == 0, "core enables active in reset");
    b.check(quiesce, "quiesce_req low in reset");
    b.check(!top.alarm_o && !top.irq_o, "alarm or irq high in reset");
  }
  if (!rst) {
    touched = true;
    flush_count = 0;
    zero_run = 0;
    previous_quiesce_ = true;
    previous_alarm_ = false;
    in_capture_ = false;
    mission_ = false;
    if (state_ != kClosed) state_ = kClosed;
    return;
  }

  // alarm and interrupt
  if (previous_alarm_ && !top.alarm_o) b.fail("alarm_o fell without rst_n");
  previous_alarm_ = top.alarm_o;
  if (top.irq_o && irq_quiet && b.apb.irq_enable == 0) b.fail("irq_o high with every interrupt disabled");

  // core enables
  const Bits chain_in = b.chain_in();
  const Bits chain_out = b.chain_out();
  const bool shift = cse && cce == 0xF;
  const bool capture_pulse = !cse && cce != 0 && cce != 0xF;
  if (cse && cce != 0 && cce != 0xF) b.fail("partial clock enable while shifting");
  if (shift) shift_edges++;
  if (shift) {
    if (!any(chain_in)) {
      flush_count++;
      zero_run = any(chain_out) ? 0 : zero_run + 1;
    } else {
      touched = true;
      flush_count = 0;
      zero_run = 0;
    }
  }
  if (capture_pulse) {
    touched = true;
    flush_count = 0;
    zero_run = 0;
  }
  if (flush_count >= c.flush_length() && zero_run + 1 >= c.flush_verify) touched = false;

  if (quiesce && !previous_quiesce_) last_quiesce_rise = b.cycle;
  if (!quiesce && previous_quiesce_) {
    last_quiesce_fall = b.cycle;
    if (touched) b.fail("quiesce_req released without a verified flush");
  }
  const bool falling = !quiesce && previous_quiesce_;
  previous_quiesce_ = quiesce;
  if (!quiesce && (cse || cce != 0xF) && falling) release_early++;
  if (!quiesce && (cse || cce != 0xF) && (strict_release || !falling))
    b.fail("core not in mission while quiesce_req is low (scan enable " + std::to_string(cse) +
           ", clock enables " + std::to_string(cce) + ")");
  const bool now_mission = !quiesce && !cse && cce == 0xF;
  if (now_mission && !mission_) mission_since = b.cycle;
  mission_ = now_mission;

  // pins
  if (state_ == kClosing && b.cycle > deadline_) state_ = kClosed;
  if (strobe) {
    strobes++;
    if (state_ == kClosed) b.fail("scan_strobe while the pins are closed (" + std::to_string(b.cycle - b.last_update) + " cycles after the last update)");
    if (state_ == kArmed) {
      if (touched) b.fail("scan_strobe before the flush check passed");
      state_ = kOpen;
      first_strobe = b.cycle;
      scan_ = std::make_unique<ScanModel>(ScanConfig{c.num_chains, c.num_channels});
      ticks_.clear();
      shifts_.clear();
      masks_.clear();
      mask_ticks_.clear();
      matched_ = 0;
      tick_in_pattern_ = 0;
      shifts_in_pattern_ = 0;
      pipe_.assign(c.num_channels, 0);
      in_capture_ = false;
      capture_trace_.clear();
      last_strobe_cycle_ = b.cycle;
    }
    if (state_ == kOpen || state_ == kClosing) tick(b, b.scan_in(), scan_out);
    last_strobe_cycle_ = b.cycle;
  } else if ((state_ == kClosed || state_ == kArmed) && any(scan_out)) {
    b.fail("scan_out non-zero while the pins are closed");
  } else if (state_ == kOpen && tick_in_pattern_ > 0 && b.cycle >= last_strobe_cycle_ + c.shift_div) {
    // a due tick withheld for keystream
    b.tester.withheld();
    if (any(scan_out) && reported_++ < 5) b.fail("scan_out non-zero in a withheld tick");
  } else if (state_ == kOpen && tick_in_pattern_ == 0 && !in_capture_ && cse && shifts_in_pattern_ == 0 &&
             any(scan_out) && reported_++ < 5) {
    // the first tick of a pattern may be withheld for its butterfly control
    b.fail("scan_out non-zero before the first tick of a pattern");
  }

  if (state_ == kOpen || state_ == kClosing) {
    if (shift) {
      if (in_capture_) capture_done(b);
      shifts_.push_back({chain_in, chain_out, b.cycle});
      shifts_in_pattern_++;
    }
    if (!cse && shifts_in_pattern_ > 0 && !in_capture_) {
      in_capture_ = true;
      capture_trace_.clear();
    }
    if (in_capture_) {
      if (cse || strobe) {
        capture_done(b);
      } else {
        capture_trace_.push_back(cce);
      }
    }
    match(b);
  }
}

void PinChecker::tick(Bench &b, const Bits &pin_in, const Bits &pin_out) {
  const TopConfig &c = b.config;
  const unsigned m = c.chains_per_channel();
  last_tick_phase = mode_ == kModeFull ? 3 : tick_in_pattern_ < m ? 1 : tick_in_pattern_ < m + fill_ ? 2 : 3;
  // a keystream stall only lengthens the gap
  if (state_ == kOpen && tick_in_pattern_ > 0 && b.cycle - last_strobe_cycle_ < c.shift_div) {
    if (reported_++ < 5)
      b.fail("tick spacing " + std::to_string(b.cycle - last_strobe_cycle_) + " cycles inside a pattern");
  }
  if (!b.tester.keyed() && reported_++ < 5) b.fail("strobe without a session key at the tester");
  ScanTester &tester = b.tester;
  if (tick_in_pattern_ == 0) tester.pattern_started(mode_ != kModeFull, b.cycle);
  tester.ticked(b.cycle);
  const Bits scan_in = tester.decrypt_in(pin_in);
  if (mode_ == kModeFull) {
    const size_t pattern = patterns;
    ticks_.push_back({{}, pipe_, tester.decrypt_out(pin_out), pattern, b.cycle, tester.timing.size() - 1});
    pipe_ = scan_in;
    if (++tick_in_pattern_ == m * length_) {
      tick_in_pattern_ = 0;
      patterns++;
    }
    if (tester.keyed()) tester.session().next_tick();
    return;
  }
  if (tick_in_pattern_ == 0) {
    scan_->reset_pattern();
    mask_ticks_.clear();
    if (tester.keyed()) butterfly_pattern_ = tester.session().begin_compressed_pattern();
  }
  const Bits &scan_out = pin_out;
  if (tick_in_pattern_ < m) {
    mask_ticks_.push_back(scan_in);
    if (any(scan_out) && reported_++ < 5) b.fail("scan_out non-zero in a mask tick");
    if (tick_in_pattern_ + 1 == m) masks_.push_back(scan_->mask_from_ticks(mask_ticks_));
  } else if (tick_in_pattern_ < m + fill_) {
    scan_->step(scan_in);
    if (any(scan_out) && reported_++ < 5) b.fail("scan_out non-zero in a fill tick");
  } else {
    const Bits phase = scan_->phase_shift();
    Bits expected = phase;
    if (tester.keyed()) {
      const std::vector<unsigned> &map = tester.session().butterfly(butterfly_pattern_);
      for (size_t i = 0; i < map.size(); i++) expected[i] = phase[map[i]];
    }
    scan_->step(scan_in);
    ticks_.push_back({expected, {}, tester.decrypt_out(scan_out), masks_.size() - 1, b.cycle, tester.timing.size() - 1});
  }
  if (++tick_in_pattern_ == m + fill_ + length_) {
    tick_in_pattern_ = 0;
    patterns++;
  }
  if (tester.keyed()) tester.session().next_tick();
}

void PinChecker::match(Bench &b) {
  while (matched_ < ticks_.size() && matched_ < shifts_.size()) {
    const Tick &t = ticks_[matched_];
    const Shift &s = shifts_[matched_];
    Bits expected_in, expected_out;
    if (mode_ == kModeFull) {
      expected_in = scan_->stitch_in(t.pipe_in, s.chain_out);
      expected_out = scan_->stitch_out(s.chain_out);
    } else {
      expected_in = t.expected_chain_in;
      expected_out = scan_->compact(s.chain_out, masks_[t.pattern]);
    }
    // every shift follows its strobe by the same delay, so a withheld tick shifts nothing
    if (matched_ == 0) shift_delay_ = s.cycle - t.cycle;
    if (state_ == kOpen && s.cycle - t.cycle != shift_delay_ && reported_++ < 5)
      b.fail("shift " + std::to_string(matched_) + " came " + std::to_string(s.cycle - t.cycle) +
             " cycles after its strobe, the first " + std::to_string(shift_delay_));
    const bool mismatch = expected_in != s.chain_in || expected_out != t.scan_out;
    if (b.tester.count_mismatches) {
      b.tester.checked_patterns.insert(t.grant_pattern);
      if (mismatch) {
        b.tester.mismatched_patterns.insert(t.grant_pattern);
        b.tester.mismatched_ticks++;
      }
    } else {
      if (expected_in != s.chain_in && reported_++ < 5)
        b.fail("chain_in at shift " + std::to_string(matched_) + " expected " + bits_text(expected_in) +
               " seen " + bits_text(s.chain_in));
      if (expected_out != t.scan_out && reported_++ < 5)
        b.fail("scan_out at shift " + std::to_string(matched_) + " expected " +
               bits_text(expected_out) + " seen " + bits_text(t.scan_out));
    }
    matched_++;
    shifts_checked++;
  }
}

void PinChecker::capture_done(Bench &b) {
  in_capture_ = false;
  const unsigned expected_shifts = mode_ == kModeFull ? b.config.chains_per_channel() * length_ : length_;
  // pulses of one group come in launch and capture pairs
  std::vector<unsigned> pulses;
  for (unsigned v : capture_trace_)
    if (v) pulses.push_back(v);
  if (pulses.size() % 2 == 1) launch_without_capture = true;
  if (state_ != kOpen && !capture_trace_.empty() && pulses.size() < 8) capture_cut = true;
  if (state_ != kOpen) {
    shifts_in_pattern_ = 0;
    return;
  }
  if (shifts_in_pattern_ != expected_shifts && reported_++ < 5)
    b.fail("pattern shifted " + std::to_string(shifts_in_pattern_) + " times, expected " +
           std::to_string(expected_shifts));
  shifts_in_pattern_ = 0;
  std::vector<unsigned> expected(dead_, 0);
  for (unsigned g = 0; g < 4; g++) {
    if (g) expected.insert(expected.end(), gap_, 0);
    expected.push_back(1u << g);
    expected.push_back(1u << g);
  }
  std::vector<unsigned> trace = capture_trace_;
  bool ok = trace.size() >= expected.size() + dead_;
  for (size_t i = 0; ok && i < expected.size(); i++) ok = trace[i] == expected[i];
  for (size_t i = expected.size(); ok && i < trace.size(); i++) ok = trace[i] == 0;
  if (!ok && reported_++ < 5) {
    std::string text;
    for (unsigned v : trace) text += std::to_string(v) + " ";
    b.fail("capture enables " + text);
  }
  captures_checked++;
}

// bench

Bench::Bench(const std::string &test_name, const BenchOptions &opts, const Personality &personality)
    : name(test_name),
      context(std::make_unique<VerilatedContext>()),
      options(opts),
      model(TopConfig{}, personality),
      rng(opts.seed) {
  context->fatalOnError(false);
  context->randReset(2);
  context->randSeed(int(opts.seed & 0x7FFFFFFF));
  top = std::make_unique<Vtb_top>(context.get(), "tb");
  // resets start high so that their first fall reaches every asynchronous reset
  top->clk = 0;
  top->rst_n = 1;
  top->core_rst_n = 1;
  top->trst_n = 1;
  top->tck = 0;
  top->tms = 1;
  top->tdi = 0;
  top->quiesce_ack_block = 0;
  top->scan_in = 0;
  top->psel = 0;
  top->penable = 0;
  top->pwrite = 0;
  top->paddr = 0;
  top->pwdata = 0;
  top->pstrb = 0;
  top->pprot = 0;
  top->otp_req_ready = 0;
  top->otp_rsp_valid = 0;
  top->otp_rsp_rdata = 0;
  top->otp_rsp_error = 0;
  top->entropy_valid = 0;
  top->entropy_data = 0;
  top->puf_req_ready = 0;
  top->puf_rsp_valid = 0;
  top->puf_rsp_data = 0;
  top->mission_valid = 0;
  top->mission_data = 0;
  top->secret_load = 0;
  top->wrap_reset_stuck = 0;
  top->wsp_so_stuck = 0;
  top->wrap_update_stuck = 0;
  top->wrap_skip = 0;
  top->ic_fault_kind = 0;
  top->ic_fault_link = 0;
  top->ic_fault_wire = 0;
  top->ic_fault_wire2 = 0;
  top->ic_fault_value = 0;
  top->func_mem = 0;
  top->func_en = 0;
  top->func_write = 0;
  top->func_addr = 0;
  top->func_wdata = 0;
  top->fault_mem = 0;
  top->fault_write = 0;
  top->fault_clear = 0;
  top->fault_index = 0;
  for (unsigned w = 0; w < 3; w++) top->fault_word[w] = 0;
  for (unsigned w = 0; w < 4; w++) top->secret_data[w] = 0;
  eval();
  top->rst_n = 0;
  top->core_rst_n = 0;
  top->trst_n = 0;
  eval();
  // A reset synchronizer that starts at 0 gives its flops no falling edge, so they keep their
  // start state until the first clk edge. One edge here resets them before any agent reads a port,
  // because a port seen in that state would change the agents' random draws.
  top->clk = 1;
  eval();
  top->clk = 0;
  eval();
  config.num_chains = top->point_num_chains;
  config.num_channels = top->point_num_channels;
  config.max_chain_len = top->point_max_chain_len;
  config.rs_t = top->point_rs_t;
  config.shift_div = top->point_shift_div;
  config.grant_idle_log2 = top->point_grant_idle_log2;
  config.puf_repeat = top->point_puf_repeat;
  core_chain_length = top->point_core_chain_length;
  config.num_cores = top->point_num_cores;
  power.configure(config.num_cores, config.shift_div, config.flush_length());
  config.mbist.num_mems = top->point_num_mems;
  config.mbist.spare_rows = top->point_spare_rows;
  config.mbist.bus_stages = top->point_mbist_bus_stages;
  for (unsigned m = 0; m < kMaxMems; m++) {
    config.mbist.memories[m].addr_bits = unsigned(top->point_mem_addr_bits >> (5 * m)) & 0x1F;
    config.mbist.memories[m].width = unsigned(top->point_mem_width >> (7 * m)) & 0x7F;
    config.mbist.memories[m].col_mux = unsigned(top->point_mem_col_mux >> (4 * m)) & 0xF;
  }
  model = BfsModel(config, personality);
  otp.read_latency = opts.otp_read_latency;
  otp.ready_probability = opts.otp_ready_probability;
  entropy.valid_probability = opts.entropy_valid_probability;
  puf.load(kPufDefaultDie);
  puf.port_seed(opts.seed ^ kPufPortSeedMix);
  set_stuck({});
}

Bench::~Bench() { top->final(); }

void Bench::fail(const std::string &message) {
  errors++;
  const std::string key = message.substr(0, std::min<size_t>(message.size(), 24));
  if (++reported_[key] > 3) return;
  if (errors <= 40) std::printf("  [%s] cycle %llu: %s\n", name.c_str(), (unsigned long long)cycle, message.c_str());
}

void Bench::eval() {
  top->eval();
  if (context->gotError()) {
    context->gotError(false);
    fail("simulator reported an assertion or error");
    throw Abort("assertion");
  }
}

void Bench::clock_rise() {
  const bool strobed = top->scan_strobe;
  otp.sample(*this);
  entropy.sample(*this);
  puf.sample(*this);
  apb.sample(*this);
  mission.sample(*this);
  memories.sample(*this);
  pins.sample(*this);
  power.sample(*this);
  key_port.sample(*this);
  for (auto &monitor : monitors) monitor(*this);
  sample_ack();
  top->clk = 1;
  eval();
  cycle++;
  if (cycle > options.watchdog_cycles) {
    fail("watchdog expired");
    throw Abort("watchdog");
  }
  otp.drive(*this);
  entropy.drive(*this);
  puf.drive(*this);
  apb.drive(*this);
  mission.drive(*this);
  memories.drive(*this);
  for (auto &drive : drivers) drive();
  delay_ack();
  // scan_in moves only after a strobe once the pins may open
  tester.drive(*this, strobed);
  eval();
}

void Bench::set_quiesce_ack_delay(unsigned cycles) {
  ack_delay_ = cycles;
  top->quiesce_ack_block = 0;
}

void Bench::delay_ack() {
  const bool request = top->quiesce_req;
  if (request && !ack_request_) {
    ack_request_rise_ = cycle;
    ack_seen_ = false;
    last_ack_cycles = 0;
  }
  ack_request_ = request;
  if (ack_delay_) top->quiesce_ack_block = request && cycle - ack_request_rise_ < ack_delay_;
}

void Bench::sample_ack() {
  if (ack_request_ && top->quiesce_req && !ack_seen_ && top->quiesce_ack) {
    ack_seen_ = true;
    last_ack_cycles = cycle - ack_request_rise_;
  }
}

void Bench::advance(uint64_t picoseconds) {
  const uint64_t target = now_ + picoseconds;
  while (next_edge_ <= target) {
    now_ = next_edge_;
    if (!clk_high_) {
      clock_rise();
    } else {
      top->clk = 0;
      eval();
    }
    clk_high_ = !clk_high_;
    next_edge_ += kClkHalf;
  }
  now_ = target;
}

void Bench::run(uint64_t cycles) { advance(cycles * 2 * kClkHalf); }

bool Bench::run_until(const std::function<bool()> &condition, uint64_t limit) {
  for (uint64_t i = 0; i < limit; i++) {
    if (condition()) return true;
    run(1);
  }
  return condition();
}

uint64_t Bench::tck_half() {
  if (!tck_jitter) return kTckHalf;
  return kTckHalf - kTckJitter + rng() % (2 * kTckJitter + 1);
}

void Bench::align_to_clk(uint64_t offset) {
  const uint64_t rise = clk_high_ ? next_edge_ + kClkHalf : next_edge_;
  advance(rise + offset % (2 * kClkHalf) - now_);
}

// the tester drives tms and tdi at the falling edge and samples tdo at the rising edge
int Bench::tck_cycle(int tms, int tdi) {
  top->tms = tms;
  top->tdi = tdi;
  eval();
  advance(tck_half());
  const int tdo = top->tdo;
  const bool shifting = tap_state == TapState::kShiftDr || tap_state == TapState::kShiftIr;
  if (bool(top->tdo_oe) != shifting) fail("tdo_oe does not follow the shift states");
  top->tck = 1;
  eval();
  tap_state = next_state(tap_state, tms);
  advance(tck_half());
  top->tck = 0;
  eval();
  if (tap_state == TapState::kUpdateDr) last_update = cycle;
  if (tap_state == TapState::kReset) current_ir = kIrIdcode;
  return tdo;
}

void Bench::tlr() {
  for (int i = 0; i < 5; i++) tck_cycle(1, 0);
  tck_cycle(0, 0);
  model.tap_reset();
}

void Bench::trst() {
  top->tms = 1;
  top->trst_n = 0;
  eval();
  advance(3 * kTckHalf);
  top->trst_n = 1;
  eval();
  tap_state = TapState::kReset;
  current_ir = kIrIdcode;
  advance(kTckHalf);
  tck_cycle(1, 0);
  tck_cycle(0, 0);
  model.tap_reset();
}

unsigned Bench::ir_scan(unsigned ir) {
  tck_cycle(1, 0);
  tck_cycle(1, 0);
  tck_cycle(0, 0);
  tck_cycle(0, 0);
  unsigned captured = 0;
  for (unsigned i = 0; i < 8; i++) captured |= unsigned(tck_cycle(i == 7, (ir >> i) & 1)) << i;
  tck_cycle(1, 0);
  tck_cycle(0, 0);
  current_ir = ir;
  if (captured != 0x01) fail("ir capture " + std::to_string(captured) + " expected 1");
  return captured;
}

Bits Bench::dr_scan(const Bits &in, bool update) {
  tck_cycle(1, 0);
  tck_cycle(0, 0);
  tck_cycle(0, 0);
  Bits out(in.size());
  for (size_t i = 0; i < in.size(); i++) out[i] = tck_cycle(i + 1 == in.size(), in[i]);
  if (update) dr_update();
  return out;
}

void Bench::dr_update() {
  tck_cycle(1, 0);
  tck_cycle(0, 0);
}

void Bench::select(unsigned ir) {
  if (current_ir != ir) ir_scan(ir);
}

uint32_t Bench::read_idcode() {
  select(kIrIdcode);
  return uint32_t(from_bits(dr_scan(Bits(32, 0)), 0, 32));
}

Status Bench::read_status() {
  select(kIrStatus);
  return Status::decode(from_bits(dr_scan(Bits(64, 0)), 0, 64));
}

Challenge Bench::read_challenge(bool request, unsigned level, bool update) {
  select(kIrChallenge);
  Bits in(kChallengeBits, 0);
  in[0] = request;
  for (unsigned i = 0; i < 3; i++) in[1 + i] = (level >> i) & 1;
  const Bits out = dr_scan(in, update);
  Challenge c;
  c.valid = out[0];
  c.serial = from_bits(out, 1, 8);
  c.level = from_bits(out, 9, 3);
  if (from_bits(out, 12, 4) != 0) fail("challenge bits 15:12 not zero");
  c.device_id = from_bits(out, 16, 64);
  c.nonce = bits_to_block(out, 80);
  if (c.valid) last_challenge = c;
  return c;
}

Challenge Bench::request_challenge(unsigned level) {
  Challenge before = read_challenge(true, level);
  model.challenge(level);
  return before;
}

bool Bench::poll_challenge(unsigned old_serial, Challenge &out, unsigned polls) {
  polls = std::min(polls, 60u);
  for (unsigned i = 0; i < polls; i++) {
    out = read_challenge();
    if (out.valid && out.serial != old_serial) return true;
    run(50);
  }
  return false;
}

void Bench::send_response(const AesBlock &tag, bool update) {
  select(kIrResponse);
  const Bits out = dr_scan(block_to_bits(tag), update);
  if (any(out)) fail("response capture not zero");
}

ConfigCapture Bench::config_op(unsigned op, unsigned addr, uint32_t data, bool update) {
  select(kIrConfig);
  Bits in(kConfigBits, 0);
  for (unsigned i = 0; i < 2; i++) in[i] = (op >> i) & 1;
  for (unsigned i = 0; i < 8; i++) in[2 + i] = (addr >> i) & 1;
  for (unsigned i = 0; i < 32; i++) in[10 + i] = (data >> i) & 1;
  const Bits out = dr_scan(in, update);
  if (op == kCfgOpWrite && update) power.tap_write(addr, data);
  ConfigCapture c;
  c.valid = out[0];
  if (out[1]) fail("config capture bit 1 set");
  c.addr = from_bits(out, 2, 8);
  c.data = uint32_t(from_bits(out, 10, 32));
  return c;
}

// the capture shows the last finished read, so a read of another word comes
// first to tell a fresh result from an older one of the same address
bool Bench::config_read(unsigned addr, uint32_t &data, unsigned polls) {
  const unsigned other = addr ^ 0x01;
  config_op(kCfgOpRead, other, 0);
  bool seen_other = false;
  for (unsigned i = 0; i < polls && !seen_other; i++) {
    run(40);
    ConfigCapture c = config_op(kCfgOpRead, other, 0);
    seen_other = c.valid && c.addr == other;
  }
  config_op(kCfgOpRead, addr, 0);
  for (unsigned i = 0; seen_other && i < polls; i++) {
    run(40);
    ConfigCapture c = config_op(kCfgOpRead, addr, 0);
    if (c.valid && c.addr == addr) {
      data = c.data;
      return true;
    }
  }
  fail("config read of " + std::to_string(addr) + " never returned");
  return false;
}

void Bench::configure_scan(unsigned mode, unsigned length, unsigned fill) {
  if (fill == 0) fill = config.min_fill();
  config_write(kCfgScan, length | (fill << 16));
  model.config_write(kCfgScan, length | (fill << 16));
  config_write(kCfgMode, mode);
  model.config_write(kCfgMode, mode);
}

void Bench::apb_start(bool write, unsigned addr, uint32_t data, unsigned prot, unsigned strobe) {
  apb.start(write, addr, data, prot, strobe);
  apb.drive(*this);
  eval();
}

// a sealed slot may bring a key at boot, which wait_boot decides with the model
void Bench::expect_boot_key() { key_port.restart(puf_slot_sealed(otp.memory, 0) || puf_slot_sealed(otp.memory, 1)); }

void Bench::power_on(const OtpImage &image) {
  otp.memory = image;
  expect_boot_key();
  top->rst_n = 0;
  top->core_rst_n = 0;
  top->trst_n = 0;
  top->tms = 1;
  eval();
  run(10);
  top->core_rst_n = 1;
  top->trst_n = 1;
  eval();
  tap_state = TapState::kReset;
  current_ir = kIrIdcode;
  run(4);
  model.system_reset();
  model.tap_reset();
  release_rst();
  tck_cycle(1, 0);
  tck_cycle(0, 0);
}

void Bench::assert_rst() {
  top->rst_n = 0;
  eval();
  model.system_reset();
  expect_boot_key();
}

void Bench::release_rst() {
  top->rst_n = 1;
  eval();
}

bool Bench::wait_boot(unsigned polls) {
  Status s;
  for (unsigned i = 0; i < polls; i++) {
    s = read_status();
    if (s.sys_ready && !s.boot_busy) {
      const bool otp_error = otp.error_request >= 0 && otp.error_request < long(otp.accepted);
      model.boot(otp.memory, otp_error);
      if (model.puf.reconstructing()) {
        // an error on a helper or V read of the sealed slot ends the reconstruction
        const unsigned base = PufGeometry::slot_base(unsigned(model.puf.boot_slot));
        const unsigned end = base + config.puf().check_base() + kPufCheckWords;
        const bool puf_error = otp_error && otp.error_address >= long(base) && otp.error_address < long(end);
        model.puf_reconstructed(puf.since_reset(), puf_error);
      }
      if (model.puf.key_loaded)
        key_port.expect_key(*this, model.puf.key);
      else
        key_port.expect_none(*this);
      return true;
    }
    run(100);
  }
  fail("boot did not finish: " + s.describe());
  return false;
}

bool Bench::check_status(const std::string &where, const StatusMask &mask) {
  const Status seen = read_status();
  const std::string diff = status_diff(model.expected_status(), seen, mask);
  if (!diff.empty()) {
    fail(where + ": status " + diff);
    return false;
  }
  if (bool(top->alarm_o) != model.alarm) fail(where + ": alarm_o " + std::to_string(top->alarm_o));
  return true;
}

bool Bench::wait_status(const std::function<bool(const Status &)> &condition, Status &seen,
                        unsigned polls) {
  for (unsigned i = 0; i < polls; i++) {
    seen = read_status();
    if (condition(seen)) return true;
    run(100);
  }
  return false;
}

bool Bench::wait_mission(uint64_t limit) {
  return run_until([&] { return pins.mission(); }, limit);
}

bool Bench::wait_open(uint64_t limit) {
  return run_until([&] { return pins.state() == PinChecker::kOpen; }, limit);
}

// one challenge and response; the tag defaults to the model's
bool Bench::authenticate(unsigned level, bool expect_pass, const AesBlock *tag) {
  const Challenge before = request_challenge(level);
  Challenge now;
  if (!poll_challenge(before.serial, now)) {
    fail("no nonce for level " + std::to_string(level));
    return false;
  }
  check(now.nonce == model.nonce(), "nonce " + hex(now.nonce) + " expected " + hex(model.nonce()));
  check(now.serial == model.nonce_serial(), "nonce serial " + std::to_string(now.serial));
  check(now.level == level, "nonce level " + std::to_string(now.level));
  check(now.device_id == model.loaded().device_id, "device id in challenge");
  // the tag is computed from the captured nonce, as a tester would
  AesBlock response = tag ? *tag
                          : expected_response(model.personality().test_key, now.nonce,
                                              now.device_id, level);
  send_response(response);
  const BfsModel::Attempt attempt = model.response(response);
  if (attempt.pass != expect_pass) {
    fail(std::string("model says the response ") + (attempt.pass ? "passes" : "fails"));
    return false;
  }
  if (attempt.pass && !attempt.advance) {
    const BfsModel::Entry entry = model.entry();
    if (entry.opens) pins.arm(entry.mode, model.tap_bank);
  }
  return true;
}

// wide ports

Bits Bench::chain_in() const { return wide_bits(top->chain_in, config.num_chains); }

ComplexModel::Inputs Bench::complex_inputs() const {
  ComplexModel::Inputs in;
  in.scan_enable = top->core_scan_enable;
  in.clock_enable = top->core_clock_enable & 0xF;
  in.per_core = true;
  in.core_clock_enable = uint32_t(top->core_clock_enable);
  in.chain_in = chain_in();
  in.quiesce_req = top->quiesce_req;
  in.mission_valid = top->mission_valid;
  in.mission_data = top->mission_data;
  in.secret_load = top->secret_load;
  for (unsigned w = 0; w < 4; w++) in.secret_data[w] = top->secret_data[w];
  in.wrstn = top->wsp_wrstn;
  in.select_wir = top->wsp_select_wir;
  in.shift = top->wsp_shift;
  in.capture = top->wsp_capture;
  in.update = top->wsp_update;
  in.si = top->wsp_si;
  in.flush = top->core_wrap_flush;
  return in;
}

ComplexFaults Bench::complex_faults() const {
  ComplexFaults f;
  f.reset_stuck = top->wrap_reset_stuck;
  f.so_stuck = (top->wsp_so_stuck >> 1) & 1;
  f.so_stuck_value = top->wsp_so_stuck & 1;
  f.update_stuck = top->wrap_update_stuck;
  f.skip = top->wrap_skip;
  f.link_kind = top->ic_fault_kind;
  f.link = top->ic_fault_link;
  f.wire = top->ic_fault_wire;
  f.wire2 = top->ic_fault_wire2;
  f.value = top->ic_fault_value;
  return f;
}

void Bench::set_complex_faults(const ComplexFaults &f) {
  top->wrap_reset_stuck = f.reset_stuck & 0xFF;
  top->wsp_so_stuck = (unsigned(f.so_stuck) << 1) | unsigned(f.so_stuck_value);
  top->wrap_update_stuck = f.update_stuck & 0xFF;
  top->wrap_skip = f.skip & 0xFF;
  top->ic_fault_kind = f.link_kind & 3;
  top->ic_fault_link = f.link & 7;
  top->ic_fault_wire = f.wire & 0x3F;
  top->ic_fault_wire2 = f.wire2 & 0x3F;
  top->ic_fault_value = f.value;
}
Bits Bench::chain_out() const { return wide_bits(top->chain_out, config.num_chains); }

Bits Bench::scan_out() const { return to_bits(top->scan_out, config.num_channels); }
Bits Bench::scan_in() const { return to_bits(top->scan_in, config.num_channels); }

void Bench::set_scan_in(const Bits &bits) { top->scan_in = uint32_t(from_bits(bits, 0, bits.size())); }

std::vector<RepairRegister> Bench::repair_view() const {
  std::vector<RepairRegister> view(config.mbist.num_mems, RepairRegister(config.mbist.spare_rows));
  for (unsigned m = 0; m < config.mbist.num_mems; m++)
    for (unsigned k = 0; k < config.mbist.spare_rows; k++) {
      const unsigned bit = 32 * m + 16 * k;
      view[m][k] = RepairEntry::decode(uint16_t(top->repair_view[bit / 32] >> (bit % 32)));
    }
  return view;
}

AesKey Bench::device_key() const {
  AesKey key{};
  for (unsigned i = 0; i < 16; i++) key[i] = uint8_t(top->device_key_o[3 - i / 4] >> (24 - 8 * (i % 4)));
  return key;
}

void Bench::set_stuck(const std::vector<unsigned> &chains) {
  for (unsigned w = 0; w < 16; w++) {
    top->stuck_mask[w] = 0;
    top->stuck_value[w] = 0;
  }
  for (unsigned chain : chains) {
    top->stuck_mask[chain / 32] |= 1u << (chain % 32);
    top->stuck_value[chain / 32] |= 1u << (chain % 32);
  }
}

}  // namespace bfs
