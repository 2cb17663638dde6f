#pragma once

#include <array>
#include <cstdint>
#include <string>
#include <vector>

namespace bfs {

constexpr unsigned kMaxMems = 8;
constexpr unsigned kMbistElements = 8;
constexpr unsigned kMbistElementOps = 6;
constexpr unsigned kMbistLogEntries = 8;
constexpr unsigned kSramMaxFaults = 8;
constexpr unsigned kRepairSlots = 4;
constexpr unsigned kRepairSlotWords = 16;
constexpr unsigned kOtpRepairBase = 0x40;

// configuration words of memory BIST
constexpr unsigned kCfgMbist = 0x04;
constexpr unsigned kCfgElementBase = 0x08;
constexpr unsigned kCfgMbistResult = 0xC0;
constexpr unsigned kCfgMbistOutcome = 0xC1;
constexpr unsigned kCfgMbistFailCount = 0xC2;
constexpr unsigned kCfgRepairStatus = 0xC3;
constexpr unsigned kCfgFailLogBase = 0xD0;

enum MarchOp : unsigned { kW0 = 0, kW1 = 1, kR0 = 2, kR1 = 3 };
enum MbistAlgorithm : unsigned { kMatsPlus = 0, kMarchCMinus = 1, kMarchSs = 2, kProgrammed = 3 };
enum Background : unsigned { kSolid = 0, kChecker = 1, kRowStripe = 2, kColumnStripe = 3 };
enum RunKind : unsigned { kRunPlain = 0, kRunAnalysis = 1, kRunVerify = 2 };
enum Outcome : unsigned { kOutcomeNone = 0, kOutcomePass = 1, kOutcomeRepaired = 2, kOutcomeFail = 3 };
enum ProgramStatus : unsigned {
  kProgramNone = 0,
  kProgramDone = 1,
  kProgramNothing = 2,
  kProgramNoSlot = 3,
  kProgramMismatch = 4,
  kProgramOtpError = 5,
  kProgramRefused = 6,
  kProgramAborted = 7
};

struct MemoryShape {
  unsigned addr_bits = 8;
  unsigned width = 32;
  unsigned col_mux = 4;

  unsigned depth() const { return 1u << addr_bits; }
  unsigned rows() const { return depth() / col_mux; }
};

struct MbistConfig {
  unsigned num_mems = 4;
  unsigned spare_rows = 2;
  unsigned bus_stages = 1;
  std::array<MemoryShape, kMaxMems> memories{};

  unsigned fail_latency() const { return 2 * bus_stages + 2; }
  unsigned settle_latency() const { return 2 * bus_stages + 6; }
  unsigned entries() const { return num_mems * spare_rows; }
  unsigned memory_mask() const { return (1u << num_mems) - 1; }
  // largest address width among the memories of the mask
  unsigned addr_bits(unsigned select) const;
};

MbistConfig default_mbist_config();

// one fault of the testbench SRAM, as the fault port of the memories takes it
enum class FaultKind : unsigned { kNone = 0, kStuck = 1, kTransition = 2, kInversion = 3, kIdempotent = 4, kAddress = 5 };

struct Cell {
  bool spare = false;
  unsigned row = 0;  // spare index when spare is set
  unsigned column = 0;
  unsigned bit = 0;
  bool operator==(const Cell &other) const {
    return spare == other.spare && row == other.row && column == other.column && bit == other.bit;
  }
};

struct SramFault {
  FaultKind kind = FaultKind::kNone;
  Cell victim;
  unsigned value = 0;
  Cell aggressor;
  bool rising = false;
  unsigned address = 0;
  unsigned target = 0;

  static SramFault stuck(Cell cell, unsigned value);
  static SramFault transition(Cell cell, bool rising_fails);
  static SramFault inversion(Cell aggressor, bool rising, Cell victim);
  static SramFault idempotent(Cell aggressor, bool rising, Cell victim, unsigned value);
  static SramFault decoder(unsigned address, unsigned target);

