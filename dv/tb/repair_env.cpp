#include "repair_env.h"

#include <algorithm>
#include <bitset>
#include <fstream>
#include <sstream>

#include "apb_model.h"

namespace bfs {

namespace {

constexpr unsigned kSealThreshold = 24;
constexpr unsigned kSlotSeal = kRepairSlotWords - 1;
constexpr unsigned kOtpRepairLast = kOtpRepairBase + kRepairSlots * kRepairSlotWords - 1;

// status word bits above 31, as STATUS_HI shows them
constexpr unsigned kHiMbistRunning = 51 - 32;
constexpr unsigned kHiMbistDone = 52 - 32;
constexpr unsigned kHiMbistPass = 53 - 32;
constexpr unsigned kHiRepairDirty = 55 - 32;
constexpr unsigned kHiRepairProgramming = 56 - 32;
constexpr unsigned kHiRepairFault = 57 - 32;

// interrupt status masks
constexpr uint32_t kDoneIrq = 1u << kIrqDone;
constexpr uint32_t kErrorIrq = 1u << kIrqError;
constexpr uint32_t kAbortDoneIrq = 1u << kIrqAbortDone;

// chain_shift of mbist_cmd_t, counted from chain_si at bit 0
constexpr unsigned kBusChainShift = 2;

// A held record program: cycles from the stop of the OTP port to the abort, longer than a
// program's response, and from the abort until the port takes requests again
constexpr uint64_t kHeldWait = 64;
constexpr uint64_t kStallAfterAbort = 200;

bool in_repair_area(unsigned address) { return address >= kOtpRepairBase && address <= kOtpRepairLast; }

unsigned bank_address(unsigned word) { return kApbBank + 4 * word; }

std::string hex_word(uint32_t value) {
  char text[16];
  std::snprintf(text, sizeof text, "0x%08x", value);
  return text;
}

// valid and retired entries keep their row; a free entry is compared on its flags
bool same_entries(const std::vector<uint16_t> &expected, const std::vector<uint16_t> &seen) {
  if (expected.size() != seen.size()) return false;
  for (size_t i = 0; i < seen.size(); i++) {
    const uint16_t mask = (expected[i] & 0xC000) ? 0xFFFF : 0xC000;
    if ((expected[i] ^ seen[i]) & mask) return false;
  }
  return true;
}

std::string entries_text(const std::vector<uint16_t> &entries) {
  std::string text;
  char item[8];
  for (uint16_t e : entries) {
    std::snprintf(item, sizeof item, "%04x ", e);
    text += item;
  }
  return text;
}

}  // namespace

// vectors

bool RepairVectors::load(const std::string &path, std::string &error) {
  std::ifstream in(path);
  if (!in) {
    error = "cannot read repair vectors '" + path + "'";
    return false;
  }
  std::string line;
  unsigned number = 0;
  while (std::getline(in, line)) {
    number++;
    std::istringstream fields(line);
    std::string tag, decodes, entries;
    SlotImage image;
    fields >> tag >> image.rs_t >> image.mems >> image.spares >> image.name >> image.state >> decodes >> entries;
    for (auto &word : image.words) fields >> std::hex >> word;
    if (tag != "slot" || !fields || (image.state != "blank" && image.state != "sealed" && image.state != "torn")) {
      error = path + " line " + std::to_string(number) + " not parsed";
      return false;
    }
    image.decodes = decodes == "yes";
    if (entries != "-") {
      std::istringstream list(entries);
      std::string item;
      while (std::getline(list, item, ',')) image.entries.push_back(uint16_t(std::stoul(item, nullptr, 16)));
    }
    images_.push_back(image);
  }
  if (images_.empty()) {
    error = path + " holds no slot image";
    return false;
  }
  return true;
}

const SlotImage *RepairVectors::find(unsigned rs_t, unsigned mems, unsigned spares, const std::string &name) const {
  for (const SlotImage &image : images_)
    if (image.rs_t == rs_t && image.mems == mems && image.spares == spares && image.name == name) return &image;
  return nullptr;
}

std::vector<std::string> RepairVectors::names(unsigned rs_t, unsigned mems, unsigned spares,
                                              const std::string &prefix) const {
  std::vector<std::string> out;
  for (const SlotImage &image : images_)
    if (image.rs_t == rs_t && image.mems == mems && image.spares == spares && image.name.rfind(prefix, 0) == 0)
      out.push_back(image.name);
  return out;
}

// environment

RepairEnv::RepairEnv(Bench &bench) : b(bench), point(bench.config.mbist), trace_(std::make_shared<Trace>()) {
  std::string error;
  if (repair_vector_path.empty()) b.fail("no --repair-vectors file given");
  else if (!vectors.load(repair_vector_path, error)) b.fail(error);
  faults_.assign(point.num_mems, {});

  auto trace = trace_;
  b.monitors.push_back([trace](Bench &bb) {
    auto &t = *bb.top;
    const bool rst = t.rst_n;
    if (rst && !trace->previous_rst) {
      trace->release = bb.cycle;
      trace->first_quiesce_fall = 0;
    }
    trace->previous_rst = rst;
    if (!rst) {
      trace->previous_quiesce = true;
      return;
    }
    if (!t.quiesce_req && trace->previous_quiesce && !trace->first_quiesce_fall) trace->first_quiesce_fall = bb.cycle;
    trace->previous_quiesce = t.quiesce_req;
    if (t.otp_req_valid && t.otp_req_ready && t.otp_req_write && in_repair_area(t.otp_req_addr))
      trace->programs.push_back(bb.cycle);
    if ((t.mbist_bus >> kBusChainShift) & 1) trace->chain_shifts++;
  });
}

bool RepairEnv::boot(unsigned lifecycle) { return boot(lifecycle, SlotImages{}); }

bool RepairEnv::boot(unsigned lifecycle, const SlotImages &images) {
  lifecycle_ = lifecycle;
  Personality p = b.model.personality();
  p.base_lifecycle = lifecycle;
  b.model = BfsModel(b.config, p);
  OtpImage image = build_otp(p, b.config.rs_t);
  for (unsigned s = 0; s < kRepairSlots; s++)
    for (unsigned w = 0; w < kRepairSlotWords; w++) image[kOtpRepairBase + kRepairSlotWords * s + w] = images[s][w];
  b.power_on(image);
  if (!b.wait_boot()) return false;
  reapply_faults();
  return true;
}

uint64_t RepairEnv::power_cycle(unsigned lifecycle) {
  const OtpImage image = b.otp.memory;
  Personality p = b.model.personality();
  p.base_lifecycle = lifecycle;
  b.model = BfsModel(b.config, p);
  b.power_on(image);
  if (!b.wait_boot()) return 0;
  reapply_faults();
  if (!trace_->first_quiesce_fall || trace_->first_quiesce_fall < trace_->release) {
    b.fail("quiesce_req did not fall after boot");
    return 0;
  }
  return trace_->first_quiesce_fall - trace_->release;
}

void RepairEnv::inject(unsigned memory, unsigned index, const SramFault &fault) {
  if (memory >= point.num_mems || index >= kSramMaxFaults) {
    b.fail("fault outside the point: memory " + std::to_string(memory) + " index " + std::to_string(index));
    return;
  }
  faults_[memory][index] = fault;
  model().set_fault(memory, index, fault);
  b.memories.faults.push_back({memory, index, false, fault});
  if (!b.run_until([&] { return b.memories.faults.empty(); }, 100)) b.fail("fault port did not drain");
  b.run(1);
}

void RepairEnv::inject_rows(const std::vector<uint16_t> &entries) {
  for (unsigned i = 0; i < entries.size(); i++)
    if (entries[i] & 0x8000)
      inject(i / point.spare_rows, i % point.spare_rows, SramFault::stuck(Cell{false, entries[i] & 0x3FFFu, 0, 0}, 1));
}

void RepairEnv::reapply_faults() {
  for (unsigned m = 0; m < point.num_mems; m++)
    for (unsigned i = 0; i < kSramMaxFaults; i++)
      if (faults_[m][i].kind != FaultKind::kNone) inject(m, i, faults_[m][i]);
}

std::vector<uint16_t> RepairEnv::live() const {
  std::vector<uint16_t> out;
  for (const RepairRegister &memory : b.repair_view())
    for (const RepairEntry &entry : memory) out.push_back(entry.encode());
  return out;
}

std::vector<uint16_t> RepairEnv::vectors_entries(const std::string &name) {
  const SlotImage *image = vectors.find(b.config.rs_t, point.num_mems, point.spare_rows, name);
  if (!image || image->entries.empty()) {
    b.fail("no repair vector " + name + " for this point");
    return {};
  }
  return image->entries;
}

std::vector<std::string> RepairEnv::vectors_names(const std::string &prefix) const {
  return vectors.names(b.config.rs_t, point.num_mems, point.spare_rows, prefix);
}

// apb

uint32_t RepairEnv::apb_read(unsigned address) {
  b.run_until([&] { return !b.apb.busy(); }, 100);
  b.apb_start(false, address, 0, 0, 0xF);
  if (!b.run_until([&] { return !b.apb.busy(); }, 200)) b.fail("APB read of " + hex_word(address) + " never ended");
  if (b.apb.result.error) b.fail("APB read of " + hex_word(address) + " refused");
  return b.apb.result.data;
}

bool RepairEnv::apb_write(unsigned address, uint32_t data) {
  b.run_until([&] { return !b.apb.busy(); }, 100);
  b.apb_start(true, address, data, 0, 0xF);
  if (!b.run_until([&] { return !b.apb.busy(); }, 200)) b.fail("APB write of " + hex_word(address) + " never ended");
  return !b.apb.result.error;
}

// sessions

uint64_t RepairEnv::session_budget(uint64_t commands, bool program) const {
  // a program may first wait for the drain of an aborted one, then takes up to 16 words
  const uint64_t programs = 2 * (kRepairSlotWords + 2) * uint64_t(b.otp.program_latency);
  return commands + commands / 4 + 4 * uint64_t(b.config.flush_length()) * b.config.shift_div + 20000 +
         (program ? 6000 + programs : 0);
}

bool RepairEnv::cpu_run(const MbistSettings &settings, const std::string &where) {
  const MbistModel::Session session = model().run(settings);
  tap_session_ = false;
  trace_->programs.clear();
  trace_->chain_shifts = 0;
  if (!apb_write(bank_address(kCfgMode), kModeMbist) || !apb_write(bank_address(kCfgMbist), settings.word())) {
    b.fail(where + ": CPU bank write refused");
    return false;
  }
  if (settings.algorithm == kProgrammed)
    for (unsigned e = 0; e < kMbistElements; e++) apb_write(bank_address(kCfgElementBase + e), settings.table[e]);
  apb_write(kApbIrqStatus, 0xF);
  apb_write(kApbCommand, 1);
  trace_->command = b.cycle;
  if (advance_in_run && !apb_write(kApbLcAdvance, advance_in_run))
    b.fail(where + ": lifecycle advance refused");
  const uint64_t budget = session_budget(session.commands.size(), settings.program);
  bool aborted = false;
  if (!wait_end(where, budget, true, aborted)) return false;
  read_results();
  if (aborted) {
    b.check((last.irq & kAbortDoneIrq) && !(last.irq & (kDoneIrq | kErrorIrq)),
            where + ": interrupt status " + hex_word(last.irq) + " after an abort");
  } else {
    b.check((last.irq & kDoneIrq) && !(last.irq & kErrorIrq), where + ": interrupt status " + hex_word(last.irq));
  }
  compare_model(where, !aborted);
  return true;
}

bool RepairEnv::tap_run(const MbistSettings &settings, unsigned level, const std::string &where) {
  const MbistModel::Session session = model().run(settings);
  tap_session_ = true;
  trace_->programs.clear();
  trace_->chain_shifts = 0;
  b.config_write(kCfgMbist, settings.word());
  b.model.config_write(kCfgMbist, settings.word());
  b.config_write(kCfgMode, kModeMbist);
  b.model.config_write(kCfgMode, kModeMbist);
  if (!b.authenticate(level)) return false;
  const BfsModel::Entry entry = b.model.entry();
  if (!entry.opens) {
    b.fail(where + ": the model refuses the MBIST entry");
    return false;
  }
  b.model.opened(entry);
  bool aborted = false;
  if (!wait_end(where, session_budget(session.commands.size(), settings.program), false, aborted)) return false;
  b.model.mbist_finished();
  b.model.flush_passed();
  read_results();
  // the TAP path to the same word
  uint32_t repair_status = 0;
  if (b.config_read(kCfgRepairStatus, repair_status))
    b.check(repair_status == last.repair_status, where + ": REPAIR_STATUS over CONFIG " + hex_word(repair_status) +
                                                     ", over APB " + hex_word(last.repair_status));
  compare_model(where, !aborted);
  return true;
}

// ends at the interrupt of a CPU run, or when STATUS shows a TAP run back in mission
bool RepairEnv::wait_end(const std::string &where, uint64_t budget, bool cpu, bool &aborted) {
  const uint64_t deadline = b.cycle + budget;
  uint64_t next_poll = b.cycle + 128;
  bool started = cpu;
  aborted = false;
  const double ready_probability = b.otp.ready_probability;
  uint64_t stall_end = 0;
  uint64_t abort_at = 0;
  bool ended = false;
  while (!ended && b.cycle < deadline) {
    if (hold_program && !stall_end && trace_->chain_shifts >= 16 * point.entries() &&
        trace_->programs.size() >= hold_after) {
      b.otp.ready_probability = 0;
      stall_end = deadline;
      abort_at = b.cycle + kHeldWait;
    }
    if (abort_at && !aborted && b.cycle >= abort_at) {
      apb_write(kApbCommand, 2);
      aborted = true;
      stall_end = b.cycle + kStallAfterAbort;
      continue;
    }
    if (stall_end && b.cycle >= stall_end) b.otp.ready_probability = ready_probability;
    const bool at_program = abort_at_program && trace_->programs.size() >= abort_at_program;
    const bool at_shift = abort_at_shift && trace_->chain_shifts >= abort_at_shift;
    if (!aborted && (at_program || at_shift)) {
      if (abort_by_trst)
        b.trst();
      else
        apb_write(kApbCommand, 2);
      aborted = true;
      continue;
    }
    if (b.cycle >= next_poll) {
      next_poll = b.cycle + 128;
      if (cpu) {
        last.irq = apb_read(kApbIrqStatus);
        ended = aborted ? (last.irq & kAbortDoneIrq) : (last.irq & (kDoneIrq | kErrorIrq));
      } else {
        const uint32_t low = apb_read(kApbStatusLo);
        const uint32_t high = apb_read(kApbStatusHi);
        const unsigned mode = (low >> 16) & 7;
        if (mode == kModeMbist && !started) {
          started = true;
          trace_->command = b.cycle;
        }
        const bool busy = (low >> 10) & 1 || (high >> kHiMbistRunning) & 1 || (high >> kHiRepairProgramming) & 1;
        ended = started && mode == kModeMission && !busy;
      }
    }
    if (!ended) b.run(1);
  }
  b.otp.ready_probability = ready_probability;
  if (ended) return true;
  b.fail(where + ": session did not end within " + std::to_string(budget) + " cycles, " + b.read_status().describe());
  return false;
}

void RepairEnv::read_results() {
  last.result = apb_read(bank_address(kCfgMbistResult));
  last.outcome = apb_read(bank_address(kCfgMbistOutcome));
  last.fail_count = apb_read(bank_address(kCfgMbistFailCount));
  last.repair_status = apb_read(bank_address(kCfgRepairStatus));
  for (unsigned i = 0; i < last.log.size(); i++) last.log[i] = apb_read(bank_address(kCfgFailLogBase + i));
}

void RepairEnv::compare_model(const std::string &where, bool finished) {
  const MbistResults &r = model().results();
  uint32_t result = r.result_word() & ~4u;
  if (!finished) result &= ~3u;
  b.check(last.result == result, where + ": MBIST_RESULT " + hex_word(last.result) + ", model " + hex_word(result));
  b.check(last.outcome == r.outcome_word(),
          where + ": MBIST_OUTCOME " + hex_word(last.outcome) + ", model " + hex_word(r.outcome_word()));
  const uint32_t count = std::min(r.fail_count, 0xFFFFu);
  b.check(last.fail_count == count, where + ": fail count " + std::to_string(last.fail_count) + ", model " +
                                        std::to_string(count));
  for (unsigned i = 0; i < last.log.size(); i++)
    if (last.log[i] != r.log_word(i)) {
      b.fail(where + ": fail log word " + std::to_string(i) + " " + hex_word(last.log[i]) + ", model " +
             hex_word(r.log_word(i)));
      break;
    }
  check_live_model(where);
  const uint32_t high = apb_read(kApbStatusHi);
  b.check(bool((high >> kHiMbistDone) & 1) == finished, where + ": mbist_done " + std::to_string((high >> kHiMbistDone) & 1));
  b.check(bool((high >> kHiMbistPass) & 1) == (finished && r.pass), where + ": mbist_pass");
}

void RepairEnv::cpu_lbist(const std::string &where) {
  apb_write(bank_address(kCfgMode), kModeLbist);
  apb_write(bank_address(kCfgLbist), 1);
  apb_write(bank_address(kCfgSeedBase), 0x1B157EED);
  apb_write(bank_address(kCfgSeedBase + 1), 0x5EED0001);
  apb_write(bank_address(kCfgCountBase), 2);
  apb_write(bank_address(kCfgScan), b.core_chain_length | (b.config.min_fill() << 16));
  apb_write(kApbIrqStatus, 0xF);
  apb_write(kApbCommand, 1);
  const uint64_t deadline = b.cycle + 6 * uint64_t(b.config.flush_length()) * b.config.shift_div + 20000;
  while (b.cycle < deadline) {
    b.run(128);
    const uint32_t irq = apb_read(kApbIrqStatus);
    if (irq & (kDoneIrq | kErrorIrq)) {
      b.check(irq & kDoneIrq, where + ": interrupt status " + hex_word(irq));
      return;
    }
  }
  b.fail(where + ": LBIST run did not end");
}

void RepairEnv::compressed_session(const std::string &where) {
  b.configure_scan(kModeCompressed, std::min(b.config.max_chain_len, b.core_chain_length + 8));
  if (!b.authenticate(kLevelCompressed)) return;
  if (!b.wait_open(b.config.grant_to_open_limit() + 4000)) {
    b.fail(where + ": pins did not open");
    return;
  }
  b.model.opened(b.model.entry());
  const uint64_t target = b.pins.patterns + 2;
  if (!b.run_until([&] { return b.pins.patterns >= target; }, 200000)) b.fail(where + ": patterns stopped");
  b.config_op(kCfgOpAbort, 0, 0);
  const uint64_t start = b.last_update;
  b.pins.closing(start + 16);
  b.model.abort();
  if (!b.run_until([&] { return b.pins.mission() && b.pins.mission_since > start; },
                   b.config.abort_to_mission_limit() + 2000))
    b.fail(where + ": abort did not reach mission");
  b.pins.close();
  b.model.flush_passed();
}

// a plain run over every memory, aborted by APB in its first element
void RepairEnv::aborted_run(const std::string &where) {
  MbistSettings settings;
  settings.algorithm = kMatsPlus;
  settings.backgrounds = 1;
  settings.memories = point.memory_mask();
  apb_write(bank_address(kCfgMode), kModeMbist);
  apb_write(bank_address(kCfgMbist), settings.word());
  apb_write(kApbIrqStatus, 0xF);
  apb_write(kApbCommand, 1);
  b.run(uint64_t(b.config.flush_length()) + 400);
  apb_write(kApbCommand, 2);
  const uint64_t deadline = b.cycle + b.config.abort_to_mission_limit() + 4000;
  while (b.cycle < deadline) {
    b.run(64);
    const uint32_t irq = apb_read(kApbIrqStatus);
    if (irq & kAbortDoneIrq) {
      b.check(!(irq & (kDoneIrq | kErrorIrq)), where + ": interrupt status " + hex_word(irq));
      return;
    }
  }
  b.fail(where + ": abort did not finish");
}

// checks

void RepairEnv::check_live(const std::string &where, const std::vector<uint16_t> &expected) {
  const std::vector<uint16_t> seen = live();
  b.check(same_entries(expected, seen), where + ": repair registers " + entries_text(seen) + ", expected " + entries_text(expected));
}

void RepairEnv::check_live_model(const std::string &where) {
  std::vector<uint16_t> expected;
  for (unsigned m = 0; m < point.num_mems; m++)
    for (const RepairEntry &e : model().live(m)) expected.push_back(e.encode());
  const std::vector<uint16_t> seen = live();
  b.check(same_entries(expected, seen),
          where + ": repair registers " + entries_text(seen) + ", model " + entries_text(expected));
}

void RepairEnv::check_repair_status(const std::string &where, unsigned program_status, bool dirty) {
  const uint32_t word = apb_read(bank_address(kCfgRepairStatus));
  const uint32_t high = apb_read(kApbStatusHi);
  b.check((word & 7) == program_status, where + ": program status " + std::to_string(word & 7) + ", expected " +
                                            std::to_string(program_status));
  b.check(bool((word >> 4) & 1) == dirty, where + ": dirty " + std::to_string((word >> 4) & 1));
  b.check(!((word >> 5) & 1), where + ": programming still set");
  b.check(bool((high >> kHiRepairDirty) & 1) == dirty, where + ": repair_dirty in STATUS");
  b.check(!((high >> kHiRepairProgramming) & 1), where + ": repair_programming in STATUS");
}

void RepairEnv::check_slot_states(const std::string &where, const std::array<unsigned, kRepairSlots> &states) {
  const uint32_t word = apb_read(bank_address(kCfgRepairStatus));
  for (unsigned s = 0; s < kRepairSlots; s++) {
    const unsigned seen = (word >> (16 + 2 * s)) & 3;
    b.check(seen == states[s], where + ": slot " + std::to_string(s) + " state " + std::to_string(seen) +
                                   ", expected " + std::to_string(states[s]));
  }
}

void RepairEnv::check_boot(const std::string &where, const std::array<unsigned, kRepairSlots> &states, bool loaded,
                           unsigned slot, bool fault) {
  check_slot_states(where, states);
  const uint32_t word = apb_read(bank_address(kCfgRepairStatus));
  b.check((word & 0x37) == 0, where + ": program status or flags after boot " + hex_word(word));
  b.check(bool((word >> 7) & 1) == loaded, where + ": boot repair loaded " + std::to_string((word >> 7) & 1));
  if (loaded) b.check(((word >> 8) & 3) == slot, where + ": boot slot " + std::to_string((word >> 8) & 3));
  b.check(bool((word >> 6) & 1) == fault, where + ": repair fault " + std::to_string((word >> 6) & 1));
  const uint32_t low = apb_read(kApbStatusLo);
  const uint32_t high = apb_read(kApbStatusHi);
  const uint32_t fault_register = apb_read(kApbFault);
  b.check(bool((high >> kHiRepairFault) & 1) == fault, where + ": repair_fault in STATUS");
  b.check(bool((fault_register >> 5) & 1) == fault, where + ": FAULT bit 5");
  b.check(bool(b.top->alarm_o) == fault, where + ": alarm_o " + std::to_string(b.top->alarm_o));
  b.check(!((low >> 3) & 1), where + ": keystore_error after boot");
  b.check(((low >> 16) & 7) != kModeLocked, where + ": TAP locked after boot");
}

void RepairEnv::check_slot_words(const std::string &where, unsigned slot, const std::string &name) {
  const SlotImage *image = vectors.find(b.config.rs_t, point.num_mems, point.spare_rows, name);
  if (!image) {
    b.fail(where + ": no repair vector " + name);
    return;
  }
  for (unsigned w = 0; w < kRepairSlotWords; w++) {
    const uint32_t seen = b.otp.memory[kOtpRepairBase + kRepairSlotWords * slot + w];
    if (seen != image->words[w]) {
      b.fail(where + ": slot " + std::to_string(slot) + " word " + std::to_string(w) + " " + hex_word(seen) +
             ", reedsolo record " + hex_word(image->words[w]));
      return;
    }
  }
}

// the record of the model's repair registers, encoded by the model and sealed, or its
// first words alone in a slot torn by an abort
void RepairEnv::check_slot_record(const std::string &where, unsigned slot, unsigned programmed) {
  OtpImage expected{};
  const unsigned base = kOtpRepairBase + kRepairSlotWords * slot;
  put_record(expected, base, rs_encode(model().record_data(), b.config.rs_t));
  expected[base + kSlotSeal] = 0xFFFFFFFF;
  for (unsigned w = programmed; w < kRepairSlotWords; w++) expected[base + w] = 0;
  for (unsigned w = 0; w < kRepairSlotWords; w++) {
    const uint32_t seen = b.otp.memory[base + w];
    if (seen != expected[base + w]) {
      b.fail(where + ": slot " + std::to_string(slot) + " word " + std::to_string(w) + " " + hex_word(seen) +
             ", model record " + hex_word(expected[base + w]));
      return;
    }
  }
}

void RepairEnv::check_slot_blank(const std::string &where, unsigned slot) {
  for (unsigned w = 0; w < kRepairSlotWords; w++)
    if (b.otp.memory[kOtpRepairBase + kRepairSlotWords * slot + w]) {
      b.fail(where + ": slot " + std::to_string(slot) + " word " + std::to_string(w) + " programmed");
      return;
    }
}

// the attempt log of a TAP session is the authenticator's, written before the grant
void RepairEnv::check_otp_outside_slots(const std::string &where, const OtpImage &before) {
  for (unsigned a = 0; a < kOtpWords; a++) {
    if (in_repair_area(a)) continue;
    if (tap_session_ && a >= kOtpLog && a < kOtpLog + 4) continue;
    if (b.otp.memory[a] != before[a])
      b.fail(where + ": OTP word " + std::to_string(a) + " changed to " + hex_word(b.otp.memory[a]));
  }
  for (const OtpAgent::Event &e : b.otp.events)
    if (!e.response && e.write && e.cycle >= trace_->command && !in_repair_area(e.addr))
      b.fail(where + ": program of OTP word " + std::to_string(e.addr) + " during the session");
}

void RepairEnv::check_tap_open(const std::string &where) {
  const Challenge before = b.request_challenge(kLevelLbist);
  Challenge now;
  b.check(b.poll_challenge(before.serial, now), where + ": no nonce, the TAP is locked");
}

unsigned RepairEnv::repair_programs() const { return trace_->programs.size(); }

// first record program of the last run to the response of the seal's read-back
uint64_t RepairEnv::program_cycles() const {
  if (trace_->programs.empty()) return 0;
  const uint64_t first = trace_->programs.front();
  uint64_t seal_read = 0;
  for (const OtpAgent::Event &e : b.otp.events)
    if (e.response && !e.write && e.cycle > first && in_repair_area(e.addr) &&
        (e.addr - kOtpRepairBase) % kRepairSlotWords == kSlotSeal)
      seal_read = e.cycle;
  return seal_read ? seal_read - first : 0;
}

}  // namespace bfs
