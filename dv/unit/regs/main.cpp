#include <cstdint>
#include <cstdio>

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
                              BFS_BANK_OFFSET};
  for (int i = 0; i < 10; ++i) expect("apb offset", map.apb_addr[i], offsets[i]);
  expect("id value", map.id_value, BFS_ID_VALUE);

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
      uint64_t(1) << BFS_STATUS_LC_ADVANCED};
  for (int i = 0; i < 28; ++i) expect("status field", map.status_probe[i], status_fields[i]);

  const uint32_t words[] = {BFS_CFG_MODE,    BFS_CFG_SCAN,     BFS_CFG_TIMING,       BFS_CFG_LBIST,
                            BFS_CFG_SEED(0), BFS_CFG_COUNT(0), BFS_CFG_SIGNATURE(0), BFS_CFG_LBIST_MASK(0)};
  for (int i = 0; i < 8; ++i) expect("bank word", map.cfg_addr[i], words[i]);

  const uint32_t modes[] = {BFS_MODE_MISSION, BFS_MODE_LOCKED, BFS_MODE_LBIST, BFS_MODE_COMPRESSED,
                            BFS_MODE_FULL};
  for (int i = 0; i < 5; ++i) expect("mode code", map.mode_code[i], modes[i]);
  const uint32_t lifecycles[] = {BFS_LC_MANUFACTURING, BFS_LC_PERSONALIZED, BFS_LC_FIELD,
                                 BFS_LC_RETURNED};
  for (int i = 0; i < 4; ++i) expect("lifecycle code", map.lifecycle_code[i], lifecycles[i]);

  std::printf("%d passed, %d failed\n", passed, failed);
  return failed ? 1 : 0;
}