  // the packed fault word, 85 bits, kind in the top bits
  static constexpr unsigned kBits = 85;
  std::array<uint32_t, 3> pack() const;
  std::string describe() const;
};

// cell of the word at an address, for the fault helpers
Cell cell_of(const MemoryShape &shape, unsigned address, unsigned bit);

struct RepairEntry {
  bool valid = false;
  bool retired = false;
  unsigned row = 0;

  uint16_t encode() const { return uint16_t(valid << 15 | retired << 14 | (row & 0x3FFF)); }
  static RepairEntry decode(uint16_t word) { return {bool(word >> 15 & 1), bool(word >> 14 & 1), word & 0x3FFFu}; }
  bool operator==(const RepairEntry &other) const { return encode() == other.encode(); }
};

using RepairRegister = std::vector<RepairEntry>;

// one testbench SRAM with its spare rows and faults
class SramModel {
 public:
  SramModel(const MemoryShape &shape, unsigned spare_rows);

  uint64_t read(unsigned address, const RepairRegister &repair) const;
  void write(unsigned address, uint64_t data, const RepairRegister &repair);
  void set_fault(unsigned index, const SramFault &fault) { faults_.at(index) = fault; }
  void clear_faults() { faults_.fill(SramFault{}); }
  const MemoryShape &shape() const { return shape_; }
  uint64_t width_mask() const { return shape_.width >= 64 ? ~uint64_t{0} : (uint64_t{1} << shape_.width) - 1; }

 private:
  struct Location {
    bool spare;
    unsigned row;
    unsigned column;
  };
  Location locate(unsigned address, const RepairRegister &repair) const;
  uint64_t &word(bool spare, unsigned row, unsigned column);
  uint64_t word(bool spare, unsigned row, unsigned column) const;
  bool stored(const Cell &cell) const;

  MemoryShape shape_;
  unsigned spare_rows_;
  std::vector<uint64_t> cells_;
  std::vector<uint64_t> spares_;
  std::array<SramFault, kSramMaxFaults> faults_{};
};

// settings of the MBIST configuration word and the programmed table
struct MarchElement {
  bool down = false;
  std::vector<unsigned> ops;
};

struct MbistSettings {
  unsigned algorithm = kMatsPlus;
  unsigned backgrounds = 1;
  unsigned memories = 1;
  bool repair = false;
  bool program = false;
  unsigned element_count = 1;
  std::array<uint32_t, kMbistElements> table{};

  uint32_t word() const;
  static MbistSettings from_words(uint32_t word, const std::array<uint32_t, kMbistElements> &table);
  static uint32_t element_word(const MarchElement &element);
  void set_table(const std::vector<MarchElement> &elements);
  // the commit check of the configuration
  bool valid(const MbistConfig &config) const;
  std::vector<MarchElement> elements() const;
};

std::vector<MarchElement> builtin_algorithm(unsigned algorithm);
unsigned background_bit(unsigned background, unsigned row, unsigned column);
// data of a write of the background, or its complement
uint64_t background_word(const MemoryShape &shape, unsigned background, bool invert, unsigned address);

// one command of the engine with an operation, as the bus carries it
struct MbistCommand {
  unsigned select = 0;
  unsigned op = 0;  // 1 write, 2 read
  unsigned address = 0;
  unsigned background = 0;
  bool invert = false;
  unsigned run = kRunPlain;
  // position, for the fail log
  unsigned element = 0;
  unsigned operation = 0;
  unsigned round = 0;

  bool same_bus(const MbistCommand &other) const {
    return select == other.select && op == other.op && address == other.address && background == other.background &&
           invert == other.invert && run == other.run;
  }
  std::string describe() const;
};

struct FailEntry {
  unsigned address = 0;
  unsigned memory = 0;
  unsigned element = 0;
  unsigned operation = 0;
  bool invert = false;
  unsigned background = 0;
  unsigned bit = 0;
  bool multi = false;
  unsigned round = 0;
  bool verify = false;

