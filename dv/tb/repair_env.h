#pragma once

#include <array>
#include <cstdint>
#include <memory>
#include <string>
#include <vector>

#include "bench.h"
#include "mbist_model.h"

namespace bfs {

// path of the slot images written by repair_vectors.py, from --repair-vectors
extern std::string repair_vector_path;

constexpr unsigned kSlotBlank = BfsModel::kSlotBlank;
constexpr unsigned kSlotSealed = BfsModel::kSlotSealed;
constexpr unsigned kSlotTorn = BfsModel::kSlotTorn;

using SlotWords = std::array<uint32_t, kRepairSlotWords>;
using SlotImages = std::array<SlotWords, kRepairSlots>;

struct SlotImage {
  unsigned rs_t = 0;
  unsigned mems = 0;
  unsigned spares = 0;
  std::string name;
  std::string state;
  bool decodes = false;
  std::vector<uint16_t> entries;
  SlotWords words{};
};

class RepairVectors {
 public:
  bool load(const std::string &path, std::string &error);
  const SlotImage *find(unsigned rs_t, unsigned mems, unsigned spares, const std::string &name) const;
  std::vector<std::string> names(unsigned rs_t, unsigned mems, unsigned spares, const std::string &prefix) const;

 private:
  std::vector<SlotImage> images_;
};

// results words of the last session, as read over APB
struct RepairResults {
  uint32_t result = 0;
  uint32_t outcome = 0;
  uint32_t fail_count = 0;
  uint32_t repair_status = 0;
  std::array<uint32_t, 2 * kMbistLogEntries> log{};
  uint32_t irq = 0;
};

// memories, repair registers, OTP slots and the two owners' sessions of one bench
class RepairEnv {
 public:
  explicit RepairEnv(Bench &bench);

  Bench &b;
  MbistConfig point;
  RepairVectors vectors;
  RepairResults last;

  // hooks of the next run: an APB abort (trst_n with abort_by_trst) once this many
  // record programs or chain shifts were issued, and an APB lifecycle advance right
  // after the run command
  unsigned abort_at_program = 0;
  unsigned abort_at_shift = 0;
  unsigned advance_in_run = 0;
  bool abort_by_trst = false;
  // the OTP port stops taking requests once the chain is read out for a program and
  // hold_after record programs were taken, and an APB abort follows while the next one waits
  bool hold_program = false;
  unsigned hold_after = 0;

  // the harness's memory BIST model, rebuilt with the block model at every boot
  MbistModel &model() { return b.model.mbist; }

  // boot with blank slots or the given images; power_cycle keeps the OTP and
  // returns the cycles from the release of rst_n to the first fall of quiesce_req
  bool boot(unsigned lifecycle);
  bool boot(unsigned lifecycle, const SlotImages &images);
  uint64_t power_cycle(unsigned lifecycle);

  // faults, kept and driven again after every power cycle
  void inject(unsigned memory, unsigned index, const SramFault &fault);
  // one bad row for every valid entry, at the spare's fault index
  void inject_rows(const std::vector<uint16_t> &entries);
  void reapply_faults();

  std::vector<uint16_t> live() const;
  std::vector<uint16_t> vectors_entries(const std::string &name);
  std::vector<std::string> vectors_names(const std::string &prefix) const;
  unsigned outcome(unsigned memory) const { return (last.outcome >> (2 * memory)) & 3; }

  // sessions; false when the session did not end
  bool cpu_run(const MbistSettings &settings, const std::string &where);
  bool tap_run(const MbistSettings &settings, unsigned level, const std::string &where);
  void cpu_lbist(const std::string &where);
  void compressed_session(const std::string &where);
  void aborted_run(const std::string &where);

  // checks
  void check_live(const std::string &where, const std::vector<uint16_t> &expected);
  void check_live_model(const std::string &where);
  void check_repair_status(const std::string &where, unsigned program_status, bool dirty);
  void check_slot_states(const std::string &where, const std::array<unsigned, kRepairSlots> &states);
  void check_boot(const std::string &where, const std::array<unsigned, kRepairSlots> &states, bool loaded,
                  unsigned slot, bool fault);
  void check_slot_words(const std::string &where, unsigned slot, const std::string &name);
  void check_slot_record(const std::string &where, unsigned slot, unsigned programmed = kRepairSlotWords);
  void check_slot_blank(const std::string &where, unsigned slot);
  void check_otp_outside_slots(const std::string &where, const OtpImage &before);
  void check_tap_open(const std::string &where);

  // OTP traffic of the repair area in the last run
  unsigned repair_programs() const;
  uint64_t program_cycles() const;

  uint32_t apb_read(unsigned address);
  bool apb_write(unsigned address, uint32_t data);

  struct Trace {
    uint64_t command = 0;
    std::vector<uint64_t> programs;
    uint64_t last_response = 0;
    unsigned chain_shifts = 0;
    uint64_t release = 0;
    uint64_t first_quiesce_fall = 0;
    bool previous_rst = false;
    bool previous_quiesce = true;
  };

 private:
  bool wait_end(const std::string &where, uint64_t budget, bool cpu, bool &aborted);
  void read_results();
  void compare_model(const std::string &where, bool finished);
  uint64_t session_budget(uint64_t commands, bool program) const;

  std::shared_ptr<Trace> trace_;
  std::vector<std::array<SramFault, kSramMaxFaults>> faults_;
  unsigned lifecycle_ = 0;
  bool tap_session_ = false;
};

}  // namespace bfs
