module bfs_mode_ctrl_tb
  import bfs_pkg::*;
(
    input  logic                      clk,
    input  logic                      rst_n,
    // tap side
    input  logic                      cmd_valid,
    input  logic [               2:0] cmd_op,
    input  logic [               2:0] cmd_level,
    input  logic [CFG_ADDR_WIDTH-1:0] cmd_addr,
    input  logic [CFG_DATA_WIDTH-1:0] cmd_data,
    output logic                      cmd_accept,
    input  logic                      tap_dropped,
    input  logic                      tap_reset,
    output logic                      snapshot_valid,
    input  logic                      snapshot_ready,
    output logic [              63:0] status,
    output logic                      snapshot_nonce_valid,
    output logic                      read_valid,
    output logic [CFG_ADDR_WIDTH-1:0] read_addr,
    output logic [CFG_DATA_WIDTH-1:0] read_data,
    // authenticator stand-in
    output logic                      auth_req_valid,
    input  logic                      auth_req_ready,
    output logic [               1:0] auth_req_op,
    output logic [               2:0] auth_req_level,
    output logic [CFG_DATA_WIDTH-1:0] auth_req_response,
    output logic                      auth_kill,
    input  logic                      auth_rsp_valid,
    input  logic [               1:0] auth_rsp_result,
    input  logic [               2:0] auth_rsp_level,
    input  logic [               2:0] auth_rsp_refusal,
    input  logic                      auth_lock_power,
    input  logic                      auth_lock_permanent,
    input  logic                      auth_log_full,
    input  logic                      auth_entropy_alarm,
    input  logic                      auth_nonce_pending,
    input  logic                      auth_nonce_valid,
    input  logic                      auth_busy,
    // key store stand-in
    input  logic                      keystore_done,
    input  logic                      keystore_error,
    input  logic [               1:0] lifecycle,
    input  logic                      otp_error,
    // core and scan path stand-in
    output logic                      quiesce_req,
    input  logic                      quiesce_ack,
    output logic                      scan_run,
    output logic                      scan_open,
    output logic                      scan_stop,
    output logic                      scan_enable,
    output logic [               2:0] scan_mode,
    output logic                      scan_hold,
    output logic                      scan_flush_shift,
    output logic                      scan_flush_clear,
    output logic                      core_held,
    input  logic                      stat_idle,
    input  logic [             255:0] check_vector,
    input  logic [               7:0] lbist_status,
    // memory BIST engine and repair controller stand-ins
    input  logic                      mbist_done,
    input  logic                      mbist_boundary,
    input  logic [               3:0] mbist_flags,
    input  logic [               2:0] repair_flags,
    input  logic                      repair_boot_done,
    // PUF controller stand-in
    input  logic                      enroll_done,
    input  logic                      puf_boot_done,
    input  logic                      puf_fault,
    input  logic                      puf_key_loaded,
    input  logic                      puf_enrolling,
    input  logic [CFG_DATA_WIDTH-1:0] puf_status,
    // wrapper serial port: the bench word is ored into the port controller's status, and the
    // WIR chain takes its faults from the bench
    input  logic [CFG_DATA_WIDTH-1:0] wrapper_status,
    output logic [CFG_DATA_WIDTH-1:0] wrapper_status_seen,
    output logic                      core_wrap_flush,
    output logic                      wsp_wrstn,
    output logic [              11:0] wir_codes,
    input  logic [              11:0] wir_stuck_update,
    input  logic [               3:0] wir_skipped,
    input  logic [               3:0] wir_reset_broken,
    // the sequencer's transition results; while result_replace is high the mode controller sees
    // result_replacement instead, so that the wrapper results reach it
    output logic                      trans_done,
    output logic [               2:0] trans_result,
    input  logic                      result_replace,
    input  logic [               2:0] result_replacement,
    output logic                      key_allowed,
    output logic                      transition_busy,
    output logic [               2:0] status_mode,
    // cpu bank writes
    input  logic                      cpu_write_valid,
    input  logic [CFG_ADDR_WIDTH-1:0] cpu_write_addr,
    input  logic [CFG_DATA_WIDTH-1:0] cpu_write_data,
    // cpu requests
    input  logic                      cpu_req_valid,
    input  logic [               1:0] cpu_req_kind,
    output logic                      cpu_accepted,
    output logic                      cpu_refused,
    output logic [               2:0] cpu_refusal,
    output logic                      cpu_transition,
    output logic [               2:0] cpu_result,
    output logic                      cpu_released,
    output logic                      cpu_abort_done,
    output logic                      sys_ready,
    output logic                      alarm
);

  localparam cfg_t CFG = '{
      NUM_CHAINS: 256,
      NUM_CHANNELS: 8,
      MAX_CHAIN_LEN: 64,
      RS_T: 4,
      CAPTURE_GROUPS: 4,
      LBIST_SEEDS: 16,
      FLUSH_VERIFY: 64,
      GRANT_IDLE_LOG2: 8,
      SHIFT_DIV: 4,
      ATTEMPT_SLOTS: 64,
      LIFETIME_FAIL_LIMIT: 16,
      POWER_FAIL_LIMIT: 3,
      NUM_MEMS: CFG_DEFAULT.NUM_MEMS,
      SPARE_ROWS: CFG_DEFAULT.SPARE_ROWS,
      MBIST_BUS_STAGES: CFG_DEFAULT.MBIST_BUS_STAGES,
      PUF_REPEAT: CFG_DEFAULT.PUF_REPEAT,
      NUM_CORES: 4,
      MEM_ADDR_BITS: CFG_DEFAULT.MEM_ADDR_BITS
  };

  tap_cmd_t tap_cmd;
  logic lbist_table_ok;
  tap_snapshot_t snapshot;
  auth_req_t auth_req;
  auth_rsp_t auth_rsp;
  auth_status_t auth_status;
  keystore_status_t keystore_status;
  trans_req_t cpu_req;
  cpu_rsp_t cpu_rsp;
  logic trans_req_valid;
  logic trans_req_ready;
  trans_req_t trans_req;
  logic trans_rsp_valid;
  trans_rsp_t trans_rsp;
  trans_rsp_t trans_rsp_seen;
  logic trans_busy;
  logic boot_done;
  logic check_failed;
  logic [1:0] bank_lock;
  logic bank_unlock;
  logic [1:0] bank_locked;
  logic commit;
  logic commit_bank;
  logic tap_write_valid;
  logic [CFG_ADDR_WIDTH-1:0] tap_write_addr;
  logic [CFG_DATA_WIDTH-1:0] tap_write_data;
  logic [1:0] write_refused;
  logic [CFG_ADDR_WIDTH-1:0] cfg_read_addr;
  logic [CFG_DATA_WIDTH-1:0] cfg_read_data;
  scan_cfg_t active;
  scan_ctrl_t scan_ctrl;
  scan_stat_t scan_stat;
  mbist_status_t mbist_status;
  repair_status_t repair_status;
  logic mbist_table_ok;
  status_t status_now;

  always_comb begin
    mbist_status = '0;
    mbist_status.running = mbist_flags[0];
    mbist_status.done = mbist_flags[1];
    mbist_status.pass = mbist_flags[2];
    mbist_status.config_error = mbist_flags[3];
    repair_status = '0;
    repair_status.dirty = repair_flags[0];
    repair_status.programming = repair_flags[1];
    repair_status.fault = repair_flags[2];
  end

  assign tap_cmd = '{
          op: tap_op_e'(cmd_op),
          level: level_e'(cmd_level),
          addr: cmd_addr,
          data: TAG_WIDTH'(cmd_data)
      };
  assign auth_rsp = '{
          result: auth_result_e'(auth_rsp_result),
          level: level_e'(auth_rsp_level),
          refusal: refusal_e'(auth_rsp_refusal)
      };
  always_comb begin
    auth_status = '0;
    auth_status.lock_power = auth_lock_power;
    auth_status.lock_permanent = auth_lock_permanent;
    auth_status.log_full = auth_log_full;
    auth_status.entropy_alarm = auth_entropy_alarm;
    auth_status.nonce_pending = auth_nonce_pending;
    auth_status.nonce_valid = auth_nonce_valid;
    auth_status.busy = auth_busy;
    keystore_status = '0;
    keystore_status.done = keystore_done;
    keystore_status.error = keystore_error;
    keystore_status.lifecycle = lifecycle_e'(lifecycle);
    keystore_status.device_id = 64'h0123_4567_89AB_CDEF;
  end
  assign cpu_req   = '{kind: trans_kind_e'(cpu_req_kind), owner: OWNER_CPU, level: LEVEL_NONE};
  assign scan_stat = '{at_boundary: 1'b0, idle: stat_idle, phase: PHASE_IDLE};

  // the bench drives the STATUS fields, running down to config_error; the core results stay zero
  lbist_status_t lbist_status_shown;

  always_comb begin
    lbist_status_shown = '0;
    {lbist_status_shown.running, lbist_status_shown.done, lbist_status_shown.pass,
     lbist_status_shown.first_fail, lbist_status_shown.config_error} = lbist_status;
  end

  bfs_mode_ctrl #(
      .CFG(CFG)
  ) u_mode_ctrl (
      .clk                (clk),
      .rst_n              (rst_n),
      .tap_cmd_valid_i    (cmd_valid),
      .tap_cmd_i          (tap_cmd),
      .tap_cmd_accept_o   (cmd_accept),
      .tap_dropped_i      (tap_dropped),
      .snapshot_valid_o   (snapshot_valid),
      .snapshot_ready_i   (snapshot_ready),
      .snapshot_o         (snapshot),
      .tap_reset_i        (tap_reset),
      .auth_req_valid_o   (auth_req_valid),
      .auth_req_ready_i   (auth_req_ready),
      .auth_req_o         (auth_req),
      .auth_kill_o        (auth_kill),
      .auth_rsp_valid_i   (auth_rsp_valid),
      .auth_rsp_i         (auth_rsp),
      .auth_status_i      (auth_status),
      .keystore_status_i  (keystore_status),
      .otp_error_i        (otp_error),
      .trans_req_valid_o  (trans_req_valid),
      .trans_req_ready_i  (trans_req_ready),
      .trans_req_o        (trans_req),
      .trans_rsp_valid_i  (trans_rsp_valid),
      .trans_rsp_i        (trans_rsp_seen),
      .trans_busy_i       (trans_busy),
      .boot_done_i        (boot_done),
      .core_held_i        (core_held),
      .check_failed_i     (check_failed),
      .quiesce_req_i      (quiesce_req),
      .bank_locked_i      (bank_locked),
      .cfg_write_valid_o  (tap_write_valid),
      .cfg_write_addr_o   (tap_write_addr),
      .cfg_write_data_o   (tap_write_data),
      .cfg_write_refused_i(write_refused[0]),
      .cfg_read_addr_o    (cfg_read_addr),
      .cfg_read_data_i    (cfg_read_data),
      .check_vector_i     (check_vector),
      .active_mode_i      (scan_ctrl.mode),
      .lbist_status_i     (lbist_status_shown),
      .mbist_status_i     (mbist_status),
      .repair_status_i    (repair_status),
      .puf_fault_i        (puf_fault),
      .puf_key_loaded_i   (puf_key_loaded),
      .puf_enrolling_i    (puf_enrolling),
      .wrapper_status_i   (wrapper_status_word),
      .key_allowed_o      (key_allowed),
      .sys_ready_o        (sys_ready),
      .alarm_o            (alarm),
      .grant_o            (),
      .status_o           (status_now),
      .cpu_req_valid_i    (cpu_req_valid),
      .cpu_req_i          (cpu_req),
      .cpu_rsp_o          (cpu_rsp)
  );

  logic [1:0] bank_flush_slow;
  quiesce_limit_t [1:0] bank_quiesce_limit;
  logic [1:0] bank_flush_stagger;
  core_slots_t [1:0] bank_slots;
  mode_e [1:0] bank_mode;
  wir_codes_t [1:0] bank_wir_codes;
  wrapper_status_t wsp_status;
  wrapper_status_t wrapper_status_word;

  assign wrapper_status_word = wsp_status | wrapper_status_t'(wrapper_status);
  assign wrapper_status_seen = wrapper_status_word;

  bfs_cfg_regs #(
      .CFG(CFG)
  ) u_cfg_regs (
      .clk                 (clk),
      .rst_n               (rst_n),
      .write_valid_i       ({cpu_write_valid, tap_write_valid}),
      .write_addr_i        ({cpu_write_addr, tap_write_addr}),
      .write_data_i        ({cpu_write_data, tap_write_data}),
      .write_strobe_i      ({4'hF, 4'hF}),
      .write_refused_o     (write_refused),
      .read_bank_i         (1'b0),
      .read_addr_i         (cfg_read_addr),
      .read_data_o         (cfg_read_data),
      .cpu_read_addr_i     ('0),
      .cpu_read_data_o     (),
      .lock_i              (bank_lock),
      .unlock_i            (bank_unlock),
      .locked_o            (bank_locked),
      .commit_i            (commit),
      .commit_bank_i       (commit_bank),
      .active_o            (active),
      .bank_flush_slow_o   (bank_flush_slow),
      .bank_quiesce_limit_o(bank_quiesce_limit),
      .bank_flush_stagger_o(bank_flush_stagger),
      .bank_slots_o        (bank_slots),
      .bank_mode_o         (bank_mode),
      .bank_wir_codes_o    (bank_wir_codes),
      .lbist_seed_o        (),
      .lbist_count_o       (),
      .lbist_signature_o   (),
      .lbist_mask_o        (),
      .lbist_table_ok_o    (lbist_table_ok),
      .mbist_cfg_o         (),
      .mbist_table_o       (),
      .mbist_table_ok_o    (mbist_table_ok),
      .mbist_status_i      (mbist_status),
      .repair_status_i     (repair_status),
      .mbist_log_i         ('0),
      .puf_status_i        (puf_status_t'(puf_status)),
      .wrapper_status_i    (wrapper_status_word),
      .lbist_cores_i       ('0)
  );

  bfs_transition_harness #(
      .CFG      (CFG),
      .WIR_CHAIN(1'b1)
  ) u_transition (
      .clk                 (clk),
      .rst_n               (rst_n),
      .trans_req_valid_i   (trans_req_valid),
      .trans_req_ready_o   (trans_req_ready),
      .trans_req_i         (trans_req),
      .trans_rsp_valid_o   (trans_rsp_valid),
      .trans_rsp_o         (trans_rsp),
      .busy_o              (trans_busy),
      .boot_done_o         (boot_done),
      .core_held_o         (core_held),
      .check_failed_o      (check_failed),
      .quiesce_req_o       (quiesce_req),
      .quiesce_ack_i       (quiesce_ack),
      .bank_lock_o         (bank_lock),
      .bank_unlock_o       (bank_unlock),
      .commit_o            (commit),
      .commit_bank_o       (commit_bank),
      .active_i            (active),
      .bank_flush_slow_i   (bank_flush_slow),
      .bank_quiesce_limit_i(bank_quiesce_limit),
      .bank_flush_stagger_i(bank_flush_stagger),
      .bank_slots_i        (bank_slots),
      .bank_mode_i         (bank_mode),
      .bank_wir_codes_i    (bank_wir_codes),
      .scan_ctrl_o         (scan_ctrl),
      .scan_stat_i         (scan_stat),
      .check_vector_i      (check_vector),
      .lbist_table_ok_i    (lbist_table_ok),
      .lbist_done_i        (1'b0),
      .mbist_table_ok_i    (mbist_table_ok),
      .mbist_done_i        (mbist_done),
      .mbist_boundary_i    (mbist_boundary),
      .repair_loaded_i     (repair_boot_done),
      .enroll_done_i       (enroll_done),
      .puf_boot_done_i     (puf_boot_done),
      .key_stage_o         (),
      .key_commit_o        (),
      .key_drop_o          (),
      .wsp_req_valid_o     (),
      .wsp_req_ready_o     (),
      .wsp_req_o           (),
      .wsp_abort_o         (),
      .wsp_rsp_valid_o     (),
      .wsp_rsp_o           (),
      .wsp_wrstn_o         (wsp_wrstn),
      .wsp_select_wir_o    (),
      .wsp_shift_o         (),
      .wsp_capture_o       (),
      .wsp_update_o        (),
      .wsp_si_o            (),
      .core_wrap_flush_o   (core_wrap_flush),
      .wrapper_status_o    (wsp_status),
      .wir_stuck_update_i  (wir_stuck_update),
      .wir_skipped_i       (wir_skipped),
      .wir_reset_broken_i  (wir_reset_broken),
      .wir_codes_o         (wir_codes)
  );

  always_comb begin
    trans_rsp_seen = trans_rsp;
    // a replacing refusal also replaces the refusal that the sequencer reported
    if (result_replace) begin
      trans_rsp_seen.result = trans_result_e'(result_replacement);
      if (commit_refusal(trans_rsp_seen.result) != COMMIT_NOT_REFUSED)
        trans_rsp_seen.refusal = commit_refusal(trans_rsp_seen.result);
    end
  end

  assign trans_done = trans_rsp_valid;
  assign trans_result = trans_rsp.result;
  assign status = snapshot.status;
  assign snapshot_nonce_valid = snapshot.nonce_valid;
  assign transition_busy = status_now.transition_busy;
  assign status_mode = status_now.mode;
  assign cpu_accepted = cpu_rsp.accepted;
  assign cpu_refused = cpu_rsp.refused;
  assign cpu_refusal = cpu_rsp.refusal;
  assign cpu_transition = cpu_rsp.finished;
  assign cpu_result = cpu_rsp.result;
  assign cpu_released = cpu_rsp.released;
  assign cpu_abort_done = cpu_rsp.abort_done;
  assign read_valid = snapshot.cfg_read_valid;
  assign read_addr = snapshot.cfg_read_addr;
  assign read_data = snapshot.cfg_read_data;
  assign auth_req_op = auth_req.op;
  assign auth_req_level = auth_req.level;
  assign auth_req_response = auth_req.response[CFG_DATA_WIDTH-1:0];
  assign scan_run = scan_ctrl.run;
  assign scan_open = scan_ctrl.open;
  assign scan_stop = scan_ctrl.stop;
  assign scan_enable = scan_ctrl.scan_enable;
  assign scan_mode = scan_ctrl.mode;
  assign scan_hold = scan_ctrl.hold;
  assign scan_flush_shift = scan_ctrl.flush_shift;
  assign scan_flush_clear = scan_ctrl.flush_clear;

endmodule