  uint32_t word0() const;
  uint32_t word1() const;
  std::string describe() const;
};

// analysis table of one collar
struct AnalysisTable {
  enum State : unsigned { kFree = 0, kNew = 1, kCommitted = 2, kRetired = 3 };
  struct Entry {
    State state = kFree;
    unsigned row = 0;
  };
  std::vector<Entry> entries;
  RepairRegister saved;
  bool unrepairable = false;
  bool verify_failed = false;

  void load(const RepairRegister &live);
  void apply(RepairRegister &live);
  void commit(const RepairRegister &live);
  void revert(RepairRegister &live);
  void fail(unsigned row, unsigned run);
  bool spare_free() const;
  bool pending() const;
};

// results of the last session
struct MbistResults {
  bool running = false;
  bool done = false;
  bool pass = false;
  bool config_error = false;
  std::array<unsigned, kMaxMems> outcomes{};
  unsigned fail_count = 0;
  std::vector<FailEntry> log;

  uint32_t result_word() const;
  uint32_t outcome_word() const;
  uint32_t log_word(unsigned index) const;
};

// the memories, their collars and the engine, one session at a time
class MbistModel {
 public:
  explicit MbistModel(const MbistConfig &config);

  const MbistConfig &config() const { return config_; }

  // rst_n of the block and the collars: repair registers, dirty flag and results
  void system_reset();
  // boot chain load of a decoded repair record
  void boot_load(const std::vector<RepairEntry> &entries);

  // mission accesses through the functional port
  void func_write(unsigned memory, unsigned address, uint64_t data);
  uint64_t func_read(unsigned memory, unsigned address) const;
  void set_fault(unsigned memory, unsigned index, const SramFault &fault) { srams_.at(memory).set_fault(index, fault); }
  void clear_faults(unsigned memory) { srams_.at(memory).clear_faults(); }

  // A session from commit to the end of the run. limit stops it after that many
  // operation commands, as an abort or an element boundary does: uncommitted repairs
  // are reverted and done stays clear.
  struct Session {
    std::vector<MbistCommand> commands;
    // command index at which each element ends, counted after its last command
    std::vector<size_t> element_ends;
    bool stopped = false;
  };
  Session run(const MbistSettings &settings, size_t limit = SIZE_MAX);
  // a commit refused for its settings
  void refused();

  const RepairRegister &live(unsigned memory) const { return live_.at(memory); }
  // data bytes of the record that a program of the live registers writes
  std::vector<uint8_t> record_data() const;
  const MbistResults &results() const { return results_; }
  bool dirty = false;
  bool repair_fault = false;
  unsigned program_status = kProgramNone;
  uint32_t repair_status_word(const std::array<unsigned, kRepairSlots> &slots, bool boot_loaded,
                              unsigned boot_slot) const;

 private:
  // The test selects and the address range follow the memory mask for the whole
  // session, while the engine takes the returns of the memories still in the loop only.
  struct Run {
    unsigned select = 0;
    unsigned kind = kRunPlain;
    unsigned round = 0;
    unsigned loop = 0;
  };
  // one run of the algorithm over every background; false when the limit stopped it
  bool march(const MbistSettings &settings, const Run &run, Session &session, size_t limit,
             std::array<bool, kMaxMems> &failed);
  void issue(const MbistCommand &command, const Run &run, std::array<bool, kMaxMems> &failed);

  MbistConfig config_;
  std::vector<SramModel> srams_;
  std::vector<RepairRegister> live_;
  std::vector<AnalysisTable> tables_;
  MbistResults results_;
};

// repair record of the live registers: two bytes per entry, memory-major
std::vector<uint8_t> repair_record_data(const MbistConfig &config, const std::vector<RepairRegister> &live);
std::vector<RepairEntry> repair_record_entries(const MbistConfig &config, const std::vector<uint8_t> &data);

}  // namespace bfs
