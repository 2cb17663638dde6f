module bfs_top
  import bfs_pkg::*;
#(
    parameter cfg_t CFG = CFG_DEFAULT,
    localparam int unsigned CLOCK_ENABLES = CFG.CAPTURE_GROUPS * CFG.NUM_CORES
) (
    input  logic                              clk,
    input  logic                              rst_n,
    output logic                              alarm_o,
    output logic                              irq_o,
    // tap
    input  logic                              tck,
    input  logic                              tms,
    input  logic                              tdi,
    input  logic                              trst_n,
    output logic                              tdo,
    output logic                              tdo_oe,
    // scan pins
    input  logic       [CFG.NUM_CHANNELS-1:0] scan_in,
    output logic       [CFG.NUM_CHANNELS-1:0] scan_out,
    output logic                              scan_strobe,
    // core
    output logic       [  CFG.NUM_CHAINS-1:0] chain_in,
    input  logic       [  CFG.NUM_CHAINS-1:0] chain_out,
    output logic                              core_scan_enable,
    output logic       [   CLOCK_ENABLES-1:0] core_clock_enable,
    output logic                              quiesce_req,
    input  logic                              quiesce_ack,
    // wrapper serial port and the override
    output logic                              wsp_wrstn,
    output logic                              wsp_select_wir,
    output logic                              wsp_shift,
    output logic                              wsp_capture,
    output logic                              wsp_update,
    output logic                              wsp_si,
    input  logic                              wsp_so,
    output logic                              core_wrap_flush,
    // apb
    input  logic                              psel,
    input  logic                              penable,
    input  logic                              pwrite,
    input  logic       [  APB_ADDR_WIDTH-1:0] paddr,
    input  logic       [  APB_DATA_WIDTH-1:0] pwdata,
    input  logic       [APB_DATA_WIDTH/8-1:0] pstrb,
    input  logic       [                 2:0] pprot,
    output logic                              pready,
    output logic       [  APB_DATA_WIDTH-1:0] prdata,
    output logic                              pslverr,
    // otp
    output logic                              otp_req_valid,
    input  logic                              otp_req_ready,
    output logic                              otp_req_write,
    output logic       [  OTP_ADDR_WIDTH-1:0] otp_req_addr,
    output logic       [  OTP_DATA_WIDTH-1:0] otp_req_wdata,
    input  logic                              otp_rsp_valid,
    input  logic       [  OTP_DATA_WIDTH-1:0] otp_rsp_rdata,
    input  logic                              otp_rsp_error,
    // entropy
    input  logic                              entropy_valid,
    output logic                              entropy_ready,
    input  logic       [   ENTROPY_WIDTH-1:0] entropy_data,
    // puf macro
    output logic                              puf_req_valid,
    input  logic                              puf_req_ready,
    output logic       [  PUF_ADDR_WIDTH-1:0] puf_req_addr,
    input  logic                              puf_rsp_valid,
    input  logic       [  PUF_DATA_WIDTH-1:0] puf_rsp_data,
    // device key to the secure element's crypto engine
    output logic       [       KEY_WIDTH-1:0] device_key_o,
    output logic                              device_key_valid_o,
    // memory test bus
    output mbist_cmd_t                        mbist_cmd,
    input  mbist_ret_t [    CFG.NUM_MEMS-1:0] mbist_ret,
    input  logic                              mbist_chain_ret
);

  // resets
  logic sys_rst_n;

  // puf device key
  localparam int unsigned FIX_GROUP_WIDTH = $clog2(record_bytes(CFG) / RS_CHIEN_POSITIONS + 1);

  logic                                                puf_cmac_req_valid;
  logic                                                puf_cmac_req_ready;
  cmac_req_t                                           puf_cmac_req;
  logic                                                puf_cmac_rsp_valid;
  cmac_rsp_t                                           puf_cmac_rsp;
  logic        [   PUF_SECRET_WIDTH-1:0]               puf_secret;
  logic        [          KEY_WIDTH-1:0]               puf_aes_key;
  logic                                                puf_otp_req_valid;
  logic                                                puf_otp_req_ready;
  otp_req_t                                            puf_otp_req;
  logic                                                puf_otp_rsp_valid;
  otp_rsp_t                                            puf_otp_rsp;
  logic                                                puf_program_enable;
  logic        [          PUF_SLOTS-1:0]               puf_sealed;
  logic                                                puf_decode_valid;
  logic        [           GF_WIDTH-1:0]               puf_decode_byte;
  logic                                                puf_fix_valid;
  logic        [    FIX_GROUP_WIDTH-1:0]               puf_fix_group;
  logic        [ RS_CHIEN_POSITIONS-1:0][GF_WIDTH-1:0] puf_fix;
  logic                                                puf_verdict_valid;
  logic                                                puf_verdict_failed;
  logic        [PUF_CORRECTED_WIDTH-1:0]               puf_verdict_corrected;
  logic                                                puf_encode_start;
  logic                                                puf_encode_valid;
  logic        [           GF_WIDTH-1:0]               puf_encode_byte;
  logic                                                puf_encode_clear;
  logic                                                puf_entropy_ready;
  logic                                                auth_entropy_ready;
  logic                                                puf_done;
  logic                                                puf_boot_done;
  logic                                                puf_fault;
  logic                                                puf_key_loaded;
  logic                                                puf_enrolling;
  logic                                                puf_entropy_alarm;
  puf_status_t                                         puf_status;
  logic                                                key_allowed;
  puf_req_t                                            puf_req;
  puf_rsp_t                                            puf_rsp;

  assign puf_req_addr  = puf_req.addr;
  assign puf_rsp.data  = puf_rsp_data;

  // one draw at a time, so the readies never meet
  assign entropy_ready = auth_entropy_ready | puf_entropy_ready;

  bfs_reset_sync u_sys_reset (
      .clk   (clk),
      .rst_n (rst_n),
      .rst_no(sys_rst_n)
  );

  // lbist configuration and results
  logic          [CFG.LBIST_SEEDS-1:0][      PRPG_WIDTH-1:0] lbist_seed;
  logic          [CFG.LBIST_SEEDS-1:0][SEED_COUNT_WIDTH-1:0] lbist_count;
  logic          [CFG.LBIST_SEEDS-1:0][      MISR_WIDTH-1:0] lbist_signature;
  logic          [ CFG.NUM_CHAINS-1:0]                       lbist_mask;
  logic          [CFG.LBIST_SEEDS-1:0][       MAX_CORES-1:0] lbist_skip;
  logic                                                      lbist_table_ok;
  logic                                                      lbist_budget_ok;
  lbist_cores_t                                              lbist_cores;
  logic                                                      lbist_done;
  lbist_status_t                                             lbist_status;

  // tap and crossings
  logic                                                      sys_ready;
  logic                                                      sys_ready_tck;
  logic                                                      tap_reset_tck;
  logic                                                      tck_side_rst_n;
  logic                                                      tap_reset_sys;
  logic                                                      tap_cmd_valid_tck;
  logic                                                      tap_cmd_ready_tck;
  tap_cmd_t                                                  tap_cmd_tck;
  logic                                                      tap_cmd_valid;
  tap_cmd_t                                                  tap_cmd;
  logic                                                      tap_cmd_accept;
  logic                                                      tap_cmd_dropped;
  logic                                                      snapshot_valid;
  logic                                                      snapshot_ready;
  tap_snapshot_t                                             snapshot;
  logic                                                      snapshot_valid_tck;
  tap_snapshot_t                                             snapshot_tck;

  bfs_tap u_tap (
      .tck             (tck),
      .trst_n          (trst_n),
      .tms             (tms),
      .tdi             (tdi),
      .tdo             (tdo),
      .tdo_oe          (tdo_oe),
      .tap_reset_o     (tap_reset_tck),
      .sys_ready_i     (sys_ready_tck),
      .cmd_valid_o     (tap_cmd_valid_tck),
      .cmd_ready_i     (tap_cmd_ready_tck),
      .cmd_o           (tap_cmd_tck),
      .snapshot_valid_i(snapshot_valid_tck),
      .snapshot_i      (snapshot_tck)
  );

  // the tck half of each crossing is also reset in Test-Logic-Reset; the
  // reset flop of the tap is forced by trst_n, so this reset is glitch free
  assign tck_side_rst_n = trst_n & ~tap_reset_tck;

  bfs_sync_cell #(
      .WIDTH      (1),
      .RESET_VALUE(1'b0)
  ) u_sys_ready_sync (
      .clk  (tck),
      .rst_n(trst_n),
      .d_i  (sys_ready),
      .q_o  (sys_ready_tck)
  );

  bfs_sync_cell #(
      .WIDTH      (1),
      .RESET_VALUE(1'b0)
  ) u_tap_reset_sync (
      .clk  (clk),
      .rst_n(sys_rst_n),
      .d_i  (tap_reset_tck),
      .q_o  (tap_reset_sys)
  );

  bfs_cdc_handshake #(
      .payload_t(tap_cmd_t)
  ) u_cmd_crossing (
      .src_clk      (tck),
      .src_rst_n    (tck_side_rst_n),
      .src_valid_i  (tap_cmd_valid_tck),
      .src_ready_o  (tap_cmd_ready_tck),
      .src_payload_i(tap_cmd_tck),
      .dst_clk      (clk),
      .dst_rst_n    (sys_rst_n),
      .dst_accept_i (tap_cmd_accept),
      .dst_valid_o  (tap_cmd_valid),
      .dst_payload_o(tap_cmd),
      .dst_dropped_o(tap_cmd_dropped)
  );

  bfs_cdc_handshake #(
      .payload_t(tap_snapshot_t)
  ) u_snapshot_crossing (
      .src_clk      (clk),
      .src_rst_n    (sys_rst_n),
      .src_valid_i  (snapshot_valid),
      .src_ready_o  (snapshot_ready),
      .src_payload_i(snapshot),
      .dst_clk      (tck),
      .dst_rst_n    (tck_side_rst_n),
      .dst_accept_i (1'b1),
      .dst_valid_o  (snapshot_valid_tck),
      .dst_payload_o(snapshot_tck),
      .dst_dropped_o()
  );

  // crypto
  logic                        cmac_req_valid;
  logic                        cmac_req_ready;
  cmac_req_t                   cmac_req;
  logic                        cmac_rsp_valid;
  cmac_rsp_t                   cmac_rsp;
  logic                        cmac_aes_req_valid;
  logic                        cmac_aes_req_ready;
  aes_req_t                    cmac_aes_req;
  logic                        cmac_aes_rsp_valid;
  aes_rsp_t                    cmac_aes_rsp;
  logic                        aes_in_valid;
  logic                        aes_in_ready;
  logic      [  KEY_WIDTH-1:0] aes_key;
  logic      [BLOCK_WIDTH-1:0] aes_block;
  logic                        aes_out_valid;
  logic      [BLOCK_WIDTH-1:0] aes_out_block;
  logic      [  KEY_WIDTH-1:0] test_key;
  logic      [  KEY_WIDTH-1:0] scan_key;
  logic      [  KEY_WIDTH-1:0] session_key;
  logic      [  KEY_WIDTH-1:0] keystream_key;
  logic                        ks_aes_req_valid;
  logic                        ks_aes_req_ready;
  aes_req_t                    ks_aes_req;
  logic                        ks_aes_rsp_valid;
  aes_rsp_t                    ks_aes_rsp;

  bfs_cmac u_cmac (
      .clk            (clk),
      .rst_n          (sys_rst_n),
      .req_valid_i    (cmac_req_valid),
      .req_ready_o    (cmac_req_ready),
      .req_i          (cmac_req),
      .rsp_valid_o    (cmac_rsp_valid),
      .rsp_o          (cmac_rsp),
      .puf_req_valid_i(puf_cmac_req_valid),
      .puf_req_ready_o(puf_cmac_req_ready),
      .puf_req_i      (puf_cmac_req),
      .puf_rsp_valid_o(puf_cmac_rsp_valid),
      .puf_rsp_o      (puf_cmac_rsp),
      .secret_i       (puf_secret),
      .aes_req_valid_o(cmac_aes_req_valid),
      .aes_req_ready_i(cmac_aes_req_ready),
      .aes_req_o      (cmac_aes_req),
      .aes_rsp_valid_i(cmac_aes_rsp_valid),
      .aes_rsp_i      (cmac_aes_rsp)
  );

  // the session key slot carries the keystream's own copy, cleared with it
  bfs_aes_arbiter u_aes_arbiter (
      .clk                (clk),
      .rst_n              (sys_rst_n),
      .test_key_i         (test_key),
      .scan_key_i         (scan_key),
      .session_key_i      (keystream_key),
      .puf_key_i          (puf_aes_key),
      .client0_req_valid_i(cmac_aes_req_valid),
      .client0_req_ready_o(cmac_aes_req_ready),
      .client0_req_i      (cmac_aes_req),
      .client0_rsp_valid_o(cmac_aes_rsp_valid),
      .client0_rsp_o      (cmac_aes_rsp),
      .client1_req_valid_i(ks_aes_req_valid),
      .client1_req_ready_o(ks_aes_req_ready),
      .client1_req_i      (ks_aes_req),
      .client1_rsp_valid_o(ks_aes_rsp_valid),
      .client1_rsp_o      (ks_aes_rsp),
      .aes_in_valid_o     (aes_in_valid),
      .aes_in_ready_i     (aes_in_ready),
      .aes_key_o          (aes_key),
      .aes_block_o        (aes_block),
      .aes_out_valid_i    (aes_out_valid),
      .aes_out_block_i    (aes_out_block)
  );

  bfs_aes u_aes (
      .clk        (clk),
      .rst_n      (sys_rst_n),
      .in_valid_i (aes_in_valid),
      .in_ready_o (aes_in_ready),
      .key_i      (aes_key),
      .block_i    (aes_block),
      .out_valid_o(aes_out_valid),
      .out_block_o(aes_out_block)
  );

  // otp and key store
  logic                                               ks_otp_req_valid;
  logic                                               ks_otp_req_ready;
  otp_req_t                                           ks_otp_req;
  logic                                               ks_otp_rsp_valid;
  otp_rsp_t                                           ks_otp_rsp;
  logic                                               auth_otp_req_valid;
  logic                                               auth_otp_req_ready;
  otp_req_t                                           auth_otp_req;
  logic                                               auth_otp_rsp_valid;
  otp_rsp_t                                           auth_otp_rsp;
  logic                                               regs_otp_req_valid;
  logic                                               regs_otp_req_ready;
  otp_req_t                                           regs_otp_req;
  logic                                               regs_otp_rsp_valid;
  otp_rsp_t                                           regs_otp_rsp;
  logic                                               otp_error;
  keystore_status_t                                   keystore_status;
  logic             [$clog2(CFG.ATTEMPT_SLOTS+1)-1:0] log_next_slot;
  logic             [                            4:0] log_lifetime_fails;
  logic                                               log_full;
  logic                                               lock_permanent;
  logic                                               otp_program_valid;
  logic                                               otp_program_error;
  logic             [             OTP_ADDR_WIDTH-1:0] otp_program_addr;
  logic             [             OTP_DATA_WIDTH-1:0] otp_program_wdata;

  // repair slots found at boot, and the repair controller's OTP client
  logic                                               repair_boot_valid;
  repair_entry_t    [        repair_entries(CFG)-1:0] repair_boot_entries;
  logic                                               repair_boot_none;
  slot_state_e      [               REPAIR_SLOTS-1:0] repair_slot_state;
  logic                                               repair_fault;
  logic             [                            1:0] repair_boot_slot;
  logic                                               repair_otp_req_valid;
  logic                                               repair_otp_req_ready;
  otp_req_t                                           repair_otp_req;
  logic                                               repair_otp_rsp_valid;
  otp_rsp_t                                           repair_otp_rsp;

  bfs_otp_ctrl u_otp_ctrl (
      .clk                 (clk),
      .rst_n               (sys_rst_n),
      .client0_req_valid_i (ks_otp_req_valid),
      .client0_req_ready_o (ks_otp_req_ready),
      .client0_req_i       (ks_otp_req),
      .client0_rsp_valid_o (ks_otp_rsp_valid),
      .client0_rsp_o       (ks_otp_rsp),
      .client1_req_valid_i (auth_otp_req_valid),
      .client1_req_ready_o (auth_otp_req_ready),
      .client1_req_i       (auth_otp_req),
      .client1_rsp_valid_o (auth_otp_rsp_valid),
      .client1_rsp_o       (auth_otp_rsp),
      .client2_req_valid_i (regs_otp_req_valid),
      .client2_req_ready_o (regs_otp_req_ready),
      .client2_req_i       (regs_otp_req),
      .client2_rsp_valid_o (regs_otp_rsp_valid),
      .client2_rsp_o       (regs_otp_rsp),
      .client3_req_valid_i (repair_otp_req_valid),
      .client3_req_ready_o (repair_otp_req_ready),
      .client3_req_i       (repair_otp_req),
      .client3_rsp_valid_o (repair_otp_rsp_valid),
      .client3_rsp_o       (repair_otp_rsp),
      .client4_req_valid_i (puf_otp_req_valid),
      .client4_req_ready_o (puf_otp_req_ready),
      .client4_req_i       (puf_otp_req),
      .client4_rsp_valid_o (puf_otp_rsp_valid),
      .client4_rsp_o       (puf_otp_rsp),
      .puf_program_enable_i(puf_program_enable),
      .otp_req_valid_o     (otp_req_valid),
      .otp_req_ready_i     (otp_req_ready),
      .otp_req_write_o     (otp_req_write),
      .otp_req_addr_o      (otp_req_addr),
      .otp_req_wdata_o     (otp_req_wdata),
      .otp_rsp_valid_i     (otp_rsp_valid),
      .otp_rsp_rdata_i     (otp_rsp_rdata),
      .otp_rsp_error_i     (otp_rsp_error),
      .otp_error_o         (otp_error),
      .program_valid_o     (otp_program_valid),
      .program_error_o     (otp_program_error),
      .program_addr_o      (otp_program_addr),
      .program_wdata_o     (otp_program_wdata)
  );

  bfs_keystore #(
      .CFG(CFG)
  ) u_keystore (
      .clk                    (clk),
      .rst_n                  (sys_rst_n),
      .otp_req_valid_o        (ks_otp_req_valid),
      .otp_req_ready_i        (ks_otp_req_ready),
      .otp_req_o              (ks_otp_req),
      .otp_rsp_valid_i        (ks_otp_rsp_valid),
      .otp_rsp_i              (ks_otp_rsp),
      .program_valid_i        (otp_program_valid),
      .program_error_i        (otp_program_error),
      .program_addr_i         (otp_program_addr),
      .program_wdata_i        (otp_program_wdata),
      .status_o               (keystore_status),
      .test_key_o             (test_key),
      .scan_key_o             (scan_key),
      .log_next_slot_o        (log_next_slot),
      .log_lifetime_fails_o   (log_lifetime_fails),
      .log_full_o             (log_full),
      .lock_permanent_o       (lock_permanent),
      .slot_state_o           (repair_slot_state),
      .boot_valid_o           (repair_boot_valid),
      .boot_entries_o         (repair_boot_entries),
      .boot_none_o            (repair_boot_none),
      .repair_fault_o         (repair_fault),
      .boot_slot_o            (repair_boot_slot),
      .puf_sealed_o           (puf_sealed),
      .puf_byte_valid_i       (puf_decode_valid),
      .puf_byte_i             (puf_decode_byte),
      .puf_fix_valid_o        (puf_fix_valid),
      .puf_fix_group_o        (puf_fix_group),
      .puf_fix_o              (puf_fix),
      .puf_verdict_valid_o    (puf_verdict_valid),
      .puf_verdict_failed_o   (puf_verdict_failed),
      .puf_verdict_corrected_o(puf_verdict_corrected)
  );

  // authenticator
  logic         auth_req_valid;
  logic         auth_req_ready;
  auth_req_t    auth_req;
  logic         auth_kill;
  logic         auth_rsp_valid;
  auth_rsp_t    auth_rsp;
  auth_status_t auth_status;
  logic         grant;

  // the PUF controller's draw of the secret has the nonce's repetition alarm
  auth_status_t auth_status_shown;

  always_comb begin
    auth_status_shown = auth_status;
    auth_status_shown.entropy_alarm = auth_status.entropy_alarm | puf_entropy_alarm;
  end

  bfs_auth #(
      .CFG(CFG)
  ) u_auth (
      .clk                 (clk),
      .rst_n               (sys_rst_n),
      .req_valid_i         (auth_req_valid),
      .req_ready_o         (auth_req_ready),
      .req_i               (auth_req),
      .rsp_valid_o         (auth_rsp_valid),
      .rsp_o               (auth_rsp),
      .status_o            (auth_status),
      .entropy_valid_i     (entropy_valid),
      .entropy_ready_o     (auth_entropy_ready),
      .entropy_data_i      (entropy_data),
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
      .log_next_slot_i     (log_next_slot),
      .log_lifetime_fails_i(log_lifetime_fails),
      .log_full_i          (log_full),
      .lock_permanent_i    (lock_permanent),
      .grant_i             (grant),
      .kill_i              (auth_kill),
      .session_key_o       (session_key),
      .session_key_valid_o ()
  );

  // cpu side of the control spine
  status_t                                                       sys_status;
  logic                                                          cpu_req_valid;
  trans_req_t                                                    cpu_req;
  cpu_rsp_t                                                      cpu_rsp;
  logic                                                          cpu_bank_hold;
  logic            [        CFG_BANKS-1:0]                       bank_locked_shown;
  logic                                                          cpu_write_valid;
  logic            [   CFG_ADDR_WIDTH-1:0]                       cpu_write_addr;
  logic            [   CFG_DATA_WIDTH-1:0]                       cpu_write_data;
  logic            [ CFG_DATA_WIDTH/8-1:0]                       cpu_write_strobe;
  logic            [        CFG_BANKS-1:0][CFG_DATA_WIDTH/8-1:0] cfg_write_strobe;
  logic            [   CFG_ADDR_WIDTH-1:0]                       cpu_read_addr;
  logic            [   CFG_DATA_WIDTH-1:0]                       cpu_read_data;

  // control spine
  logic                                                          trans_req_valid;
  logic                                                          trans_req_ready;
  trans_req_t                                                    trans_req;
  logic                                                          trans_rsp_valid;
  trans_rsp_t                                                    trans_rsp;
  logic                                                          trans_busy;
  logic                                                          boot_done;
  logic                                                          core_held;
  logic                                                          check_failed;
  logic            [        CFG_BANKS-1:0]                       bank_lock;
  logic                                                          bank_unlock;
  logic                                                          commit;
  logic                                                          commit_bank;
  logic            [        CFG_BANKS-1:0]                       cfg_write_valid;
  logic            [        CFG_BANKS-1:0][  CFG_ADDR_WIDTH-1:0] cfg_write_addr;
  logic            [        CFG_BANKS-1:0][  CFG_DATA_WIDTH-1:0] cfg_write_data;
  logic            [        CFG_BANKS-1:0]                       cfg_write_refused;
  logic                                                          cfg_read_bank;
  logic            [   CFG_ADDR_WIDTH-1:0]                       cfg_read_addr;
  logic            [   CFG_DATA_WIDTH-1:0]                       cfg_read_data;
  logic            [        CFG_BANKS-1:0]                       bank_locked;
  scan_cfg_t                                                     active_cfg;
  logic            [        CFG_BANKS-1:0]                       bank_flush_slow;
  quiesce_limit_t  [        CFG_BANKS-1:0]                       bank_quiesce_limit;
  logic            [        CFG_BANKS-1:0]                       bank_flush_stagger;
  core_slots_t     [        CFG_BANKS-1:0]                       bank_slots;
  scan_ctrl_t                                                    scan_ctrl;
  scan_stat_t                                                    scan_stat;
  logic            [   CFG.NUM_CHAINS-1:0]                       check_vector;
  logic                                                          tap_write_valid;
  logic            [   CFG_ADDR_WIDTH-1:0]                       tap_write_addr;
  logic            [   CFG_DATA_WIDTH-1:0]                       tap_write_data;
  logic                                                          key_stage;
  logic                                                          key_commit;
  logic                                                          key_drop;

  // memory BIST and repair
  mbist_cfg_t                                                    mbist_cfg;
  mbist_element_t  [   MBIST_ELEMENTS-1:0]                       mbist_table;
  logic                                                          mbist_table_ok;
  logic                                                          mbist_table_refused;
  logic                                                          mbist_boundary;
  logic                                                          mbist_done;
  mbist_status_t                                                 mbist_status;
  mbist_log_t      [MBIST_LOG_ENTRIES-1:0]                       mbist_log;
  repair_status_t                                                repair_status;
  logic                                                          repair_loaded;

  // core wrappers
  mode_e           [        CFG_BANKS-1:0]                       bank_mode;
  wir_codes_t      [        CFG_BANKS-1:0]                       bank_wir_codes;
  logic                                                          wsp_req_valid;
  logic                                                          wsp_req_ready;
  wsp_req_t                                                      wsp_req;
  logic                                                          wsp_abort;
  logic                                                          wsp_rsp_valid;
  wsp_rsp_t                                                      wsp_rsp;
  logic                                                          wsp_isolate;
  logic                                                          wsp_release;
  wrapper_status_t                                               wrapper_status;

  bfs_mode_ctrl #(
      .CFG(CFG)
  ) u_mode_ctrl (
      .clk                (clk),
      .rst_n              (sys_rst_n),
      .tap_cmd_valid_i    (tap_cmd_valid),
      .tap_cmd_i          (tap_cmd),
      .tap_cmd_accept_o   (tap_cmd_accept),
      .tap_dropped_i      (tap_cmd_dropped),
      .snapshot_valid_o   (snapshot_valid),
      .snapshot_ready_i   (snapshot_ready),
      .snapshot_o         (snapshot),
      .tap_reset_i        (tap_reset_sys),
      .auth_req_valid_o   (auth_req_valid),
      .auth_req_ready_i   (auth_req_ready),
      .auth_req_o         (auth_req),
      .auth_kill_o        (auth_kill),
      .auth_rsp_valid_i   (auth_rsp_valid),
      .auth_rsp_i         (auth_rsp),
      .auth_status_i      (auth_status_shown),
      .keystore_status_i  (keystore_status),
      .otp_error_i        (otp_error),
      .trans_req_valid_o  (trans_req_valid),
      .trans_req_ready_i  (trans_req_ready),
      .trans_req_o        (trans_req),
      .trans_rsp_valid_i  (trans_rsp_valid),
      .trans_rsp_i        (trans_rsp),
      .trans_busy_i       (trans_busy),
      .boot_done_i        (boot_done),
      .core_held_i        (core_held),
      .check_failed_i     (check_failed),
      .quiesce_req_i      (quiesce_req),
      .bank_locked_i      (bank_locked_shown),
      .cfg_write_valid_o  (tap_write_valid),
      .cfg_write_addr_o   (tap_write_addr),
      .cfg_write_data_o   (tap_write_data),
      .cfg_write_refused_i(cfg_write_refused[BANK_TAP]),
      .cfg_read_addr_o    (cfg_read_addr),
      .cfg_read_data_i    (cfg_read_data),
      .check_vector_i     (check_vector),
      .active_mode_i      (scan_ctrl.mode),
      .lbist_status_i     (lbist_status),
      .mbist_status_i     (mbist_status),
      .repair_status_i    (repair_status),
      .puf_fault_i        (puf_fault),
      .puf_key_loaded_i   (puf_key_loaded),
      .puf_enrolling_i    (puf_enrolling),
      .wrapper_status_i   (wrapper_status),
      .key_allowed_o      (key_allowed),
      .sys_ready_o        (sys_ready),
      .alarm_o            (alarm_o),
      .grant_o            (grant),
      .status_o           (sys_status),
      .cpu_req_valid_i    (cpu_req_valid),
      .cpu_req_i          (cpu_req),
      .cpu_rsp_o          (cpu_rsp)
  );

  // the cpu bank shows as locked from the run command on
  assign bank_locked_shown = {bank_locked[BANK_CPU] | cpu_bank_hold, bank_locked[BANK_TAP]};

  always_comb begin
    cfg_write_valid = '0;
    cfg_write_addr = '0;
    cfg_write_data = '0;
    cfg_write_strobe = '0;
    cfg_write_valid[BANK_TAP] = tap_write_valid;
    cfg_write_addr[BANK_TAP] = tap_write_addr;
    cfg_write_data[BANK_TAP] = tap_write_data;
    cfg_write_strobe[BANK_TAP] = '1;
    cfg_write_valid[BANK_CPU] = cpu_write_valid;
    cfg_write_addr[BANK_CPU] = cpu_write_addr;
    cfg_write_data[BANK_CPU] = cpu_write_data;
    cfg_write_strobe[BANK_CPU] = cpu_write_strobe;
    cfg_read_bank = 1'b0;
  end

  bfs_cfg_regs #(
      .CFG(CFG)
  ) u_cfg_regs (
      .clk                 (clk),
      .rst_n               (sys_rst_n),
      .write_valid_i       (cfg_write_valid),
      .write_addr_i        (cfg_write_addr),
      .write_data_i        (cfg_write_data),
      .write_strobe_i      (cfg_write_strobe),
      .write_refused_o     (cfg_write_refused),
      .read_bank_i         (cfg_read_bank),
      .read_addr_i         (cfg_read_addr),
      .read_data_o         (cfg_read_data),
      .cpu_read_addr_i     (cpu_read_addr),
      .cpu_read_data_o     (cpu_read_data),
      .lock_i              (bank_lock),
      .unlock_i            (bank_unlock),
      .locked_o            (bank_locked),
      .commit_i            (commit),
      .commit_bank_i       (commit_bank),
      .active_o            (active_cfg),
      .bank_flush_slow_o   (bank_flush_slow),
      .bank_quiesce_limit_o(bank_quiesce_limit),
      .bank_flush_stagger_o(bank_flush_stagger),
      .bank_slots_o        (bank_slots),
      .bank_mode_o         (bank_mode),
      .bank_wir_codes_o    (bank_wir_codes),
      .lbist_seed_o        (lbist_seed),
      .lbist_count_o       (lbist_count),
      .lbist_signature_o   (lbist_signature),
      .lbist_mask_o        (lbist_mask),
      .lbist_skip_o        (lbist_skip),
      .lbist_table_ok_o    (lbist_table_ok),
      .lbist_budget_ok_o   (lbist_budget_ok),
      .mbist_cfg_o         (mbist_cfg),
      .mbist_table_o       (mbist_table),
      .mbist_table_ok_o    (mbist_table_ok),
      .mbist_status_i      (mbist_status),
      .repair_status_i     (repair_status),
      .mbist_log_i         (mbist_log),
      .puf_status_i        (puf_status),
      .wrapper_status_i    (wrapper_status),
      .lbist_cores_i       (lbist_cores)
  );

  always_comb begin
    lbist_cores = '0;
    lbist_cores.budget_error = lbist_status.budget_error;
    lbist_cores.fail_cores = lbist_status.fail_cores;
  end

  bfs_transition_seq #(
      .CFG(CFG)
  ) u_transition_seq (
      .clk                 (clk),
      .rst_n               (sys_rst_n),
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
      .active_i            (active_cfg),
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
      .repair_loaded_i     (repair_loaded),
      .enroll_done_i       (puf_done),
      .puf_boot_done_i     (puf_boot_done),
      .key_stage_o         (key_stage),
      .key_commit_o        (key_commit),
      .key_drop_o          (key_drop),
      .wsp_req_valid_o     (wsp_req_valid),
      .wsp_req_ready_i     (wsp_req_ready),
      .wsp_req_o           (wsp_req),
      .wsp_abort_o         (wsp_abort),
      .wsp_rsp_valid_i     (wsp_rsp_valid),
      .wsp_rsp_i           (wsp_rsp),
      .wsp_isolate_o       (wsp_isolate),
      .wsp_release_o       (wsp_release),
      .core_wrap_flush_i   (core_wrap_flush)
  );

  bfs_wsp_ctrl #(
      .CFG(CFG)
  ) u_wsp_ctrl (
      .clk              (clk),
      .rst_n            (sys_rst_n),
      .req_valid_i      (wsp_req_valid),
      .req_ready_o      (wsp_req_ready),
      .req_i            (wsp_req),
      .abort_i          (wsp_abort),
      .rsp_valid_o      (wsp_rsp_valid),
      .rsp_o            (wsp_rsp),
      .isolate_i        (wsp_isolate),
      .release_i        (wsp_release),
      .scan_busy_i      (scan_ctrl.open || scan_ctrl.run),
      .wsp_wrstn_o      (wsp_wrstn),
      .wsp_select_wir_o (wsp_select_wir),
      .wsp_shift_o      (wsp_shift),
      .wsp_capture_o    (wsp_capture),
      .wsp_update_o     (wsp_update),
      .wsp_si_o         (wsp_si),
      .wsp_so_i         (wsp_so),
      .core_wrap_flush_o(core_wrap_flush),
      .status_o         (wrapper_status)
  );

  // keystream
  logic                           key_tick_valid;
  logic [ 2*CFG.NUM_CHANNELS-1:0] key_tick_bits;
  logic                           key_tick_take;
  logic [butterfly_bits(CFG)-1:0] butterfly_control;
  logic                           butterfly_ready;
  logic                           butterfly_advance;

  bfs_keystream #(
      .CFG(CFG)
  ) u_keystream (
      .clk              (clk),
      .rst_n            (sys_rst_n),
      .session_key_i    (session_key),
      .stage_i          (key_stage),
      .commit_i         (key_commit),
      .drop_i           (key_drop),
      .grant_i          (grant),
      .open_i           (scan_ctrl.open),
      .aes_req_valid_o  (ks_aes_req_valid),
      .aes_req_ready_i  (ks_aes_req_ready),
      .aes_req_o        (ks_aes_req),
      .aes_rsp_valid_i  (ks_aes_rsp_valid),
      .aes_rsp_i        (ks_aes_rsp),
      .key_o            (keystream_key),
      .tick_valid_o     (key_tick_valid),
      .tick_bits_o      (key_tick_bits),
      .tick_take_i      (key_tick_take),
      .control_o        (butterfly_control),
      .control_ready_o  (butterfly_ready),
      .control_advance_i(butterfly_advance)
  );

  // scan path
  lbist_ctrl_t                      lbist_ctrl;
  lbist_tick_t                      lbist_tick;
  logic        [CFG.NUM_CHAINS-1:0] lbist_chains;
  logic        [CFG.NUM_CHAINS-1:0] fold_chains;

  bfs_scan_port #(
      .CFG(CFG)
  ) u_scan_port (
      .clk                (clk),
      .rst_n              (sys_rst_n),
      .scan_ctrl_i        (scan_ctrl),
      .active_i           (active_cfg),
      .scan_stat_o        (scan_stat),
      .check_vector_o     (check_vector),
      .tick_allow_i       (1'b1),
      .lbist_ctrl_i       (lbist_ctrl),
      .lbist_tick_o       (lbist_tick),
      .lbist_chains_i     (lbist_chains),
      .fold_chains_o      (fold_chains),
      .key_tick_valid_i   (key_tick_valid),
      .key_tick_bits_i    (key_tick_bits),
      .key_tick_take_o    (key_tick_take),
      .control_i          (butterfly_control),
      .control_ready_i    (butterfly_ready),
      .control_advance_o  (butterfly_advance),
      .scan_in_i          (scan_in),
      .scan_out_o         (scan_out),
      .scan_strobe_o      (scan_strobe),
      .chain_in_o         (chain_in),
      .chain_out_i        (chain_out),
      .core_scan_enable_o (core_scan_enable),
      .core_clock_enable_o(core_clock_enable)
  );

  // a refused table belongs to the mode just committed
  logic lbist_table_refused;

  assign lbist_table_refused = trans_rsp_valid && trans_rsp.refusal == COMMIT_TABLE_REFUSED &&
      active_cfg.mode == MODE_LBIST;

  // of the refusals, those of the budget check
  logic lbist_budget_refused;

  assign lbist_budget_refused = lbist_table_refused && !lbist_budget_ok;

  // lbist engine
  bfs_lbist #(
      .CFG(CFG)
  ) u_lbist (
      .clk             (clk),
      .rst_n           (sys_rst_n),
      .scan_ctrl_i     (scan_ctrl),
      .seeds_i         (active_cfg.lbist_seeds),
      .seed_i          (lbist_seed),
      .count_i         (lbist_count),
      .signature_i     (lbist_signature),
      .mask_i          (lbist_mask),
      .pattern_o       (lbist_ctrl),
      .tick_i          (lbist_tick),
      .chains_o        (lbist_chains),
      .fold_i          (fold_chains),
      .table_refused_i (lbist_table_refused),
      .skip_i          (lbist_skip),
      .budget_refused_i(lbist_budget_refused),
      .done_o          (lbist_done),
      .status_o        (lbist_status)
  );

  // memory BIST engine
  mbist_cmd_t engine_cmd;
  logic       dirty_set;
  logic       program_start;
  logic       program_done;

  assign mbist_table_refused = trans_rsp_valid && trans_rsp.refusal == COMMIT_TABLE_REFUSED &&
      active_cfg.mode == MODE_MBIST;

  bfs_mbist #(
      .CFG(CFG)
  ) u_mbist (
      .clk            (clk),
      .rst_n          (sys_rst_n),
      .scan_ctrl_i    (scan_ctrl),
      .mbist_cfg_i    (mbist_cfg),
      .table_i        (mbist_table),
      .table_refused_i(mbist_table_refused),
      .boundary_o     (mbist_boundary),
      .done_o         (mbist_done),
      .status_o       (mbist_status),
      .log_o          (mbist_log),
      .cmd_o          (engine_cmd),
      .ret_i          (mbist_ret),
      .dirty_set_o    (dirty_set),
      .program_start_o(program_start),
      .program_done_i (program_done)
  );

  // repair controller and its record encoder
  logic                                          chain_capture;
  logic                                          chain_shift;
  logic                                          chain_update;
  logic                                          chain_si;
  logic                                          repair_encode_start;
  logic                                          repair_encode_valid;
  logic           [  GF_WIDTH-1:0]               repair_encode_byte;
  logic                                          encode_start;
  logic                                          encode_valid;
  logic           [  GF_WIDTH-1:0]               encode_byte;
  logic                                          encode_done;
  logic           [2*CFG.RS_T-1:0][GF_WIDTH-1:0] encode_parity;
  // the repair controller fills the program fields only
  /* verilator lint_off UNUSEDSIGNAL */
  repair_status_t                                repair_ctrl_status;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                          repair_abort;

  // the stop of an abort ends a program at once; a challenge or an exit lets the record finish
  assign repair_abort = scan_ctrl.stop;

  bfs_repair_ctrl #(
      .CFG(CFG)
  ) u_repair_ctrl (
      .clk            (clk),
      .rst_n          (sys_rst_n),
      .boot_valid_i   (repair_boot_valid),
      .boot_entries_i (repair_boot_entries),
      .boot_none_i    (repair_boot_none),
      .boot_done_o    (repair_loaded),
      .program_start_i(program_start),
      .program_done_o (program_done),
      .abort_i        (repair_abort),
      .lifecycle_i    (keystore_status.lifecycle),
      .dirty_set_i    (dirty_set),
      .slot_state_i   (repair_slot_state),
      .status_o       (repair_ctrl_status),
      .chain_capture_o(chain_capture),
      .chain_shift_o  (chain_shift),
      .chain_update_o (chain_update),
      .chain_si_o     (chain_si),
      .chain_ret_i    (mbist_chain_ret),
      .encode_start_o (repair_encode_start),
      .encode_valid_o (repair_encode_valid),
      .encode_byte_o  (repair_encode_byte),
      .encode_done_i  (encode_done),
      .encode_parity_i(encode_parity),
      .otp_req_valid_o(repair_otp_req_valid),
      .otp_req_ready_i(repair_otp_req_ready),
      .otp_req_o      (repair_otp_req),
      .otp_rsp_valid_i(repair_otp_rsp_valid),
      .otp_rsp_i      (repair_otp_rsp)
  );

  // an enrollment and a repair program never share a session, so an idle client drives zero
  assign encode_start = repair_encode_start | puf_encode_start;
  assign encode_valid = repair_encode_valid | puf_encode_valid;
  assign encode_byte  = repair_encode_byte | puf_encode_byte;

  bfs_rs_encoder #(
      .CFG(CFG)
  ) u_rs_encoder (
      .clk     (clk),
      .rst_n   (sys_rst_n),
      .start_i (encode_start),
      .clear_i (puf_encode_clear),
      .valid_i (encode_valid),
      .byte_i  (encode_byte),
      .done_o  (encode_done),
      .parity_o(encode_parity)
  );

  // PUF controller, with its voter and its two read ports
  assign puf_program_enable = puf_enrolling;

  bfs_puf_ctrl #(
      .CFG(CFG)
  ) u_puf_ctrl (
      .clk                (clk),
      .rst_n              (sys_rst_n),
      .puf_req_valid_o    (puf_req_valid),
      .puf_req_ready_i    (puf_req_ready),
      .puf_req_o          (puf_req),
      .puf_rsp_valid_i    (puf_rsp_valid),
      .puf_rsp_i          (puf_rsp),
      .otp_req_valid_o    (puf_otp_req_valid),
      .otp_req_ready_i    (puf_otp_req_ready),
      .otp_req_o          (puf_otp_req),
      .otp_rsp_valid_i    (puf_otp_rsp_valid),
      .otp_rsp_i          (puf_otp_rsp),
      .keystore_done_i    (keystore_status.done),
      .sealed_i           (puf_sealed),
      .lifecycle_i        (keystore_status.lifecycle),
      .decode_valid_o     (puf_decode_valid),
      .decode_byte_o      (puf_decode_byte),
      .fix_valid_i        (puf_fix_valid),
      .fix_group_i        (puf_fix_group),
      .fix_i              (puf_fix),
      .verdict_valid_i    (puf_verdict_valid),
      .verdict_failed_i   (puf_verdict_failed),
      .verdict_corrected_i(puf_verdict_corrected),
      .encode_start_o     (puf_encode_start),
      .encode_valid_o     (puf_encode_valid),
      .encode_byte_o      (puf_encode_byte),
      .encode_clear_o     (puf_encode_clear),
      .encode_done_i      (encode_done),
      .encode_parity_i    (encode_parity),
      .entropy_valid_i    (entropy_valid),
      .entropy_ready_o    (puf_entropy_ready),
      .entropy_data_i     (entropy_data),
      .cmac_req_valid_o   (puf_cmac_req_valid),
      .cmac_req_ready_i   (puf_cmac_req_ready),
      .cmac_req_o         (puf_cmac_req),
      .cmac_rsp_valid_i   (puf_cmac_rsp_valid),
      .cmac_rsp_i         (puf_cmac_rsp),
      .secret_o           (puf_secret),
      .aes_key_o          (puf_aes_key),
      .scan_ctrl_i        (scan_ctrl),
      .done_o             (puf_done),
      .key_allowed_i      (key_allowed),
      .device_key_o       (device_key_o),
      .device_key_valid_o (device_key_valid_o),
      .boot_done_o        (puf_boot_done),
      .status_o           (puf_status),
      .fault_o            (puf_fault),
      .key_loaded_o       (puf_key_loaded),
      .enrolling_o        (puf_enrolling),
      .entropy_alarm_o    (puf_entropy_alarm)
  );

  // a slot found at boot counts as loaded once the repair controller has shifted it in
  logic boot_slot_found_q;
  logic repair_boot_loaded;

  always_ff @(posedge clk or negedge sys_rst_n) begin
    if (!sys_rst_n) boot_slot_found_q <= 1'b0;
    else if (repair_boot_valid) boot_slot_found_q <= 1'b1;
  end

  assign repair_boot_loaded = boot_slot_found_q && repair_loaded;

  // the boot and slot fields come from the key store, the rest from the repair controller
  always_comb begin
    repair_status = '0;
    repair_status.program_status = repair_ctrl_status.program_status;
    repair_status.dirty = repair_ctrl_status.dirty;
    repair_status.programming = repair_ctrl_status.programming;
    repair_status.fault = repair_ctrl_status.fault || repair_fault;
    repair_status.boot_loaded = repair_boot_loaded;
    repair_status.boot_slot = repair_boot_slot;
    repair_status.slots = repair_slot_state;
  end

  // the bus takes the engine's fields and the chain fields, each straight from its flop
  always_comb begin
    mbist_cmd = engine_cmd;
    mbist_cmd.chain_capture = chain_capture;
    mbist_cmd.chain_shift = chain_shift;
    mbist_cmd.chain_update = chain_update;
    mbist_cmd.chain_si = chain_si;
  end

  // register block and scheduler
  logic cpu_run;
  logic cpu_abort;
  logic run_done;
  logic run_error;
  logic abort_done;
  refusal_e run_refusal;
  logic cpu_bank_busy;

  // the register block refuses a write exactly when the bank would
  assign cpu_bank_busy = bank_locked[BANK_CPU] | bank_lock[BANK_CPU] | cpu_bank_hold;

  bfs_apb_regs #(
      .CFG(CFG)
  ) u_apb_regs (
      .clk                (clk),
      .rst_n              (sys_rst_n),
      .psel_i             (psel),
      .penable_i          (penable),
      .pwrite_i           (pwrite),
      .paddr_i            (paddr),
      .pwdata_i           (pwdata),
      .pstrb_i            (pstrb),
      .pprot_i            (pprot),
      .pready_o           (pready),
      .prdata_o           (prdata),
      .pslverr_o          (pslverr),
      .irq_o              (irq_o),
      .status_i           (sys_status),
      .lbist_status_i     (lbist_status),
      .keystore_error_i   (keystore_status.error),
      .otp_error_i        (otp_error | auth_status.otp_error),
      .alarm_i            (alarm_o),
      .check_vector_i     (check_vector),
      .puf_status_i       (puf_status),
      .wrapper_status_i   (wrapper_status),
      .bank_write_valid_o (cpu_write_valid),
      .bank_write_addr_o  (cpu_write_addr),
      .bank_write_data_o  (cpu_write_data),
      .bank_write_strobe_o(cpu_write_strobe),
      .bank_locked_i      (cpu_bank_busy),
      .bank_read_addr_o   (cpu_read_addr),
      .bank_read_data_i   (cpu_read_data),
      .run_o              (cpu_run),
      .abort_o            (cpu_abort),
      .run_done_i         (run_done),
      .run_error_i        (run_error),
      .abort_done_i       (abort_done),
      .run_refusal_i      (run_refusal),
      .otp_req_valid_o    (regs_otp_req_valid),
      .otp_req_ready_i    (regs_otp_req_ready),
      .otp_req_o          (regs_otp_req),
      .otp_rsp_valid_i    (regs_otp_rsp_valid),
      .otp_rsp_i          (regs_otp_rsp)
  );

  bfs_scheduler u_scheduler (
      .clk            (clk),
      .rst_n          (sys_rst_n),
      .run_i          (cpu_run),
      .abort_i        (cpu_abort),
      .done_o         (run_done),
      .error_o        (run_error),
      .abort_done_o   (abort_done),
      .refusal_o      (run_refusal),
      .bank_hold_o    (cpu_bank_hold),
      .bank_locked_i  (bank_locked[BANK_CPU]),
      .cpu_req_valid_o(cpu_req_valid),
      .cpu_req_o      (cpu_req),
      .cpu_rsp_i      (cpu_rsp),
      .lbist_status_i (lbist_status)
  );

