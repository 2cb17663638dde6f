#ifndef BFS_REGS_H
#define BFS_REGS_H

#include <stdint.h>

/* register offsets from the block's APB base */
#define BFS_ID_OFFSET          0x000u
#define BFS_STATUS_LO_OFFSET   0x004u
#define BFS_STATUS_HI_OFFSET   0x008u
#define BFS_COMMAND_OFFSET     0x00Cu
#define BFS_IRQ_STATUS_OFFSET  0x010u
#define BFS_IRQ_ENABLE_OFFSET  0x014u
#define BFS_RESULT_OFFSET      0x018u
#define BFS_LC_ADVANCE_OFFSET  0x01Cu
#define BFS_FAULT_OFFSET       0x020u
#define BFS_PUF_STATUS_OFFSET  0x024u
#define BFS_WRAPPER_STATUS_OFFSET 0x028u
#define BFS_BANK_OFFSET        0x400u

/* ID, "BFS" in ASCII followed by the release number, major and minor (1.4) */
#define BFS_ID_VALUE           0x42465314u

/* COMMAND, write only */
#define BFS_COMMAND_RUN         (1u << 0)
#define BFS_COMMAND_ABORT       (1u << 1)

/* IRQ_STATUS (write one to clear) and IRQ_ENABLE */
#define BFS_IRQ_DONE            (1u << 0)
#define BFS_IRQ_ERROR           (1u << 1)
#define BFS_IRQ_ALARM           (1u << 2)
#define BFS_IRQ_ABORT_DONE      (1u << 3)

/* RESULT */
#define BFS_RESULT_DONE         (1u << 0)
#define BFS_RESULT_PASS         (1u << 1)
#define BFS_RESULT_RUNNING      (1u << 2)
#define BFS_RESULT_CONFIG_ERROR (1u << 3)
#define BFS_RESULT_FIRST_FAIL_SHIFT 4u
#define BFS_RESULT_FIRST_FAIL_MASK  (0xFu << BFS_RESULT_FIRST_FAIL_SHIFT)
/* reason of the last refused CPU run, a BFS_REFUSE_ code */
#define BFS_RESULT_REFUSAL_SHIFT    8u
#define BFS_RESULT_REFUSAL_MASK     (0x7u << BFS_RESULT_REFUSAL_SHIFT)
#define BFS_RESULT_BUDGET_ERROR     (1u << 11)
/* cores that ran in a failed seed, bit k for core k */
#define BFS_RESULT_FAIL_CORES_SHIFT 16u
#define BFS_RESULT_FAIL_CORES_MASK  (0xFFu << BFS_RESULT_FAIL_CORES_SHIFT)

/* LC_ADVANCE, write only: the lifecycle code to advance to */
#define BFS_LC_ADVANCE_CODE_MASK 0x3u

/* FAULT */
#define BFS_FAULT_KEYSTORE      (1u << 0)
#define BFS_FAULT_OTP           (1u << 1)
#define BFS_FAULT_ENTROPY       (1u << 2)
#define BFS_FAULT_FLUSH_CHECK   (1u << 3)
#define BFS_FAULT_QUIESCE       (1u << 4)
#define BFS_FAULT_REPAIR        (1u << 5)
#define BFS_FAULT_PUF           (1u << 6)
#define BFS_FAULT_WRAPPER       (1u << 7)

