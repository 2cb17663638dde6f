module regs_map_tb
  import bfs_pkg::*;
(
    output logic [11:0] apb_addr[10],
    output logic [31:0] id_value,
    output logic [63:0] status_probe[32],
    output logic [ 7:0] cfg_addr[8],
    output logic [ 2:0] mode_code[5],
    output logic [ 1:0] lifecycle_code[4]
);

  status_t probe[32];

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
  assign id_value = APB_ID_VALUE;

  // one field set to all ones per probe word
  always_comb begin
    for (int i = 0; i < 32; i++) probe[i] = '0;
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
    for (int i = 0; i < 32; i++) status_probe[i] = probe[i];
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

endmodule
