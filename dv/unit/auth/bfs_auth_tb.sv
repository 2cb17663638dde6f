module bfs_auth_tb (
    input  logic         clk,
    input  logic         rst_n,
    // control hub side
    input  logic         req_valid_i,
    output logic         req_ready_o,
    input  logic [  1:0] req_op_i,
    input  logic [  2:0] req_level_i,
    input  logic [127:0] req_response_i,
    input  logic         kill_i,
    output logic         rsp_valid_o,
    output logic [  1:0] rsp_result_o,
    output logic [  2:0] rsp_level_o,
    output logic [  2:0] rsp_refusal_o,
    // status
    output logic         busy_o,
    output logic         nonce_pending_o,
    output logic         nonce_valid_o,
    output logic [127:0] nonce_o,
    output logic [  2:0] nonce_level_o,
    output logic [  7:0] nonce_serial_o,
    output logic         lock_power_o,
    output logic         lock_permanent_o,
    output logic         log_full_o,
    output logic         entropy_alarm_o,
    output logic         auth_otp_error_o,
    output logic [  3:0] power_fails_o,
    output logic [  4:0] lifetime_fails_o,
    output logic [127:0] session_key_o,
    output logic         session_key_valid_o,
    output logic         keystore_done_o,
    output logic         keystore_error_o,
    output logic [  1:0] lifecycle_o,
    output logic [  6:0] log_next_slot_o,
    output logic         comparing_o,
    output logic         cmac_done_o,
    output logic         otp_error_o,
    // entropy pins
    input  logic         entropy_valid_i,
    output logic         entropy_ready_o,
    input  logic [ 31:0] entropy_data_i,
    // otp pins
    output logic         otp_req_valid_o,
    input  logic         otp_req_ready_i,
    output logic         otp_req_write_o,
    output logic [  8:0] otp_req_addr_o,
    output logic [ 31:0] otp_req_wdata_o,
    input  logic         otp_rsp_valid_i,
    input  logic [ 31:0] otp_rsp_rdata_i,
    input  logic         otp_rsp_error_i
);

  import bfs_pkg::*;

  localparam cfg_t CFG = CFG_DEFAULT;

  auth_req_t                auth_req;
  auth_rsp_t                auth_rsp;
  auth_status_t             auth_status;
  keystore_status_t         keystore_status;
  logic                     ks_req_valid;
  logic                     ks_req_ready;
  otp_req_t                 ks_req;
  logic                     ks_rsp_valid;
  otp_rsp_t                 ks_rsp;
  logic                     auth_otp_req_valid;
  logic                     auth_otp_req_ready;
  otp_req_t                 auth_otp_req;
  logic                     auth_otp_rsp_valid;
  otp_rsp_t                 auth_otp_rsp;
  logic                     seen_valid;
  logic                     seen_error;
  logic             [  8:0] seen_addr;
  logic             [ 31:0] seen_wdata;
  logic             [127:0] test_key;
  logic             [127:0] scan_key;
  logic             [  4:0] lifetime_fails;
  logic                     log_full;
  logic                     lock_permanent;
  logic                     cmac_req_valid;
  logic                     cmac_req_ready;
  cmac_req_t                cmac_req;
  logic                     cmac_rsp_valid;
  cmac_rsp_t                cmac_rsp;
  logic                     cmac_aes_req_valid;
  logic                     cmac_aes_req_ready;
  aes_req_t                 cmac_aes_req;
  logic                     cmac_aes_rsp_valid;
  aes_rsp_t                 cmac_aes_rsp;
  logic                     aes_in_valid;
  logic                     aes_in_ready;
  logic             [127:0] aes_key;
  logic             [127:0] aes_block;
  logic                     aes_out_valid;
  logic             [127:0] aes_out_block;

  assign auth_req = '{
          op: auth_op_e'(req_op_i),
          level: level_e'(req_level_i),
          response: req_response_i
      };

  bfs_otp_ctrl u_otp_ctrl (
      .clk                 (clk),
      .rst_n               (rst_n),
      .client0_req_valid_i (ks_req_valid),
      .client0_req_ready_o (ks_req_ready),
      .client0_req_i       (ks_req),
      .client0_rsp_valid_o (ks_rsp_valid),
      .client0_rsp_o       (ks_rsp),
      .client1_req_valid_i (auth_otp_req_valid),
      .client1_req_ready_o (auth_otp_req_ready),
      .client1_req_i       (auth_otp_req),
      .client1_rsp_valid_o (auth_otp_rsp_valid),
      .client1_rsp_o       (auth_otp_rsp),
      .client2_req_valid_i (1'b0),
      .client2_req_ready_o (),
      .client2_req_i       ('0),
      .client2_rsp_valid_o (),
      .client2_rsp_o       (),
      .client3_req_valid_i (1'b0),
      .client3_req_ready_o (),
      .client3_req_i       ('0),
      .client3_rsp_valid_o (),
      .client3_rsp_o       (),
      .client4_req_valid_i (1'b0),
      .client4_req_ready_o (),
      .client4_req_i       ('0),
      .client4_rsp_valid_o (),
      .client4_rsp_o       (),
      .puf_program_enable_i(1'b0),
      .otp_req_valid_o     (otp_req_valid_o),
      .otp_req_ready_i     (otp_req_ready_i),
      .otp_req_write_o     (otp_req_write_o),
      .otp_req_addr_o      (otp_req_addr_o),
      .otp_req_wdata_o     (otp_req_wdata_o),
      .otp_rsp_valid_i     (otp_rsp_valid_i),
      .otp_rsp_rdata_i     (otp_rsp_rdata_i),
      .otp_rsp_error_i     (otp_rsp_error_i),
      .otp_error_o         (otp_error_o),
      .program_valid_o     (seen_valid),
      .program_error_o     (seen_error),
      .program_addr_o      (seen_addr),
      .program_wdata_o     (seen_wdata)
  );

  bfs_keystore #(
      .CFG(CFG)
  ) u_keystore (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .otp_req_valid_o        (ks_req_valid),
      .otp_req_ready_i        (ks_req_ready),
      .otp_req_o              (ks_req),
      .otp_rsp_valid_i        (ks_rsp_valid),
      .otp_rsp_i              (ks_rsp),
      .program_valid_i        (seen_valid),
      .program_error_i        (seen_error),
      .program_addr_i         (seen_addr),
      .program_wdata_i        (seen_wdata),
      .status_o               (keystore_status),
      .test_key_o             (test_key),
      .scan_key_o             (scan_key),
      .log_next_slot_o        (log_next_slot_o),
      .log_lifetime_fails_o   (lifetime_fails),
      .log_full_o             (log_full),
      .lock_permanent_o       (lock_permanent),
      .slot_state_o           (),
      .boot_valid_o           (),
      .boot_entries_o         (),
      .boot_none_o            (),
      .repair_fault_o         (),
      .boot_slot_o            (),
      .puf_sealed_o           (),
      .puf_byte_valid_i       (1'b0),
      .puf_byte_i             ('0),
      .puf_fix_valid_o        (),
      .puf_fix_group_o        (),
      .puf_fix_o              (),
      .puf_verdict_valid_o    (),
      .puf_verdict_failed_o   (),
      .puf_verdict_corrected_o()
  );

  bfs_auth #(
      .CFG(CFG)
  ) u_auth (
      .clk                 (clk),
      .rst_n               (rst_n),
      .req_valid_i         (req_valid_i),
      .req_ready_o         (req_ready_o),
      .req_i               (auth_req),
      .rsp_valid_o         (rsp_valid_o),
      .rsp_o               (auth_rsp),
      .status_o            (auth_status),
      .entropy_valid_i     (entropy_valid_i),
      .entropy_ready_o     (entropy_ready_o),
      .entropy_data_i      (entropy_data_i),
      .cmac_req_valid_o    (cmac_req_valid),
      .cmac_req_ready_i    (cmac_req_ready),
      .cmac_req_o          (cmac_req),
      .cmac_rsp_valid_i    (cmac_rsp_valid),
      .cmac_rsp_i          (cmac_rsp),
      .otp_req_valid_o     (auth_otp_req_valid),
      .otp_req_ready_i     (auth_otp_req_ready),
      .otp_req_o           (auth_otp_req),
      .otp_rsp_valid_i     (auth_otp_rsp_valid),
      .otp_rsp_i           (auth_otp_rsp),
      .keystore_status_i   (keystore_status),
      .log_next_slot_i     (log_next_slot_o),
      .log_lifetime_fails_i(lifetime_fails),
      .log_full_i          (log_full),
      .lock_permanent_i    (lock_permanent),
      .grant_i             (1'b0),
      .kill_i              (kill_i),
      .session_key_o       (session_key_o),
      .session_key_valid_o (session_key_valid_o)
  );

  bfs_cmac u_cmac (
      .clk            (clk),
      .rst_n          (rst_n),
      .req_valid_i    (cmac_req_valid),
      .req_ready_o    (cmac_req_ready),
      .req_i          (cmac_req),
      .rsp_valid_o    (cmac_rsp_valid),
      .rsp_o          (cmac_rsp),
      .puf_req_valid_i(1'b0),
      .puf_req_ready_o(),
      .puf_req_i      ('0),
      .puf_rsp_valid_o(),
      .puf_rsp_o      (),
      .secret_i       ('0),
      .aes_req_valid_o(cmac_aes_req_valid),
      .aes_req_ready_i(cmac_aes_req_ready),
      .aes_req_o      (cmac_aes_req),
      .aes_rsp_valid_i(cmac_aes_rsp_valid),
      .aes_rsp_i      (cmac_aes_rsp)
  );

  bfs_aes_arbiter u_aes_arbiter (
      .clk                (clk),
      .rst_n              (rst_n),
      .client0_req_valid_i(cmac_aes_req_valid),
      .client0_req_ready_o(cmac_aes_req_ready),
      .client0_req_i      (cmac_aes_req),
      .client0_rsp_valid_o(cmac_aes_rsp_valid),
      .client0_rsp_o      (cmac_aes_rsp),
      .client1_req_valid_i(1'b0),
      .client1_req_ready_o(),
      .client1_req_i      ('0),
      .client1_rsp_valid_o(),
      .client1_rsp_o      (),
      .test_key_i         (test_key),
      .scan_key_i         (scan_key),
      .session_key_i      (session_key_o),
      .puf_key_i          ('0),
      .aes_in_valid_o     (aes_in_valid),
      .aes_in_ready_i     (aes_in_ready),
      .aes_key_o          (aes_key),
      .aes_block_o        (aes_block),
      .aes_out_valid_i    (aes_out_valid),
      .aes_out_block_i    (aes_out_block)
  );

  bfs_aes u_aes (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid_i (aes_in_valid),
      .in_ready_o (aes_in_ready),
      .key_i      (aes_key),
      .block_i    (aes_block),
      .out_valid_o(aes_out_valid),
      .out_block_o(aes_out_block)
  );

  assign rsp_result_o     = auth_rsp.result;
  assign rsp_level_o      = auth_rsp.level;
  assign rsp_refusal_o    = auth_rsp.refusal;
  assign busy_o           = auth_status.busy;
  assign nonce_pending_o  = auth_status.nonce_pending;
  assign nonce_valid_o    = auth_status.nonce_valid;
  assign nonce_o          = auth_status.nonce;
  assign nonce_level_o    = auth_status.nonce_level;
  assign nonce_serial_o   = auth_status.nonce_serial;
  assign lock_power_o     = auth_status.lock_power;
  assign lock_permanent_o = auth_status.lock_permanent;
  assign log_full_o       = auth_status.log_full;
  assign entropy_alarm_o  = auth_status.entropy_alarm;
  assign auth_otp_error_o = auth_status.otp_error;
  assign power_fails_o    = auth_status.power_fails;
  assign lifetime_fails_o = auth_status.lifetime_fails;
  assign keystore_done_o  = keystore_status.done;
  assign keystore_error_o = keystore_status.error;
  assign lifecycle_o      = keystore_status.lifecycle;
  assign cmac_done_o      = cmac_rsp_valid;
  // position of AUTH_COMPARE in the state enum, the hierarchical enum name crashes the model build
  assign comparing_o      = u_auth.state_q == 5'd9;

endmodule
