package bfs_pkg;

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
      POWER_FAIL_LIMIT: 3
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
  localparam int unsigned OTP_ADDR_WIDTH = 8;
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
  localparam int unsigned RECORD_DATA_BYTES = 32;
  localparam int unsigned STATUS_WIDTH = 64;
  localparam int unsigned GF_WIDTH = 8;
  localparam int unsigned RS_CHIEN_POSITIONS = 8;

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

  function automatic int unsigned record_words(cfg_t cfg);
    return (record_bytes(cfg) + 3) / 4;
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
  localparam logic [OTP_ADDR_WIDTH-1:0] OTP_TEST_KEY_BASE = 8'h00;
  localparam logic [OTP_ADDR_WIDTH-1:0] OTP_SCAN_KEY_BASE = 8'h10;
  localparam logic [OTP_ADDR_WIDTH-1:0] OTP_DEVICE_BASE = 8'h20;
  localparam logic [OTP_ADDR_WIDTH-1:0] OTP_ATTEMPT_LOG_BASE = 8'h30;
  localparam logic [OTP_ADDR_WIDTH-1:0] OTP_LC_ADVANCE = 8'h38;
  localparam logic [OTP_ADDR_WIDTH-1:0] OTP_PERMANENT_LOCK = 8'h39;

  // configuration bank word map, shared by the TAP bank and the CPU bank
  localparam logic [CFG_ADDR_WIDTH-1:0] CFG_MODE = 8'h00;
  localparam logic [CFG_ADDR_WIDTH-1:0] CFG_SCAN = 8'h01;
  localparam logic [CFG_ADDR_WIDTH-1:0] CFG_TIMING = 8'h02;
  localparam logic [CFG_ADDR_WIDTH-1:0] CFG_LBIST = 8'h03;
  localparam logic [CFG_ADDR_WIDTH-1:0] CFG_SEED_BASE = 8'h10;
  localparam logic [CFG_ADDR_WIDTH-1:0] CFG_COUNT_BASE = 8'h30;
  localparam logic [CFG_ADDR_WIDTH-1:0] CFG_SIGNATURE_BASE = 8'h40;
  localparam logic [CFG_ADDR_WIDTH-1:0] CFG_LBIST_MASK_BASE = 8'h60;
  localparam logic [CFG_ADDR_WIDTH-1:0] CFG_BANK_END = 8'h70;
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
    MODE_FULL = 3'd4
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
    KEY_SESSION = 2'd2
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
    logic [63:51] reserved;
    logic lbist_config_error;
    logic [3:0] lbist_first_fail;
    logic lbist_pass;
    logic lbist_done;
    logic lbist_running;
    logic lc_advanced;
    logic check_failed_chains;
    logic cfg_write_refused;
    logic overrun;
    logic dropped;
    refusal_e refusal;
    logic [4:0] lifetime_fails;
    logic [3:0] power_fails;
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
    logic [3:0] first_fail;
    logic config_error;
    logic running;
    logic pass;
    logic done;
  } apb_result_t;

  typedef struct packed {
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
    logic [3:0] first_fail;
    logic config_error;
  } lbist_status_t;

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
    logic [3:0] power_fails;
    logic [4:0] lifetime_fails;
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
    CMAC_MSG_SESSION  = 2'd1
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
    TRANS_TABLE_REFUSED = 3'd5
  } trans_result_e;

  typedef struct packed {
    trans_result_e result;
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

  // active scan settings, committed from the owner's bank
  typedef struct packed {
    mode_e mode;
    logic flush_slow;
    logic [12:0] chain_length;
    logic [7:0] fill;
    logic [3:0] dead_cycles;
    logic [3:0] group_gap;
    logic [7:0] quiesce_limit;
    logic [LBIST_SEEDS_WIDTH-1:0] lbist_seeds;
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
  } lbist_ctrl_t;

  // scan path to lbist controller: start at sequencer time, the rest at the
  // fold stage, where chain_out holds the bits before the shift
  typedef struct packed {
    logic start;
    logic shift;
    logic unload;
    logic seed_end;
  } lbist_tick_t;

endpackage
