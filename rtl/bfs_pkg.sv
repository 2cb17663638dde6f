package bfs_pkg;

  // memory BIST sizes that the configuration struct uses
  localparam int unsigned MAX_MEMS = 8;
  localparam int unsigned MBIST_ADDR_BITS_WIDTH = 5;

  // core wrapper sizes that the configuration struct uses
  localparam int unsigned MAX_CORES = 8;
  localparam int unsigned WIR_WIDTH = 3;

  // configuration
  typedef struct packed {
    int unsigned NUM_CHAINS;
    int unsigned NUM_CHANNELS;
    int unsigned MAX_CHAIN_LEN;
    int unsigned RS_T;
    int unsigned CAPTURE_GROUPS;
    int unsigned LBIST_SEEDS;
    int unsigned FLUSH_VERIFY;
    int unsigned GRANT_IDLE_LOG2;
    int unsigned SHIFT_DIV;
    int unsigned ATTEMPT_SLOTS;
    int unsigned LIFETIME_FAIL_LIMIT;
    int unsigned POWER_FAIL_LIMIT;
    int unsigned NUM_MEMS;
    int unsigned SPARE_ROWS;
    int unsigned MBIST_BUS_STAGES;
    logic [MAX_MEMS-1:0][MBIST_ADDR_BITS_WIDTH-1:0] MEM_ADDR_BITS;
    int unsigned PUF_REPEAT;
    int unsigned NUM_CORES;
  } cfg_t;

  localparam cfg_t CFG_DEFAULT = '{
      NUM_CHAINS: 256,
      NUM_CHANNELS: 8,
      MAX_CHAIN_LEN: 1024,
      RS_T: 4,
      CAPTURE_GROUPS: 4,
      LBIST_SEEDS: 16,
      FLUSH_VERIFY: 64,
      GRANT_IDLE_LOG2: 24,
      SHIFT_DIV: 4,
      ATTEMPT_SLOTS: 64,
      LIFETIME_FAIL_LIMIT: 16,
      POWER_FAIL_LIMIT: 3,
      NUM_MEMS: 4,
      SPARE_ROWS: 2,
      MBIST_BUS_STAGES: 1,
      MEM_ADDR_BITS: {5'd0, 5'd0, 5'd0, 5'd0, 5'd11, 5'd8, 5'd10, 5'd12},
      PUF_REPEAT: 11,
      NUM_CORES: 4
  };

  // fixed widths
  localparam int unsigned IR_WIDTH = 8;
  localparam int unsigned KEY_WIDTH = 128;
  localparam int unsigned BLOCK_WIDTH = 128;
  localparam int unsigned NONCE_WIDTH = 128;
  localparam int unsigned TAG_WIDTH = 128;
  localparam int unsigned DEVICE_ID_WIDTH = 64;
  localparam int unsigned LEVEL_WIDTH = 3;
  localparam int unsigned SERIAL_WIDTH = 8;
  localparam int unsigned ENTROPY_WIDTH = 32;
  localparam int unsigned OTP_ADDR_WIDTH = 9;
  localparam int unsigned OTP_DATA_WIDTH = 32;
  localparam int unsigned OTP_MAX_OUTSTANDING = 4;
  localparam int unsigned CFG_ADDR_WIDTH = 8;
  localparam int unsigned CFG_DATA_WIDTH = 32;
  localparam int unsigned APB_ADDR_WIDTH = 12;
  localparam int unsigned APB_DATA_WIDTH = 32;
  localparam int unsigned RING_WIDTH = 64;
  localparam int unsigned MISR_WIDTH = 64;
  localparam int unsigned PRPG_WIDTH = 64;
  localparam int unsigned SEED_COUNT_WIDTH = 21;
  localparam int unsigned LBIST_SEEDS_WIDTH = 5;
  localparam int unsigned LIFETIME_FAILS_WIDTH = 5;
  localparam int unsigned RECORD_DATA_BYTES = 32;
  localparam int unsigned STATUS_WIDTH = 64;
  localparam int unsigned GF_WIDTH = 8;
  localparam int unsigned RS_CHIEN_POSITIONS = 8;
  localparam int unsigned MEM_ADDR_WIDTH = 16;
  localparam int unsigned MEM_ROW_WIDTH = 14;
  localparam int unsigned MEM_BIT_INDEX_WIDTH = 6;
  localparam int unsigned MBIST_ELEMENTS = 8;
  localparam int unsigned MBIST_ELEMENT_OPS = 6;
  localparam int unsigned MBIST_LOG_ENTRIES = 8;
  localparam int unsigned MBIST_FAIL_COUNT_WIDTH = 16;
  localparam int unsigned REPAIR_SLOTS = 4;
  localparam int unsigned REPAIR_SLOT_WORDS = 16;
  localparam int unsigned REPAIR_SEAL_THRESHOLD = 24;
  localparam int unsigned REPAIR_ENTRY_WIDTH = 16;
  localparam int unsigned PUF_ADDR_WIDTH = 7;
  localparam int unsigned PUF_DATA_WIDTH = 32;
  localparam int unsigned PUF_WORDS = 128;
  localparam int unsigned PUF_MAX_OUTSTANDING = 4;
  localparam int unsigned PUF_SLOTS = 2;
  localparam int unsigned PUF_SLOT_WORDS = 128;
  localparam int unsigned PUF_CHECK_WORDS = 4;
  localparam int unsigned PUF_SEAL_THRESHOLD = 24;
  localparam int unsigned PUF_SECRET_WIDTH = 256;
  localparam int unsigned PUF_SECRET_WORDS = PUF_SECRET_WIDTH / ENTROPY_WIDTH;
  localparam int unsigned PUF_REPEAT_MAX = 11;
  localparam int unsigned PUF_VOTE_WIDTH = 4;
  localparam int unsigned PUF_CORRECTED_WIDTH = 4;
  localparam int unsigned PUF_SLOT_INDEX_WIDTH = 1;

  // configuration banks, each with its own writer
  localparam int unsigned CFG_BANKS = 2;
  localparam int unsigned BANK_TAP = 0;
  localparam int unsigned BANK_CPU = 1;

  // fields of the MODE, SCAN and TIMING words
  localparam int unsigned FLUSH_SLOW_BIT = 3;
  localparam int unsigned STAGGER_BIT = 4;
  localparam int unsigned CHAIN_LENGTH_LSB = 0;
  localparam int unsigned CHAIN_LENGTH_WIDTH = 13;
  localparam int unsigned FILL_LSB = 16;
  localparam int unsigned FILL_WIDTH = 8;
  localparam int unsigned DEAD_CYCLES_LSB = 0;
  localparam int unsigned DEAD_CYCLES_WIDTH = 4;
  localparam int unsigned GROUP_GAP_LSB = 8;
  localparam int unsigned GROUP_GAP_WIDTH = 4;
  localparam int unsigned QUIESCE_LIMIT_LSB = 16;
  localparam int unsigned QUIESCE_LIMIT_WIDTH = 8;

  // fields of the power words and the skip masks in the count words
  localparam int unsigned EDGE_SLOT_WIDTH = 3;
  localparam int unsigned WEIGHT_WIDTH = 8;
  localparam int unsigned BUDGET_WIDTH = 11;
  localparam int unsigned SKIP_LSB = 24;
  localparam int unsigned WEIGHTS_PER_WORD = 4;

  // fields of the status and result words
  localparam int unsigned POWER_FAILS_WIDTH = 4;
  localparam int unsigned FIRST_FAIL_WIDTH = 4;

  // fields of the memory BIST words
  localparam int unsigned MBIST_BACKGROUNDS = 4;
  localparam int unsigned MBIST_ELEMENT_COUNT_WIDTH = 4;
  localparam int unsigned MBIST_OP_COUNT_WIDTH = 3;
  localparam int unsigned MBIST_LOG_COUNT_LSB = 8;
  localparam int unsigned MBIST_LOG_COUNT_WIDTH = 4;
  localparam int unsigned MBIST_MEMORY_INDEX_WIDTH = 3;
  localparam int unsigned MBIST_ELEMENT_INDEX_WIDTH = 3;
  localparam int unsigned MBIST_OP_INDEX_WIDTH = 3;
  localparam int unsigned MBIST_ROUND_WIDTH = 2;
  localparam int unsigned REPAIR_SLOT_INDEX_WIDTH = 2;
  localparam int unsigned MBIST_BACKGROUND_INDEX_WIDTH = 2;
  localparam int unsigned REPAIR_SLOT_BUFFERS = 2;

  // derived sizes
  function automatic int unsigned chain_len_width(cfg_t cfg);
    return $clog2(cfg.MAX_CHAIN_LEN + 1);
  endfunction

  function automatic int unsigned chains_per_channel(cfg_t cfg);
    return cfg.NUM_CHAINS / cfg.NUM_CHANNELS;
  endfunction

  function automatic int unsigned flush_length(cfg_t cfg);
    return cfg.MAX_CHAIN_LEN + cfg.FLUSH_VERIFY;
  endfunction

  function automatic int unsigned record_bytes(cfg_t cfg);
    return RECORD_DATA_BYTES + 2 * cfg.RS_T;
  endfunction

  // set bits of an OTP word, as the seal rules count them
  localparam int unsigned WORD_ONES_WIDTH = $clog2(OTP_DATA_WIDTH + 1);

  function automatic logic [WORD_ONES_WIDTH-1:0] word_ones(logic [OTP_DATA_WIDTH-1:0] word);
    logic [WORD_ONES_WIDTH-1:0] count;
    count = '0;
    for (int unsigned b = 0; b < OTP_DATA_WIDTH; b++) begin
      count = count + WORD_ONES_WIDTH'(word[b]);
    end
    return count;
  endfunction

  function automatic int unsigned record_words(cfg_t cfg);
    return (record_bytes(cfg) + 3) / 4;
  endfunction

  // code words of a PUF record, each held R times in a PUF slot
  function automatic int unsigned puf_helper_words(cfg_t cfg);
    return cfg.PUF_REPEAT * record_words(cfg);
  endfunction

  function automatic int unsigned butterfly_stages(cfg_t cfg);
    return $clog2(cfg.NUM_CHAINS);
  endfunction

  function automatic int unsigned butterfly_bits(cfg_t cfg);
    return (cfg.NUM_CHAINS / 2) * butterfly_stages(cfg);
  endfunction

  function automatic int unsigned mask_words(cfg_t cfg);
    return (cfg.NUM_CHAINS + 31) / 32;
  endfunction

  // command at the port to its fail return at the port
  function automatic int unsigned mbist_fail_latency(cfg_t cfg);
    return 2 * cfg.MBIST_BUS_STAGES + 2;
  endfunction

  // command at the port to repair status final at the port
  function automatic int unsigned mbist_settle_latency(cfg_t cfg);
    return 2 * cfg.MBIST_BUS_STAGES + 6;
  endfunction

  function automatic int unsigned repair_entries(cfg_t cfg);
    return cfg.NUM_MEMS * cfg.SPARE_ROWS;
  endfunction

  function automatic int unsigned repair_chain_length(cfg_t cfg);
    return repair_entries(cfg) * REPAIR_ENTRY_WIDTH;
  endfunction

  // words of the largest memory among the selected ones, as an address width
  function automatic logic [MBIST_ADDR_BITS_WIDTH-1:0] mbist_addr_bits(cfg_t cfg,
                                                                       logic [MAX_MEMS-1:0] select);
    logic [MBIST_ADDR_BITS_WIDTH-1:0] bits;
    bits = '0;
    for (int unsigned m = 0; m < MAX_MEMS; m++) begin
      if (m < cfg.NUM_MEMS && select[m] && cfg.MEM_ADDR_BITS[m] > bits) bits = cfg.MEM_ADDR_BITS[m];
    end
    return bits;
  endfunction

  // x^64 + x^4 + x^3 + x + 1, shared by the ring generator, PRPG and MISR
  localparam logic [RING_WIDTH-1:0] RING_POLY = 64'h0000_0000_0000_001B;

  // RS field polynomial x^8 + x^4 + x^3 + x^2 + 1
  localparam logic [GF_WIDTH:0] GF_POLY = 9'h11D;

  localparam logic [31:0] IDCODE_VALUE = 32'h1BF5_1001;

  // TAP instructions
  localparam logic [IR_WIDTH-1:0] IR_IDCODE = 8'h01;
  localparam logic [IR_WIDTH-1:0] IR_CHALLENGE = 8'h10;
  localparam logic [IR_WIDTH-1:0] IR_RESPONSE = 8'h11;
  localparam logic [IR_WIDTH-1:0] IR_STATUS = 8'h12;
  localparam logic [IR_WIDTH-1:0] IR_CONFIG = 8'h13;
  localparam logic [IR_WIDTH-1:0] IR_BYPASS = 8'hFF;

  localparam int unsigned CHALLENGE_DR_WIDTH = 208;
  localparam int unsigned RESPONSE_DR_WIDTH = 128;
  localparam int unsigned CONFIG_DR_WIDTH = 42;

  // OTP word map
  localparam logic [OTP_ADDR_WIDTH-1:0] OTP_TEST_KEY_BASE = 9'h000;
  localparam logic [OTP_ADDR_WIDTH-1:0] OTP_SCAN_KEY_BASE = 9'h010;
  localparam logic [OTP_ADDR_WIDTH-1:0] OTP_DEVICE_BASE = 9'h020;
  localparam logic [OTP_ADDR_WIDTH-1:0] OTP_ATTEMPT_LOG_BASE = 9'h030;
  localparam logic [OTP_ADDR_WIDTH-1:0] OTP_LC_ADVANCE = 9'h038;
  localparam logic [OTP_ADDR_WIDTH-1:0] OTP_PERMANENT_LOCK = 9'h039;
  localparam logic [OTP_ADDR_WIDTH-1:0] OTP_REPAIR_BASE = 9'h040;
  localparam logic [OTP_ADDR_WIDTH-1:0] OTP_REPAIR_LAST = 9'h07F;
  localparam logic [OTP_ADDR_WIDTH-1:0] OTP_PUF_BASE = 9'h100;
  localparam logic [OTP_ADDR_WIDTH-1:0] OTP_PUF_LAST = 9'h1FF;

  // configuration bank word map, shared by the TAP bank and the CPU bank
  localparam logic [CFG_ADDR_WIDTH-1:0] CFG_MODE = 8'h00;
  localparam logic [CFG_ADDR_WIDTH-1:0] CFG_SCAN = 8'h01;
  localparam logic [CFG_ADDR_WIDTH-1:0] CFG_TIMING = 8'h02;
  localparam logic [CFG_ADDR_WIDTH-1:0] CFG_LBIST = 8'h03;
  localparam logic [CFG_ADDR_WIDTH-1:0] CFG_MBIST = 8'h04;
  localparam logic [CFG_ADDR_WIDTH-1:0] CFG_WRAPPER = 8'h05;
  localparam logic [CFG_ADDR_WIDTH-1:0] CFG_WEIGHT_BASE = 8'h06;
  localparam logic [CFG_ADDR_WIDTH-1:0] CFG_ELEMENT_BASE = 8'h08;
  localparam logic [CFG_ADDR_WIDTH-1:0] CFG_SEED_BASE = 8'h10;
  localparam logic [CFG_ADDR_WIDTH-1:0] CFG_COUNT_BASE = 8'h30;
  localparam logic [CFG_ADDR_WIDTH-1:0] CFG_SIGNATURE_BASE = 8'h40;
  localparam logic [CFG_ADDR_WIDTH-1:0] CFG_LBIST_MASK_BASE = 8'h60;
  localparam logic [CFG_ADDR_WIDTH-1:0] CFG_SLOTS = 8'h70;
  localparam logic [CFG_ADDR_WIDTH-1:0] CFG_BUDGET = 8'h71;
  localparam logic [CFG_ADDR_WIDTH-1:0] CFG_BANK_END = 8'h72;
  localparam logic [CFG_ADDR_WIDTH-1:0] CFG_MBIST_RESULT = 8'hC0;
  localparam logic [CFG_ADDR_WIDTH-1:0] CFG_MBIST_OUTCOME = 8'hC1;
  localparam logic [CFG_ADDR_WIDTH-1:0] CFG_MBIST_FAIL_COUNT = 8'hC2;
  localparam logic [CFG_ADDR_WIDTH-1:0] CFG_REPAIR_STATUS = 8'hC3;
  localparam logic [CFG_ADDR_WIDTH-1:0] CFG_PUF_STATUS = 8'hC4;
  localparam logic [CFG_ADDR_WIDTH-1:0] CFG_WRAPPER_STATUS = 8'hC5;
  localparam logic [CFG_ADDR_WIDTH-1:0] CFG_LBIST_CORES = 8'hC6;
  localparam logic [CFG_ADDR_WIDTH-1:0] CFG_FAIL_LOG_BASE = 8'hD0;
  localparam logic [CFG_ADDR_WIDTH-1:0] CFG_CHECK_VECTOR_BASE = 8'hE0;

  // apb register map
  localparam logic [APB_ADDR_WIDTH-1:0] APB_ID = 12'h000;
  localparam logic [APB_ADDR_WIDTH-1:0] APB_STATUS_LO = 12'h004;
  localparam logic [APB_ADDR_WIDTH-1:0] APB_STATUS_HI = 12'h008;
  localparam logic [APB_ADDR_WIDTH-1:0] APB_COMMAND = 12'h00C;
  localparam logic [APB_ADDR_WIDTH-1:0] APB_IRQ_STATUS = 12'h010;
  localparam logic [APB_ADDR_WIDTH-1:0] APB_IRQ_ENABLE = 12'h014;
  localparam logic [APB_ADDR_WIDTH-1:0] APB_RESULT = 12'h018;
  localparam logic [APB_ADDR_WIDTH-1:0] APB_LC_ADVANCE = 12'h01C;
  localparam logic [APB_ADDR_WIDTH-1:0] APB_FAULT = 12'h020;
  localparam logic [APB_ADDR_WIDTH-1:0] APB_PUF_STATUS = 12'h024;
  localparam logic [APB_ADDR_WIDTH-1:0] APB_WRAPPER_STATUS = 12'h028;
  localparam logic [APB_ADDR_WIDTH-1:0] APB_BANK_BASE = 12'h400;

  // configuration reset values
  localparam int unsigned DEFAULT_FILL = 12;
  localparam int unsigned DEFAULT_DEAD_CYCLES = 4;
  localparam int unsigned DEFAULT_GROUP_GAP = 2;
  localparam int unsigned DEFAULT_QUIESCE_LIMIT = 64;

  typedef enum logic [2:0] {
    MODE_MISSION = 3'd0,
    MODE_LOCKED = 3'd1,
    MODE_LBIST = 3'd2,
    MODE_COMPRESSED = 3'd3,
    MODE_FULL = 3'd4,
    MODE_MBIST = 3'd5,
    MODE_ENROLL = 3'd6
  } mode_e;

  typedef enum logic [1:0] {
    LC_MANUFACTURING = 2'd0,
    LC_PERSONALIZED = 2'd1,
    LC_FIELD = 2'd2,
    LC_RETURNED = 2'd3
  } lifecycle_e;

  typedef enum logic [1:0] {
    OWNER_NONE = 2'd0,
    OWNER_TAP  = 2'd1,
    OWNER_CPU  = 2'd2
  } owner_e;

  typedef enum logic [LEVEL_WIDTH-1:0] {
    LEVEL_NONE = 3'd0,
    LEVEL_LBIST = 3'd1,
    LEVEL_COMPRESSED = 3'd2,
    LEVEL_FULL = 3'd3,
    LEVEL_ADVANCE = 3'd7
  } level_e;

  typedef enum logic [2:0] {
    REFUSE_NONE = 3'd0,
    REFUSE_LOCKED = 3'd1,
    REFUSE_NOT_ALLOWED = 3'd2,
    REFUSE_OWNED = 3'd3,
    REFUSE_LOG_FULL = 3'd4,
    REFUSE_NO_GRANT = 3'd5,
    REFUSE_BUSY = 3'd6,
    REFUSE_BANK_LOCKED = 3'd7
  } refusal_e;

  typedef enum logic [2:0] {
    PHASE_IDLE = 3'd0,
    PHASE_MASK = 3'd1,
    PHASE_FILL = 3'd2,
    PHASE_SHIFT = 3'd3,
    PHASE_CAPTURE = 3'd4
  } phase_e;

  typedef enum logic [1:0] {
    KEY_TEST = 2'd0,
    KEY_SCAN = 2'd1,
    KEY_SESSION = 2'd2,
    KEY_PUF = 2'd3
  } key_select_e;

  // TAP to system commands
  typedef enum logic [2:0] {
    TAP_OP_CHALLENGE = 3'd0,
    TAP_OP_RESPONSE = 3'd1,
    TAP_OP_CFG_READ = 3'd2,
    TAP_OP_CFG_WRITE = 3'd3,
    TAP_OP_ABORT = 3'd4,
    TAP_OP_APPLY = 3'd5
  } tap_op_e;

  typedef struct packed {
    tap_op_e op;
    level_e level;
    logic [CFG_ADDR_WIDTH-1:0] addr;
    logic [TAG_WIDTH-1:0] data;
  } tap_cmd_t;

  // status word, identical in the TAP STATUS register and over APB
  typedef struct packed {
    logic wrapper_config_error;
    logic wrapper_check_failed;
    logic wrapper_load_failed;
    logic puf_enrolling;
    logic puf_key_loaded;
    logic puf_fault;
    logic repair_fault;
    logic repair_programming;
    logic repair_dirty;
    logic mbist_config_error;
    logic mbist_pass;
    logic mbist_done;
    logic mbist_running;
    logic lbist_config_error;
    logic [FIRST_FAIL_WIDTH-1:0] lbist_first_fail;
    logic lbist_pass;
    logic lbist_done;
    logic lbist_running;
    logic lc_advanced;
    logic check_failed_chains;
    logic cfg_write_refused;
    logic overrun;
    logic dropped;
    refusal_e refusal;
    logic [LIFETIME_FAILS_WIDTH-1:0] lifetime_fails;
    logic [POWER_FAILS_WIDTH-1:0] power_fails;
    lifecycle_e lifecycle;
    level_e level;
    owner_e owner;
    mode_e mode;
    logic quiesce_timeout;
    logic cpu_bank_locked;
    logic tap_bank_locked;
    logic core_held;
    logic transition_failed;
    logic transition_busy;
    logic granted;
    logic nonce_pending;
    logic entropy_alarm;
    logic log_full;
    logic lock_permanent;
    logic lock_power;
    logic keystore_error;
    logic alarm;
    logic boot_busy;
    logic sys_ready;
  } status_t;

  // apb register fields
  localparam int unsigned APB_LC_CODE_WIDTH = 2;

  typedef struct packed {
    logic abort_session;
    logic run;
  } apb_command_t;

  typedef struct packed {
    logic abort_done;
    logic alarm;
    logic error;
    logic done;
  } apb_irq_t;

  typedef struct packed {
    logic [31:24] reserved_high;
    logic [MAX_CORES-1:0] fail_cores;
    logic [15:12] reserved;
    logic budget_error;
    refusal_e run_refusal;
    logic [FIRST_FAIL_WIDTH-1:0] first_fail;
    logic config_error;
    logic running;
    logic pass;
    logic done;
  } apb_result_t;

  typedef struct packed {
    logic wrapper;
    logic puf;
    logic repair;
    logic quiesce_timeout;
    logic flush_check;
    logic entropy;
    logic otp;
    logic keystore;
  } apb_fault_t;

  // lbist results, shown in STATUS and RESULT
  typedef struct packed {
    logic running;
    logic done;
    logic pass;
    logic [FIRST_FAIL_WIDTH-1:0] first_fail;
    logic config_error;
    logic budget_error;
    logic [MAX_CORES-1:0] fail_cores;
  } lbist_status_t;

  // the word LBIST_CORES
  typedef struct packed {
    logic [31:9] reserved;
    logic budget_error;
    logic [MAX_CORES-1:0] fail_cores;
  } lbist_cores_t;

  // system to TAP snapshot
  typedef struct packed {
    status_t status;
    logic [NONCE_WIDTH-1:0] nonce;
    logic [DEVICE_ID_WIDTH-1:0] device_id;
    level_e nonce_level;
    logic [SERIAL_WIDTH-1:0] nonce_serial;
    logic nonce_valid;
    logic [CFG_ADDR_WIDTH-1:0] cfg_read_addr;
    logic [CFG_DATA_WIDTH-1:0] cfg_read_data;
    logic cfg_read_valid;
  } tap_snapshot_t;

  // control hub to authenticator
  typedef enum logic [1:0] {
    AUTH_OP_CHALLENGE = 2'd0,
    AUTH_OP_RESPONSE = 2'd1,
    AUTH_OP_KILL_NONCE = 2'd2,
    AUTH_OP_ADVANCE = 2'd3
  } auth_op_e;

  typedef struct packed {
    auth_op_e op;
    level_e level;
    logic [TAG_WIDTH-1:0] response;
  } auth_req_t;

  typedef enum logic [1:0] {
    AUTH_RESULT_FAIL = 2'd0,
    AUTH_RESULT_GRANT = 2'd1,
    AUTH_RESULT_ADVANCED = 2'd2,
    AUTH_RESULT_REFUSED = 2'd3
  } auth_result_e;

  typedef struct packed {
    auth_result_e result;
    level_e level;
    refusal_e refusal;
  } auth_rsp_t;

  typedef struct packed {
    logic busy;
    logic nonce_pending;
    logic nonce_valid;
    logic [NONCE_WIDTH-1:0] nonce;
    level_e nonce_level;
    logic [SERIAL_WIDTH-1:0] nonce_serial;
    logic lock_power;
    logic lock_permanent;
    logic log_full;
    logic entropy_alarm;
    logic otp_error;
    logic [POWER_FAILS_WIDTH-1:0] power_fails;
    logic [LIFETIME_FAILS_WIDTH-1:0] lifetime_fails;
  } auth_status_t;

  // key store results
  typedef struct packed {
    logic done;
    logic error;
    logic [DEVICE_ID_WIDTH-1:0] device_id;
    lifecycle_e lifecycle;
  } keystore_status_t;

  // CMAC requests
  typedef enum logic [1:0] {
    CMAC_MSG_RESPONSE = 2'd0,
    CMAC_MSG_SESSION = 2'd1,
    CMAC_MSG_DEVICE_KEY = 2'd2,
    CMAC_MSG_KEY_CHECK = 2'd3
  } cmac_msg_e;

  typedef struct packed {
    cmac_msg_e msg;
    logic [NONCE_WIDTH-1:0] nonce;
    logic [DEVICE_ID_WIDTH-1:0] device_id;
    level_e level;
  } cmac_req_t;

  typedef struct packed {
    cmac_msg_e msg;
    logic [TAG_WIDTH-1:0] tag;
  } cmac_rsp_t;

  // AES engine client port
  typedef struct packed {
    key_select_e key_select;
    logic [BLOCK_WIDTH-1:0] block;
  } aes_req_t;

  typedef struct packed {logic [BLOCK_WIDTH-1:0] block;} aes_rsp_t;

  // OTP client port
  typedef struct packed {
    logic write;
    logic [OTP_ADDR_WIDTH-1:0] addr;
    logic [OTP_DATA_WIDTH-1:0] wdata;
  } otp_req_t;

  typedef struct packed {
    logic [OTP_DATA_WIDTH-1:0] rdata;
    logic error;
  } otp_rsp_t;

  // control hub to transition sequencer
  typedef enum logic [1:0] {
    TRANS_ENTER = 2'd0,
    TRANS_EXIT  = 2'd1,
    TRANS_ABORT = 2'd2
  } trans_kind_e;

  typedef struct packed {
    trans_kind_e kind;
    owner_e owner;
    level_e level;
  } trans_req_t;

  typedef enum logic [2:0] {
    TRANS_OPENED = 3'd0,
    TRANS_MISSION = 3'd1,
    TRANS_REFUSED = 3'd2,
    TRANS_CHECK_FAILED = 3'd3,
    TRANS_QUIESCE_TIMEOUT = 3'd4,
    TRANS_TABLE_REFUSED = 3'd5,
    TRANS_WRAPPER_REFUSED = 3'd6,
    TRANS_WRAPPER_FAILED = 3'd7
  } trans_result_e;

  // A refused commit names its cause here as well, because a failed WIR check on the way back to
  // mission replaces the result.
  typedef enum logic [1:0] {
    COMMIT_NOT_REFUSED = 2'd0,
    COMMIT_MODE_REFUSED = 2'd1,
    COMMIT_TABLE_REFUSED = 2'd2,
    COMMIT_CODES_REFUSED = 2'd3
  } commit_refusal_e;

  function automatic commit_refusal_e commit_refusal(trans_result_e result);
    case (result)
      TRANS_REFUSED: return COMMIT_MODE_REFUSED;
      TRANS_TABLE_REFUSED: return COMMIT_TABLE_REFUSED;
      TRANS_WRAPPER_REFUSED: return COMMIT_CODES_REFUSED;
      default: return COMMIT_NOT_REFUSED;
    endcase
  endfunction

  typedef struct packed {
    trans_result_e result;
    commit_refusal_e refusal;
    mode_e mode;
  } trans_rsp_t;

  // mode controller to scheduler, every field a one-cycle pulse
  typedef struct packed {
    logic accepted;
    logic refused;
    refusal_e refusal;
    logic finished;
    trans_result_e result;
    logic released;
    logic abort_done;
  } cpu_rsp_t;

  // wrapper instructions, one WIR code per core, core 0 in the low bits
  typedef enum logic [WIR_WIDTH-1:0] {
    WS_BYPASS = 3'd0,
    WP_INTEST = 3'd1,
    WP_EXTEST = 3'd2,
    WS_SAFE   = 3'd3
  } wir_code_e;

  typedef logic [MAX_CORES-1:0][WIR_WIDTH-1:0] wir_codes_t;

  // wrapper port controller requests from the transition sequencer
  typedef enum logic {
    WSP_OP_CHECK = 1'b0,
    WSP_OP_LOAD  = 1'b1
  } wsp_op_e;

  typedef struct packed {
    wsp_op_e op;
    wir_codes_t codes;
  } wsp_req_t;

  // cores whose read-back bits mismatched
  typedef struct packed {
    logic pass;
    logic [MAX_CORES-1:0] cores;
  } wsp_rsp_t;

  // the word WRAPPER_STATUS
  typedef struct packed {
    logic [31:19] reserved;
    logic flush_override;
    logic check_failed;
    logic load_failed;
    logic [MAX_CORES-1:0] check_cores;
    logic [MAX_CORES-1:0] load_cores;
  } wrapper_status_t;

  function automatic int unsigned wir_chain_length(cfg_t cfg);
    return WIR_WIDTH * cfg.NUM_CORES;
  endfunction

  // reset value of the WRAPPER word: WP_INTEST for every core of the configuration
  function automatic wir_codes_t wir_codes_reset(cfg_t cfg);
    wir_codes_t codes;
    codes = '0;
    for (int unsigned k = 0; k < MAX_CORES; k++) begin
      if (k < cfg.NUM_CORES) codes[k] = WP_INTEST;
    end
    return codes;
  endfunction

  // a session that runs patterns needs a test instruction in every core, and LBIST no WP_EXTEST
  function automatic logic wir_codes_ok(cfg_t cfg, mode_e mode, wir_codes_t codes);
    logic ok;
    ok = 1'b1;
    if (mode inside {MODE_LBIST, MODE_COMPRESSED, MODE_FULL}) begin
      for (int unsigned k = 0; k < MAX_CORES; k++) begin
        if (k < cfg.NUM_CORES && !(codes[k] inside {WP_INTEST, WP_EXTEST, WS_SAFE})) ok = 1'b0;
        // input cells in WP_EXTEST would capture terminals driven from outside every wrapper
        if (k < cfg.NUM_CORES && mode == MODE_LBIST && codes[k] == WP_EXTEST) ok = 1'b0;
      end
    end
    return ok;
  endfunction

  typedef logic [QUIESCE_LIMIT_WIDTH-1:0] quiesce_limit_t;

  typedef logic [MAX_CORES-1:0][EDGE_SLOT_WIDTH-1:0] core_slots_t;
  typedef logic [MAX_CORES-1:0][WEIGHT_WIDTH-1:0] core_weights_t;

  // the shift edge of a core under stagger, counted from the tick's first edge
  function automatic logic [EDGE_SLOT_WIDTH-1:0] core_edge(cfg_t cfg, logic [EDGE_SLOT_WIDTH-1:0] slot);
    return slot >= EDGE_SLOT_WIDTH'(cfg.SHIFT_DIV - 1) ? EDGE_SLOT_WIDTH'(cfg.SHIFT_DIV - 1) : slot;
  endfunction

  // reset value of the SLOTS word: core k on edge k mod SHIFT_DIV
  function automatic core_slots_t core_slots_reset(cfg_t cfg);
    core_slots_t slots;
    slots = '0;
    for (int unsigned k = 0; k < MAX_CORES; k++) begin
      if (k < cfg.NUM_CORES) slots[k] = EDGE_SLOT_WIDTH'(k % cfg.SHIFT_DIV);
    end
    return slots;
  endfunction

  // active scan settings, committed from the owner's bank
  typedef struct packed {
    mode_e mode;
    logic flush_slow;
    logic stagger;
    logic flush_stagger;
    core_slots_t slots;
    core_weights_t weights;
    logic [BUDGET_WIDTH-1:0] budget;
    logic [CHAIN_LENGTH_WIDTH-1:0] chain_length;
    logic [FILL_WIDTH-1:0] fill;
    logic [DEAD_CYCLES_WIDTH-1:0] dead_cycles;
    logic [GROUP_GAP_WIDTH-1:0] group_gap;
    quiesce_limit_t quiesce_limit;
    logic [LBIST_SEEDS_WIDTH-1:0] lbist_seeds;
    wir_codes_t wir_codes;
  } scan_cfg_t;

  // transition sequencer to scan datapath, one cycle at a time
  typedef struct packed {
    mode_e mode;
    logic  open;
    logic  run;
    logic  stop;
    logic  scan_enable;
    logic  flush_shift;
    logic  flush_check;
    logic  flush_clear;
    logic  hold;
    logic  stagger;
    core_slots_t slots;
  } scan_ctrl_t;

  typedef struct packed {
    logic   at_boundary;
    logic   idle;
    phase_e phase;
  } scan_stat_t;

  // lbist controller to capture sequencer, for the next pattern
  typedef struct packed {
    logic go;
    logic unload;
    logic [MAX_CORES-1:0] cores;
  } lbist_ctrl_t;

  // scan path to lbist controller: start at sequencer time, the rest at the
  // fold stage, where chain_out holds the bits before the shift
  typedef struct packed {
    logic start;
    logic shift;
    logic unload;
    logic seed_end;
  } lbist_tick_t;

  // memory test bus, broadcast from the block to every collar
  typedef enum logic [1:0] {
    MBIST_NOP   = 2'd0,
    MBIST_WRITE = 2'd1,
    MBIST_READ  = 2'd2
  } mbist_op_e;

  typedef enum logic [1:0] {
    BG_SOLID = 2'd0,
    BG_CHECKER = 2'd1,
    BG_ROW_STRIPE = 2'd2,
    BG_COLUMN_STRIPE = 2'd3
  } mbist_background_e;

  // how the analysis table of a collar treats a read fail
  typedef enum logic [1:0] {
    RUN_PLAIN = 2'd0,
    RUN_ANALYSIS = 2'd1,
    RUN_VERIFY = 2'd2
  } mbist_run_e;

  typedef enum logic [2:0] {
    STEP_NONE   = 3'd0,
    STEP_LOAD   = 3'd1,
    STEP_APPLY  = 3'd2,
    STEP_COMMIT = 3'd3,
    STEP_REVERT = 3'd4
  } mbist_step_e;

  typedef struct packed {
    logic [MAX_MEMS-1:0] select;
    mbist_op_e op;
    logic [MEM_ADDR_WIDTH-1:0] addr;
    mbist_background_e background;
    logic invert;
    mbist_run_e run;
    mbist_step_e step;
    logic [MAX_MEMS-1:0] step_mask;
    logic chain_capture;
    logic chain_shift;
    logic chain_update;
    logic chain_si;
  } mbist_cmd_t;

  // collar to block, one per memory
  typedef struct packed {
    logic fail;
    logic multi;
    logic [MEM_BIT_INDEX_WIDTH-1:0] bit_index;
    logic unrepairable;
    logic spare_free;
    logic pending;
    logic verify_failed;
  } mbist_ret_t;

  // live repair register and repair chain entry
  typedef struct packed {
    logic valid;
    logic retired;
    logic [MEM_ROW_WIDTH-1:0] row;
  } repair_entry_t;

  typedef enum logic [1:0] {
    SPARE_FREE = 2'd0,
    SPARE_NEW = 2'd1,
    SPARE_COMMITTED = 2'd2,
    SPARE_RETIRED = 2'd3
  } spare_state_e;

  // programmed march element, one configuration word each
  typedef enum logic [1:0] {
    MARCH_W0 = 2'd0,
    MARCH_W1 = 2'd1,
    MARCH_R0 = 2'd2,
    MARCH_R1 = 2'd3
  } march_op_e;

  typedef struct packed {
    logic [31:16] reserved;
    march_op_e [MBIST_ELEMENT_OPS-1:0] ops;
    logic down;
    logic [MBIST_OP_COUNT_WIDTH-1:0] op_count;
  } mbist_element_t;

  typedef enum logic [1:0] {
    ALGO_MATS_PLUS = 2'd0,
    ALGO_MARCH_C_MINUS = 2'd1,
    ALGO_MARCH_SS = 2'd2,
    ALGO_PROGRAMMED = 2'd3
  } mbist_algorithm_e;

  // configuration word MBIST
  typedef struct packed {
    logic [31:28] reserved_high;
    logic [MBIST_ELEMENT_COUNT_WIDTH-1:0] element_count;
    logic [23:18] reserved;
    logic program_enable;
    logic repair_enable;
    logic [MAX_MEMS-1:0] memories;
    logic [MBIST_BACKGROUNDS-1:0] backgrounds;
    logic [3:2] reserved_low;
    mbist_algorithm_e algorithm;
  } mbist_cfg_t;

  typedef enum logic [1:0] {
    OUTCOME_NONE = 2'd0,
    OUTCOME_PASS = 2'd1,
    OUTCOME_REPAIRED = 2'd2,
    OUTCOME_FAIL = 2'd3
  } mbist_outcome_e;

  // results, shown in STATUS and the result words
  typedef struct packed {
    logic running;
    logic done;
    logic pass;
    logic config_error;
    mbist_outcome_e [MAX_MEMS-1:0] outcome;
    logic [MBIST_FAIL_COUNT_WIDTH-1:0] fail_count;
    logic [MBIST_LOG_COUNT_WIDTH-1:0] log_count;
  } mbist_status_t;

  // fail log entry, two words, the address word first
  typedef struct packed {
    logic [31:15] reserved_3;
    logic verify;
    logic [MBIST_ROUND_WIDTH-1:0] round;
    logic [11:9] reserved_2;
    logic multi;
    logic [7:6] reserved_1;
    logic [MEM_BIT_INDEX_WIDTH-1:0] bit_index;
    logic [31:30] reserved_0;
    mbist_background_e background;
    logic invert;
    logic [MBIST_OP_INDEX_WIDTH-1:0] operation;
    logic reserved_element;
    logic [MBIST_ELEMENT_INDEX_WIDTH-1:0] element;
    logic reserved_memory;
    logic [MBIST_MEMORY_INDEX_WIDTH-1:0] memory;
    logic [MEM_ADDR_WIDTH-1:0] addr;
  } mbist_log_t;

  typedef enum logic [2:0] {
    PROGRAM_NONE = 3'd0,
    PROGRAM_DONE = 3'd1,
    PROGRAM_NOTHING = 3'd2,
    PROGRAM_NO_SLOT = 3'd3,
    PROGRAM_MISMATCH = 3'd4,
    PROGRAM_OTP_ERROR = 3'd5,
    PROGRAM_REFUSED = 3'd6,
    PROGRAM_ABORTED = 3'd7
  } program_status_e;

  typedef enum logic [1:0] {
    SLOT_BLANK  = 2'd0,
    SLOT_SEALED = 2'd1,
    SLOT_TORN   = 2'd2
  } slot_state_e;

  // repair controller status, the word REPAIR_STATUS
  typedef struct packed {
    logic [31:24] reserved_high;
    slot_state_e [REPAIR_SLOTS-1:0] slots;
    logic [15:10] reserved;
    logic [REPAIR_SLOT_INDEX_WIDTH-1:0] boot_slot;
    logic boot_loaded;
    logic fault;
    logic programming;
    logic dirty;
    logic reserved_low;
    program_status_e program_status;
  } repair_status_t;

  // device key conditioning, K = CMAC(0, 0x01 || label || s)
  localparam logic [7:0] PUF_DOMAIN_BYTE = 8'h01;
  localparam logic [119:0] PUF_LABEL = "BFS PUF DEVKEY1";

  // PUF macro port, read only
  typedef struct packed {logic [PUF_ADDR_WIDTH-1:0] addr;} puf_req_t;

  typedef struct packed {logic [PUF_DATA_WIDTH-1:0] data;} puf_rsp_t;

  typedef enum logic [3:0] {
    ENROLL_NONE = 4'd0,
    ENROLL_DONE = 4'd1,
    ENROLL_ALREADY = 4'd2,
    ENROLL_NO_SLOT = 4'd3,
    ENROLL_REFUSED = 4'd4,
    ENROLL_MISMATCH = 4'd5,
    ENROLL_OTP_ERROR = 4'd6,
    ENROLL_ENTROPY = 4'd7,
    ENROLL_SEAL_ISSUED = 4'd8,
    ENROLL_UNSTABLE = 4'd9,
    ENROLL_ABORTED = 4'd10
  } enroll_status_e;

  typedef enum logic [2:0] {
    PUF_PENDING = 3'd0,
    PUF_NOT_ENROLLED = 3'd1,
    PUF_KEY_LOADED = 3'd2,
    PUF_UNCORRECTABLE = 3'd3,
    PUF_CHECK_MISMATCH = 3'd4,
    PUF_TWO_SEALED = 3'd5,
    PUF_RETURNED = 3'd6,
    PUF_OTP_ERROR = 3'd7
  } puf_outcome_e;

  // the word PUF_STATUS
  typedef struct packed {
    logic [31:21] reserved_high;
    logic key_valid;
    logic [PUF_CORRECTED_WIDTH-1:0] corrected;
    logic [15:14] reserved;
    logic seal_issued;
    logic enrolling;
    slot_state_e [PUF_SLOTS-1:0] slots;
    enroll_status_e enroll_status;
    logic fault;
    puf_outcome_e outcome;
  } puf_status_t;

endpackage
