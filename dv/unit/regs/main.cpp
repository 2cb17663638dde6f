#include <cstdint>
#include <cstdio>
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
      BFS_FAULT_QUIESCE,       BFS_FAULT_REPAIR,       BFS_FAULT_PUF,         BFS_FAULT_WRAPPER};
  for (int i = 0; i < 20; ++i) expect("register field", map.register_probe[i], register_fields[i]);
  expect("lifecycle advance code", map.lc_code_mask, BFS_LC_ADVANCE_CODE_MASK);

  const uint32_t words[] = {BFS_CFG_MODE,         BFS_CFG_SCAN,          BFS_CFG_TIMING,
                            BFS_CFG_LBIST,        BFS_CFG_SEED(0),       BFS_CFG_COUNT(0),
                            BFS_CFG_SIGNATURE(0), BFS_CFG_LBIST_MASK(0), BFS_CFG_MBIST,
                            BFS_CFG_ELEMENT(0),   BFS_CFG_MBIST_RESULT,  BFS_CFG_MBIST_OUTCOME,
                            BFS_CFG_MBIST_FAIL_COUNT, BFS_CFG_REPAIR_STATUS, BFS_CFG_FAIL_LOG(0),
                            BFS_CFG_PUF_STATUS,   BFS_CFG_WRAPPER,       BFS_CFG_WRAPPER_STATUS};
  for (int i = 0; i < 18; ++i) expect("bank word", map.cfg_addr[i], words[i]);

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

  // the WRAPPER word resets to WP_INTEST in each of the 4 cores of the default configuration
  uint32_t wrapper_reset = 0;
  for (int k = 0; k < 4; ++k) wrapper_reset |= BFS_WIR_WP_INTEST << BFS_CFG_WRAPPER_CODE_SHIFT(k);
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
       uint32_t(field_mask(BFS_CFG_MODE_MODE_SHIFT, BFS_CFG_MODE_MODE_WIDTH)) | BFS_CFG_MODE_SLOW_FLUSH},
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
      {"COUNT", BFS_CFG_COUNT(15), uint32_t(field_mask(0, BFS_CFG_COUNT_WIDTH))},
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
      // four cores in the default configuration
      {"WRAPPER", BFS_CFG_WRAPPER, uint32_t(field_mask(BFS_CFG_WRAPPER_CODE_SHIFT(0), 4 * BFS_CFG_WRAPPER_CODE_WIDTH))}};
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
         field_mask(BFS_CFG_WRAPPER_CODE_SHIFT(0), 4 * BFS_CFG_WRAPPER_CODE_WIDTH));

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

  std::printf("%d passed, %d failed\n", passed, failed);
  return failed ? 1 : 0;
}