/* status word, STATUS_HI holds bits 63:32 */
#define BFS_STATUS_SYS_READY           0
#define BFS_STATUS_BOOT_BUSY           1
#define BFS_STATUS_ALARM               2
#define BFS_STATUS_KEYSTORE_ERROR      3
#define BFS_STATUS_LOCK_POWER          4
#define BFS_STATUS_LOCK_PERMANENT      5
#define BFS_STATUS_LOG_FULL            6
#define BFS_STATUS_ENTROPY_ALARM       7
#define BFS_STATUS_NONCE_PENDING       8
#define BFS_STATUS_GRANTED             9
#define BFS_STATUS_TRANSITION_BUSY     10
#define BFS_STATUS_TRANSITION_FAILED   11
#define BFS_STATUS_CORE_HELD           12
#define BFS_STATUS_TAP_BANK_LOCKED     13
#define BFS_STATUS_CPU_BANK_LOCKED     14
#define BFS_STATUS_QUIESCE_TIMEOUT     15
#define BFS_STATUS_MODE_SHIFT          16
#define BFS_STATUS_MODE_WIDTH          3
#define BFS_STATUS_OWNER_SHIFT         19
#define BFS_STATUS_OWNER_WIDTH         2
#define BFS_STATUS_LEVEL_SHIFT         21
#define BFS_STATUS_LEVEL_WIDTH         3
#define BFS_STATUS_LIFECYCLE_SHIFT     24
#define BFS_STATUS_LIFECYCLE_WIDTH     2
#define BFS_STATUS_POWER_FAILS_SHIFT   26
#define BFS_STATUS_POWER_FAILS_WIDTH   4
#define BFS_STATUS_LIFETIME_FAILS_SHIFT 30
#define BFS_STATUS_LIFETIME_FAILS_WIDTH 5
#define BFS_STATUS_REFUSAL_SHIFT       35
#define BFS_STATUS_REFUSAL_WIDTH       3
#define BFS_STATUS_DROPPED             38
#define BFS_STATUS_OVERRUN             39
#define BFS_STATUS_CFG_WRITE_REFUSED   40
#define BFS_STATUS_CHECK_FAILED_CHAINS 41
#define BFS_STATUS_LC_ADVANCED         42
#define BFS_STATUS_LBIST_RUNNING       43
#define BFS_STATUS_LBIST_DONE          44
#define BFS_STATUS_LBIST_PASS          45
#define BFS_STATUS_LBIST_FIRST_FAIL_SHIFT 46
#define BFS_STATUS_LBIST_FIRST_FAIL_WIDTH 4
#define BFS_STATUS_LBIST_CONFIG_ERROR  50
#define BFS_STATUS_MBIST_RUNNING       51
#define BFS_STATUS_MBIST_DONE          52
#define BFS_STATUS_MBIST_PASS          53
#define BFS_STATUS_MBIST_CONFIG_ERROR  54
#define BFS_STATUS_REPAIR_DIRTY        55
#define BFS_STATUS_REPAIR_PROGRAMMING  56
#define BFS_STATUS_REPAIR_FAULT        57
#define BFS_STATUS_PUF_FAULT           58
#define BFS_STATUS_PUF_KEY_LOADED      59
#define BFS_STATUS_PUF_ENROLLING       60
#define BFS_STATUS_WRAPPER_LOAD_FAILED  61
#define BFS_STATUS_WRAPPER_CHECK_FAILED 62
#define BFS_STATUS_WRAPPER_CONFIG_ERROR 63

/* configuration bank words, byte address BFS_BANK_OFFSET + 4 * word */
#define BFS_CFG_MODE            0x00u
#define BFS_CFG_SCAN            0x01u
#define BFS_CFG_TIMING          0x02u
#define BFS_CFG_LBIST           0x03u
#define BFS_CFG_MBIST           0x04u
#define BFS_CFG_WRAPPER         0x05u
#define BFS_CFG_WEIGHT(k)       (0x06u + (k) / 4u)
#define BFS_CFG_ELEMENT(e)      (0x08u + (e))
#define BFS_CFG_SEED(i)         (0x10u + 2u * (i))
#define BFS_CFG_COUNT(i)        (0x30u + (i))
#define BFS_CFG_SIGNATURE(i)    (0x40u + 2u * (i))
#define BFS_CFG_LBIST_MASK(w)   (0x60u + (w))
#define BFS_CFG_SLOTS           0x70u
#define BFS_CFG_BUDGET          0x71u
#define BFS_CFG_CHECK_VECTOR(w) (0xE0u + (w))

/* memory BIST results, read only; entry e of the fail log is two words, address word first */
#define BFS_CFG_MBIST_RESULT     0xC0u
#define BFS_CFG_MBIST_OUTCOME    0xC1u
#define BFS_CFG_MBIST_FAIL_COUNT 0xC2u
#define BFS_CFG_REPAIR_STATUS    0xC3u
#define BFS_CFG_FAIL_LOG(e)      (0xD0u + 2u * (e))

