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

// complex model against the core complex

CoreChecker::CoreChecker(const Bench &bench)
    : model_(bench.config.num_chains, bench.config.num_cores, bench.core_chain_length) {
  model_.power_on();
}

void CoreChecker::sample(Bench &b) {
  auto &top = *b.top;
  const unsigned chains = b.config.num_chains;
  model_.set_stuck(port_bits(top.stuck_mask, chains), port_bits(top.stuck_value, chains));
  model_.set_faults(b.complex_faults());
  ComplexModel::Inputs in = b.complex_inputs();
  if (!top.core_rst_n) model_.reset_cores();

  // outputs of the state after the previous edge
  auto mismatch = [&](const std::string &what) {
    if (reported_++ < 5) b.fail("core model: " + what);
  };
  const ComplexModel::Outputs out = model_.outputs(in);
  const Bits chain_out = b.chain_out();
  Bits seen = chain_out, expected = out.chain_out;
  for (unsigned j = 0; j < chains; j++) {
    if (!out.chain_out_unknown[j]) {
      chain_bits_checked++;
      continue;
    }
    seen[j] = expected[j] = 0;
  }
  if (seen != expected) mismatch("chain_out expected " + bits_text(expected) + " seen " + bits_text(seen));
  if (!out.wsp_so_unknown && bool(top.wsp_so) != out.wsp_so)
    mismatch("wsp_so expected " + std::to_string(out.wsp_so));
  if (!top.quiesce_ack_block && !out.quiesce_ack_unknown && bool(top.quiesce_ack) != out.quiesce_ack)
    mismatch("quiesce_ack expected " + std::to_string(out.quiesce_ack));
  if (!out.mission_ready_unknown && bool(top.mission_ready) != out.mission_ready)
    mismatch("mission_ready expected " + std::to_string(out.mission_ready));
  if (!out.result_valid_unknown && bool(top.mission_result_valid) != out.result_valid)
    mismatch("result_valid expected " + std::to_string(out.result_valid));
  if (!out.result_valid_unknown && out.result_valid && !out.result_unknown && top.mission_result != out.result)
    mismatch("result expected " + std::to_string(out.result) + " seen " + std::to_string(top.mission_result));

  // the edge
  model_.clock(in);
  if (!top.core_rst_n) model_.reset_cores();
  cycles_checked++;
}

// lbist run order at the core ports

void LbistChecker::arm(const Bench &b, const LbistPlan &plan, unsigned flushed, const std::vector<unsigned> &codes) {
  const unsigned chains = b.config.num_chains;
  ComplexModel core(chains, b.config.num_cores, b.core_chain_length);
  core.set_stuck(port_bits(b.top->stuck_mask, chains), port_bits(b.top->stuck_value, chains));
  core.set_faults(b.complex_faults());
  core.set_instructions(codes.empty() ? b.model.tap_bank.wir_codes() : codes);
  core.set_override(false);
  plan_ = plan;
  run_ = std::make_unique<LbistRun>(ScanConfig{chains, b.config.num_channels}, core, plan);
  flush_length_ = b.config.flush_length();
  shift_div_ = b.config.shift_div;
  state_ = kEntry;
  entry_shifts_ = flushed;
  quiesced_ = flushed > 0;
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
  cut_capture.clear();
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
    // a shift that ended the run is counted there
    return;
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
    // a zero shift off the tick grid of a pattern or unload is the flush
    if (last_event_shift_ && run_->shift_in_pattern() != 0 && gap != shift_div_) {
      stop(b, false, phase());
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
  b.pins.shifts_checked++;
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
  for (unsigned g = 0; g < ComplexModel::kGroups; g++) {
    if (g) expected.insert(expected.end(), gap, 0);
    expected.push_back(1u << g);
    expected.push_back(1u << g);
  }
  const std::vector<unsigned> &trace = capture_trace_;
  // scan enable low without a pulse captures nothing
  bool pulsed = false;
  for (unsigned v : trace) pulsed = pulsed || v != 0;
  if (!pulsed) return;
  bool ok = trace.size() == expected.size() + dead;
  for (size_t i = 0; ok && i < expected.size(); i++) ok = trace[i] == expected[i];
  for (size_t i = expected.size(); ok && i < trace.size(); i++) ok = trace[i] == 0;
  if (!ok && stop_expected_) {
    unsigned pulses[ComplexModel::kGroups] = {};
    for (unsigned v : trace)
      for (unsigned g = 0; g < ComplexModel::kGroups; g++)
        if ((v >> g) & 1) pulses[g]++;
    for (unsigned g = 0; g < ComplexModel::kGroups; g++)
      if (pulses[g] == 1) launch_without_capture = int(g);
    for (unsigned v : trace) cut_capture += std::to_string(v);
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
  // input cells capture the testbench's terminals as they stand in the capture phase
  const ComplexModel::Inputs terminals = b.complex_inputs();
  ComplexModel::Inputs &session = run_->core().session();
  session.mission_valid = terminals.mission_valid;
  session.mission_data = terminals.mission_data;
  session.secret_load = terminals.secret_load;
  session.secret_data = terminals.secret_data;
  run_->capture();
  captures_checked++;
  b.pins.captures_checked++;
  boundary_ = true;
}

}  // namespace bfs
