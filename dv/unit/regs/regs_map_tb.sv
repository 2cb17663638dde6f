module regs_map_tb
  import bfs_pkg::*;
(
    output logic [11:0] apb_addr         [10],
    output logic [63:0] status_probe     [33],
    output logic [ 7:0] cfg_addr         [ 8],
    output logic [ 2:0] mode_code        [ 5],
    output logic [ 1:0] lifecycle_code   [ 4],
    output logic [ 1:0] owner_code       [ 3],
    output logic [ 2:0] refusal_code     [ 8],
    output logic [31:0] register_probe   [16],
    output logic [ 7:0] check_vector_base,
    output logic [31:0] lc_code_mask,
    // cpu bank, written and read back to find its field positions
    input  logic        clk,
    input  logic        rst_n,
    input  logic        write_valid,
    input  logic [ 7:0] write_addr,
    input  logic [31:0] write_data,
    input  logic [ 3:0] write_strobe,
    input  logic [ 7:0] read_addr,
    output logic [31:0] read_data
);

  status_t probe[33];

  assign apb_addr[0] = APB_ID;
  assign apb_addr[1] = APB_STATUS_LO;
  assign apb_addr[2] = APB_STATUS_HI;
  assign apb_addr[3] = APB_COMMAND;
  assign apb_addr[4] = APB_IRQ_STATUS;
  assign apb_addr[5] = APB_IRQ_ENABLE;
  assign apb_addr[6] = APB_RESULT;
  assign apb_addr[7] = APB_LC_ADVANCE;
  assign apb_addr[8] = APB_FAULT;
  assign apb_addr[9] = APB_BANK_BASE;

  // one field set to all ones per probe word
  always_comb begin
    for (int i = 0; i < 33; i++) probe[i] = '0;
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
    for (int i = 0; i < 33; i++) status_probe[i] = probe[i];
  end

  assign cfg_addr[0] = CFG_MODE;
  assign cfg_addr[1] = CFG_SCAN;
  assign cfg_addr[2] = CFG_TIMING;
  assign cfg_addr[3] = CFG_LBIST;
  assign cfg_addr[4] = CFG_SEED_BASE;
  assign cfg_addr[5] = CFG_COUNT_BASE;
  assign cfg_addr[6] = CFG_SIGNATURE_BASE;
  assign cfg_addr[7] = CFG_LBIST_MASK_BASE;

  assign mode_code[0] = MODE_MISSION;
  assign mode_code[1] = MODE_LOCKED;
  assign mode_code[2] = MODE_LBIST;
  assign mode_code[3] = MODE_COMPRESSED;
  assign mode_code[4] = MODE_FULL;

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

  assign check_vector_base = CFG_CHECK_VECTOR_BASE;
  assign lc_code_mask = (32'd1 << APB_LC_CODE_WIDTH) - 1;

  // one field of an apb register set per probe word
  apb_command_t command_probe[2];
  apb_irq_t irq_probe[4];
  apb_result_t result_probe[6];
  apb_fault_t fault_probe[5];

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
    fault_probe = '{default: '0};
    fault_probe[0].keystore = 1'b1;
    fault_probe[1].otp = 1'b1;
    fault_probe[2].entropy = 1'b1;
    fault_probe[3].flush_check = 1'b1;
    fault_probe[4].quiesce_timeout = 1'b1;
    register_probe = '{default: '0};
    register_probe[0] = 32'(command_probe[0]);
    register_probe[1] = 32'(command_probe[1]);
    for (int i = 0; i < 4; i++) register_probe[2+i] = 32'(irq_probe[i]);
    for (int i = 0; i < 5; i++) register_probe[6+i] = 32'(result_probe[i]);
    for (int i = 0; i < 5; i++) register_probe[11+i] = 32'(fault_probe[i]);
  end

  bfs_cfg_regs #(
      .CFG(CFG_DEFAULT)
  ) u_cfg_regs (
      .clk              (clk),
      .rst_n            (rst_n),
      .write_valid_i    ({write_valid, 1'b0}),
      .write_addr_i     ({write_addr, 8'h00}),
      .write_data_i     ({write_data, 32'h0}),
      .write_strobe_i   ({write_strobe, 4'h0}),
      .write_refused_o  (),
      .read_bank_i      (1'b0),
      .read_addr_i      ('0),
      .read_data_o      (),
      .cpu_read_addr_i  (read_addr),
      .cpu_read_data_o  (read_data),
      .lock_i           ('0),
      .unlock_i         (1'b0),
      .locked_o         (),
      .commit_i         (1'b0),
      .commit_bank_i    (1'b0),
      .active_o         (),
      .bank_flush_slow_o(),
      .lbist_seed_o     (),
      .lbist_count_o    (),
      .lbist_signature_o(),
      .lbist_mask_o     ()
  );

endmodule