/* PUF status word, read only, also at BFS_PUF_STATUS_OFFSET */
#define BFS_CFG_PUF_STATUS       0xC4u

/* wrapper status word, read only, also at BFS_WRAPPER_STATUS_OFFSET */
#define BFS_CFG_WRAPPER_STATUS   0xC5u

/* LBIST cores word, read only, results of the last LBIST run or refusal */
#define BFS_CFG_LBIST_CORES      0xC6u

/* fields of the bank words */
#define BFS_CFG_MODE_MODE_SHIFT          0u
#define BFS_CFG_MODE_MODE_WIDTH          3u
#define BFS_CFG_MODE_SLOW_FLUSH          (1u << 3)
#define BFS_CFG_MODE_STAGGER             (1u << 4)
#define BFS_CFG_SCAN_LENGTH_SHIFT        0u
#define BFS_CFG_SCAN_LENGTH_WIDTH        13u
#define BFS_CFG_SCAN_FILL_SHIFT          16u
#define BFS_CFG_SCAN_FILL_WIDTH          8u
#define BFS_CFG_TIMING_DEAD_SHIFT        0u
#define BFS_CFG_TIMING_DEAD_WIDTH        4u
#define BFS_CFG_TIMING_GAP_SHIFT         8u
#define BFS_CFG_TIMING_GAP_WIDTH         4u
#define BFS_CFG_TIMING_QUIESCE_SHIFT     16u
#define BFS_CFG_TIMING_QUIESCE_WIDTH     8u
#define BFS_CFG_LBIST_SEEDS_SHIFT        0u
#define BFS_CFG_LBIST_SEEDS_WIDTH        5u
#define BFS_CFG_COUNT_WIDTH              21u
#define BFS_CFG_COUNT_SKIP_SHIFT         24u
#define BFS_CFG_COUNT_SKIP_WIDTH         8u
#define BFS_CFG_WEIGHT_SHIFT(k)          (8u * ((k) % 4u))
#define BFS_CFG_WEIGHT_WIDTH             8u
#define BFS_CFG_SLOT_SHIFT(k)            (3u * (k))
#define BFS_CFG_SLOT_WIDTH               3u
#define BFS_CFG_BUDGET_WIDTH             11u
#define BFS_CFG_MBIST_ALGORITHM_SHIFT    0u
#define BFS_CFG_MBIST_ALGORITHM_WIDTH    2u
#define BFS_CFG_MBIST_BACKGROUNDS_SHIFT  4u
#define BFS_CFG_MBIST_BACKGROUNDS_WIDTH  4u
#define BFS_CFG_MBIST_MEMORIES_SHIFT     8u
#define BFS_CFG_MBIST_MEMORIES_WIDTH     8u
#define BFS_CFG_MBIST_REPAIR_ENABLE      (1u << 16)
#define BFS_CFG_MBIST_PROGRAM_ENABLE     (1u << 17)
#define BFS_CFG_MBIST_ELEMENTS_SHIFT     24u
#define BFS_CFG_MBIST_ELEMENTS_WIDTH     4u
#define BFS_CFG_ELEMENT_OP_COUNT_SHIFT   0u
#define BFS_CFG_ELEMENT_OP_COUNT_WIDTH   3u
#define BFS_CFG_ELEMENT_DOWN             (1u << 3)
#define BFS_CFG_ELEMENT_OP_SHIFT(k)      (4u + 2u * (k))
#define BFS_CFG_ELEMENT_OP_WIDTH         2u
#define BFS_CFG_WRAPPER_CODE_SHIFT(k)    (3u * (k))
#define BFS_CFG_WRAPPER_CODE_WIDTH       3u

