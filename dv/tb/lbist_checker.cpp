#include "lbist_checker.h"

#include "bench.h"

namespace bfs {

namespace {

template <size_t N>
Bits port_bits(const VlWide<N> &wide, unsigned width) {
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

}  // namespace

// core model against the sample core

CoreChecker::CoreChecker(const Bench &bench) : model_(bench.config.num_chains, bench.core_chain_length) {}

void CoreChecker::sample(Bench &b) {
  auto &top = *b.top;
  const unsigned chains = b.config.num_chains;
  if (!top.core_rst_n) {
    model_.reset();
    synced_ = true;
    return;
  }
  if (!synced_) return;

  // outputs of the state after the previous edge
  auto mismatch = [&](const std::string &what) {
    if (reported_++ < 5) b.fail("core model: " + what);
  };
  const Bits chain_out = b.chain_out();
  if (chain_out != model_.chain_out())
    mismatch("chain_out expected " + bits_text(model_.chain_out()) + " seen " + bits_text(chain_out));
  if (!top.quiesce_ack_block && bool(top.quiesce_ack) != model_.quiesce_ack())
    mismatch("quiesce_ack expected " + std::to_string(model_.quiesce_ack()));
  if (bool(top.mission_ready) != model_.mission_ready(top.quiesce_req))
    mismatch("mission_ready expected " + std::to_string(model_.mission_ready(top.quiesce_req)));
  if (bool(top.mission_result_valid) != model_.result_valid())
    mismatch("result_valid expected " + std::to_string(model_.result_valid()));
  if (model_.result_valid() && top.mission_result != model_.result())
    mismatch("result expected " + std::to_string(model_.result()) + " seen " + std::to_string(top.mission_result));

  // the edge
  model_.set_stuck(port_bits(top.stuck_mask, chains), port_bits(top.stuck_value, chains));
  CoreModel::Inputs in;
  in.scan_enable = top.core_scan_enable;
  in.clock_enable = top.core_clock_enable & 0xF;
  in.chain_in = b.chain_in();
  in.quiesce_req = top.quiesce_req;
  in.mission_valid = top.mission_valid;
  in.mission_data = top.mission_data;
  in.secret_load = top.secret_load;
  for (unsigned w = 0; w < 4; w++) in.secret_data[w] = top.secret_data[w];
  model_.clock(in);
  cycles_checked++;
}

// lbist run order at the core ports

void LbistChecker::arm(const Bench &b, const LbistPlan &plan) {
  const unsigned chains = b.config.num_chains;
  CoreModel core(chains, b.core_chain_length);
  core.set_stuck(port_bits(b.top->stuck_mask, chains), port_bits(b.top->stuck_value, chains));
  plan_ = plan;
  run_ = std::make_unique<LbistRun>(ScanConfig{chains, b.config.num_channels}, core, plan);
  flush_length_ = b.config.flush_length();
  shift_div_ = b.config.shift_div;
  state_ = kEntry;
  entry_shifts_ = 0;
  quiesced_ = false;
  capture_start = capture_period = 0;
  stop_expected_ = false;
  in_capture_ = false;
  capture_trace_.clear();
  last_event_shift_ = false;
  boundary_ = true;
  boundary_before_last_shift_ = true;
  last_phase_ = kPhaseNone;
  completed = false;
  stopped = false;
  stopped_at_boundary = false;
  stopped_in = kPhaseNone;
  launch_without_capture = -1;
  run_start = run_end = mission_cycle = 0;
  exit_shifts = 0;
  shifts_checked = 0;
  captures_checked = 0;
  reported_ = 0;
}

LbistChecker::Phase LbistChecker::phase() const {
  switch (state_) {
    case kEntry:
      return kPhaseEntry;
    case kRun:
      if (in_capture_) return kPhaseCapture;
      return run_->unloading() ? kPhaseUnload : kPhaseShift;
    case kExit:
      return kPhaseExit;
    default:
      return kPhaseNone;
  }
}

const char *LbistChecker::phase_name(Phase phase) {
  static const char *names[] = {"none", "entry flush", "shift", "capture", "unload", "exit flush"};
  return names[phase];
}

void LbistChecker::report(Bench &b, const std::string &message) {
  if (reported_++ < 6) b.fail("lbist: " + message);
}

void LbistChecker::stop(Bench &b, bool at_boundary, Phase phase) {
  if (!stop_expected_) report(b, std::string("run stopped in the ") + phase_name(phase) + " phase");
  stopped = true;
  stopped_at_boundary = at_boundary;
  stopped_in = phase;
  run_end = b.cycle;
  state_ = kExit;
}

void LbistChecker::sample(Bench &b) {
  if (state_ == kIdle || state_ == kFinished) return;
  auto &top = *b.top;
  if (!top.rst_n) {
    if (state_ != kExit) stop(b, false, phase());
    state_ = kFinished;
    return;
  }
  const bool cse = top.core_scan_enable;
  const unsigned cce = top.core_clock_enable & 0xF;
  const bool quiesce = top.quiesce_req;
  const bool shift = cse && cce == 0xF;
  const bool pulse = !cse && cce != 0 && cce != 0xF;

  if (state_ == kEntry) {
    // the grant or apply has not yet reached the transition
    if (!quiesce && !quiesced_) return;
    quiesced_ = true;
    if (!quiesce) {
      if (!stop_expected_) report(b, "transition reached mission without a run");
      stop(b, false, kPhaseEntry);
      mission_cycle = b.cycle;
      state_ = kFinished;
      return;
    }
    if (pulse) report(b, "capture pulse in the entry flush");
    if (!shift) return;
    if (entry_shifts_ < flush_length_) {
      if (any(b.chain_in())) report(b, "chain_in non-zero in the entry flush");
      entry_shifts_++;
      return;
    }
    state_ = kRun;
    run_start = b.cycle;
  }

  if (state_ == kRun) {
    if (!quiesce) {
      report(b, "quiesce_req fell during the run");
      stop(b, false, phase());
    } else if (in_capture_) {
      if (cse)
        end_capture(b);
      else
        capture_trace_.push_back(cce);
    } else if (!cse) {
      in_capture_ = true;
      capture_trace_.assign(1, cce);
      capture_period = capture_start ? b.cycle - capture_start : 0;
      capture_start = b.cycle;
    }
    if (state_ == kRun && shift) on_shift(b, b.chain_in(), b.chain_out());
    if (state_ == kRun) return;
  }

  if (state_ == kExit) {
    if (shift) {
      if (any(b.chain_in())) report(b, "chain_in non-zero in the exit flush");
      exit_shifts++;
    }
    if (pulse && !in_capture_) report(b, "capture pulse in the exit flush");
    if (!quiesce) {
      mission_cycle = b.cycle;
      state_ = kFinished;
      if (completed && exit_shifts != flush_length_)
        report(b, "exit flush of " + std::to_string(exit_shifts) + " shifts, expected " +
                      std::to_string(flush_length_));
    }
  }
}

void LbistChecker::on_shift(Bench &b, const Bits &chain_in, const Bits &chain_out) {
  const uint64_t gap = b.cycle - last_shift_cycle_;
  if (stop_expected_) {
    // flush shifts come in consecutive cycles, ticks SHIFT_DIV apart
    if (last_event_shift_ && gap == 1) {
      stop(b, boundary_before_last_shift_, last_phase_);
      exit_shifts = 2;
      return;
    }
    if (chain_in != run_->expected_chain_in()) {
      stop(b, boundary_, phase());
      exit_shifts = 1;
      return;
    }
  }
  const Bits expected_in = run_->expected_chain_in();
  if (chain_in != expected_in)
    report(b, "chain_in at seed " + std::to_string(run_->seed()) + " pattern " + std::to_string(run_->pattern()) +
                  " shift " + std::to_string(run_->shift_in_pattern()) + " expected " + bits_text(expected_in) +
                  " seen " + bits_text(chain_in));
  const Bits expected_out = run_->expected_chain_out();
  if (chain_out != expected_out)
    report(b, "chain_out at seed " + std::to_string(run_->seed()) + " pattern " + std::to_string(run_->pattern()) +
                  " shift " + std::to_string(run_->shift_in_pattern()) + " expected " + bits_text(expected_out) +
                  " seen " + bits_text(chain_out));
  if (last_event_shift_ && run_->shift_in_pattern() != 0 && gap != shift_div_)
    report(b, "shift ticks " + std::to_string(gap) + " cycles apart");

  boundary_before_last_shift_ = boundary_;
  last_phase_ = phase();
  const unsigned seed = run_->seed();
  run_->shift();
  shifts_checked++;
  last_shift_cycle_ = b.cycle;
  last_event_shift_ = true;
  // the end of an unload is a boundary between seeds
  boundary_ = run_->seed() != seed || run_->next() == LbistRun::Next::kDone;
  if (run_->next() == LbistRun::Next::kDone) {
    completed = true;
    run_end = b.cycle;
    state_ = kExit;
    exit_shifts = 0;
  }
}

void LbistChecker::end_capture(Bench &b) {
  in_capture_ = false;
  last_event_shift_ = false;
  const unsigned dead = plan_.dead, gap = plan_.gap;
  std::vector<unsigned> expected(dead, 0);
  for (unsigned g = 0; g < CoreModel::kGroups; g++) {
    if (g) expected.insert(expected.end(), gap, 0);
    expected.push_back(1u << g);
    expected.push_back(1u << g);
  }
  const std::vector<unsigned> &trace = capture_trace_;
  // scan enable low without a pulse captures nothing
  bool pulsed = false;
  for (unsigned v : trace) pulsed = pulsed || v != 0;
  if (!pulsed) return;
  bool ok = trace.size() >= expected.size() + dead;
  for (size_t i = 0; ok && i < expected.size(); i++) ok = trace[i] == expected[i];
  for (size_t i = expected.size(); ok && i < trace.size(); i++) ok = trace[i] == 0;
  if (!ok && stop_expected_) {
    unsigned pulses[CoreModel::kGroups] = {};
    for (unsigned v : trace)
      for (unsigned g = 0; g < CoreModel::kGroups; g++)
        if ((v >> g) & 1) pulses[g]++;
    for (unsigned g = 0; g < CoreModel::kGroups; g++)
      if (pulses[g] == 1) launch_without_capture = int(g);
    stop(b, false, kPhaseCapture);
    return;
  }
  if (!ok) {
    std::string text;
    for (unsigned v : trace) text += std::to_string(v) + " ";
    report(b, "capture enables " + text);
  }
  if (run_->next() != LbistRun::Next::kCapture) {
    if (stop_expected_) return stop(b, boundary_, kPhaseCapture);
    report(b, "capture phase at seed " + std::to_string(run_->seed()) + " where the model expects a shift");
    state_ = kExit;
    return;
  }
  run_->capture();
  captures_checked++;
  boundary_ = true;
}

}  // namespace bfs
