#include "power_monitor.h"

#include <algorithm>
#include <cstdio>

#include "bench.h"

namespace bfs {

namespace {

constexpr unsigned kWordMode = 0x00;
constexpr unsigned kWordLbist = 0x03;
constexpr unsigned kWordWeight0 = 0x06;
constexpr unsigned kWordWeight1 = 0x07;
constexpr unsigned kWordCountBase = 0x30;
constexpr unsigned kWordSlots = 0x70;
constexpr unsigned kWordBudget = 0x71;
constexpr unsigned kStaggerBit = 4;
constexpr unsigned kSkipLsb = 24;
constexpr unsigned kSlotWidth = 3;
constexpr unsigned kBudgetMask = 0x7FF;
constexpr unsigned kNoLimit = ~0u;

constexpr unsigned kBankFirst = 0x400;
constexpr unsigned kBankLast = 0x7BC;

uint32_t strobe_mask(unsigned strobe) {
  uint32_t mask = 0;
  for (unsigned byte = 0; byte < 4; byte++)
    if ((strobe >> byte) & 1) mask |= 0xFFu << (8 * byte);
  return mask;
}

}  // namespace

// bank fields

PowerBank::PowerBank(unsigned cores, unsigned divider) : num_cores(cores), shift_div(divider) { reset(); }

void PowerBank::reset() {
  stagger = false;
  seeds_in_use = 1;
  budget = kBudgetMask;
  weights.fill(0);
  skip.fill(0);
  for (unsigned k = 0; k < kMaxCores; k++) slots[k] = k < num_cores ? k % shift_div : 0;
}

void PowerBank::write(unsigned word, uint32_t data, unsigned strobe) {
  const uint32_t old = read(word);
  const uint32_t mask = strobe_mask(strobe);
  const uint32_t value = (data & mask) | (old & ~mask);
  if (word == kWordMode && (strobe & 1)) {
    stagger = (data >> kStaggerBit) & 1;
  } else if (word == kWordLbist && (strobe & 1)) {
    seeds_in_use = data & 0x1F;
  } else if (word == kWordWeight0 || word == kWordWeight1) {
    const unsigned base = word == kWordWeight0 ? 0 : 4;
    for (unsigned k = 0; k < 4; k++)
      if (base + k < num_cores) weights[base + k] = (value >> (8 * k)) & 0xFF;
  } else if (word >= kWordCountBase && word < kWordCountBase + kSeeds) {
    if ((strobe >> 3) & 1) skip[word - kWordCountBase] = (data >> kSkipLsb) & all_cores();
  } else if (word == kWordSlots) {
    for (unsigned k = 0; k < num_cores; k++) slots[k] = (value >> (kSlotWidth * k)) & 7;
  } else if (word == kWordBudget) {
    budget = value & kBudgetMask;
  }
}

uint32_t PowerBank::read(unsigned word) const {
  uint32_t value = 0;
  if (word == kWordMode) {
    value = uint32_t(stagger) << kStaggerBit;
  } else if (word == kWordWeight0 || word == kWordWeight1) {
    const unsigned base = word == kWordWeight0 ? 0 : 4;
    for (unsigned k = 0; k < 4; k++)
      if (base + k < num_cores) value |= uint32_t(weights[base + k]) << (8 * k);
  } else if (word >= kWordCountBase && word < kWordCountBase + kSeeds) {
    value = uint32_t(skip[word - kWordCountBase]) << kSkipLsb;
  } else if (word == kWordSlots) {
    for (unsigned k = 0; k < num_cores; k++) value |= uint32_t(slots[k]) << (kSlotWidth * k);
  } else if (word == kWordBudget) {
    value = budget;
  }
  return value;
}

unsigned PowerBank::edge(unsigned core) const { return std::min(slots[core], shift_div - 1); }

unsigned PowerBank::weight_sum(unsigned cores) const {
  unsigned sum = 0;
  for (unsigned k = 0; k < num_cores; k++)
    if ((cores >> k) & 1) sum += weights[k];
  return sum;
}

unsigned PowerBank::staggered_peak(unsigned cores) const {
  unsigned peak = 0;
  for (unsigned e = 0; e < shift_div; e++) {
    unsigned sum = 0;
    for (unsigned k = 0; k < num_cores; k++)
      if (((cores >> k) & 1) && edge(k) == e) sum += weights[k];
    peak = std::max(peak, sum);
  }
  return peak;
}

unsigned PowerBank::seed_peak(unsigned seed) const {
  return stagger ? staggered_peak(seed_cores(seed)) : weight_sum(seed_cores(seed));
}

bool PowerBank::budget_accepts() const {
  if (flush_peak() > budget) return false;
  for (unsigned i = 0; i < seeds_in_use && i < kSeeds; i++)
    if (seed_cores(i) == 0 || seed_peak(i) > budget) return false;
  return true;
}

// flush shapes

void PowerMonitor::FlushShape::add(unsigned core, uint64_t cycle) {
  if (core >= cores.size()) cores.resize(core + 1);
  CoreShifts &c = cores[core];
  if (c.count) {
    c.min_gap = std::min(c.min_gap, cycle - c.last);
    c.max_gap = std::max(c.max_gap, cycle - c.last);
  } else {
    c.first = cycle;
  }
  c.last = cycle;
  c.count++;
  if (shifts() == 1 || cycle < first) first = cycle;
  last = std::max(last, cycle);
}

uint64_t PowerMonitor::FlushShape::shifts() const {
  uint64_t most = 0;
  for (const CoreShifts &c : cores) most = std::max(most, c.count);
  return most;
}

std::string PowerMonitor::staggered_shape(const FlushShape &shape, const PowerBank &bank, uint64_t count,
                                          bool every_core) {
  std::string problems;
  auto add = [&](const std::string &text) { problems += (problems.empty() ? "" : ", ") + text; };
  const unsigned divider = bank.shift_div;
  auto shifted = [&](unsigned k) { return k < shape.cores.size() && shape.cores[k].count > 0; };
  unsigned reference = bank.num_cores;
  for (unsigned k = 0; k < bank.num_cores; k++)
    if (shifted(k) && (reference == bank.num_cores || bank.edge(k) < bank.edge(reference))) reference = k;
  const bool have_reference = reference < bank.num_cores;
  if (!have_reference) return "no core shifted";
  for (unsigned k = 0; k < bank.num_cores; k++) {
    const std::string core = "core " + std::to_string(k);
    if (!shifted(k)) {
      if (every_core) add(core + " did not shift");
      continue;
    }
    const CoreShifts &c = shape.cores[k];
    if (count && c.count != count) add(core + " shifted " + std::to_string(c.count) + " times");
    if (c.count > 1 && (c.min_gap != divider || c.max_gap != divider))
      add(core + " shifts " + std::to_string(c.min_gap) + " to " + std::to_string(c.max_gap) + " cycles apart");
    if (!have_reference) continue;
    const uint64_t offset = (c.first + divider * 8 - shape.cores[reference].first) % divider;
    const uint64_t expected = (bank.edge(k) + divider - bank.edge(reference)) % divider;
    if (offset != expected)
      add(core + " on edge " + std::to_string(offset) + " after core " + std::to_string(reference) + ", slots give " +
          std::to_string(expected));
  }
  return problems;
}

std::string PowerMonitor::full_rate_shape(const FlushShape &shape, unsigned num_cores, uint64_t count) {
  std::string problems;
  auto add = [&](const std::string &text) { problems += (problems.empty() ? "" : ", ") + text; };
  for (unsigned k = 0; k < num_cores; k++) {
    const std::string core = "core " + std::to_string(k);
    if (k >= shape.cores.size() || shape.cores[k].count == 0) {
      add(core + " did not shift");
      continue;
    }
    const CoreShifts &c = shape.cores[k];
    if (count && c.count != count) add(core + " shifted " + std::to_string(c.count) + " times");
    if (c.count > 1 && c.max_gap != 1) add(core + " shifts up to " + std::to_string(c.max_gap) + " cycles apart");
    if (c.first != shape.cores[0].first) add(core + " starts apart from core 0");
  }
  return problems;
}

// monitor

const char *PowerMonitor::state_name(State state) {
  static const char *names[] = {"idle", "boot flush", "wait for the entry flush", "entry flush", "session",
                                "abort flush"};
  return names[state];
}

void PowerMonitor::configure(unsigned num_cores, unsigned shift_div, unsigned flush_length) {
  num_cores_ = num_cores;
  flush_length_ = flush_length;
  shift_div_ = shift_div;
  tap = PowerBank(num_cores, shift_div);
  cpu = PowerBank(num_cores, shift_div);
}

PowerMonitor::Window &PowerMonitor::watch(const PowerBank &bank, bool accepted, const std::string &label) {
  waiting_checked_ = false;
  if (!windows.empty() && (state_ == kSession || state_ == kEntryFlush)) {
    waiting_checked_ = windows.back().accepted;
    waiting_limit_ = windows.back().limit;
    waiting_window_ = windows.size() - 1;
  }
  Window w;
  w.label = label;
  w.bank = bank;
  w.accepted = accepted;
  w.limit = accepted ? bank.budget : kNoLimit;
  windows.push_back(w);
  // a transition asked for while the boot transition still releases the core waits for mission
  watch_after_boot_ = state_ == kBoot;
  if (!watch_after_boot_) state_ = kWaiting;
  in_capture_ = false;
  shifted_ = false;
  trailing_peak_ = Peak{};
  return windows.back();
}

void PowerMonitor::abort() {
  if (windows.empty()) return;
  Window &w = windows.back();
  if (state_ == kIdle || state_ == kBoot) return;
  w.flushed_at_abort = state_ != kWaiting && !w.session_start;
  for (unsigned k = 0; k < num_cores_; k++)
    if (k >= w.entry_flush.cores.size() || w.entry_flush.cores[k].count < flush_length_) w.flushed_at_abort = false;
  state_ = kAbortFlush;
}

void PowerMonitor::record(Window &w, const std::string &phase, unsigned load, unsigned cores, uint64_t cycle) {
  merge(w.peaks[phase], Peak{load, cores, cycle, 1});
}

void PowerMonitor::merge(Peak &into, const Peak &from) {
  if (!from.edges) return;
  if (!into.edges || from.load > into.load) {
    into.load = from.load;
    into.cycle = from.cycle;
  }
  into.cores = std::max(into.cores, from.cores);
  into.edges += from.edges;
}

void PowerMonitor::check(Bench &b, Window &w, const std::string &phase, unsigned load, unsigned limit,
                         uint64_t enables) {
  if (limit == kNoLimit || load <= limit) return;
  w.violations++;
  if (reported_++ < 6) {
    char text[64];
    std::snprintf(text, sizeof text, "0x%llx", (unsigned long long)enables);
    b.fail("power: load " + std::to_string(load) + " above " + std::to_string(limit) + " in the " + phase + " of " +
           w.label + " (clock enables " + text + ")");
  }
}

void PowerMonitor::end_capture(Window &w, bool complete, uint64_t cycle) {
  if (!in_capture_ || w.captures.empty()) return;
  w.captures.back().complete = complete;
  w.captures.back().end = cycle;
  in_capture_ = false;
}

void PowerMonitor::sample(Bench &b) {
  auto &top = *b.top;
  const uint64_t cycle = b.cycle;
  if (!top.rst_n) {
    if (!windows.empty() && state_ != kIdle && state_ != kBoot) {
      windows.back().ended = true;
      windows.back().mission_cycle = 0;
    }
    tap.reset();
    cpu.reset();
    state_ = kBoot;
    watch_after_boot_ = false;
    boot_peak = Peak{};
    boot_flush = FlushShape{};
    in_capture_ = false;
    return;
  }

  // cpu bank words written over apb
  if (top.psel && top.penable && top.pready && top.pwrite && !top.pslverr && top.paddr >= kBankFirst &&
      top.paddr <= kBankLast && (top.paddr & 3) == 0)
    cpu.write((top.paddr - kBankFirst) / 4, top.pwdata, top.pstrb);

  if (state_ == kIdle) return;

  // per-core enables
  const uint64_t enables = uint64_t(top.core_clock_enable);
  const bool scan_enable = top.core_scan_enable;
  const uint64_t all = num_cores_ >= 16 ? ~uint64_t(0) : (uint64_t{1} << (4 * num_cores_)) - 1;
  unsigned cores = 0, count = 0;
  bool partial = false;
  for (unsigned k = 0; k < num_cores_; k++) {
    const unsigned nibble = unsigned(enables >> (4 * k)) & 0xF;
    if (nibble) {
      cores |= 1u << k;
      count++;
    }
    if (nibble && nibble != 0xF) partial = true;
  }
  // the core runs on every enable while it answers quiesce_req, and is in mission once that falls
  const bool running = !scan_enable && (enables & all) == all;
  const bool mission = running && !top.quiesce_req;

  const bool shift = scan_enable && cores;
  const bool pulse = !scan_enable && cores && !running;
  bool zero_in = false;
  if (shift) {
    const Bits chain_in = b.chain_in();
    zero_in = std::none_of(chain_in.begin(), chain_in.end(), [](uint8_t bit) { return bit != 0; });
  }

  if (state_ == kBoot) {
    if (shift && zero_in) {
      for (unsigned k = 0; k < num_cores_; k++)
        if ((cores >> k) & 1) boot_flush.add(k, cycle);
      boot_peak.edges++;
      if (count > boot_peak.cores) {
        boot_peak.cores = count;
        boot_peak.cycle = cycle;
      }
    }
    if (mission) {
      state_ = watch_after_boot_ ? kWaiting : kIdle;
      watch_after_boot_ = false;
    }
    return;
  }

  if (windows.empty()) return;
  if (shift && partial && reported_++ < 6)
    b.fail("power: a core with part of its clock enables high while shifting, enables " + std::to_string(enables));

  // a session before the entry flush of a watched transition
  if (state_ == kWaiting) {
    if (waiting_checked_ && !(shift && zero_in)) {
      Window &old = windows[waiting_window_];
      const unsigned load = old.bank.weight_sum(cores);
      check(b, old, "patterns", load, waiting_limit_, enables);
      record(old, "patterns", load, count, cycle);
    }
    if (!(shift && zero_in)) return;
    if (waiting_checked_) windows[waiting_window_].ended = true;
    waiting_checked_ = false;
    state_ = kEntryFlush;
    windows.back().entry_start = cycle;
  }

  Window &w = windows.back();
  const unsigned load = w.bank.weight_sum(cores);

  // Every enable high with the scan enable low clocks the core's own logic, so the scan window ends
  // there. quiesce_req can fall a cycle later.
  if (running) {
    end_capture(w, false, cycle);
    if (state_ == kSession && trailing_peak_.edges) w.peaks["exit flush"] = trailing_peak_;
    w.ended = true;
    w.mission_cycle = cycle;
    state_ = kIdle;
    return;
  }

  if (state_ == kEntryFlush && (pulse || (shift && !zero_in))) {
    state_ = kSession;
    w.session_start = cycle;
    w.trailing = FlushShape{};
    trailing_peak_ = Peak{};
  }

  switch (state_) {
    case kEntryFlush: {
      const unsigned limit = std::min(w.bank.flush_peak(), w.accepted ? w.bank.budget : kNoLimit);
      check(b, w, "entry flush", load, limit, enables);
      record(w, "entry flush", load, count, cycle);
      if (shift && zero_in)
        for (unsigned k = 0; k < num_cores_; k++)
          if ((cores >> k) & 1) w.entry_flush.add(k, cycle);
      break;
    }
    case kSession: {
      check(b, w, "session", load, w.limit, enables);
      if (shift && zero_in) {
        // a hold longer than a tick between zero shifts ends the unload, and the exit flush follows
        if (w.trailing.shifts() && cycle - w.trailing.last > shift_div_) {
          merge(w.peaks["unload"], trailing_peak_);
          w.trailing = FlushShape{};
          trailing_peak_ = Peak{};
        }
        for (unsigned k = 0; k < num_cores_; k++)
          if ((cores >> k) & 1) w.trailing.add(k, cycle);
        merge(trailing_peak_, Peak{load, count, cycle, 1});
      } else if (shift || pulse) {
        merge(w.peaks["patterns"], trailing_peak_);
        trailing_peak_ = Peak{};
        w.trailing = FlushShape{};
        record(w, "patterns", load, count, cycle);
      }
      break;
    }
    case kAbortFlush: {
      // The session goes on until the abort takes effect, so only zero shifts are held to the peak of
      // the flush that the bank decided, whose decision an abort flush keeps.
      unsigned limit = w.limit;
      if (w.entry_start && shift && zero_in) limit = std::min(limit, w.bank.flush_peak());
      check(b, w, "abort flush", load, limit, enables);
      record(w, "abort flush", load, count, cycle);
      if (shift && zero_in)
        for (unsigned k = 0; k < num_cores_; k++)
          if ((cores >> k) & 1) w.abort_flush.add(k, cycle);
      break;
    }
    default:
      break;
  }

  // capture phases of the session and of a cut one
  if (state_ == kSession || state_ == kAbortFlush) {
    if (shift) {
      end_capture(w, true, cycle);
      shifted_ = true;
    } else if (!scan_enable && !running && shifted_) {
      if (!in_capture_) {
        in_capture_ = true;
        w.captures.push_back(CapturePhase{});
        w.captures.back().start = cycle;
        if (w.captures.size() > 8) w.captures.erase(w.captures.begin());
      }
      if (cores) {
        unsigned groups = 0;
        for (unsigned k = 0; k < num_cores_; k++) groups |= unsigned(enables >> (4 * k)) & 0xF;
        w.captures.back().pulses.push_back({cycle, cores, groups});
      }
    } else if (scan_enable) {
      end_capture(w, true, cycle);
    }
  }
}

}  // namespace bfs