/* fields of the memory BIST result words */
#define BFS_MBIST_RESULT_DONE            (1u << 0)
#define BFS_MBIST_RESULT_PASS            (1u << 1)
#define BFS_MBIST_RESULT_RUNNING         (1u << 2)
#define BFS_MBIST_RESULT_CONFIG_ERROR    (1u << 3)
#define BFS_MBIST_RESULT_LOG_SHIFT       8u
#define BFS_MBIST_RESULT_LOG_WIDTH       4u
#define BFS_MBIST_OUTCOME_SHIFT(m)       (2u * (m))
#define BFS_MBIST_OUTCOME_WIDTH          2u
#define BFS_MBIST_FAIL_COUNT_WIDTH       16u
#define BFS_REPAIR_PROGRAM_SHIFT         0u
#define BFS_REPAIR_PROGRAM_WIDTH         3u
#define BFS_REPAIR_DIRTY                 (1u << 4)
#define BFS_REPAIR_PROGRAMMING           (1u << 5)
#define BFS_REPAIR_FAULT                 (1u << 6)
#define BFS_REPAIR_BOOT_LOADED           (1u << 7)
#define BFS_REPAIR_BOOT_SLOT_SHIFT       8u
#define BFS_REPAIR_BOOT_SLOT_WIDTH       2u
#define BFS_REPAIR_SLOT_SHIFT(s)         (16u + 2u * (s))
#define BFS_REPAIR_SLOT_WIDTH            2u
#define BFS_FAIL_LOG_ADDR_SHIFT          0u
#define BFS_FAIL_LOG_ADDR_WIDTH          16u
#define BFS_FAIL_LOG_MEMORY_SHIFT        16u
#define BFS_FAIL_LOG_MEMORY_WIDTH        3u
#define BFS_FAIL_LOG_ELEMENT_SHIFT       20u
#define BFS_FAIL_LOG_ELEMENT_WIDTH       3u
#define BFS_FAIL_LOG_OPERATION_SHIFT     24u
#define BFS_FAIL_LOG_OPERATION_WIDTH     3u
#define BFS_FAIL_LOG_INVERT              (1u << 27)
#define BFS_FAIL_LOG_BACKGROUND_SHIFT    28u
#define BFS_FAIL_LOG_BACKGROUND_WIDTH    2u
#define BFS_FAIL_LOG_BIT_SHIFT           0u
#define BFS_FAIL_LOG_BIT_WIDTH           6u
#define BFS_FAIL_LOG_MULTI               (1u << 8)
#define BFS_FAIL_LOG_ROUND_SHIFT         12u
#define BFS_FAIL_LOG_ROUND_WIDTH         2u
#define BFS_FAIL_LOG_VERIFY              (1u << 14)

/* fields of the PUF status word */
#define BFS_PUF_OUTCOME_SHIFT            0u
#define BFS_PUF_OUTCOME_WIDTH            3u
#define BFS_PUF_FAULT                    (1u << 3)
#define BFS_PUF_ENROLL_SHIFT             4u
#define BFS_PUF_ENROLL_WIDTH             4u
#define BFS_PUF_SLOT_SHIFT(s)            (8u + 2u * (s))
#define BFS_PUF_SLOT_WIDTH               2u
#define BFS_PUF_ENROLLING                (1u << 12)
#define BFS_PUF_SEAL_ISSUED              (1u << 13)
#define BFS_PUF_CORRECTED_SHIFT          16u
#define BFS_PUF_CORRECTED_WIDTH          4u
#define BFS_PUF_KEY_VALID                (1u << 20)

/* fields of the wrapper status word, bit k of a core mask for core k */
#define BFS_WRAPPER_LOAD_CORES_SHIFT     0u
#define BFS_WRAPPER_LOAD_CORES_WIDTH     8u
#define BFS_WRAPPER_CHECK_CORES_SHIFT    8u
#define BFS_WRAPPER_CHECK_CORES_WIDTH    8u
#define BFS_WRAPPER_LOAD_FAILED          (1u << 16)
#define BFS_WRAPPER_CHECK_FAILED         (1u << 17)
#define BFS_WRAPPER_FLUSH_OVERRIDE       (1u << 18)

/* fields of the LBIST cores word, bit k of the core mask for core k */
#define BFS_LBIST_CORES_FAIL_SHIFT       0u
#define BFS_LBIST_CORES_FAIL_WIDTH       8u
#define BFS_LBIST_CORES_BUDGET_ERROR     (1u << 8)

