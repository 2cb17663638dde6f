module regs_map_tb
  import bfs_pkg::*;
#(
    parameter int unsigned CORES = 4,
    parameter int unsigned SHIFT_DIV = 4
) (
    output logic [11:0] apb_addr            [12],
    output logic [63:0] status_probe        [46],
    output logic [ 7:0] cfg_addr            [23],
    output logic [ 2:0] mode_code           [ 7],
    output logic [ 1:0] algorithm_code      [ 4],
    output logic [ 1:0] march_code          [ 4],
    output logic [ 1:0] background_code     [ 4],
    output logic [ 1:0] outcome_code        [ 4],
    output logic [ 2:0] program_code        [ 8],
    output logic [ 1:0] slot_code           [ 3],
    output logic [ 1:0] lifecycle_code      [ 4],
    output logic [ 1:0] owner_code          [ 3],
    output logic [ 2:0] refusal_code        [ 8],
    output logic [ 2:0] puf_outcome_code    [ 8],
    output logic [ 3:0] enroll_code         [11],
    output logic [31:0] register_probe      [22],
    output logic [ 2:0] wir_code            [ 4],
    output logic [31:0] wrapper_probe       [ 5],
    output logic [31:0] wir_codes_probe     [ 2],
    output logic [31:0] lbist_cores_probe   [ 2],
    output logic [ 3:0] cores,
    output logic [ 3:0] shift_div,
    output logic [ 7:0] check_vector_base,
    output logic [31:0] lc_code_mask,
    // cpu bank, written and read back to find its field positions; write_tap writes the TAP bank
    input  logic        clk,
    input  logic        rst_n,
    input  logic        write_tap,
    input  logic        write_valid,
    input  logic [ 7:0] write_addr,
    input  logic [31:0] write_data,
    input  logic [ 3:0] write_strobe,
    input  logic [ 7:0] read_addr,
    output logic [31:0] read_data,
    output logic [31:0] cpu_wir_codes,
    // TAP read path, data one cycle after the address
    input  logic        read_bank,
    input  logic [ 7:0] tap_read_addr,
    output logic [31:0] tap_read_data,
    // transition control and what the active copy and the checks show
    input  logic [ 1:0] lock,
    input  logic        unlock,
    input  logic        commit,
    input  logic        commit_bank,
    output logic [ 1:0] locked,
    output logic [ 1:0] bank_flush_stagger,
    output logic [23:0] bank_slots          [ 2],
    output logic        budget_done,
    output logic        budget_summing,
    output logic        lbist_table_ok,
    output logic        lbist_budget_ok,
    output logic [ 7:0] active_skip         [16],
    output logic        active_stagger,
    output logic        active_flush_stagger,
    output logic [23:0] active_slots,
    output logic [63:0] active_weights,
    output logic [10:0] active_budget,
    input  logic [31:0] lbist_cores,
    // result words fed from one probe: 0 none, 1 memory BIST status, 2 repair status, 3 log entry 0,
    // 4 PUF status, 5 wrapper status
    input  logic [ 2:0] probe_kind,
    input  logic [ 3:0] probe_index
);

  function automatic cfg_t regs_cfg();
    cfg_t cfg;
    cfg = CFG_DEFAULT;
    cfg.NUM_CORES = CORES;
    cfg.SHIFT_DIV = SHIFT_DIV;
    return cfg;
  endfunction

  localparam cfg_t CFG = regs_cfg();

  assign cores = 4'(CORES);
  assign shift_div = 4'(SHIFT_DIV);

  status_t probe[46];

  assign apb_addr[0]  = APB_ID;
  assign apb_addr[1]  = APB_STATUS_LO;
  assign apb_addr[2]  = APB_STATUS_HI;
  assign apb_addr[3]  = APB_COMMAND;
  assign apb_addr[4]  = APB_IRQ_STATUS;
  assign apb_addr[5]  = APB_IRQ_ENABLE;
  assign apb_addr[6]  = APB_RESULT;
  assign apb_addr[7]  = APB_LC_ADVANCE;
  assign apb_addr[8]  = APB_FAULT;
  assign apb_addr[9]  = APB_BANK_BASE;
  assign apb_addr[10] = APB_PUF_STATUS;
  assign apb_addr[11] = APB_WRAPPER_STATUS;

  // one field set to all ones per probe word
  always_comb begin
    for (int i = 0; i < 46; i++) probe[i] = '0;
    probe[0].sys_ready = 1'b1;
    probe[1].boot_busy = 1'b1;
    probe[2].alarm = 1'b1;
    probe[3].keystore_error = 1'b1;
    probe[4].lock_power = 1'b1;
    probe[5].lock_permanent = 1'b1;
    probe[6].log_full = 1'b1;
    probe[7].entropy_alarm = 1'b1;
    probe[8].nonce_pending = 1'b1;
    probe[9].granted = 1'b1;
    probe[10].transition_busy = 1'b1;
    probe[11].transition_failed = 1'b1;
    probe[12].core_held = 1'b1;
    probe[13].tap_bank_locked = 1'b1;
    probe[14].cpu_bank_locked = 1'b1;
    probe[15].quiesce_timeout = 1'b1;
    probe[16].mode = mode_e'('1);
    probe[17].owner = owner_e'('1);
    probe[18].level = level_e'('1);
    probe[19].lifecycle = lifecycle_e'('1);
    probe[20].power_fails = '1;
    probe[21].lifetime_fails = '1;
    probe[22].refusal = refusal_e'('1);
    probe[23].dropped = 1'b1;
    probe[24].overrun = 1'b1;
    probe[25].cfg_write_refused = 1'b1;
    probe[26].check_failed_chains = 1'b1;
    probe[27].lc_advanced = 1'b1;
    probe[28].lbist_running = 1'b1;
    probe[29].lbist_done = 1'b1;
    probe[30].lbist_pass = 1'b1;
    probe[31].lbist_first_fail = '1;
    probe[32].lbist_config_error = 1'b1;
    probe[33].mbist_running = 1'b1;
    probe[34].mbist_done = 1'b1;
    probe[35].mbist_pass = 1'b1;
    probe[36].mbist_config_error = 1'b1;
    probe[37].repair_dirty = 1'b1;
    probe[38].repair_programming = 1'b1;
    probe[39].repair_fault = 1'b1;
    probe[40].puf_fault = 1'b1;
    probe[41].puf_key_loaded = 1'b1;
    probe[42].puf_enrolling = 1'b1;
    probe[43].wrapper_load_failed = 1'b1;
    probe[44].wrapper_check_failed = 1'b1;
    probe[45].wrapper_config_error = 1'b1;
    for (int i = 0; i < 46; i++) status_probe[i] = probe[i];
  end

  assign cfg_addr[0] = CFG_MODE;
  assign cfg_addr[1] = CFG_SCAN;
  assign cfg_addr[2] = CFG_TIMING;
  assign cfg_addr[3] = CFG_LBIST;
  assign cfg_addr[4] = CFG_SEED_BASE;
  assign cfg_addr[5] = CFG_COUNT_BASE;
  assign cfg_addr[6] = CFG_SIGNATURE_BASE;
  assign cfg_addr[7] = CFG_LBIST_MASK_BASE;
  assign cfg_addr[8] = CFG_MBIST;
  assign cfg_addr[9] = CFG_ELEMENT_BASE;
  assign cfg_addr[10] = CFG_MBIST_RESULT;
  assign cfg_addr[11] = CFG_MBIST_OUTCOME;
  assign cfg_addr[12] = CFG_MBIST_FAIL_COUNT;
  assign cfg_addr[13] = CFG_REPAIR_STATUS;
  assign cfg_addr[14] = CFG_FAIL_LOG_BASE;
  assign cfg_addr[15] = CFG_PUF_STATUS;
  assign cfg_addr[16] = CFG_WRAPPER;
  assign cfg_addr[17] = CFG_WRAPPER_STATUS;
  assign cfg_addr[18] = CFG_WEIGHT_BASE;
  assign cfg_addr[19] = CFG_WEIGHT_BASE + 8'd1;
  assign cfg_addr[20] = CFG_SLOTS;
  assign cfg_addr[21] = CFG_BUDGET;
  assign cfg_addr[22] = CFG_LBIST_CORES;

  assign mode_code[0] = MODE_MISSION;
  assign mode_code[1] = MODE_LOCKED;
  assign mode_code[2] = MODE_LBIST;
  assign mode_code[3] = MODE_COMPRESSED;
  assign mode_code[4] = MODE_FULL;
  assign mode_code[5] = MODE_MBIST;
  assign mode_code[6] = MODE_ENROLL;

  assign algorithm_code[0] = ALGO_MATS_PLUS;
  assign algorithm_code[1] = ALGO_MARCH_C_MINUS;
  assign algorithm_code[2] = ALGO_MARCH_SS;
  assign algorithm_code[3] = ALGO_PROGRAMMED;

  assign march_code[0] = MARCH_W0;
  assign march_code[1] = MARCH_W1;
  assign march_code[2] = MARCH_R0;
  assign march_code[3] = MARCH_R1;

  assign background_code[0] = BG_SOLID;
  assign background_code[1] = BG_CHECKER;
  assign background_code[2] = BG_ROW_STRIPE;
  assign background_code[3] = BG_COLUMN_STRIPE;

  assign outcome_code[0] = OUTCOME_NONE;
  assign outcome_code[1] = OUTCOME_PASS;
  assign outcome_code[2] = OUTCOME_REPAIRED;
  assign outcome_code[3] = OUTCOME_FAIL;

  assign program_code[0] = PROGRAM_NONE;
  assign program_code[1] = PROGRAM_DONE;
  assign program_code[2] = PROGRAM_NOTHING;
  assign program_code[3] = PROGRAM_NO_SLOT;
  assign program_code[4] = PROGRAM_MISMATCH;
  assign program_code[5] = PROGRAM_OTP_ERROR;
  assign program_code[6] = PROGRAM_REFUSED;
  assign program_code[7] = PROGRAM_ABORTED;

  assign slot_code[0] = SLOT_BLANK;
  assign slot_code[1] = SLOT_SEALED;
  assign slot_code[2] = SLOT_TORN;

  assign lifecycle_code[0] = LC_MANUFACTURING;
  assign lifecycle_code[1] = LC_PERSONALIZED;
  assign lifecycle_code[2] = LC_FIELD;
  assign lifecycle_code[3] = LC_RETURNED;

  assign owner_code[0] = OWNER_NONE;
  assign owner_code[1] = OWNER_TAP;
  assign owner_code[2] = OWNER_CPU;

  assign refusal_code[0] = REFUSE_NONE;
  assign refusal_code[1] = REFUSE_LOCKED;
  assign refusal_code[2] = REFUSE_NOT_ALLOWED;
  assign refusal_code[3] = REFUSE_OWNED;
  assign refusal_code[4] = REFUSE_LOG_FULL;
  assign refusal_code[5] = REFUSE_NO_GRANT;
  assign refusal_code[6] = REFUSE_BUSY;
  assign refusal_code[7] = REFUSE_BANK_LOCKED;

  assign puf_outcome_code[0] = PUF_PENDING;
  assign puf_outcome_code[1] = PUF_NOT_ENROLLED;
  assign puf_outcome_code[2] = PUF_KEY_LOADED;
  assign puf_outcome_code[3] = PUF_UNCORRECTABLE;
  assign puf_outcome_code[4] = PUF_CHECK_MISMATCH;
  assign puf_outcome_code[5] = PUF_TWO_SEALED;
  assign puf_outcome_code[6] = PUF_RETURNED;
  assign puf_outcome_code[7] = PUF_OTP_ERROR;

  assign enroll_code[0] = ENROLL_NONE;
  assign enroll_code[1] = ENROLL_DONE;
  assign enroll_code[2] = ENROLL_ALREADY;
  assign enroll_code[3] = ENROLL_NO_SLOT;
  assign enroll_code[4] = ENROLL_REFUSED;
  assign enroll_code[5] = ENROLL_MISMATCH;
  assign enroll_code[6] = ENROLL_OTP_ERROR;
  assign enroll_code[7] = ENROLL_ENTROPY;
  assign enroll_code[8] = ENROLL_SEAL_ISSUED;
  assign enroll_code[9] = ENROLL_UNSTABLE;
  assign enroll_code[10] = ENROLL_ABORTED;

  assign wir_code[0] = WS_BYPASS;
  assign wir_code[1] = WP_INTEST;
  assign wir_code[2] = WP_EXTEST;
  assign wir_code[3] = WS_SAFE;

  assign check_vector_base = CFG_CHECK_VECTOR_BASE;
  assign lc_code_mask = (32'd1 << APB_LC_CODE_WIDTH) - 1;

  // one field of an apb register set per probe word
  apb_command_t command_probe[2];
  apb_irq_t irq_probe[4];
  apb_result_t result_probe[8];
  apb_fault_t fault_probe[8];

  always_comb begin
    command_probe = '{default: '0};
    command_probe[0].run = 1'b1;
    command_probe[1].abort_session = 1'b1;
    irq_probe = '{default: '0};
    irq_probe[0].done = 1'b1;
    irq_probe[1].error = 1'b1;
    irq_probe[2].alarm = 1'b1;
    irq_probe[3].abort_done = 1'b1;
    result_probe = '{default: '0};
    result_probe[0].done = 1'b1;
    result_probe[1].pass = 1'b1;
    result_probe[2].running = 1'b1;
    result_probe[3].config_error = 1'b1;
    result_probe[4].first_fail = '1;
    result_probe[5].run_refusal = refusal_e'('1);
    result_probe[6].budget_error = 1'b1;
    result_probe[7].fail_cores = '1;
    fault_probe = '{default: '0};
    fault_probe[0].keystore = 1'b1;
    fault_probe[1].otp = 1'b1;
    fault_probe[2].entropy = 1'b1;
    fault_probe[3].flush_check = 1'b1;
    fault_probe[4].quiesce_timeout = 1'b1;
    fault_probe[5].repair = 1'b1;
    fault_probe[6].puf = 1'b1;
    fault_probe[7].wrapper = 1'b1;
    register_probe = '{default: '0};
    register_probe[0] = 32'(command_probe[0]);
    register_probe[1] = 32'(command_probe[1]);
    for (int i = 0; i < 4; i++) register_probe[2+i] = 32'(irq_probe[i]);
    for (int i = 0; i < 6; i++) register_probe[6+i] = 32'(result_probe[i]);
    for (int i = 0; i < 8; i++) register_probe[12+i] = 32'(fault_probe[i]);
    register_probe[20] = 32'(result_probe[6]);
    register_probe[21] = 32'(result_probe[7]);
  end

  // one field of the wrapper status word, and the first and last core of the WRAPPER word
  wrapper_status_t wrapper_status_probe[5];
  wir_codes_t wir_codes_probe_word[2];

  always_comb begin
    wrapper_status_probe = '{default: '0};
    wrapper_status_probe[0].load_cores = '1;
    wrapper_status_probe[1].check_cores = '1;
    wrapper_status_probe[2].load_failed = 1'b1;
    wrapper_status_probe[3].check_failed = 1'b1;
    wrapper_status_probe[4].flush_override = 1'b1;
    for (int i = 0; i < 5; i++) wrapper_probe[i] = 32'(wrapper_status_probe[i]);
    wir_codes_probe_word = '{default: '0};
    wir_codes_probe_word[0][0] = '1;
    wir_codes_probe_word[1][MAX_CORES-1] = '1;
    for (int i = 0; i < 2; i++) wir_codes_probe[i] = 32'(wir_codes_probe_word[i]);
  end

  // one field of the LBIST cores word per probe
  lbist_cores_t lbist_cores_fields[2];

  always_comb begin
    lbist_cores_fields = '{default: '0};
    lbist_cores_fields[0].fail_cores = '1;
    lbist_cores_fields[1].budget_error = 1'b1;
    for (int i = 0; i < 2; i++) lbist_cores_probe[i] = 32'(lbist_cores_fields[i]);
  end

  // one field of a result source set per probe
  mbist_status_t mbist_probe[8];
  repair_status_t repair_probe[7];
  mbist_log_t log_probe[10];
  puf_status_t puf_probe[9];
  puf_status_t puf_status;
  wrapper_status_t wrapper_status;
  mbist_status_t mbist_status;
  repair_status_t repair_status;
  mbist_log_t [MBIST_LOG_ENTRIES-1:0] mbist_log;

  always_comb begin
    mbist_probe = '{default: '0};
    mbist_probe[0].done = 1'b1;
    mbist_probe[1].pass = 1'b1;
    mbist_probe[2].running = 1'b1;
    mbist_probe[3].config_error = 1'b1;
    mbist_probe[4].log_count = '1;
    mbist_probe[5].outcome[0] = OUTCOME_FAIL;
    mbist_probe[6].outcome[CFG_DEFAULT.NUM_MEMS-1] = OUTCOME_FAIL;
    mbist_probe[7].fail_count = '1;
    repair_probe = '{default: '0};
    repair_probe[0].program_status = PROGRAM_ABORTED;
    repair_probe[1].dirty = 1'b1;
    repair_probe[2].programming = 1'b1;
    repair_probe[3].fault = 1'b1;
    repair_probe[4].boot_loaded = 1'b1;
    repair_probe[5].boot_slot = '1;
    repair_probe[6].slots[REPAIR_SLOTS-1] = slot_state_e'('1);
    log_probe = '{default: '0};
    log_probe[0].addr = '1;
    log_probe[1].memory = '1;
    log_probe[2].element = '1;
    log_probe[3].operation = '1;
    log_probe[4].invert = 1'b1;
    log_probe[5].background = mbist_background_e'('1);
    log_probe[6].bit_index = '1;
    log_probe[7].multi = 1'b1;
    log_probe[8].round = '1;
    log_probe[9].verify = 1'b1;
    puf_probe = '{default: '0};
    puf_probe[0].outcome = puf_outcome_e'('1);
    puf_probe[1].fault = 1'b1;
    puf_probe[2].enroll_status = enroll_status_e'('1);
    puf_probe[3].slots[0] = slot_state_e'('1);
    puf_probe[4].slots[PUF_SLOTS-1] = slot_state_e'('1);
    puf_probe[5].enrolling = 1'b1;
    puf_probe[6].seal_issued = 1'b1;
    puf_probe[7].corrected = '1;
    puf_probe[8].key_valid = 1'b1;

    mbist_status = '0;
    repair_status = '0;
    mbist_log = '0;
    puf_status = '0;
    wrapper_status = '0;
    case (probe_kind)
      3'd1: mbist_status = mbist_probe[probe_index[2:0]];
      3'd2: repair_status = repair_probe[probe_index[2:0]];
      3'd3: begin
        mbist_status.log_count = 4'd1;
        mbist_log[0] = log_probe[probe_index];
      end
      3'd4: puf_status = puf_probe[probe_index];
      3'd5: if (probe_index < 5) wrapper_status = wrapper_status_probe[probe_index[2:0]];
      default: ;
    endcase
  end

  wir_codes_t [1:0] bank_wir_codes;
  core_slots_t [1:0] slots;
  logic [CFG.LBIST_SEEDS-1:0][MAX_CORES-1:0] skip;
  scan_cfg_t active;

  bfs_cfg_regs #(
      .CFG(CFG)
  ) u_cfg_regs (
      .clk                 (clk),
      .rst_n               (rst_n),
      .write_valid_i       ({write_valid && !write_tap, write_valid && write_tap}),
      .write_addr_i        ({write_addr, write_addr}),
      .write_data_i        ({write_data, write_data}),
      .write_strobe_i      ({write_strobe, write_strobe}),
      .write_refused_o     (),
      .read_bank_i         (read_bank),
      .read_addr_i         (tap_read_addr),
      .read_data_o         (tap_read_data),
      .cpu_read_addr_i     (read_addr),
      .cpu_read_data_o     (read_data),
      .lock_i              (lock),
      .unlock_i            (unlock),
      .locked_o            (locked),
      .commit_i            (commit),
      .commit_bank_i       (commit_bank),
      .active_o            (active),
      .bank_flush_slow_o   (),
      .bank_flush_stagger_o(bank_flush_stagger),
      .bank_slots_o        (slots),
      .bank_mode_o         (),
      .bank_wir_codes_o    (bank_wir_codes),
      .lbist_seed_o        (),
      .lbist_count_o       (),
      .lbist_signature_o   (),
      .lbist_mask_o        (),
      .lbist_skip_o        (skip),
      .lbist_table_ok_o    (lbist_table_ok),
      .lbist_budget_ok_o   (lbist_budget_ok),
      .mbist_cfg_o         (),
      .mbist_table_o       (),
      .mbist_table_ok_o    (),
      .mbist_status_i      (mbist_status),
      .repair_status_i     (repair_status),
      .mbist_log_i         (mbist_log),
      .puf_status_i        (puf_status),
      .wrapper_status_i    (wrapper_status),
      .lbist_cores_i       (lbist_cores_t'(lbist_cores))
  );

  assign cpu_wir_codes = 32'(bank_wir_codes[1]);
  assign budget_done = u_cfg_regs.budget_done;
  assign budget_summing = u_cfg_regs.u_budget_check.sum_valid_q;
  assign active_stagger = active.stagger;
  assign active_flush_stagger = active.flush_stagger;
  assign active_slots = 24'(active.slots);
  assign active_weights = 64'(active.weights);
  assign active_budget = active.budget;

  always_comb begin
    for (int b = 0; b < 2; b++) bank_slots[b] = 24'(slots[b]);
    for (int i = 0; i < 16; i++) active_skip[i] = skip[i];
  end

endmodule
