#include "lbist_checker.h"

#include <algorithm>
#include <cstdio>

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
  num_cores_ = b.config.num_cores;
  chains_per_core_ = chains / num_cores_;
  all_enables_ = uint32_t((uint64_t{1} << (4 * num_cores_)) - 1);
  state_ = kEntry;
  entry_shifts_ = flushed;
  entry_core_shifts_.assign(num_cores_, flushed);
  quiesced_ = flushed > 0;
  tick_open_ = false;
  tick_pending_ = 0;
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
  cut_lead = 0;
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
  tick_open_ = false;
  state_ = kExit;
}

bool LbistChecker::core_bits_differ(const Bits &seen, const Bits &expected, unsigned core) const {
  for (unsigned j = core * chains_per_core_; j < (core + 1) * chains_per_core_; j++)
    if (seen[j] != expected[j]) return true;
  return false;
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
  const uint32_t cce = uint32_t(top.core_clock_enable) & all_enables_;
  const bool quiesce = top.quiesce_req;
  unsigned shifting = 0, partial = 0;
  for (unsigned k = 0; k < num_cores_; k++) {
    const unsigned enables = (cce >> (4 * k)) & 0xF;
    if (enables == 0xF) shifting |= 1u << k;
    if (enables != 0 && enables != 0xF) partial |= 1u << k;
  }
  const bool shift = cse && shifting != 0;
  const bool pulse = !cse && cce != 0 && cce != all_enables_;
  if (cse && partial && state_ != kIdle) report(b, "partial clock enables while shifting");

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
    // every core is flushed, on its own edge in a staggered flush
    unsigned flushing = 0;
    for (unsigned k = 0; k < num_cores_; k++)
      if (((shifting >> k) & 1) && entry_core_shifts_[k] < flush_length_) {
        flushing |= 1u << k;
        entry_core_shifts_[k]++;
      }
    const Bits chain_in = b.chain_in();
    for (unsigned k = 0; k < num_cores_; k++)
      if (((flushing >> k) & 1) && core_bits_differ(chain_in, Bits(chain_in.size(), 0), k))
        report(b, "chain_in non-zero in the entry flush");
    entry_shifts_ = *std::min_element(entry_core_shifts_.begin(), entry_core_shifts_.end());
    if (flushing) {
      if (shifting & ~flushing) report(b, "a core left its flush before every core finished it");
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
      if (tick_open_) report(b, "capture phase before every core of the seed shifted in the tick");
      tick_open_ = false;
      in_capture_ = true;
      capture_trace_.assign(1, cce);
      capture_period = capture_start ? b.cycle - capture_start : 0;
      capture_start = b.cycle;
    }
    if (state_ == kRun && cse) {
      const unsigned running = run_->cores();
      for (unsigned k = 0; k < num_cores_; k++)
        if (!((running >> k) & 1) && ((cce >> (4 * k)) & 0xF))
          report(b, "core " + std::to_string(k) + " left out of seed " + std::to_string(run_->seed()) + " clocked");
      // a core of the tick that missed its edge
      if (tick_open_) {
        unsigned late = 0;
        for (unsigned k = 0; k < num_cores_; k++)
          if (((tick_pending_ >> k) & 1) && b.cycle > tick_start_ + edge(k) && !((shifting >> k) & 1)) late |= 1u << k;
        if (late) {
          if (stop_expected_) return stop(b, false, phase());
          report(b, "cores " + std::to_string(late) + " missed their edge of the tick at cycle " +
                        std::to_string(tick_start_));
          tick_pending_ &= ~late;
          if (!tick_pending_) close_tick(b);
        }
      }
    }
    if (state_ == kRun && shift) on_shift(b, shifting);
    // a shift that ended the run is counted there
    return;
  }

  if (state_ == kExit) {
    if (shift) {
      const Bits chain_in = b.chain_in();
      for (unsigned k = 0; k < num_cores_; k++)
        if (((shifting >> k) & 1) && core_bits_differ(chain_in, Bits(chain_in.size(), 0), k))
          report(b, "chain_in non-zero in the exit flush");
      // every core is flushed, so core 0 counts the shifts
      if (shifting & 1) exit_shifts++;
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

void LbistChecker::on_shift(Bench &b, unsigned shifting) {
  const Bits chain_in = b.chain_in();
  const Bits chain_out = b.chain_out();
  if (!tick_open_) {
    unsigned first_edge = shift_div_;
    for (unsigned k = 0; k < num_cores_; k++)
      if ((shifting >> k) & 1) first_edge = std::min(first_edge, edge(k));
    const uint64_t start = b.cycle - first_edge;
    const uint64_t gap = start - last_shift_cycle_;
    const Bits expected_in = run_->expected_chain_in();
    bool in_differs = false;
    for (unsigned k = 0; k < num_cores_; k++)
      if ((shifting >> k) & 1) in_differs = in_differs || core_bits_differ(chain_in, expected_in, k);
    if (stop_expected_) {
      // flush shifts come in consecutive cycles, ticks SHIFT_DIV apart
      if (last_event_shift_ && gap == 1) {
        stop(b, boundary_before_last_shift_, last_phase_);
        exit_shifts = 2;
        return;
      }
      if (in_differs) {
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
    if (last_event_shift_ && run_->shift_in_pattern() != 0 && gap != shift_div_)
      report(b, "shift ticks " + std::to_string(gap) + " cycles apart");
    tick_open_ = true;
    tick_start_ = start;
    tick_pending_ = run_->cores();
    tick_in_ = expected_in;
    tick_out_ = run_->expected_chain_out();
  }

  const std::string where = "seed " + std::to_string(run_->seed()) + " pattern " + std::to_string(run_->pattern()) +
                            " shift " + std::to_string(run_->shift_in_pattern());
  for (unsigned k = 0; k < num_cores_; k++) {
    if (!((shifting >> k) & 1)) continue;
    if (!((tick_pending_ >> k) & 1)) {
      report(b, "core " + std::to_string(k) + " shifted again in the tick at " + where);
      continue;
    }
    tick_pending_ &= ~(1u << k);
    if (b.cycle != tick_start_ + edge(k))
      report(b, "core " + std::to_string(k) + " shifted " + std::to_string(b.cycle - tick_start_) +
                    " cycles into the tick, its edge is " + std::to_string(edge(k)) + ", at " + where);
    if (core_bits_differ(chain_in, tick_in_, k))
      report(b, "chain_in of core " + std::to_string(k) + " at " + where + " expected " + bits_text(tick_in_) +
                    " seen " + bits_text(chain_in));
    if (core_bits_differ(chain_out, tick_out_, k))
      report(b, "chain_out of core " + std::to_string(k) + " at " + where + " expected " + bits_text(tick_out_) +
                    " seen " + bits_text(chain_out));
  }
  if (!tick_pending_) close_tick(b);
}

void LbistChecker::close_tick(Bench &b) {
  tick_open_ = false;
  boundary_before_last_shift_ = boundary_;
  last_phase_ = phase();
  const unsigned seed = run_->seed();
  run_->shift();
  shifts_checked++;
  b.pins.shifts_checked++;
  last_shift_cycle_ = tick_start_;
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
  const unsigned running = run_->cores();
  std::vector<uint32_t> expected(dead, 0);
  auto pairs = [&](unsigned cores) {
    for (unsigned g = 0; g < ComplexModel::kGroups; g++) {
      if (g) expected.insert(expected.end(), gap, 0);
      expected.push_back(ComplexModel::spread(1u << g, cores, num_cores_));
      expected.push_back(ComplexModel::spread(1u << g, cores, num_cores_));
    }
  };
  // with stagger the cores of the seed capture one after another in rising order
  if (plan_.stagger) {
    bool first = true;
    for (unsigned k = 0; k < num_cores_; k++) {
      if (!((running >> k) & 1)) continue;
      if (!first) expected.insert(expected.end(), gap, 0);
      first = false;
      pairs(1u << k);
    }
  } else {
    pairs(running);
  }
  const std::vector<uint32_t> &trace = capture_trace_;
  // scan enable low without a pulse captures nothing
  bool pulsed = false;
  for (uint32_t v : trace) pulsed = pulsed || v != 0;
  if (!pulsed) {
    if (stop_expected_) cut_lead = unsigned(trace.size());
    return;
  }
  bool ok = trace.size() == expected.size() + dead;
  for (size_t i = 0; ok && i < expected.size(); i++) ok = trace[i] == expected[i];
  for (size_t i = expected.size(); ok && i < trace.size(); i++) ok = trace[i] == 0;
  auto trace_text = [&] {
    std::string text;
    char word[16];
    for (uint32_t v : trace) {
      std::snprintf(word, sizeof word, "%x ", v);
      text += word;
    }
    return text;
  };
  if (!ok && stop_expected_) {
    std::vector<unsigned> pulses(4 * num_cores_, 0);
    for (uint32_t v : trace)
      for (unsigned bit = 0; bit < 4 * num_cores_; bit++)
        if ((v >> bit) & 1) pulses[bit]++;
    for (unsigned bit = 0; bit < 4 * num_cores_; bit++)
      if (pulses[bit] == 1) launch_without_capture = int(bit % ComplexModel::kGroups);
    // one digit a cycle: the groups pulsed in it, over every core
    for (uint32_t v : trace) {
      unsigned groups = 0;
      for (unsigned k = 0; k < num_cores_; k++) groups |= (v >> (4 * k)) & 0xF;
      cut_capture += "0123456789abcdef"[groups];
    }
    stop(b, false, kPhaseCapture);
    return;
  }
  if (!ok) report(b, "capture enables " + trace_text());
  if (run_->next() != LbistRun::Next::kCapture) {
    if (stop_expected_) return stop(b, boundary_, kPhaseCapture);
    report(b, "capture phase at seed " + std::to_string(run_->seed()) + " where the model expects a shift");
    state_ = kExit;
    return;
  }
  // input cells hold at a capture, so the terminals take no part in the prediction
  run_->capture();
  captures_checked++;
  b.pins.captures_checked++;
  boundary_ = true;
}

}  // namespace bfs
