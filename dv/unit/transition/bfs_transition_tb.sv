module bfs_transition_tb
  import bfs_pkg::*;
#(
    parameter int unsigned MAX_CHAIN_LEN = 1024
) (
    input  logic                      clk,
    input  logic                      rst_n,
    // requests
    input  logic                      req_valid,
    input  logic [               1:0] req_kind,
    input  logic [               1:0] req_owner,
    input  logic [               2:0] req_level,
    output logic                      req_ready,
    output logic                      rsp_valid,
    output logic [               2:0] rsp_result,
    output logic [               2:0] rsp_mode,
    output logic [               1:0] rsp_refusal,
    output logic                      busy,
    output logic                      boot_done,
    output logic                      core_held,
    output logic                      check_failed,
    // core
    output logic                      quiesce_req,
    input  logic                      quiesce_ack,
    // banks
    input  logic                      tap_write_valid,
    input  logic                      cpu_write_valid,
    input  logic [CFG_ADDR_WIDTH-1:0] write_addr,
    input  logic [CFG_DATA_WIDTH-1:0] write_data,
    output logic [               1:0] write_refused,
    input  logic                      read_bank,
    input  logic [CFG_ADDR_WIDTH-1:0] read_addr,
    output logic [CFG_DATA_WIDTH-1:0] read_data,
    output logic [               1:0] bank_lock,
    output logic                      bank_unlock,
    output logic [               1:0] bank_locked,
    output logic                      commit,
    output logic                      commit_bank,
    output logic [               2:0] active_mode,
    output logic                      active_slow,
    // scan control
    output logic [               2:0] ctrl_mode,
    output logic                      ctrl_open,
    output logic                      ctrl_run,
    output logic                      ctrl_stop,
    output logic                      ctrl_scan_enable,
    output logic                      ctrl_flush_shift,
    output logic                      ctrl_flush_check,
    output logic                      ctrl_flush_clear,
    output logic                      ctrl_hold,
    input  logic                      stat_idle,
    input  logic                      stat_boundary,
    input  logic [             255:0] check_vector,
    // lbist run
    input  logic                      lbist_done,
    output logic                      lbist_table_ok,
    // memory BIST run and repair chain boot load
    input  logic                      mbist_done,
    input  logic                      mbist_boundary,
    input  logic                      repair_boot_done,
    output logic                      mbist_table_ok,
    // PUF enrollment end and boot reconstruction
    input  logic                      enroll_done,
    input  logic                      puf_boot_done,
    input  logic [CFG_DATA_WIDTH-1:0] puf_status,
    // keystream staging
    output logic                      key_stage,
    output logic                      key_commit,
    output logic                      key_drop,
    // wrapper serial port and the WIR chain's faults
    output logic                      wsp_wrstn,
    output logic                      wsp_select_wir,
    output logic                      wsp_shift,
    output logic                      wsp_capture,
    output logic                      wsp_update,
    output logic                      core_wrap_flush,
    output logic [CFG_DATA_WIDTH-1:0] wrapper_status,
    output logic [              11:0] wir_codes,
    input  logic [              11:0] wir_stuck_update,
    input  logic [               3:0] wir_skipped,
    input  logic [               3:0] wir_reset_broken,
    // sequencer state, used only to place aborts
    output logic [               3:0] seq_state
);

  localparam cfg_t CFG = '{
      NUM_CHAINS: 256,
      NUM_CHANNELS: 8,
      MAX_CHAIN_LEN: MAX_CHAIN_LEN,
      RS_T: 4,
      CAPTURE_GROUPS: 4,
      LBIST_SEEDS: 16,
      FLUSH_VERIFY: 64,
      GRANT_IDLE_LOG2: 24,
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

  trans_req_t trans_req;
  trans_rsp_t trans_rsp;
  scan_cfg_t active;
  scan_ctrl_t scan_ctrl;
  scan_stat_t scan_stat;
  logic [1:0] write_valid;
  logic [1:0][CFG_ADDR_WIDTH-1:0] write_addrs;
  logic [1:0][CFG_DATA_WIDTH-1:0] write_datas;

  assign trans_req = '{
          kind: trans_kind_e'(req_kind),
          owner: owner_e'(req_owner),
          level: level_e'(req_level)
      };
  assign scan_stat = '{at_boundary: stat_boundary, idle: stat_idle, phase: PHASE_IDLE};
  assign write_valid = {cpu_write_valid, tap_write_valid};
  assign write_addrs = {write_addr, write_addr};
  assign write_datas = {write_data, write_data};

  logic [1:0] bank_flush_slow;
  quiesce_limit_t [1:0] bank_quiesce_limit;
  logic [1:0] bank_flush_stagger;
  core_slots_t [1:0] bank_slots;
  mode_e [1:0] bank_mode;
  wir_codes_t [1:0] bank_wir_codes;
  wrapper_status_t wrapper_status_word;

  bfs_cfg_regs #(
      .CFG(CFG)
  ) u_cfg_regs (
      .clk                 (clk),
      .rst_n               (rst_n),
      .write_valid_i       (write_valid),
      .write_addr_i        (write_addrs),
      .write_data_i        (write_datas),
      .write_strobe_i      ({4'hF, 4'hF}),
      .write_refused_o     (write_refused),
      .read_bank_i         (read_bank),
      .read_addr_i         (read_addr),
      .read_data_o         (read_data),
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
      .mbist_status_i      ('0),
      .repair_status_i     ('0),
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
      .trans_req_valid_i   (req_valid),
      .trans_req_ready_o   (req_ready),
      .trans_req_i         (trans_req),
      .trans_rsp_valid_o   (rsp_valid),
      .trans_rsp_o         (trans_rsp),
      .busy_o              (busy),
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
      .lbist_done_i        (lbist_done),
      .mbist_table_ok_i    (mbist_table_ok),
      .mbist_done_i        (mbist_done),
      .mbist_boundary_i    (mbist_boundary),
      .repair_loaded_i     (repair_boot_done),
      .enroll_done_i       (enroll_done),
      .puf_boot_done_i     (puf_boot_done),
      .key_stage_o         (key_stage),
      .key_commit_o        (key_commit),
      .key_drop_o          (key_drop),
      .wsp_req_valid_o     (),
      .wsp_req_ready_o     (),
      .wsp_req_o           (),
      .wsp_abort_o         (),
      .wsp_rsp_valid_o     (),
      .wsp_rsp_o           (),
      .wsp_wrstn_o         (wsp_wrstn),
      .wsp_select_wir_o    (wsp_select_wir),
      .wsp_shift_o         (wsp_shift),
      .wsp_capture_o       (wsp_capture),
      .wsp_update_o        (wsp_update),
      .wsp_si_o            (),
      .core_wrap_flush_o   (core_wrap_flush),
      .wrapper_status_o    (wrapper_status_word),
      .wir_stuck_update_i  (wir_stuck_update),
      .wir_skipped_i       (wir_skipped),
      .wir_reset_broken_i  (wir_reset_broken),
      .wir_codes_o         (wir_codes)
  );

  assign wrapper_status = wrapper_status_word;

  assign rsp_result = trans_rsp.result;
  assign rsp_mode = trans_rsp.mode;
  assign rsp_refusal = trans_rsp.refusal;
  assign active_mode = active.mode;
  assign active_slow = active.flush_slow;
  assign ctrl_mode = scan_ctrl.mode;
  assign ctrl_open = scan_ctrl.open;
  assign ctrl_run = scan_ctrl.run;
  assign ctrl_stop = scan_ctrl.stop;
  assign ctrl_scan_enable = scan_ctrl.scan_enable;
  assign ctrl_flush_shift = scan_ctrl.flush_shift;
  assign ctrl_flush_check = scan_ctrl.flush_check;
  assign ctrl_flush_clear = scan_ctrl.flush_clear;
  assign ctrl_hold = scan_ctrl.hold;
  assign seq_state = u_transition.u_transition_seq.state_q;

endmodule
