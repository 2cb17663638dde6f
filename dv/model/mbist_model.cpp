#include "mbist_model.h"

#include <algorithm>
#include <sstream>

namespace bfs {

namespace {

unsigned lowest_bit(uint64_t value) {
  unsigned bit = 0;
  while (!((value >> bit) & 1)) bit++;
  return bit;
}

void put_bits(std::array<uint32_t, 3> &words, unsigned low, unsigned width, uint64_t value) {
  for (unsigned i = 0; i < width; i++)
    if ((value >> i) & 1) words[(low + i) / 32] |= uint32_t{1} << ((low + i) % 32);
}

std::string cell_text(const Cell &cell) {
  std::ostringstream out;
  out << (cell.spare ? "spare " : "row ") << cell.row << " column " << cell.column << " bit " << cell.bit;
  return out.str();
}

}  // namespace

unsigned MbistConfig::addr_bits(unsigned select) const {
  unsigned bits = 0;
  for (unsigned m = 0; m < num_mems; m++)
    if ((select >> m) & 1) bits = std::max(bits, memories[m].addr_bits);
  return bits;
}

MbistConfig default_mbist_config() {
  MbistConfig c;
  c.memories[0] = {12, 32, 8};
  c.memories[1] = {10, 64, 4};
  c.memories[2] = {8, 16, 4};
  c.memories[3] = {11, 8, 8};
  return c;
}

// faults

SramFault SramFault::stuck(Cell cell, unsigned value) {
  SramFault f;
  f.kind = FaultKind::kStuck;
  f.victim = cell;
  f.value = value & 1;
  return f;
}

SramFault SramFault::transition(Cell cell, bool rising_fails) {
  SramFault f;
  f.kind = FaultKind::kTransition;
  f.victim = cell;
  f.value = rising_fails;
  return f;
}

SramFault SramFault::inversion(Cell aggressor, bool rising, Cell victim) {
  SramFault f;
  f.kind = FaultKind::kInversion;
  f.aggressor = aggressor;
  f.rising = rising;
  f.victim = victim;
  return f;
}

SramFault SramFault::idempotent(Cell aggressor, bool rising, Cell victim, unsigned value) {
  SramFault f = inversion(aggressor, rising, victim);
  f.kind = FaultKind::kIdempotent;
  f.value = value & 1;
  return f;
}

SramFault SramFault::decoder(unsigned address, unsigned target) {
  SramFault f;
  f.kind = FaultKind::kAddress;
  f.address = address;
  f.target = target;
  return f;
}

std::array<uint32_t, 3> SramFault::pack() const {
  std::array<uint32_t, 3> w{};
  put_bits(w, 0, 16, target);
  put_bits(w, 16, 16, address);
  put_bits(w, 32, 1, rising);
  put_bits(w, 33, 6, aggressor.bit);
  put_bits(w, 39, 3, aggressor.column);
  put_bits(w, 42, 14, aggressor.row);
  put_bits(w, 56, 1, aggressor.spare);
  put_bits(w, 57, 1, value);
  put_bits(w, 58, 6, victim.bit);
  put_bits(w, 64, 3, victim.column);
  put_bits(w, 67, 14, victim.row);
  put_bits(w, 81, 1, victim.spare);
  put_bits(w, 82, 3, unsigned(kind));
  return w;
}

std::string SramFault::describe() const {
  std::ostringstream out;
  switch (kind) {
    case FaultKind::kNone:
      return "none";
    case FaultKind::kStuck:
      out << "stuck-at-" << value << " at " << cell_text(victim);
      break;
    case FaultKind::kTransition:
      out << (value ? "rising" : "falling") << " transition fault at " << cell_text(victim);
      break;
    case FaultKind::kInversion:
    case FaultKind::kIdempotent:
      out << (kind == FaultKind::kInversion ? "inversion" : "idempotent") << " coupling, aggressor "
          << cell_text(aggressor) << (rising ? " rising" : " falling") << ", victim " << cell_text(victim);
      if (kind == FaultKind::kIdempotent) out << " to " << value;
      break;
    case FaultKind::kAddress:
      out << "address " << address << " decodes to " << target;
      break;
  }
  return out.str();
}

Cell cell_of(const MemoryShape &shape, unsigned address, unsigned bit) {
  return Cell{false, address / shape.col_mux, address % shape.col_mux, bit};
}

// sram

SramModel::SramModel(const MemoryShape &shape, unsigned spare_rows)
    : shape_(shape),
      spare_rows_(spare_rows),
      cells_(size_t(shape.depth()), 0),
      spares_(size_t(spare_rows) * shape.col_mux, 0) {}

uint64_t &SramModel::word(bool spare, unsigned row, unsigned column) {
  return spare ? spares_.at(size_t(row) * shape_.col_mux + column) : cells_.at(size_t(row) * shape_.col_mux + column);
}

uint64_t SramModel::word(bool spare, unsigned row, unsigned column) const {
  return spare ? spares_.at(size_t(row) * shape_.col_mux + column) : cells_.at(size_t(row) * shape_.col_mux + column);
}

bool SramModel::stored(const Cell &cell) const { return (word(cell.spare, cell.row, cell.column) >> cell.bit) & 1; }

SramModel::Location SramModel::locate(unsigned address, const RepairRegister &repair) const {
  unsigned a = address & (shape_.depth() - 1);
  for (const SramFault &f : faults_)
    if (f.kind == FaultKind::kAddress && f.address == a) {
      a = f.target & (shape_.depth() - 1);
      break;
    }
  const unsigned row = a / shape_.col_mux;
  const unsigned column = a % shape_.col_mux;
  for (unsigned k = 0; k < repair.size() && k < spare_rows_; k++)
    if (repair[k].valid && !repair[k].retired && repair[k].row == row) return {true, k, column};
  return {false, row, column};
}

uint64_t SramModel::read(unsigned address, const RepairRegister &repair) const {
  const Location at = locate(address, repair);
  uint64_t data = word(at.spare, at.row, at.column);
  // the lowest fault index wins on a bit
  uint64_t forced = 0;
  for (const SramFault &f : faults_) {
    if (f.kind != FaultKind::kStuck) continue;
    if (f.victim.spare != at.spare || f.victim.row != at.row || f.victim.column != at.column) continue;
    const uint64_t bit = uint64_t{1} << f.victim.bit;
    if (f.victim.bit >= shape_.width || (forced & bit)) continue;
    forced |= bit;
    data = (data & ~bit) | (uint64_t(f.value) << f.victim.bit);
  }
  return data & width_mask();
}

void SramModel::write(unsigned address, uint64_t data, const RepairRegister &repair) {
  const Location at = locate(address, repair);
  uint64_t &cell = word(at.spare, at.row, at.column);
  const uint64_t old = cell;
  uint64_t next = data & width_mask();
  for (const SramFault &f : faults_) {
    if (f.victim.spare != at.spare || f.victim.row != at.row || f.victim.column != at.column) continue;
    if (f.victim.bit >= shape_.width) continue;
    const uint64_t bit = uint64_t{1} << f.victim.bit;
    const bool o = old & bit, n = next & bit;
    if (f.kind == FaultKind::kStuck) next = (next & ~bit) | (old & bit);
    if (f.kind == FaultKind::kTransition && f.value == 1 && !o && n) next &= ~bit;
    if (f.kind == FaultKind::kTransition && f.value == 0 && o && !n) next |= bit;
  }
  cell = next;

  // coupling faults act in index order, on the change of the written cell
  for (const SramFault &f : faults_) {
    if (f.kind != FaultKind::kInversion && f.kind != FaultKind::kIdempotent) continue;
    const Cell &g = f.aggressor;
    if (g.spare != at.spare || g.row != at.row || g.column != at.column || g.bit >= shape_.width) continue;
    const bool o = (old >> g.bit) & 1, s = (next >> g.bit) & 1;
    if (!(f.rising ? (!o && s) : (o && !s))) continue;
    const Cell &v = f.victim;
    if (v.bit >= shape_.width) continue;
    if (v.spare ? v.row >= spare_rows_ : v.row >= shape_.rows()) continue;
    uint64_t &victim = word(v.spare, v.row, v.column);
    const uint64_t bit = uint64_t{1} << v.bit;
    if (f.kind == FaultKind::kInversion)
      victim ^= bit;
    else
      victim = f.value ? (victim | bit) : (victim & ~bit);
  }
}

// settings

uint32_t MbistSettings::word() const {
  return (algorithm & 3) | (backgrounds & 0xF) << 4 | (memories & 0xFF) << 8 | uint32_t(repair) << 16 |
         uint32_t(program) << 17 | (element_count & 0xF) << 24;
}

MbistSettings MbistSettings::from_words(uint32_t word, const std::array<uint32_t, kMbistElements> &table) {
  MbistSettings s;
  s.algorithm = word & 3;
  s.backgrounds = (word >> 4) & 0xF;
  s.memories = (word >> 8) & 0xFF;
  s.repair = (word >> 16) & 1;
  s.program = (word >> 17) & 1;
  s.element_count = (word >> 24) & 0xF;
  s.table = table;
  return s;
}

uint32_t MbistSettings::element_word(const MarchElement &element) {
  uint32_t word = uint32_t(element.ops.size() & 7) | uint32_t(element.down) << 3;
  for (unsigned k = 0; k < element.ops.size() && k < kMbistElementOps; k++) word |= (element.ops[k] & 3) << (4 + 2 * k);
  return word;
}

void MbistSettings::set_table(const std::vector<MarchElement> &elements) {
  table.fill(0);
  for (unsigned e = 0; e < elements.size() && e < kMbistElements; e++) table[e] = element_word(elements[e]);
  element_count = unsigned(elements.size());
}

bool MbistSettings::valid(const MbistConfig &config) const {
  if ((backgrounds & 0xF) == 0) return false;
  if ((memories & config.memory_mask()) == 0) return false;
  if (algorithm != kProgrammed) return true;
  if (element_count < 1 || element_count > kMbistElements) return false;
  for (unsigned e = 0; e < element_count; e++) {
    const unsigned count = table[e] & 7;
    if (count < 1 || count > kMbistElementOps) return false;
  }
  // element 0 must not hold a read
  const unsigned count = table[0] & 7;
  for (unsigned k = 0; k < count; k++)
    if (((table[0] >> (4 + 2 * k)) & 3) >= kR0) return false;
  return true;
}

std::vector<MarchElement> builtin_algorithm(unsigned algorithm) {
  const bool up = false, down = true;
  switch (algorithm) {
    case kMatsPlus:
      return {{up, {kW0}}, {up, {kR0, kW1}}, {down, {kR1, kW0}}};
    case kMarchCMinus:
      return {{up, {kW0}}, {up, {kR0, kW1}}, {up, {kR1, kW0}}, {down, {kR0, kW1}}, {down, {kR1, kW0}}, {up, {kR0}}};
    case kMarchSs:
      return {{up, {kW0}},
              {up, {kR0, kR0, kW0, kR0, kW1}},
              {up, {kR1, kR1, kW1, kR1, kW0}},
              {down, {kR0, kR0, kW0, kR0, kW1}},
              {down, {kR1, kR1, kW1, kR1, kW0}},
              {up, {kR0}}};
    default:
      return {};
  }
}

std::vector<MarchElement> MbistSettings::elements() const {
  if (algorithm != kProgrammed) return builtin_algorithm(algorithm);
  std::vector<MarchElement> list;
  for (unsigned e = 0; e < element_count && e < kMbistElements; e++) {
    MarchElement element;
    element.down = (table[e] >> 3) & 1;
    const unsigned count = std::min(table[e] & 7, kMbistElementOps);
    for (unsigned k = 0; k < count; k++) element.ops.push_back((table[e] >> (4 + 2 * k)) & 3);
    list.push_back(element);
  }
  return list;
}

unsigned background_bit(unsigned background, unsigned row, unsigned column) {
  switch (background) {
    case kChecker:
      return (row + column) & 1;
    case kRowStripe:
      return row & 1;
    case kColumnStripe:
      return column & 1;
    default:
      return 0;
  }
}

uint64_t background_word(const MemoryShape &shape, unsigned background, bool invert, unsigned address) {
  const unsigned row = address / shape.col_mux;
  uint64_t word = 0;
  for (unsigned b = 0; b < shape.width; b++) {
    const unsigned column = b * shape.col_mux + address % shape.col_mux;
    if (background_bit(background, row, column) ^ unsigned(invert)) word |= uint64_t{1} << b;
  }
  return word;
}

std::string MbistCommand::describe() const {
  std::ostringstream out;
  out << (op == 1 ? "write" : op == 2 ? "read" : "nop") << " select 0x" << std::hex << select << std::dec
      << " address " << address << " background " << background << " invert " << invert << " run " << run;
  return out.str();
}

// fail log

uint32_t FailEntry::word0() const {
  return (address & 0xFFFF) | (memory & 7) << 16 | (element & 7) << 20 | (operation & 7) << 24 |
         uint32_t(invert) << 27 | (background & 3) << 28;
}

uint32_t FailEntry::word1() const {
  return (bit & 0x3F) | uint32_t(multi) << 8 | (round & 3) << 12 | uint32_t(verify) << 14;
}

std::string FailEntry::describe() const {
  std::ostringstream out;
  out << "memory " << memory << " address " << address << " element " << element << " operation " << operation
      << " invert " << invert << " background " << background << " bit " << bit << (multi ? " multi" : "")
      << " round " << round << (verify ? " verify" : "");
  return out.str();
}

// analysis table

void AnalysisTable::load(const RepairRegister &live) {
  saved = live;
  entries.assign(live.size(), Entry{});
  for (size_t k = 0; k < live.size(); k++) {
    if (live[k].retired)
      entries[k] = {kRetired, live[k].row};
    else if (live[k].valid)
      entries[k] = {kCommitted, live[k].row};
  }
  unrepairable = false;
  verify_failed = false;
}

void AnalysisTable::apply(RepairRegister &live) {
  for (size_t k = 0; k < entries.size(); k++) {
    const Entry &e = entries[k];
    if (e.state == kNew || e.state == kCommitted)
      live[k] = {true, false, e.row};
    else if (e.state == kRetired)
      live[k] = {false, true, e.row};
    else
      live[k] = {};
  }
  verify_failed = false;
}

void AnalysisTable::commit(const RepairRegister &live) {
  for (Entry &e : entries)
    if (e.state == kNew) e.state = kCommitted;
  saved = live;
}

void AnalysisTable::revert(RepairRegister &live) {
  live = saved;
  load(live);
}

bool AnalysisTable::spare_free() const {
  for (const Entry &e : entries)
    if (e.state == kFree) return true;
  return false;
}

bool AnalysisTable::pending() const {
  for (const Entry &e : entries)
    if (e.state == kNew) return true;
  return false;
}

void AnalysisTable::fail(unsigned row, unsigned run) {
  if (run == kRunVerify) {
    for (Entry &e : entries)
      if ((e.state == kNew || e.state == kCommitted) && e.row == row) e.state = kRetired;
    verify_failed = true;
    return;
  }
  if (run != kRunAnalysis) return;
  for (const Entry &e : entries)
    if (e.state == kNew && e.row == row) return;
  for (Entry &e : entries)
    if (e.state == kCommitted && e.row == row) e.state = kRetired;
  for (Entry &e : entries)
    if (e.state == kFree) {
      e = {kNew, row};
      return;
    }
  unrepairable = true;
}

// results

uint32_t MbistResults::result_word() const {
  return uint32_t(done) | uint32_t(pass) << 1 | uint32_t(running) << 2 | uint32_t(config_error) << 3 |
         uint32_t(std::min<size_t>(log.size(), kMbistLogEntries)) << 8;
}

uint32_t MbistResults::outcome_word() const {
  uint32_t word = 0;
  for (unsigned m = 0; m < kMaxMems; m++) word |= (outcomes[m] & 3) << (2 * m);
  return word;
}

uint32_t MbistResults::log_word(unsigned index) const {
  const unsigned entry = index / 2;
  if (entry >= log.size()) return 0;
  return index % 2 ? log[entry].word1() : log[entry].word0();
}

// engine

MbistModel::MbistModel(const MbistConfig &config) : config_(config) {
  for (unsigned m = 0; m < config.num_mems; m++) srams_.emplace_back(config.memories[m], config.spare_rows);
  system_reset();
}

void MbistModel::system_reset() {
  live_.assign(config_.num_mems, RepairRegister(config_.spare_rows));
  tables_.assign(config_.num_mems, AnalysisTable{});
  for (unsigned m = 0; m < config_.num_mems; m++) tables_[m].load(live_[m]);
  results_ = MbistResults{};
  dirty = false;
  repair_fault = false;
  program_status = kProgramNone;
}

void MbistModel::boot_load(const std::vector<RepairEntry> &entries) {
  for (unsigned i = 0; i < entries.size() && i < config_.entries(); i++)
    live_[i / config_.spare_rows][i % config_.spare_rows] = entries[i];
}

void MbistModel::func_write(unsigned memory, unsigned address, uint64_t data) {
  if (memory >= config_.num_mems || address >= config_.memories[memory].depth()) return;
  srams_[memory].write(address, data, live_[memory]);
}

uint64_t MbistModel::func_read(unsigned memory, unsigned address) const {
  if (memory >= config_.num_mems || address >= config_.memories[memory].depth()) return 0;
  return srams_[memory].read(address, live_[memory]);
}

void MbistModel::refused() { results_.config_error = true; }

void MbistModel::issue(const MbistCommand &command, const Run &run, std::array<bool, kMaxMems> &failed) {
  for (unsigned m = 0; m < config_.num_mems; m++) {
    if (!((run.select >> m) & 1)) continue;
    const MemoryShape &shape = config_.memories[m];
    if (command.address >= shape.depth()) continue;
    const uint64_t expected = background_word(shape, command.background, command.invert, command.address);
    if (command.op == 1) {
      srams_[m].write(command.address, expected, live_[m]);
      continue;
    }
    const uint64_t differ = (srams_[m].read(command.address, live_[m]) ^ expected) & srams_[m].width_mask();
    if (!differ) continue;
    // the collar still updates its table, and the next load discards it
    if (!((run.loop >> m) & 1)) {
      tables_[m].fail(command.address / shape.col_mux, run.kind);
      continue;
    }
    failed[m] = true;
    if (results_.fail_count < 0xFFFF) results_.fail_count++;
    if (results_.log.size() < kMbistLogEntries) {
      FailEntry entry;
      entry.address = command.address;
      entry.memory = m;
      entry.element = command.element;
      entry.operation = command.operation;
      entry.invert = command.invert;
      entry.background = command.background;
      entry.bit = lowest_bit(differ);
      entry.multi = (differ & (differ - 1)) != 0;
      entry.round = run.round;
      entry.verify = run.kind == kRunVerify;
      results_.log.push_back(entry);
    }
    tables_[m].fail(command.address / shape.col_mux, run.kind);
  }
}

bool MbistModel::march(const MbistSettings &settings, const Run &run, Session &session, size_t limit,
                       std::array<bool, kMaxMems> &failed) {
  const std::vector<MarchElement> elements = settings.elements();
  const unsigned words = 1u << config_.addr_bits(run.select);
  for (unsigned background = 0; background < 4; background++) {
    if (!((settings.backgrounds >> background) & 1)) continue;
    for (unsigned e = 0; e < elements.size(); e++) {
      const MarchElement &element = elements[e];
      for (unsigned i = 0; i < words; i++) {
        const unsigned address = element.down ? words - 1 - i : i;
        for (unsigned k = 0; k < element.ops.size(); k++) {
          if (session.commands.size() >= limit) return false;
          MbistCommand command;
          command.select = run.select;
          command.op = element.ops[k] >= kR0 ? 2 : 1;
          command.address = address;
          command.background = background;
          command.invert = element.ops[k] == kW1 || element.ops[k] == kR1;
          command.run = run.kind;
          command.element = e;
          command.operation = k;
          command.round = run.round;
          issue(command, run, failed);
          session.commands.push_back(command);
        }
      }
      session.element_ends.push_back(session.commands.size());
    }
  }
  return true;
}

MbistModel::Session MbistModel::run(const MbistSettings &settings, size_t limit) {
  Session session;
  results_ = MbistResults{};
  results_.running = true;
  const unsigned selected = settings.memories & config_.memory_mask();
  std::array<bool, kMaxMems> failed{};

  auto stop = [&](unsigned loop) {
    for (unsigned m = 0; m < config_.num_mems; m++)
      if ((loop >> m) & 1) tables_[m].revert(live_[m]);
    results_.running = false;
    session.stopped = true;
    return session;
  };

  if (!settings.repair) {
    if (!march(settings, {selected, kRunPlain, 0, selected}, session, limit, failed)) return stop(0);
    for (unsigned m = 0; m < config_.num_mems; m++)
      if ((selected >> m) & 1) results_.outcomes[m] = failed[m] ? kOutcomeFail : kOutcomePass;
  } else {
    for (unsigned m = 0; m < config_.num_mems; m++)
      if ((selected >> m) & 1) tables_[m].load(live_[m]);
    unsigned loop = selected;
    for (unsigned round = 0; loop; round++) {
      failed = {};
      if (!march(settings, {selected, kRunAnalysis, round, loop}, session, limit, failed)) return stop(loop);
      unsigned verify = 0;
      for (unsigned m = 0; m < config_.num_mems; m++) {
        if (!((loop >> m) & 1)) continue;
        AnalysisTable &table = tables_[m];
        if (table.unrepairable) {
          table.revert(live_[m]);
          results_.outcomes[m] = kOutcomeFail;
        } else if (round == 0 && !failed[m] && !table.pending()) {
          results_.outcomes[m] = kOutcomePass;
        } else {
          table.apply(live_[m]);
          verify |= 1u << m;
        }
      }
      loop = verify;
      if (!verify) break;
      if (!march(settings, {selected, kRunVerify, round, verify}, session, limit, failed)) return stop(loop);
      for (unsigned m = 0; m < config_.num_mems; m++) {
        if (!((verify >> m) & 1)) continue;
        AnalysisTable &table = tables_[m];
        if (!table.verify_failed) {
          table.commit(live_[m]);
          results_.outcomes[m] = kOutcomeRepaired;
          dirty = true;
          loop &= ~(1u << m);
        } else if (!table.spare_free() || round + 1 >= config_.spare_rows + 1) {
          table.revert(live_[m]);
          results_.outcomes[m] = kOutcomeFail;
          loop &= ~(1u << m);
        }
      }
    }
  }
  results_.running = false;
  results_.done = true;
  results_.pass = true;
  for (unsigned m = 0; m < config_.num_mems; m++)
    if ((selected >> m) & 1)
      results_.pass = results_.pass && (results_.outcomes[m] == kOutcomePass || results_.outcomes[m] == kOutcomeRepaired);
  return session;
}

uint32_t MbistModel::repair_status_word(const std::array<unsigned, kRepairSlots> &slots, bool boot_loaded,
                                        unsigned boot_slot) const {
  uint32_t word = (program_status & 7) | uint32_t(dirty) << 4 | uint32_t(repair_fault) << 6 |
                  uint32_t(boot_loaded) << 7 | (boot_slot & 3) << 8;
  for (unsigned s = 0; s < kRepairSlots; s++) word |= (slots[s] & 3) << (16 + 2 * s);
  return word;
}

// repair record

std::vector<uint8_t> MbistModel::record_data() const { return repair_record_data(config_, live_); }

std::vector<uint8_t> repair_record_data(const MbistConfig &config, const std::vector<RepairRegister> &live) {
  std::vector<uint8_t> data(32, 0);
  for (unsigned i = 0; i < config.entries() && 2 * i + 1 < data.size(); i++) {
    const uint16_t entry = live.at(i / config.spare_rows).at(i % config.spare_rows).encode();
    data[2 * i] = uint8_t(entry >> 8);
    data[2 * i + 1] = uint8_t(entry);
  }
  return data;
}

std::vector<RepairEntry> repair_record_entries(const MbistConfig &config, const std::vector<uint8_t> &data) {
  std::vector<RepairEntry> entries;
  for (unsigned i = 0; i < config.entries() && 2 * i + 1 < data.size(); i++)
    entries.push_back(RepairEntry::decode(uint16_t(data[2 * i] << 8 | data[2 * i + 1])));
  return entries;
}

}  // namespace bfs
