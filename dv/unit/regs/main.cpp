#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <random>
#include <string>

#include "Vregs_map_tb.h"
#include "verilated.h"
#include "../../../sw/include/bfs_regs.h"

static int passed = 0;
static int failed = 0;

static void expect(const char* what, uint64_t seen, uint64_t expected) {
  if (seen == expected) {
    ++passed;
  } else {
    ++failed;
    std::printf("FAIL %s: header 0x%llx, rtl 0x%llx\n", what, (unsigned long long)expected,
                (unsigned long long)seen);
  }
}

static uint64_t field_mask(unsigned shift, unsigned width) {
  return ((uint64_t(1) << width) - 1) << shift;
}

int main(int argc, char** argv) {
  VerilatedContext context;
  context.commandArgs(argc, argv);
  Vregs_map_tb map{&context};
  map.eval();

  const uint32_t offsets[] = {BFS_ID_OFFSET,         BFS_STATUS_LO_OFFSET,  BFS_STATUS_HI_OFFSET,
                              BFS_COMMAND_OFFSET,    BFS_IRQ_STATUS_OFFSET, BFS_IRQ_ENABLE_OFFSET,
                              BFS_RESULT_OFFSET,     BFS_LC_ADVANCE_OFFSET, BFS_FAULT_OFFSET,
                              BFS_BANK_OFFSET,       BFS_PUF_STATUS_OFFSET, BFS_WRAPPER_STATUS_OFFSET};
  for (int i = 0; i < 12; ++i) expect("apb offset", map.apb_addr[i], offsets[i]);

  const uint64_t status_fields[] = {
      uint64_t(1) << BFS_STATUS_SYS_READY,
      uint64_t(1) << BFS_STATUS_BOOT_BUSY,
      uint64_t(1) << BFS_STATUS_ALARM,
      uint64_t(1) << BFS_STATUS_KEYSTORE_ERROR,
      uint64_t(1) << BFS_STATUS_LOCK_POWER,
      uint64_t(1) << BFS_STATUS_LOCK_PERMANENT,
      uint64_t(1) << BFS_STATUS_LOG_FULL,
      uint64_t(1) << BFS_STATUS_ENTROPY_ALARM,
      uint64_t(1) << BFS_STATUS_NONCE_PENDING,
      uint64_t(1) << BFS_STATUS_GRANTED,
      uint64_t(1) << BFS_STATUS_TRANSITION_BUSY,
      uint64_t(1) << BFS_STATUS_TRANSITION_FAILED,
      uint64_t(1) << BFS_STATUS_CORE_HELD,
      uint64_t(1) << BFS_STATUS_TAP_BANK_LOCKED,
      uint64_t(1) << BFS_STATUS_CPU_BANK_LOCKED,
      uint64_t(1) << BFS_STATUS_QUIESCE_TIMEOUT,
      field_mask(BFS_STATUS_MODE_SHIFT, BFS_STATUS_MODE_WIDTH),
      field_mask(BFS_STATUS_OWNER_SHIFT, BFS_STATUS_OWNER_WIDTH),
      field_mask(BFS_STATUS_LEVEL_SHIFT, BFS_STATUS_LEVEL_WIDTH),
      field_mask(BFS_STATUS_LIFECYCLE_SHIFT, BFS_STATUS_LIFECYCLE_WIDTH),
      field_mask(BFS_STATUS_POWER_FAILS_SHIFT, BFS_STATUS_POWER_FAILS_WIDTH),
      field_mask(BFS_STATUS_LIFETIME_FAILS_SHIFT, BFS_STATUS_LIFETIME_FAILS_WIDTH),
      field_mask(BFS_STATUS_REFUSAL_SHIFT, BFS_STATUS_REFUSAL_WIDTH),
      uint64_t(1) << BFS_STATUS_DROPPED,
      uint64_t(1) << BFS_STATUS_OVERRUN,
      uint64_t(1) << BFS_STATUS_CFG_WRITE_REFUSED,
      uint64_t(1) << BFS_STATUS_CHECK_FAILED_CHAINS,
      uint64_t(1) << BFS_STATUS_LC_ADVANCED,
      uint64_t(1) << BFS_STATUS_LBIST_RUNNING,
      uint64_t(1) << BFS_STATUS_LBIST_DONE,
      uint64_t(1) << BFS_STATUS_LBIST_PASS,
      field_mask(BFS_STATUS_LBIST_FIRST_FAIL_SHIFT, BFS_STATUS_LBIST_FIRST_FAIL_WIDTH),
      uint64_t(1) << BFS_STATUS_LBIST_CONFIG_ERROR,
      uint64_t(1) << BFS_STATUS_MBIST_RUNNING,
      uint64_t(1) << BFS_STATUS_MBIST_DONE,
      uint64_t(1) << BFS_STATUS_MBIST_PASS,
      uint64_t(1) << BFS_STATUS_MBIST_CONFIG_ERROR,
      uint64_t(1) << BFS_STATUS_REPAIR_DIRTY,
      uint64_t(1) << BFS_STATUS_REPAIR_PROGRAMMING,
      uint64_t(1) << BFS_STATUS_REPAIR_FAULT,
      uint64_t(1) << BFS_STATUS_PUF_FAULT,
      uint64_t(1) << BFS_STATUS_PUF_KEY_LOADED,
      uint64_t(1) << BFS_STATUS_PUF_ENROLLING,
      uint64_t(1) << BFS_STATUS_WRAPPER_LOAD_FAILED,
      uint64_t(1) << BFS_STATUS_WRAPPER_CHECK_FAILED,
      uint64_t(1) << BFS_STATUS_WRAPPER_CONFIG_ERROR};
  for (int i = 0; i < 46; ++i) expect("status field", map.status_probe[i], status_fields[i]);

  const uint32_t register_fields[] = {
      BFS_COMMAND_RUN,         BFS_COMMAND_ABORT,      BFS_IRQ_DONE,          BFS_IRQ_ERROR,
      BFS_IRQ_ALARM,           BFS_IRQ_ABORT_DONE,     BFS_RESULT_DONE,       BFS_RESULT_PASS,
      BFS_RESULT_RUNNING,      BFS_RESULT_CONFIG_ERROR, BFS_RESULT_FIRST_FAIL_MASK, BFS_RESULT_REFUSAL_MASK,
      BFS_FAULT_KEYSTORE,      BFS_FAULT_OTP,          BFS_FAULT_ENTROPY,     BFS_FAULT_FLUSH_CHECK,
      BFS_FAULT_QUIESCE,       BFS_FAULT_REPAIR,       BFS_FAULT_PUF,         BFS_FAULT_WRAPPER,
      BFS_RESULT_BUDGET_ERROR, BFS_RESULT_FAIL_CORES_MASK};
  for (int i = 0; i < 22; ++i) expect("register field", map.register_probe[i], register_fields[i]);
  expect("lifecycle advance code", map.lc_code_mask, BFS_LC_ADVANCE_CODE_MASK);

  const uint32_t words[] = {BFS_CFG_MODE,         BFS_CFG_SCAN,          BFS_CFG_TIMING,
                            BFS_CFG_LBIST,        BFS_CFG_SEED(0),       BFS_CFG_COUNT(0),
                            BFS_CFG_SIGNATURE(0), BFS_CFG_LBIST_MASK(0), BFS_CFG_MBIST,
                            BFS_CFG_ELEMENT(0),   BFS_CFG_MBIST_RESULT,  BFS_CFG_MBIST_OUTCOME,
                            BFS_CFG_MBIST_FAIL_COUNT, BFS_CFG_REPAIR_STATUS, BFS_CFG_FAIL_LOG(0),
                            BFS_CFG_PUF_STATUS,   BFS_CFG_WRAPPER,       BFS_CFG_WRAPPER_STATUS,
                            BFS_CFG_WEIGHT(0),    BFS_CFG_WEIGHT(4),     BFS_CFG_SLOTS,
                            BFS_CFG_BUDGET,       BFS_CFG_LBIST_CORES};
  for (int i = 0; i < 23; ++i) expect("bank word", map.cfg_addr[i], words[i]);

  const uint32_t modes[] = {BFS_MODE_MISSION, BFS_MODE_LOCKED, BFS_MODE_LBIST, BFS_MODE_COMPRESSED,
                            BFS_MODE_FULL,    BFS_MODE_MBIST,  BFS_MODE_ENROLL};
  for (int i = 0; i < 7; ++i) expect("mode code", map.mode_code[i], modes[i]);
  const uint32_t algorithms[] = {BFS_ALGO_MATS_PLUS, BFS_ALGO_MARCH_C_MINUS, BFS_ALGO_MARCH_SS,
                                 BFS_ALGO_PROGRAMMED};
  for (int i = 0; i < 4; ++i) expect("algorithm code", map.algorithm_code[i], algorithms[i]);
  const uint32_t marches[] = {BFS_MARCH_W0, BFS_MARCH_W1, BFS_MARCH_R0, BFS_MARCH_R1};
  for (int i = 0; i < 4; ++i) expect("march operation code", map.march_code[i], marches[i]);
  const uint32_t backgrounds[] = {BFS_BACKGROUND_SOLID, BFS_BACKGROUND_CHECKER, BFS_BACKGROUND_ROWS,
                                  BFS_BACKGROUND_COLUMNS};
  for (int i = 0; i < 4; ++i) expect("background code", map.background_code[i], backgrounds[i]);
  const uint32_t outcomes[] = {BFS_OUTCOME_NONE, BFS_OUTCOME_PASS, BFS_OUTCOME_REPAIRED, BFS_OUTCOME_FAIL};
  for (int i = 0; i < 4; ++i) expect("outcome code", map.outcome_code[i], outcomes[i]);
  const uint32_t programs[] = {BFS_PROGRAM_NONE,     BFS_PROGRAM_DONE,      BFS_PROGRAM_NOTHING,
                               BFS_PROGRAM_NO_SLOT,  BFS_PROGRAM_MISMATCH,  BFS_PROGRAM_OTP_ERROR,
                               BFS_PROGRAM_REFUSED,  BFS_PROGRAM_ABORTED};
  for (int i = 0; i < 8; ++i) expect("program status code", map.program_code[i], programs[i]);
  const uint32_t slots[] = {BFS_SLOT_BLANK, BFS_SLOT_SEALED, BFS_SLOT_TORN};
  for (int i = 0; i < 3; ++i) expect("slot state code", map.slot_code[i], slots[i]);
  const uint32_t lifecycles[] = {BFS_LC_MANUFACTURING, BFS_LC_PERSONALIZED, BFS_LC_FIELD,
                                 BFS_LC_RETURNED};
  for (int i = 0; i < 4; ++i) expect("lifecycle code", map.lifecycle_code[i], lifecycles[i]);
  const uint32_t owners[] = {BFS_OWNER_NONE, BFS_OWNER_TAP, BFS_OWNER_CPU};
  for (int i = 0; i < 3; ++i) expect("owner code", map.owner_code[i], owners[i]);
  const uint32_t refusals[] = {BFS_REFUSE_NONE,     BFS_REFUSE_LOCKED, BFS_REFUSE_NOT_ALLOWED,
                               BFS_REFUSE_OWNED,    BFS_REFUSE_LOG_FULL, BFS_REFUSE_NO_GRANT,
                               BFS_REFUSE_BUSY,     BFS_REFUSE_BANK_LOCKED};
  for (int i = 0; i < 8; ++i) expect("refusal code", map.refusal_code[i], refusals[i]);
  const uint32_t puf_outcomes[] = {BFS_PUF_PENDING,        BFS_PUF_NOT_ENROLLED, BFS_PUF_KEY_LOADED,
                                   BFS_PUF_UNCORRECTABLE,  BFS_PUF_CHECK_MISMATCH, BFS_PUF_TWO_SEALED,
                                   BFS_PUF_RETURNED,       BFS_PUF_OTP_ERROR};
  for (int i = 0; i < 8; ++i) expect("PUF outcome code", map.puf_outcome_code[i], puf_outcomes[i]);
  const uint32_t enroll_statuses[] = {BFS_ENROLL_NONE,     BFS_ENROLL_DONE,        BFS_ENROLL_ALREADY,
                                      BFS_ENROLL_NO_SLOT,  BFS_ENROLL_REFUSED,     BFS_ENROLL_MISMATCH,
                                      BFS_ENROLL_OTP_ERROR, BFS_ENROLL_ENTROPY,    BFS_ENROLL_SEAL_ISSUED,
                                      BFS_ENROLL_UNSTABLE, BFS_ENROLL_ABORTED};
  for (int i = 0; i < 11; ++i) expect("enrollment status code", map.enroll_code[i], enroll_statuses[i]);
  expect("check vector word", map.check_vector_base, BFS_CFG_CHECK_VECTOR(0));

  const uint32_t wir_codes[] = {BFS_WIR_WS_BYPASS, BFS_WIR_WP_INTEST, BFS_WIR_WP_EXTEST, BFS_WIR_WS_SAFE};
  for (int i = 0; i < 4; ++i) expect("wrapper instruction code", map.wir_code[i], wir_codes[i]);
  const uint32_t wrapper_fields[] = {
      uint32_t(field_mask(BFS_WRAPPER_LOAD_CORES_SHIFT, BFS_WRAPPER_LOAD_CORES_WIDTH)),
      uint32_t(field_mask(BFS_WRAPPER_CHECK_CORES_SHIFT, BFS_WRAPPER_CHECK_CORES_WIDTH)),
      BFS_WRAPPER_LOAD_FAILED, BFS_WRAPPER_CHECK_FAILED, BFS_WRAPPER_FLUSH_OVERRIDE};
  for (int i = 0; i < 5; ++i) expect("WRAPPER_STATUS field", map.wrapper_probe[i], wrapper_fields[i]);
  expect("WRAPPER code of core 0", map.wir_codes_probe[0],
         field_mask(BFS_CFG_WRAPPER_CODE_SHIFT(0), BFS_CFG_WRAPPER_CODE_WIDTH));
  expect("WRAPPER code of core 7", map.wir_codes_probe[1],
         field_mask(BFS_CFG_WRAPPER_CODE_SHIFT(7), BFS_CFG_WRAPPER_CODE_WIDTH));
  expect("LBIST_CORES failing cores", map.lbist_cores_probe[0],
         field_mask(BFS_LBIST_CORES_FAIL_SHIFT, BFS_LBIST_CORES_FAIL_WIDTH));
  expect("LBIST_CORES budget error", map.lbist_cores_probe[1], BFS_LBIST_CORES_BUDGET_ERROR);

  // fields of cores at or above the configuration's core count read as zero
  const unsigned cores = map.cores;
  const unsigned shift_div = map.shift_div;
  const uint32_t core_mask = (1u << cores) - 1;
  std::printf("%u cores, SHIFT_DIV %u\n", cores, shift_div);

  // every bank word written with ones reads back the mask of its fields
  auto tick = [&] {
    map.clk = 0;
    map.eval();
    map.clk = 1;
    map.eval();
  };
  map.rst_n = 0;
  map.write_valid = 0;
  map.probe_kind = 0;
  tick();
  map.rst_n = 1;
  tick();

  // the WRAPPER word resets to WP_INTEST in each core of the configuration
  uint32_t wrapper_reset = 0;
  for (unsigned k = 0; k < cores; ++k) wrapper_reset |= BFS_WIR_WP_INTEST << BFS_CFG_WRAPPER_CODE_SHIFT(k);
  map.read_addr = BFS_CFG_WRAPPER;
  map.eval();
  expect("WRAPPER reset value", map.read_data, wrapper_reset);
  expect("WRAPPER reset value to the sequencer", map.cpu_wir_codes, wrapper_reset);
  struct Word {
    const char* name;
    uint32_t addr;
    uint32_t mask;
  };
  const Word bank_words[] = {
      {"MODE", BFS_CFG_MODE,
       uint32_t(field_mask(BFS_CFG_MODE_MODE_SHIFT, BFS_CFG_MODE_MODE_WIDTH)) | BFS_CFG_MODE_SLOW_FLUSH |
           BFS_CFG_MODE_STAGGER},
      {"SCAN", BFS_CFG_SCAN,
       uint32_t(field_mask(BFS_CFG_SCAN_LENGTH_SHIFT, BFS_CFG_SCAN_LENGTH_WIDTH) |
                field_mask(BFS_CFG_SCAN_FILL_SHIFT, BFS_CFG_SCAN_FILL_WIDTH))},
      {"TIMING", BFS_CFG_TIMING,
       uint32_t(field_mask(BFS_CFG_TIMING_DEAD_SHIFT, BFS_CFG_TIMING_DEAD_WIDTH) |
                field_mask(BFS_CFG_TIMING_GAP_SHIFT, BFS_CFG_TIMING_GAP_WIDTH) |
                field_mask(BFS_CFG_TIMING_QUIESCE_SHIFT, BFS_CFG_TIMING_QUIESCE_WIDTH))},
      {"LBIST", BFS_CFG_LBIST, uint32_t(field_mask(BFS_CFG_LBIST_SEEDS_SHIFT, BFS_CFG_LBIST_SEEDS_WIDTH))},
      {"SEED low", BFS_CFG_SEED(15), 0xFFFFFFFFu},
      {"SEED high", BFS_CFG_SEED(15) + 1, 0xFFFFFFFFu},
      {"COUNT", BFS_CFG_COUNT(15),
       uint32_t(field_mask(0, BFS_CFG_COUNT_WIDTH) | field_mask(BFS_CFG_COUNT_SKIP_SHIFT, cores))},
      {"WEIGHT0", BFS_CFG_WEIGHT(0), uint32_t(field_mask(0, BFS_CFG_WEIGHT_WIDTH * std::min(cores, 4u)))},
      {"WEIGHT1", BFS_CFG_WEIGHT(4),
       uint32_t(field_mask(0, BFS_CFG_WEIGHT_WIDTH * (cores > 4 ? cores - 4 : 0)))},
      {"SLOTS", BFS_CFG_SLOTS, uint32_t(field_mask(BFS_CFG_SLOT_SHIFT(0), BFS_CFG_SLOT_WIDTH * cores))},
      {"BUDGET", BFS_CFG_BUDGET, uint32_t(field_mask(0, BFS_CFG_BUDGET_WIDTH))},
      {"SIGNATURE low", BFS_CFG_SIGNATURE(15), 0xFFFFFFFFu},
      {"SIGNATURE high", BFS_CFG_SIGNATURE(15) + 1, 0xFFFFFFFFu},
      {"LBIST_MASK", BFS_CFG_LBIST_MASK(7), 0xFFFFFFFFu},
      // the default configuration has four memories, so four mask bits hold a value
      {"MBIST", BFS_CFG_MBIST,
       uint32_t(field_mask(BFS_CFG_MBIST_ALGORITHM_SHIFT, BFS_CFG_MBIST_ALGORITHM_WIDTH) |
                field_mask(BFS_CFG_MBIST_BACKGROUNDS_SHIFT, BFS_CFG_MBIST_BACKGROUNDS_WIDTH) |
                field_mask(BFS_CFG_MBIST_MEMORIES_SHIFT, 4) | BFS_CFG_MBIST_REPAIR_ENABLE |
                BFS_CFG_MBIST_PROGRAM_ENABLE |
                field_mask(BFS_CFG_MBIST_ELEMENTS_SHIFT, BFS_CFG_MBIST_ELEMENTS_WIDTH))},
      {"ELEMENT", BFS_CFG_ELEMENT(7),
       uint32_t(field_mask(BFS_CFG_ELEMENT_OP_COUNT_SHIFT, BFS_CFG_ELEMENT_OP_COUNT_WIDTH) |
                BFS_CFG_ELEMENT_DOWN | field_mask(BFS_CFG_ELEMENT_OP_SHIFT(0), 6 * BFS_CFG_ELEMENT_OP_WIDTH))},
      {"WRAPPER", BFS_CFG_WRAPPER,
       uint32_t(field_mask(BFS_CFG_WRAPPER_CODE_SHIFT(0), cores * BFS_CFG_WRAPPER_CODE_WIDTH))}};
  for (const Word& w : bank_words) {
    map.write_valid = 1;
    map.write_addr = w.addr;
    map.write_data = 0xFFFFFFFFu;
    map.write_strobe = 0xF;
    tick();
    map.write_valid = 0;
    map.read_addr = w.addr;
    tick();
    expect((std::string("bank word ") + w.name).c_str(), map.read_data, w.mask);
  }
  expect("WRAPPER word to the sequencer", map.cpu_wir_codes,
         field_mask(BFS_CFG_WRAPPER_CODE_SHIFT(0), cores * BFS_CFG_WRAPPER_CODE_WIDTH));

  // each field of a result source lands where the header places it in the result words
  auto read_word = [&](uint32_t addr) {
    map.read_addr = addr;
    map.eval();
    return uint32_t(map.read_data);
  };
  struct Probe {
    const char* name;
    uint32_t addr;
    uint32_t mask;
  };
  const Probe mbist_fields[] = {
      {"MBIST_RESULT done", BFS_CFG_MBIST_RESULT, BFS_MBIST_RESULT_DONE},
      {"MBIST_RESULT pass", BFS_CFG_MBIST_RESULT, BFS_MBIST_RESULT_PASS},
      {"MBIST_RESULT running", BFS_CFG_MBIST_RESULT, BFS_MBIST_RESULT_RUNNING},
      {"MBIST_RESULT config error", BFS_CFG_MBIST_RESULT, BFS_MBIST_RESULT_CONFIG_ERROR},
      {"MBIST_RESULT log entries", BFS_CFG_MBIST_RESULT,
       uint32_t(field_mask(BFS_MBIST_RESULT_LOG_SHIFT, BFS_MBIST_RESULT_LOG_WIDTH))},
      {"MBIST_OUTCOME memory 0", BFS_CFG_MBIST_OUTCOME,
       uint32_t(field_mask(BFS_MBIST_OUTCOME_SHIFT(0), BFS_MBIST_OUTCOME_WIDTH))},
      {"MBIST_OUTCOME memory 3", BFS_CFG_MBIST_OUTCOME,
       uint32_t(field_mask(BFS_MBIST_OUTCOME_SHIFT(3), BFS_MBIST_OUTCOME_WIDTH))},
      {"MBIST_FAIL_COUNT", BFS_CFG_MBIST_FAIL_COUNT, uint32_t(field_mask(0, BFS_MBIST_FAIL_COUNT_WIDTH))}};
  map.probe_kind = 1;
  for (int i = 0; i < 8; ++i) {
    map.probe_index = i;
    expect(mbist_fields[i].name, read_word(mbist_fields[i].addr), mbist_fields[i].mask);
  }
  const uint32_t repair_fields[] = {
      uint32_t(field_mask(BFS_REPAIR_PROGRAM_SHIFT, BFS_REPAIR_PROGRAM_WIDTH)),
      BFS_REPAIR_DIRTY,
      BFS_REPAIR_PROGRAMMING,
      BFS_REPAIR_FAULT,
      BFS_REPAIR_BOOT_LOADED,
      uint32_t(field_mask(BFS_REPAIR_BOOT_SLOT_SHIFT, BFS_REPAIR_BOOT_SLOT_WIDTH)),
      uint32_t(field_mask(BFS_REPAIR_SLOT_SHIFT(3), BFS_REPAIR_SLOT_WIDTH))};
  map.probe_kind = 2;
  for (int i = 0; i < 7; ++i) {
    map.probe_index = i;
    expect("REPAIR_STATUS field", read_word(BFS_CFG_REPAIR_STATUS), repair_fields[i]);
  }
  const uint64_t log_fields[] = {
      field_mask(BFS_FAIL_LOG_ADDR_SHIFT, BFS_FAIL_LOG_ADDR_WIDTH),
      field_mask(BFS_FAIL_LOG_MEMORY_SHIFT, BFS_FAIL_LOG_MEMORY_WIDTH),
      field_mask(BFS_FAIL_LOG_ELEMENT_SHIFT, BFS_FAIL_LOG_ELEMENT_WIDTH),
      field_mask(BFS_FAIL_LOG_OPERATION_SHIFT, BFS_FAIL_LOG_OPERATION_WIDTH),
      BFS_FAIL_LOG_INVERT,
      field_mask(BFS_FAIL_LOG_BACKGROUND_SHIFT, BFS_FAIL_LOG_BACKGROUND_WIDTH),
      field_mask(BFS_FAIL_LOG_BIT_SHIFT, BFS_FAIL_LOG_BIT_WIDTH) << 32,
      uint64_t(BFS_FAIL_LOG_MULTI) << 32,
      field_mask(BFS_FAIL_LOG_ROUND_SHIFT, BFS_FAIL_LOG_ROUND_WIDTH) << 32,
      uint64_t(BFS_FAIL_LOG_VERIFY) << 32};
  map.probe_kind = 3;
  for (int i = 0; i < 10; ++i) {
    map.probe_index = i;
    const uint64_t entry =
        read_word(BFS_CFG_FAIL_LOG(0)) | uint64_t(read_word(BFS_CFG_FAIL_LOG(0) + 1)) << 32;
    expect("fail log field", entry, log_fields[i]);
  }

  // each field of the PUF status word lands where the header places it in word 0xC4
  const Probe puf_fields[] = {
      {"PUF_STATUS outcome", BFS_CFG_PUF_STATUS, uint32_t(field_mask(BFS_PUF_OUTCOME_SHIFT, BFS_PUF_OUTCOME_WIDTH))},
      {"PUF_STATUS fault", BFS_CFG_PUF_STATUS, BFS_PUF_FAULT},
      {"PUF_STATUS enrollment status", BFS_CFG_PUF_STATUS,
       uint32_t(field_mask(BFS_PUF_ENROLL_SHIFT, BFS_PUF_ENROLL_WIDTH))},
      {"PUF_STATUS slot 0", BFS_CFG_PUF_STATUS, uint32_t(field_mask(BFS_PUF_SLOT_SHIFT(0), BFS_PUF_SLOT_WIDTH))},
      {"PUF_STATUS slot 1", BFS_CFG_PUF_STATUS, uint32_t(field_mask(BFS_PUF_SLOT_SHIFT(1), BFS_PUF_SLOT_WIDTH))},
      {"PUF_STATUS enrolling", BFS_CFG_PUF_STATUS, BFS_PUF_ENROLLING},
      {"PUF_STATUS seal issued", BFS_CFG_PUF_STATUS, BFS_PUF_SEAL_ISSUED},
      {"PUF_STATUS corrected bytes", BFS_CFG_PUF_STATUS,
       uint32_t(field_mask(BFS_PUF_CORRECTED_SHIFT, BFS_PUF_CORRECTED_WIDTH))},
      {"PUF_STATUS key valid", BFS_CFG_PUF_STATUS, BFS_PUF_KEY_VALID}};
  map.probe_kind = 4;
  for (int i = 0; i < 9; ++i) {
    map.probe_index = i;
    expect(puf_fields[i].name, read_word(puf_fields[i].addr), puf_fields[i].mask);
  }

  // each field of the wrapper status word lands where the header places it in word 0xC5
  map.probe_kind = 5;
  for (int i = 0; i < 5; ++i) {
    map.probe_index = i;
    expect("word 0xC5 field", read_word(BFS_CFG_WRAPPER_STATUS), wrapper_fields[i]);
  }

  // LBIST cores word in both read paths, with the bits of absent cores and reserved bits cleared
  map.probe_kind = 0;
  map.lbist_cores = 0xFFFF'FF5Au;
  const uint32_t cores_word = (0x5Au & core_mask) | BFS_LBIST_CORES_BUDGET_ERROR;
  expect("word 0xC6 over the CPU path", read_word(BFS_CFG_LBIST_CORES), cores_word);
  map.read_bank = 0;
  map.tap_read_addr = BFS_CFG_LBIST_CORES;
  tick();
  expect("word 0xC6 over the TAP path", map.tap_read_data, cores_word);
  map.lbist_cores = 0;

  // power-aware fields: reference of the flush decision and the budget check
  struct PowerBank {
    bool stagger = false;
    unsigned weight[8] = {};
    unsigned slot[8] = {};
    unsigned budget = 0x7FF;
    unsigned seeds = 1;
    unsigned skip[16] = {};
  };
  auto edge_of = [&](unsigned slot) { return std::min(slot, shift_div - 1); };
  auto peak = [&](const PowerBank& bank, unsigned run, bool staggered) {
    unsigned edge_sum[8] = {};
    unsigned total = 0;
    for (unsigned k = 0; k < cores; ++k) {
      if (!(run >> k & 1)) continue;
      edge_sum[edge_of(bank.slot[k])] += bank.weight[k];
      total += bank.weight[k];
    }
    return staggered ? *std::max_element(edge_sum, edge_sum + 8) : total;
  };
  auto flush_staggered = [&](const PowerBank& bank) {
    return bank.stagger || bank.budget < peak(bank, core_mask, false);
  };
  auto budget_ok = [&](const PowerBank& bank) {
    for (unsigned i = 0; i < std::min(bank.seeds, 16u); ++i) {
      const unsigned run = ~bank.skip[i] & core_mask;
      if (run == 0 || peak(bank, run, bank.stagger) > bank.budget) return false;
    }
    return peak(bank, core_mask, flush_staggered(bank)) <= bank.budget;
  };
  // every seed of the bench is non-zero and counts one pattern
  auto table_ok = [](const PowerBank& bank) { return bank.seeds >= 1 && bank.seeds <= 16; };

  auto bank_write = [&](bool tap, uint32_t addr, uint32_t data, unsigned strobe = 0xF) {
    map.write_tap = tap;
    map.write_valid = 1;
    map.write_addr = addr;
    map.write_data = data;
    map.write_strobe = strobe;
    tick();
    map.write_valid = 0;
    map.write_tap = 0;
  };
  auto tap_read = [&](bool cpu_bank, uint32_t addr) {
    map.read_bank = cpu_bank;
    map.tap_read_addr = addr;
    tick();
    return uint32_t(map.tap_read_data);
  };

  // the words of a bank as software writes them; bits of absent cores carry ones to be dropped
  auto load_bank = [&](bool tap, const PowerBank& bank) {
    bank_write(tap, BFS_CFG_MODE, (bank.stagger ? BFS_CFG_MODE_STAGGER : 0) | BFS_MODE_LBIST);
    bank_write(tap, BFS_CFG_LBIST, bank.seeds);
    for (unsigned i = 0; i < 16; ++i) {
      bank_write(tap, BFS_CFG_SEED(i), i + 1);
      bank_write(tap, BFS_CFG_COUNT(i), 1u | (bank.skip[i] | ~core_mask) << BFS_CFG_COUNT_SKIP_SHIFT);
    }
    uint32_t slots = 0xFFFF'FFFFu << (BFS_CFG_SLOT_WIDTH * cores);
    for (unsigned k = 0; k < cores; ++k) slots |= bank.slot[k] << BFS_CFG_SLOT_SHIFT(k);
    bank_write(tap, BFS_CFG_SLOTS, slots);
    bank_write(tap, BFS_CFG_BUDGET, bank.budget | 0xFFFF'F800u);
    for (unsigned w = 0; w < 2; ++w) {
      uint32_t word = 0;
      for (unsigned k = 4 * w; k < 4 * w + 4; ++k) {
        word |= (k < cores ? bank.weight[k] : 0xFFu) << BFS_CFG_WEIGHT_SHIFT(k);
      }
      bank_write(tap, BFS_CFG_WEIGHT(4 * w), word);
    }
  };

  PowerBank reset_bank;
  for (unsigned k = 0; k < cores; ++k) reset_bank.slot[k] = k % shift_div;
  PowerBank banks[2] = {reset_bank, reset_bank};  // TAP, CPU

  // one case: load a bank, check its flag two cycles after the last write, lock it, time the
  // check, commit and compare the active copy
  auto run_case = [&](const std::string& name, bool tap, const PowerBank& bank) {
    const int index = tap ? 0 : 1;
    banks[index] = bank;
    load_bank(tap, bank);
    tick();
    tick();
    bool ok = true;
    for (int b = 0; b < 2; ++b) {
      ok &= (map.bank_flush_stagger >> b & 1) == unsigned(flush_staggered(banks[b]));
    }
    expect((name + ": flush decision of both banks two cycles after the last write").c_str(), ok, true);

    map.lock = tap ? 1 : 2;
    tick();
    map.lock = 0;
    const unsigned bound = bank.seeds + 4;
    unsigned cycles = 1;
    while (!map.budget_done && cycles < 64) {
      tick();
      ++cycles;
    }
    expect((name + ": budget check done within S + 4 cycles of the lock (took " +
            std::to_string(cycles) + ")").c_str(),
           map.budget_done && cycles <= bound, true);
    while (cycles < 8) {
      tick();
      ++cycles;
    }
    map.commit = 1;
    map.commit_bank = !tap;
    tick();
    map.commit = 0;
    const bool expected_ok = budget_ok(bank);
    expect((name + ": budget check").c_str(), map.lbist_budget_ok, expected_ok);
    expect((name + ": table ok covers both checks").c_str(), map.lbist_table_ok,
           expected_ok && table_ok(bank));
    expect((name + ": active flush decision").c_str(), map.active_flush_stagger, flush_staggered(bank));
    expect((name + ": active stagger bit").c_str(), map.active_stagger, bank.stagger);
    expect((name + ": active budget").c_str(), map.active_budget, bank.budget);
    uint64_t weights = 0;
    uint32_t slots = 0;
    for (unsigned k = 0; k < cores; ++k) {
      weights |= uint64_t(bank.weight[k]) << (8 * k);
      slots |= bank.slot[k] << BFS_CFG_SLOT_SHIFT(k);
    }
    expect((name + ": active weights").c_str(), map.active_weights, weights);
    expect((name + ": active slots").c_str(), map.active_slots, slots);
    expect((name + ": slots to the sequencer").c_str(), map.bank_slots[index], slots);
    ok = true;
    for (unsigned i = 0; i < 16; ++i) ok &= map.active_skip[i] == (bank.skip[i] & core_mask);
    expect((name + ": active skip masks").c_str(), ok, true);
    map.unlock = 1;
    tick();
    map.unlock = 0;
  };

  // the lowest budget the reference accepts, or none
  auto lowest_budget = [&](PowerBank bank) -> int {
    for (unsigned budget = 0; budget < 0x800; ++budget) {
      bank.budget = budget;
      if (budget_ok(bank)) return int(budget);
    }
    return -1;
  };

  // reset values: stagger clear, weights zero, budget 0x7FF, slots k mod SHIFT_DIV
  map.rst_n = 0;
  tick();
  map.rst_n = 1;
  tick();
  {
    // The summing stage is seen through a probe, because a stray item after a reset leaves
    // done and ok as they were and no port shows it.
    bool empty = true;
    for (int cycle = 0; cycle < 4; ++cycle) {
      empty &= !map.budget_summing;
      tick();
    }
    expect("budget check sums no item between a reset and a lock", empty, true);
  }
  {
    uint32_t slots = 0;
    for (unsigned k = 0; k < cores; ++k) slots |= (k % shift_div) << BFS_CFG_SLOT_SHIFT(k);
    expect("SLOTS reset value", read_word(BFS_CFG_SLOTS), slots);
    expect("SLOTS reset value over the TAP path", tap_read(false, BFS_CFG_SLOTS), slots);
    expect("BUDGET reset value", read_word(BFS_CFG_BUDGET), 0x7FFu);
    expect("WEIGHT0 reset value", read_word(BFS_CFG_WEIGHT(0)), 0u);
    expect("WEIGHT1 reset value", read_word(BFS_CFG_WEIGHT(4)), 0u);
    expect("MODE reset value", read_word(BFS_CFG_MODE), 0u);
    expect("flush decisions at reset", map.bank_flush_stagger, 0u);
    expect("slots to the sequencer at reset", map.bank_slots[0] == slots && map.bank_slots[1] == slots, true);
  }

  // byte strobes of the new words and the skip byte of a count word
  {
    bank_write(false, BFS_CFG_WEIGHT(0), 0x0403'0201u);
    bank_write(false, BFS_CFG_WEIGHT(0), 0xFFFF'FFFFu, 0x2);
    const uint32_t weight_mask = uint32_t(field_mask(0, 8 * std::min(cores, 4u)));
    expect("WEIGHT0 byte 1 alone", read_word(BFS_CFG_WEIGHT(0)), 0x0403'FF01u & weight_mask);
    bank_write(false, BFS_CFG_BUDGET, 0x0000'0123u);
    bank_write(false, BFS_CFG_BUDGET, 0x0000'0F00u, 0x2);
    expect("BUDGET byte 1 alone", read_word(BFS_CFG_BUDGET), 0x723u);
    bank_write(false, BFS_CFG_COUNT(2), 0x0012'3456u);
    bank_write(false, BFS_CFG_COUNT(2), 0xA5FF'FFFFu, 0x8);
    expect("COUNT skip byte alone", read_word(BFS_CFG_COUNT(2)), 0x0012'3456u | (0xA5u & core_mask) << 24);
    bank_write(false, BFS_CFG_SLOTS, 0x00FF'FFFFu, 0x4);
    uint32_t slots = 0;
    for (unsigned k = 0; k < cores; ++k) slots |= (k % shift_div) << BFS_CFG_SLOT_SHIFT(k);
    const uint32_t slot_mask = uint32_t(field_mask(0, 3 * cores));
    expect("SLOTS byte 2 alone", read_word(BFS_CFG_SLOTS), (slots | 0x00FF'0000u) & slot_mask);
    bank_write(false, BFS_CFG_MODE, BFS_CFG_MODE_STAGGER, 0x0);
    expect("no strobe, no stagger bit", read_word(BFS_CFG_MODE), 0u);
    bank_write(false, BFS_CFG_MODE, BFS_CFG_MODE_STAGGER | BFS_MODE_LBIST);
    expect("stagger bit", read_word(BFS_CFG_MODE), BFS_CFG_MODE_STAGGER | BFS_MODE_LBIST);
    tick();
    expect("stagger bit sets the flush decision of its bank alone", map.bank_flush_stagger, 2u);
    expect("TAP bank untouched", tap_read(false, BFS_CFG_MODE), 0u);
    expect("CPU bank over the TAP path", tap_read(true, BFS_CFG_WEIGHT(0)),
           0x0403'FF01u & weight_mask);
  }

  // a locked bank takes no write to the new words
  {
    map.lock = 2;
    tick();
    map.lock = 0;
    bank_write(false, BFS_CFG_BUDGET, 0x11u);
    bank_write(false, BFS_CFG_WEIGHT(0), 0u);
    expect("BUDGET unchanged while locked", read_word(BFS_CFG_BUDGET), 0x723u);
    expect("WEIGHT0 unchanged while locked", read_word(BFS_CFG_WEIGHT(0)) != 0, true);
    map.unlock = 1;
    tick();
    map.unlock = 0;
  }

  // flush decision latency: a weight write that lifts the total above the budget
  {
    bank_write(true, BFS_CFG_MODE, 0);
    bank_write(true, BFS_CFG_BUDGET, 100);
    bank_write(true, BFS_CFG_WEIGHT(0), 100);
    bank_write(true, BFS_CFG_WEIGHT(4), 0);
    tick();
    tick();
    expect("total equal to the budget does not stagger", map.bank_flush_stagger & 1, 0u);
    bank_write(true, BFS_CFG_WEIGHT(0), 101);
    tick();
    tick();
    expect("total one above the budget staggers two cycles after the write", map.bank_flush_stagger & 1, 1u);
    bank_write(true, BFS_CFG_BUDGET, 101);
    tick();
    expect("budget raised to the total clears it", map.bank_flush_stagger & 1, 0u);
  }

  // directed budget cases
  auto equal_weights = [&](unsigned weight) {
    PowerBank bank = reset_bank;
    for (unsigned k = 0; k < cores; ++k) bank.weight[k] = weight;
    return bank;
  };
  for (const bool tap : {false, true}) {
    const std::string side = tap ? "TAP bank" : "CPU bank";
    for (const bool stagger : {false, true}) {
      const std::string name = side + (stagger ? ", stagger" : ", no stagger");
      PowerBank bank = equal_weights(50);
      bank.stagger = stagger;
      bank.seeds = 3;
      bank.skip[1] = cores > 1 ? 1 : 0;
      const int lowest = lowest_budget(bank);
      bank.budget = unsigned(lowest);
      run_case(name + ", budget equal to the peak", tap, bank);
      expect((name + ": reference accepts the peak").c_str(), budget_ok(bank), true);
      bank.budget = unsigned(lowest) - 1;
      run_case(name + ", budget one below the peak", tap, bank);
      expect((name + ": reference refuses one below").c_str(), budget_ok(bank), false);
    }
  }

  // one core per seed with the stagger bit clear: the seeds pass and the flush is staggered
  {
    PowerBank bank = equal_weights(50);
    bank.budget = 60;
    bank.seeds = cores;
    for (unsigned i = 0; i < cores; ++i) bank.skip[i] = core_mask & ~(1u << i);
    run_case("one core per seed, budget below the total", false, bank);
  }

  // a seed in use that leaves every core out is refused at any budget; beyond S it is ignored
  {
    PowerBank bank = reset_bank;
    bank.seeds = 5;
    bank.skip[3] = 0xFF;
    run_case("seed 3 of 5 leaves every core out", false, bank);
    bank.seeds = 3;
    run_case("seed 3 beyond S leaves every core out", true, bank);
  }

  // S at its limits and outside them, where the check must still end
  for (const unsigned seeds : {1u, 16u, 0u, 17u, 31u}) {
    PowerBank bank = equal_weights(20);
    bank.stagger = seeds % 2;
    bank.seeds = seeds;
    bank.budget = 20u * cores - 1;
    run_case("S = " + std::to_string(seeds), seeds % 2, bank);
  }

  // random banks on a fixed seed, each at its lowest accepted budget, one below and at random
  {
    constexpr unsigned kRandomSeed = 0x5EED'B0D6u;
    std::mt19937 random(kRandomSeed);
    for (int n = 0; n < 120; ++n) {
      PowerBank bank;
      bank.stagger = random() & 1;
      bank.seeds = 1 + random() % 16;
      for (unsigned k = 0; k < cores; ++k) {
        bank.weight[k] = random() % 4 == 0 ? 255 : random() % 256;
        bank.slot[k] = random() % 8;
      }
      for (unsigned i = 0; i < 16; ++i) {
        bank.skip[i] = 0;
        for (unsigned k = 0; k < cores; ++k) bank.skip[i] |= unsigned(random() % 3 == 0) << k;
      }
      if (random() % 8 == 0) bank.skip[random() % bank.seeds] = core_mask;
      const bool tap = random() & 1;
      const int lowest = lowest_budget(bank);
      const std::string name = "random bank " + std::to_string(n);
      if (lowest < 0) {
        bank.budget = 0x7FF;
        run_case(name + ", refused at any budget", tap, bank);
        continue;
      }
      bank.budget = unsigned(lowest);
      run_case(name + ", lowest budget", tap, bank);
      if (lowest > 0) {
        bank.budget = unsigned(lowest) - 1;
        run_case(name + ", one below", tap, bank);
      }
      bank.budget = random() % 0x800;
      run_case(name + ", random budget", tap, bank);
    }
  }

  std::printf("%d passed, %d failed\n", passed, failed);
  return failed ? 1 : 0;
}