`ifndef SYNTHESIS
  // disable iff is not a synchronous use of the reset
  /* verilator lint_off SYNCASYNCNET */

  // the access phase already reported the outcome of every cpu bank write
  cpu_write_never_refused_a :
  assert property (@(posedge clk) disable iff (!sys_rst_n) !cfg_write_refused[BANK_CPU]);

  // Flush as seen at each core: a shift with its four enables and zero chain inputs, the last
  // FLUSH_VERIFY of them with zero chain outputs; any other clock of that core ends it. The
  // cores of a staggered flush shift on their own edges, so each core is followed alone.
  localparam int unsigned FLUSH_TOTAL = flush_length(CFG);
  localparam int unsigned RUN_WIDTH = $clog2(FLUSH_TOTAL + 1);
  localparam logic [RUN_WIDTH-1:0] FLUSH_RUN = RUN_WIDTH'(FLUSH_TOTAL);
  localparam logic [RUN_WIDTH-1:0] VERIFY_RUN = RUN_WIDTH'(CFG.FLUSH_VERIFY);
  localparam int unsigned GROUPS = CFG.CAPTURE_GROUPS;
  localparam int unsigned CORE_CHAINS = CFG.NUM_CHAINS / CFG.NUM_CORES;

  logic [CFG.NUM_CORES-1:0] core_clocked;
  logic [CFG.NUM_CORES-1:0] core_shift;
  logic [CFG.NUM_CORES-1:0] core_flushed;
  logic flushed_q;

  for (genvar k = 0; k < CFG.NUM_CORES; k++) begin : g_core_flush
    logic [RUN_WIDTH-1:0] zero_in_q;
    logic [RUN_WIDTH-1:0] zero_out_q;

    assign core_clocked[k] = core_clock_enable[k*GROUPS+:GROUPS] != '0;
    assign core_shift[k] = core_scan_enable && core_clock_enable[k*GROUPS+:GROUPS] == '1 &&
        chain_in[k*CORE_CHAINS+:CORE_CHAINS] == '0;
    assign core_flushed[k] = zero_in_q == FLUSH_RUN && zero_out_q == VERIFY_RUN;

    always_ff @(posedge clk or negedge sys_rst_n) begin
      if (!sys_rst_n) begin
        zero_in_q  <= '0;
        zero_out_q <= '0;
      end else if (core_clocked[k] && !core_shift[k]) begin
        zero_in_q  <= '0;
        zero_out_q <= '0;
      end else if (core_shift[k]) begin
        if (zero_in_q != FLUSH_RUN) zero_in_q <= zero_in_q + 1'b1;
        if (chain_out[k*CORE_CHAINS+:CORE_CHAINS] != '0) zero_out_q <= '0;
        else if (zero_out_q != VERIFY_RUN) zero_out_q <= zero_out_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge sys_rst_n) begin
    if (!sys_rst_n) flushed_q <= 1'b0;
    else if (scan_ctrl.flush_clear) flushed_q <= 1'b0;
    else if (core_flushed == '1) flushed_q <= 1'b1;
  end

  // no pin bit, pattern or commit before the core is seen flushed
  pins_after_flush_a :
  assert property (@(posedge clk) disable iff (!sys_rst_n)
      scan_strobe || scan_out != '0 || scan_ctrl.run || commit |-> flushed_q);

  // commit at a pattern boundary, with the core at rest
  commit_boundary_a :
  assert property (@(posedge clk) disable iff (!sys_rst_n)
      commit |-> scan_stat.idle && !scan_strobe && core_clock_enable == '0);

  // A command's select is decided from the scan control of the cycle before it leaves, so in
  // the cycle after run falls the last select is still on the bus, with the core held.
  logic mbist_run_q;

  always_ff @(posedge clk or negedge sys_rst_n) begin
    if (!sys_rst_n) mbist_run_q <= 1'b0;
    else mbist_run_q <= scan_ctrl.mode == MODE_MBIST && scan_ctrl.run && scan_ctrl.hold;
  end

  select_in_mbist_a :
  assert property (@(posedge clk) disable iff (!sys_rst_n)
      mbist_cmd.select != '0 |->
      mbist_run_q && scan_ctrl.mode == MODE_MBIST && scan_ctrl.hold && quiesce_req);

  // abort source: an APB abort since the last abort taken by the sequencer,
  // otherwise the TAP side (CONFIG abort, TAP reset or grant expiry)
  logic abort_taken;
  logic apb_abort_seen_q;
  logic abort_tap;
  logic abort_apb;
  logic abort_tap_q;
  logic abort_apb_q;
  logic [CLOCK_ENABLES-1:0] clock_enable_q;
  logic launch_at_pins;

  assign abort_taken = trans_req_valid && trans_req_ready && trans_req.kind == TRANS_ABORT;
  assign abort_apb   = abort_taken && apb_abort_seen_q;
  assign abort_tap   = abort_taken && !apb_abort_seen_q;

  always_ff @(posedge clk or negedge sys_rst_n) begin
    if (!sys_rst_n) begin
      apb_abort_seen_q <= 1'b0;
      abort_tap_q <= 1'b0;
      abort_apb_q <= 1'b0;
      clock_enable_q <= '0;
    end else begin
      if (cpu_abort) apb_abort_seen_q <= 1'b1;
      else if (abort_taken || abort_done) apb_abort_seen_q <= 1'b0;
      abort_tap_q <= abort_tap;
      abort_apb_q <= abort_apb;
      clock_enable_q <= core_clock_enable;
    end
  end

  // phase of the abort, in the cycle the sequencer takes it
  logic in_mask;
  logic in_fill;
  logic in_shift;
  logic in_capture;
  logic in_unload;

  assign in_mask = u_scan_port.u_capture_seq.phase_q == PHASE_MASK;
  assign in_fill = u_scan_port.u_capture_seq.phase_q == PHASE_FILL;
  assign in_shift = u_scan_port.u_capture_seq.phase_q == PHASE_SHIFT &&
      !u_scan_port.u_capture_seq.unload_q;
  assign in_capture = u_scan_port.u_capture_seq.phase_q == PHASE_CAPTURE;
  assign in_unload = u_scan_port.u_capture_seq.phase_q == PHASE_SHIFT &&
      u_scan_port.u_capture_seq.unload_q;

  // The stop of an abort taken in the cycle before a launch pulse at the pins blocks the
  // capture pulse that would follow it. A launch raises one group, of one core under stagger
  // or of every core of the seed without it.
  logic [GROUPS-1:0] group_pulse;

  always_comb begin
    group_pulse = '0;
    for (int unsigned k = 0; k < CFG.NUM_CORES; k++) begin
      group_pulse = group_pulse | core_clock_enable[k*GROUPS+:GROUPS];
    end
  end

  assign launch_at_pins = !core_scan_enable && $onehot(
      group_pulse
  ) && (core_clock_enable & clock_enable_q) == '0;

  cp_abort_ack_wait_tap :
  cover property (@(posedge clk) disable iff (!sys_rst_n) abort_tap && u_transition_seq.in_ack_wait);
  cp_abort_ack_wait_apb :
  cover property (@(posedge clk) disable iff (!sys_rst_n) abort_apb && u_transition_seq.in_ack_wait);
  cp_abort_entry_flush_tap :
  cover property (@(posedge clk) disable iff (!sys_rst_n) abort_tap && u_transition_seq.in_entry_flush);
  cp_abort_entry_flush_apb :
  cover property (@(posedge clk) disable iff (!sys_rst_n) abort_apb && u_transition_seq.in_entry_flush);
  cp_abort_verify_tap :
  cover property (@(posedge clk) disable iff (!sys_rst_n) abort_tap && u_transition_seq.in_verify);
  cp_abort_verify_apb :
  cover property (@(posedge clk) disable iff (!sys_rst_n) abort_apb && u_transition_seq.in_verify);
  cp_abort_mask_tap :
  cover property (@(posedge clk) disable iff (!sys_rst_n) abort_tap && in_mask);
  cp_abort_mask_apb :
  cover property (@(posedge clk) disable iff (!sys_rst_n) abort_apb && in_mask);
  cp_abort_fill_tap :
  cover property (@(posedge clk) disable iff (!sys_rst_n) abort_tap && in_fill);
  cp_abort_fill_apb :
  cover property (@(posedge clk) disable iff (!sys_rst_n) abort_apb && in_fill);
  cp_abort_shift_tap :
  cover property (@(posedge clk) disable iff (!sys_rst_n) abort_tap && in_shift);
  cp_abort_shift_apb :
  cover property (@(posedge clk) disable iff (!sys_rst_n) abort_apb && in_shift);
  cp_abort_launch_tap :
  cover property (@(posedge clk) disable iff (!sys_rst_n) abort_tap_q && launch_at_pins);
  cp_abort_launch_apb :
  cover property (@(posedge clk) disable iff (!sys_rst_n) abort_apb_q && launch_at_pins);
  cp_abort_capture_tap :
  cover property (@(posedge clk) disable iff (!sys_rst_n) abort_tap && in_capture);
  cp_abort_capture_apb :
  cover property (@(posedge clk) disable iff (!sys_rst_n) abort_apb && in_capture);
  cp_abort_unload_tap :
  cover property (@(posedge clk) disable iff (!sys_rst_n) abort_tap && in_unload);
  cp_abort_unload_apb :
  cover property (@(posedge clk) disable iff (!sys_rst_n) abort_apb && in_unload);
  cp_abort_seed_compare_tap :
  cover property (@(posedge clk) disable iff (!sys_rst_n) abort_tap && u_lbist.in_seed_compare);
  cp_abort_seed_compare_apb :
  cover property (@(posedge clk) disable iff (!sys_rst_n) abort_apb && u_lbist.in_seed_compare);
  cp_abort_exit_flush_tap :
  cover property (@(posedge clk) disable iff (!sys_rst_n) abort_tap && u_transition_seq.in_exit_flush);
  cp_abort_exit_flush_apb :
  cover property (@(posedge clk) disable iff (!sys_rst_n) abort_apb && u_transition_seq.in_exit_flush);

  // an abort between the pulses of the cores of a staggered capture
  logic stagger_capture;

  assign stagger_capture = in_capture && scan_ctrl.mode == MODE_LBIST && active_cfg.stagger;

  cp_abort_stagger_capture_tap :
  cover property (@(posedge clk) disable iff (!sys_rst_n) abort_tap && stagger_capture);
  cp_abort_stagger_capture_apb :
  cover property (@(posedge clk) disable iff (!sys_rst_n) abort_apb && stagger_capture);

  // memory BIST phases; an entry flush reads the mode from the bank of the entering owner
  logic mbist_entry_flush;
  logic mbist_exit_flush;

  assign mbist_entry_flush = u_transition_seq.in_entry_flush &&
      u_cfg_regs.bank_q[u_transition_seq.bank].scan.mode == MODE_MBIST;
  assign mbist_exit_flush = u_transition_seq.in_exit_flush && scan_ctrl.mode == MODE_MBIST;

  cp_mbist_abort_entry_flush_tap :
  cover property (@(posedge clk) disable iff (!sys_rst_n) abort_tap && mbist_entry_flush);
  cp_mbist_abort_entry_flush_apb :
  cover property (@(posedge clk) disable iff (!sys_rst_n) abort_apb && mbist_entry_flush);
  cp_mbist_abort_run_tap :
  cover property (@(posedge clk) disable iff (!sys_rst_n) abort_tap && u_mbist.in_run);
  cp_mbist_abort_run_apb :
  cover property (@(posedge clk) disable iff (!sys_rst_n) abort_apb && u_mbist.in_run);
  cp_mbist_abort_element_end_tap :
  cover property (@(posedge clk) disable iff (!sys_rst_n) abort_tap && u_mbist.in_element_end);
  cp_mbist_abort_element_end_apb :
  cover property (@(posedge clk) disable iff (!sys_rst_n) abort_apb && u_mbist.in_element_end);
  cp_mbist_abort_program_tap :
  cover property (@(posedge clk) disable iff (!sys_rst_n) abort_tap && u_mbist.in_program);
  cp_mbist_abort_program_apb :
  cover property (@(posedge clk) disable iff (!sys_rst_n) abort_apb && u_mbist.in_program);
  cp_mbist_abort_exit_flush_tap :
  cover property (@(posedge clk) disable iff (!sys_rst_n) abort_tap && mbist_exit_flush);
  cp_mbist_abort_exit_flush_apb :
  cover property (@(posedge clk) disable iff (!sys_rst_n) abort_apb && mbist_exit_flush);

  // a run refused as owned by the TAP: error bit, irq_o, owner and reason three cycles after the
  // access phase of its COMMAND write, unless the next access aborts it. A run command in the next
  // access finds the first run still in progress and makes the reason 6.
  refused_run_error_bound_a :
  assert property (@(posedge clk) disable iff (!sys_rst_n)
      cpu_run ##1 cpu_req_valid && cpu_req.kind == TRANS_ENTER && sys_status.owner == OWNER_TAP
      ##1 !cpu_abort && sys_status.owner == OWNER_TAP |=> u_apb_regs.irq_status_q.error &&
      (irq_o || !u_apb_regs.irq_enable_q.error) && u_apb_regs.status_q.owner == OWNER_TAP &&
      run_refusal == ($past(
      cpu_run
  ) ? REFUSE_BUSY : REFUSE_OWNED));
  // The encoder serves one client from its start to its done. A stop ends a record without a
  // done, and the next start restarts the encoder, so a stop also ends the client's use.
  logic repair_encoding_q;
  logic puf_encoding_q;

  always_ff @(posedge clk or negedge sys_rst_n) begin
    if (!sys_rst_n) begin
      repair_encoding_q <= 1'b0;
      puf_encoding_q <= 1'b0;
    end else begin
      if (repair_encode_start) repair_encoding_q <= 1'b1;
      else if (encode_done || scan_ctrl.stop) repair_encoding_q <= 1'b0;
      if (puf_encode_start) puf_encoding_q <= 1'b1;
      else if (encode_done || puf_encode_clear || scan_ctrl.stop) puf_encoding_q <= 1'b0;
    end
  end

  encoder_inputs_exclusive_a :
  assert property (@(posedge clk) disable iff (!sys_rst_n)
      !((repair_encode_start || repair_encode_valid) && (puf_encode_start || puf_encode_valid)));

  encoder_clear_not_in_repair_a :
  assert property (@(posedge clk) disable iff (!sys_rst_n) puf_encode_clear |-> !repair_encoding_q);

  encoder_one_client_a :
  assert property (@(posedge clk) disable iff (!sys_rst_n)
      !((repair_encoding_q || repair_encode_start || repair_encode_valid) &&
        (puf_encoding_q || puf_encode_start || puf_encode_valid)));

  // the source holds a word until the block takes it, whichever drawer that is
  entropy_port_hold_a :
  assert property (@(posedge clk) disable iff (!sys_rst_n)
      entropy_valid && !entropy_ready |=> entropy_valid && $stable(
      entropy_data
  ))
  else $error("entropy word changed before it was taken");

  entropy_one_draw_a :
  assert property (@(posedge clk) disable iff (!sys_rst_n) !(auth_entropy_ready && puf_entropy_ready));

  // enrollment phases, for the abort cover points
  logic enroll_entry_flush;
  logic enroll_exit_flush;
  logic enroll_running;

  assign enroll_entry_flush = u_transition_seq.in_entry_flush &&
      u_cfg_regs.bank_q[u_transition_seq.bank].scan.mode == MODE_ENROLL;
  assign enroll_exit_flush = u_transition_seq.in_exit_flush && scan_ctrl.mode == MODE_ENROLL;
  assign enroll_running = scan_ctrl.mode == MODE_ENROLL && scan_ctrl.run;

  cp_enroll_abort_entry_flush_tap :
  cover property (@(posedge clk) disable iff (!sys_rst_n) abort_tap && enroll_entry_flush);
  cp_enroll_abort_entry_flush_apb :
  cover property (@(posedge clk) disable iff (!sys_rst_n) abort_apb && enroll_entry_flush);
  cp_enroll_abort_run_tap :
  cover property (@(posedge clk) disable iff (!sys_rst_n) abort_tap && enroll_running);
  cp_enroll_abort_run_apb :
  cover property (@(posedge clk) disable iff (!sys_rst_n) abort_apb && enroll_running);
  cp_enroll_abort_exit_flush_tap :
  cover property (@(posedge clk) disable iff (!sys_rst_n) abort_tap && enroll_exit_flush);
  cp_enroll_abort_exit_flush_apb :
  cover property (@(posedge clk) disable iff (!sys_rst_n) abort_apb && enroll_exit_flush);

  // aborts in each phase of the enrollment itself
  logic enroll_abort_tap;
  logic enroll_abort_apb;

  assign enroll_abort_tap = abort_tap && enroll_running;
  assign enroll_abort_apb = abort_apb && enroll_running;

  cp_enroll_abort_scan_tap :
  cover property (@(posedge clk) disable iff (!sys_rst_n) enroll_abort_tap && u_puf_ctrl.in_scan);
  cp_enroll_abort_scan_apb :
  cover property (@(posedge clk) disable iff (!sys_rst_n) enroll_abort_apb && u_puf_ctrl.in_scan);
  cp_enroll_abort_draw_tap :
  cover property (@(posedge clk) disable iff (!sys_rst_n) enroll_abort_tap && u_puf_ctrl.in_draw);
  cp_enroll_abort_draw_apb :
  cover property (@(posedge clk) disable iff (!sys_rst_n) enroll_abort_apb && u_puf_ctrl.in_draw);
  cp_enroll_abort_helper_tap :
  cover property (@(posedge clk) disable iff (!sys_rst_n) enroll_abort_tap && u_puf_ctrl.in_helper);
  cp_enroll_abort_helper_apb :
  cover property (@(posedge clk) disable iff (!sys_rst_n) enroll_abort_apb && u_puf_ctrl.in_helper);
  cp_enroll_abort_key_tap :
  cover property (@(posedge clk) disable iff (!sys_rst_n) enroll_abort_tap && u_puf_ctrl.in_key);
  cp_enroll_abort_key_apb :
  cover property (@(posedge clk) disable iff (!sys_rst_n) enroll_abort_apb && u_puf_ctrl.in_key);
  cp_enroll_abort_check_tap :
  cover property (@(posedge clk) disable iff (!sys_rst_n) enroll_abort_tap && u_puf_ctrl.in_check);
  cp_enroll_abort_check_apb :
  cover property (@(posedge clk) disable iff (!sys_rst_n) enroll_abort_apb && u_puf_ctrl.in_check);
  cp_enroll_abort_seal_tap :
  cover property (@(posedge clk) disable iff (!sys_rst_n) enroll_abort_tap && u_puf_ctrl.in_seal);
  cp_enroll_abort_seal_apb :
  cover property (@(posedge clk) disable iff (!sys_rst_n) enroll_abort_apb && u_puf_ctrl.in_seal);

  // the key port drops for every kind of session and for an advance to returned
  logic key_valid_q;
  logic key_dropped_q;

  always_ff @(posedge clk or negedge sys_rst_n) begin
    if (!sys_rst_n) begin
      key_valid_q   <= 1'b0;
      key_dropped_q <= 1'b0;
    end else begin
      key_valid_q <= device_key_valid_o;
      if (key_valid_q && !device_key_valid_o) key_dropped_q <= 1'b1;
      else if (device_key_valid_o) key_dropped_q <= 1'b0;
    end
  end

  cp_key_drop_lbist :
  cover property (@(posedge clk) disable iff (!sys_rst_n)
      key_dropped_q && scan_ctrl.mode == MODE_LBIST && scan_ctrl.run);
  cp_key_drop_compressed :
  cover property (@(posedge clk) disable iff (!sys_rst_n)
      key_dropped_q && scan_ctrl.mode == MODE_COMPRESSED && scan_ctrl.open);
  cp_key_drop_full :
  cover property (@(posedge clk) disable iff (!sys_rst_n)
      key_dropped_q && scan_ctrl.mode == MODE_FULL && scan_ctrl.open);
  cp_key_drop_mbist :
  cover property (@(posedge clk) disable iff (!sys_rst_n)
      key_dropped_q && scan_ctrl.mode == MODE_MBIST && scan_ctrl.run);
  cp_key_drop_enroll :
  cover property (@(posedge clk) disable iff (!sys_rst_n)
      key_dropped_q && scan_ctrl.mode == MODE_ENROLL && scan_ctrl.run);
  cp_key_drop_returned :
  cover property (@(posedge clk) disable iff (!sys_rst_n)
      key_valid_q && !device_key_valid_o && keystore_status.lifecycle == LC_RETURNED);

  // aborts by the load step that the wrapper port shows when the abort stops it, one cycle
  // after the sequencer took the abort
  logic load_cut;

  assign load_cut = u_wsp_ctrl.abort_i;

  cp_abort_load_shift_tap :
  cover property (@(posedge clk) disable iff (!sys_rst_n)
      abort_tap_q && load_cut && u_wsp_ctrl.in_load_shift);
  cp_abort_load_shift_apb :
  cover property (@(posedge clk) disable iff (!sys_rst_n)
      abort_apb_q && load_cut && u_wsp_ctrl.in_load_shift);
  cp_abort_load_update_tap :
  cover property (@(posedge clk) disable iff (!sys_rst_n)
      abort_tap_q && load_cut && u_wsp_ctrl.in_load_update);
  cp_abort_load_update_apb :
  cover property (@(posedge clk) disable iff (!sys_rst_n)
      abort_apb_q && load_cut && u_wsp_ctrl.in_load_update);
  cp_abort_load_capture_tap :
  cover property (@(posedge clk) disable iff (!sys_rst_n)
      abort_tap_q && load_cut && u_wsp_ctrl.in_load_capture);
  cp_abort_load_capture_apb :
  cover property (@(posedge clk) disable iff (!sys_rst_n)
      abort_apb_q && load_cut && u_wsp_ctrl.in_load_capture);
  cp_abort_load_read_tap :
  cover property (@(posedge clk) disable iff (!sys_rst_n)
      abort_tap_q && load_cut && u_wsp_ctrl.in_load_read);
  cp_abort_load_read_apb :
  cover property (@(posedge clk) disable iff (!sys_rst_n)
      abort_apb_q && load_cut && u_wsp_ctrl.in_load_read);

  // full-scan stitching through the bypass flop of a core coded WS_SAFE or reserved
  logic safe_core_active;

  always_comb begin
    safe_core_active = 1'b0;
    for (int unsigned k = 0; k < CFG.NUM_CORES; k++) begin
      if (!(active_cfg.wir_codes[k] inside {WS_BYPASS, WP_INTEST, WP_EXTEST}))
        safe_core_active = 1'b1;
    end
  end

  cp_full_stitch_safe :
  cover property (@(posedge clk) disable iff (!sys_rst_n)
      scan_ctrl.mode == MODE_FULL && scan_ctrl.open && !core_wrap_flush && safe_core_active &&
      core_scan_enable && core_clock_enable != '0);

  // WIRs as the pins load them, wrapper 0 in the upper bits, and the read-back of the last
  // capture: each bit on wsp_so in the shift cycles after it must equal the captured bit
  localparam int unsigned WIR_CHAIN = wir_chain_length(CFG);
  localparam int unsigned READ_WIDTH = $clog2(WIR_CHAIN + 1);
  localparam logic [READ_WIDTH-1:0] READ_ALL = READ_WIDTH'(WIR_CHAIN);

  function automatic logic [WIR_CHAIN-1:0] update_image(wir_codes_t codes);
    logic [WIR_CHAIN-1:0] image;
    for (int unsigned k = 0; k < CFG.NUM_CORES; k++) begin
      image[(CFG.NUM_CORES-1-k)*WIR_WIDTH+:WIR_WIDTH] = codes[k];
    end
    return image;
  endfunction

  logic [WIR_CHAIN-1:0] wir_shifted_q;
  logic [WIR_CHAIN-1:0] wir_updated_q;
  logic [WIR_CHAIN-1:0] wir_captured_q;
  logic [READ_WIDTH-1:0] wir_read_count_q;
  logic wir_read_ok_q;
  wir_codes_t committed_codes_q;

  always_ff @(posedge clk or negedge sys_rst_n) begin
    if (!sys_rst_n) begin
      wir_shifted_q <= '0;
      wir_updated_q <= '0;
      wir_captured_q <= '0;
      wir_read_count_q <= '0;
      wir_read_ok_q <= 1'b0;
    end else if (!wsp_wrstn) begin
      wir_shifted_q <= '0;
      wir_updated_q <= '0;
      wir_captured_q <= '0;
      wir_read_count_q <= '0;
      wir_read_ok_q <= 1'b0;
    end else if (wsp_select_wir) begin
      if (wsp_shift) wir_shifted_q <= {wsp_si, wir_shifted_q[WIR_CHAIN-1:1]};
      else if (wsp_capture) wir_shifted_q <= wir_updated_q;
      if (wsp_update) wir_updated_q <= wir_shifted_q;
      if (wsp_capture) begin
        wir_captured_q <= wir_updated_q;
        wir_read_count_q <= '0;
        wir_read_ok_q <= 1'b1;
      end else if (wsp_shift && wir_read_count_q != READ_ALL) begin
        wir_read_count_q <= wir_read_count_q + 1'b1;
        if (wsp_so != wir_captured_q[wir_read_count_q]) wir_read_ok_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk or negedge sys_rst_n) begin
    if (!sys_rst_n) committed_codes_q <= wir_codes_reset(CFG);
    else if (commit) committed_codes_q <= bank_wir_codes[commit_bank];
  end

  // the override fell since the flush began, after a passed read-back of the committed codes
  logic [WIR_CHAIN-1:0] committed_image;
  logic wir_read_passed;
  logic override_q;
  logic override_fell;
  logic override_released;
  logic override_released_q;

  assign committed_image = update_image(committed_codes_q);
  assign wir_read_passed = wir_read_count_q == READ_ALL && wir_read_ok_q &&
      wir_captured_q == wir_updated_q;
  assign override_fell = override_q && !core_wrap_flush;
  assign override_released = override_released_q ||
      (override_fell && wir_read_passed && wir_updated_q == committed_image);

  always_ff @(posedge clk or negedge sys_rst_n) begin
    if (!sys_rst_n) begin
      override_q <= 1'b1;
      override_released_q <= 1'b0;
    end else begin
      override_q <= core_wrap_flush;
      override_released_q <= !scan_ctrl.flush_clear && override_released;
    end
  end

  // pattern activity: a strobe or scan-out bit, the scan port open or running toward a pattern
  // session from the cycle after its control, or a core clock enable of a pattern
  logic pattern_mode;
  logic pattern_session_q;
  logic pattern_clock_q;

  assign pattern_mode = scan_ctrl.mode inside {MODE_LBIST, MODE_COMPRESSED, MODE_FULL};

  // the cores of a staggered flush shift up to SHIFT_DIV - 1 cycles after its pulse
  always_ff @(posedge clk or negedge sys_rst_n) begin
    if (!sys_rst_n) begin
      pattern_session_q <= 1'b0;
      pattern_clock_q   <= 1'b0;
    end else begin
      pattern_session_q <= (scan_ctrl.open || scan_ctrl.run) && pattern_mode;
      pattern_clock_q   <= pattern_mode && !scan_ctrl.flush_shift && !scan_ctrl.stagger;
    end
  end

  // no strobe and no open pin of a pattern session unless the override fell in it after the
  // committed codes passed their read-back at the pins
  open_after_release_a :
  assert property (@(posedge clk) disable iff (!sys_rst_n)
      scan_strobe || scan_out != '0 || pattern_session_q ||
      (pattern_clock_q && core_clock_enable != '0) |-> !core_wrap_flush && override_released);

  override_read_back_a :
  assert property (@(posedge clk) disable iff (!sys_rst_n) override_fell |-> wir_read_passed);

  override_codes_a :
  assert property (@(posedge clk) disable iff (!sys_rst_n)
      override_fell |-> wir_updated_q == (pattern_mode ? committed_image : '0));

  // Budget of an accepted LBIST session, from its opening through its patterns and its exit or
  // abort flush until mission or the held core. A new entry ends it, because the flush toward
  // the next session is decided by that session's own bank. The enables of mission rise in the
  // cycle in which quiesce_req falls, so that cycle is left out.
  localparam int unsigned LOAD_WIDTH = BUDGET_WIDTH + 1;

  logic budget_window_q;
  logic [LOAD_WIDTH-1:0] edge_load;

  always_comb begin
    edge_load = '0;
    for (int unsigned k = 0; k < CFG.NUM_CORES; k++) begin
      if (core_clock_enable[k*GROUPS+:GROUPS] != '0)
        edge_load = edge_load + LOAD_WIDTH'(active_cfg.weights[k]);
    end
  end

  always_ff @(posedge clk or negedge sys_rst_n) begin
    if (!sys_rst_n) budget_window_q <= 1'b0;
    else if (trans_rsp_valid && trans_rsp.result == TRANS_OPENED && trans_rsp.mode == MODE_LBIST)
      budget_window_q <= 1'b1;
    else if (!quiesce_req || core_held || u_transition_seq.enter) budget_window_q <= 1'b0;
  end

  lbist_edge_budget_a :
  assert property (@(posedge clk) disable iff (!sys_rst_n)
      budget_window_q && quiesce_req |-> edge_load <= LOAD_WIDTH'(active_cfg.budget));

  // budget refusals by owner, and the cores named by a failing run
  cp_budget_refused_tap :
  cover property (@(posedge clk) disable iff (!sys_rst_n)
      lbist_budget_refused && u_transition_seq.owner_q == OWNER_TAP);
  cp_budget_refused_cpu :
  cover property (@(posedge clk) disable iff (!sys_rst_n)
      lbist_budget_refused && u_transition_seq.owner_q == OWNER_CPU);
  cp_fail_cores_one :
  cover property (@(posedge clk) disable iff (!sys_rst_n) lbist_done && $onehot(
      lbist_status.fail_cores
  ));
  cp_fail_cores_several :
  cover property (@(posedge clk) disable iff (!sys_rst_n) lbist_done && $countones(
      lbist_status.fail_cores
  ) > 1);

  // a core left out of a seed while the seed runs
  localparam logic [MAX_CORES-1:0] CORE_MASK = MAX_CORES'((1 << CFG.NUM_CORES) - 1);

  cp_core_left_out :
  cover property (@(posedge clk) disable iff (!sys_rst_n)
      scan_ctrl.mode == MODE_LBIST && scan_ctrl.run && lbist_ctrl.go &&
      (lbist_ctrl.cores & CORE_MASK) != CORE_MASK);
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