#define BFS_MODE_MISSION        0u
#define BFS_MODE_LOCKED         1u
#define BFS_MODE_LBIST          2u
#define BFS_MODE_COMPRESSED     3u
#define BFS_MODE_FULL           4u
#define BFS_MODE_MBIST          5u
#define BFS_MODE_ENROLL         6u

#define BFS_ALGO_MATS_PLUS      0u
#define BFS_ALGO_MARCH_C_MINUS  1u
#define BFS_ALGO_MARCH_SS       2u
#define BFS_ALGO_PROGRAMMED     3u

#define BFS_MARCH_W0            0u
#define BFS_MARCH_W1            1u
#define BFS_MARCH_R0            2u
#define BFS_MARCH_R1            3u

#define BFS_BACKGROUND_SOLID    0u
#define BFS_BACKGROUND_CHECKER  1u
#define BFS_BACKGROUND_ROWS     2u
#define BFS_BACKGROUND_COLUMNS  3u

#define BFS_OUTCOME_NONE        0u
#define BFS_OUTCOME_PASS        1u
#define BFS_OUTCOME_REPAIRED    2u
#define BFS_OUTCOME_FAIL        3u

#define BFS_PROGRAM_NONE        0u
#define BFS_PROGRAM_DONE        1u
#define BFS_PROGRAM_NOTHING     2u
#define BFS_PROGRAM_NO_SLOT     3u
#define BFS_PROGRAM_MISMATCH    4u
#define BFS_PROGRAM_OTP_ERROR   5u
#define BFS_PROGRAM_REFUSED     6u
#define BFS_PROGRAM_ABORTED     7u

#define BFS_SLOT_BLANK          0u
#define BFS_SLOT_SEALED         1u
#define BFS_SLOT_TORN           2u

/* outcome of the boot reconstruction, field of the PUF status word */
#define BFS_PUF_PENDING         0u
#define BFS_PUF_NOT_ENROLLED    1u
#define BFS_PUF_KEY_LOADED      2u
#define BFS_PUF_UNCORRECTABLE   3u
#define BFS_PUF_CHECK_MISMATCH  4u
#define BFS_PUF_TWO_SEALED      5u
#define BFS_PUF_RETURNED        6u
#define BFS_PUF_OTP_ERROR       7u

/* enrollment status, field of the PUF status word */
#define BFS_ENROLL_NONE         0u
#define BFS_ENROLL_DONE         1u
#define BFS_ENROLL_ALREADY      2u
#define BFS_ENROLL_NO_SLOT      3u
#define BFS_ENROLL_REFUSED      4u
#define BFS_ENROLL_MISMATCH     5u
#define BFS_ENROLL_OTP_ERROR    6u
#define BFS_ENROLL_ENTROPY      7u
#define BFS_ENROLL_SEAL_ISSUED  8u
#define BFS_ENROLL_UNSTABLE     9u
#define BFS_ENROLL_ABORTED      10u

/* wrapper instruction codes of the WRAPPER word, 4 to 7 reserved */
#define BFS_WIR_WS_BYPASS       0u
#define BFS_WIR_WP_INTEST       1u
#define BFS_WIR_WP_EXTEST       2u
#define BFS_WIR_WS_SAFE         3u

#define BFS_LC_MANUFACTURING    0u
#define BFS_LC_PERSONALIZED     1u
#define BFS_LC_FIELD            2u
#define BFS_LC_RETURNED         3u

#define BFS_OWNER_NONE          0u
#define BFS_OWNER_TAP           1u
#define BFS_OWNER_CPU           2u

#define BFS_REFUSE_NONE         0u
#define BFS_REFUSE_LOCKED       1u
#define BFS_REFUSE_NOT_ALLOWED  2u
#define BFS_REFUSE_OWNED        3u
#define BFS_REFUSE_LOG_FULL     4u
#define BFS_REFUSE_NO_GRANT     5u
#define BFS_REFUSE_BUSY         6u
#define BFS_REFUSE_BANK_LOCKED  7u

static inline uint32_t bfs_cfg_address(uint32_t word)
{
    return BFS_BANK_OFFSET + 4u * word;
}

#endif
