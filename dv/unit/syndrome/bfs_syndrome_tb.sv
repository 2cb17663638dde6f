module bfs_syndrome_tb #(
    parameter int unsigned RS_T       = 4,
    parameter int unsigned NUM_MEMS   = 4,
    parameter int unsigned SPARE_ROWS = 2
) (
    input  logic         clk,
    input  logic         rst_n,
    // syndrome unit alone
    input  logic         start_i,
    input  logic         byte_valid_i,
    input  logic [  7:0] byte_i,
    input  logic         last_i,
    output logic [127:0] syndromes_o,
    output logic         done_o,
    // otp pins of the key-store path
    output logic         otp_req_valid_o,
    input  logic         otp_req_ready_i,
    output logic         otp_req_write_o,
    output logic [  8:0] otp_req_addr_o,
    output logic [ 31:0] otp_req_wdata_o,
    input  logic         otp_rsp_valid_i,
    input  logic [ 31:0] otp_rsp_rdata_i,
    input  logic         otp_rsp_error_i,
    output logic         otp_error_o,
    // programs from the register-block port
    input  logic         program_valid_i,
    output logic         program_ready_o,
    input  logic [  8:0] program_addr_i,
    input  logic [ 31:0] program_wdata_i,
    output logic         program_done_o,
    // requests of the repair controller's port
    input  logic         repair_req_valid_i,
    output logic         repair_req_ready_o,
    input  logic         repair_req_write_i,
    input  logic [  8:0] repair_req_addr_i,
    input  logic [ 31:0] repair_req_wdata_i,
    output logic         repair_rsp_valid_o,
    output logic [ 31:0] repair_rsp_rdata_o,
    output logic         repair_rsp_error_o,
    // requests of the PUF controller's port
    input  logic         puf_req_valid_i,
    output logic         puf_req_ready_o,
    input  logic         puf_req_write_i,
    input  logic [  8:0] puf_req_addr_i,
    input  logic [ 31:0] puf_req_wdata_i,
    output logic         puf_rsp_valid_o,
    output logic [ 31:0] puf_rsp_rdata_o,
    output logic         puf_rsp_error_o,
    input  logic         puf_program_enable_i,
    // program reports of the otp controller
    output logic         report_valid_o,
    output logic         report_error_o,
    // PUF records through the key store's decoder
    input  logic         puf_byte_valid_i,
    input  logic [  7:0] puf_byte_i,
    output logic         puf_fix_valid_o,
    output logic [  2:0] puf_fix_group_o,
    output logic [ 63:0] puf_fix_o,
    output logic         puf_verdict_valid_o,
    output logic         puf_verdict_failed_o,
    output logic [  3:0] puf_verdict_corrected_o,
    output logic [  1:0] puf_sealed_o,
    // key store results
    output logic         done_flag_o,
    output logic         error_flag_o,
    output logic [ 63:0] device_id_o,
    output logic [  1:0] lifecycle_o,
    output logic [127:0] test_key_o,
    output logic [127:0] scan_key_o,
    output logic [  6:0] log_next_slot_o,
    output logic [  4:0] log_lifetime_fails_o,
    output logic         log_full_o,
    output logic         lock_permanent_o,
    output logic         verdict_valid_o,
    output logic [  2:0] verdict_record_o,
    // repair slots
    output logic [  7:0] slot_state_o,
    output logic         boot_valid_o,
    output logic [255:0] boot_entries_o,
    output logic         boot_none_o,
    output logic         repair_fault_o,
    output logic [  1:0] boot_slot_o
);

  localparam bfs_pkg::cfg_t CFG = '{
      NUM_CHAINS: bfs_pkg::CFG_DEFAULT.NUM_CHAINS,
      NUM_CHANNELS: bfs_pkg::CFG_DEFAULT.NUM_CHANNELS,
      MAX_CHAIN_LEN: bfs_pkg::CFG_DEFAULT.MAX_CHAIN_LEN,
      RS_T: RS_T,
      CAPTURE_GROUPS: bfs_pkg::CFG_DEFAULT.CAPTURE_GROUPS,
      LBIST_SEEDS: bfs_pkg::CFG_DEFAULT.LBIST_SEEDS,
      FLUSH_VERIFY: bfs_pkg::CFG_DEFAULT.FLUSH_VERIFY,
      GRANT_IDLE_LOG2: bfs_pkg::CFG_DEFAULT.GRANT_IDLE_LOG2,
      SHIFT_DIV: bfs_pkg::CFG_DEFAULT.SHIFT_DIV,
      ATTEMPT_SLOTS: bfs_pkg::CFG_DEFAULT.ATTEMPT_SLOTS,
      LIFETIME_FAIL_LIMIT: bfs_pkg::CFG_DEFAULT.LIFETIME_FAIL_LIMIT,
      POWER_FAIL_LIMIT: bfs_pkg::CFG_DEFAULT.POWER_FAIL_LIMIT,
      NUM_MEMS: NUM_MEMS,
      SPARE_ROWS: SPARE_ROWS,
      MBIST_BUS_STAGES: bfs_pkg::CFG_DEFAULT.MBIST_BUS_STAGES,
      PUF_REPEAT: bfs_pkg::CFG_DEFAULT.PUF_REPEAT,
      NUM_CORES: 4,
      MEM_ADDR_BITS: bfs_pkg::CFG_DEFAULT.MEM_ADDR_BITS
  };

  logic [2*RS_T*8-1:0] syndromes;

  bfs_rs_syndrome #(
      .CFG(CFG)
  ) u_syndrome (
      .clk         (clk),
      .rst_n       (rst_n),
      .start_i     (start_i),
      .byte_valid_i(byte_valid_i),
      .byte_i      (byte_i),
      .last_i      (last_i),
      .syndromes_o (syndromes),
      .done_o      (done_o)
  );

  logic                                                                   ks_req_valid;
  logic                                                                   ks_req_ready;
  bfs_pkg::otp_req_t                                                      ks_req;
  logic                                                                   ks_rsp_valid;
  bfs_pkg::otp_rsp_t                                                      ks_rsp;
  bfs_pkg::otp_req_t                                                      regs_req;
  logic                                                                   seen_valid;
  logic                                                                   seen_error;
  logic                      [                                       8:0] seen_addr;
  logic                      [                                      31:0] seen_wdata;
  bfs_pkg::keystore_status_t                                              status;
  bfs_pkg::otp_req_t                                                      repair_req;
  bfs_pkg::otp_rsp_t                                                      repair_rsp;
  bfs_pkg::otp_req_t                                                      puf_req;
  bfs_pkg::otp_rsp_t                                                      puf_rsp;
  logic                      [$clog2(bfs_pkg::record_bytes(CFG)/8+1)-1:0] fix_group;
  bfs_pkg::slot_state_e      [                                       3:0] slot_states;
  bfs_pkg::repair_entry_t    [                   NUM_MEMS*SPARE_ROWS-1:0] entries;

  assign syndromes_o = 128'(syndromes);

  assign regs_req = '{write: 1'b1, addr: program_addr_i, wdata: program_wdata_i};
  assign puf_req = '{write: puf_req_write_i, addr: puf_req_addr_i, wdata: puf_req_wdata_i};
  assign repair_req = '{
          write: repair_req_write_i,
          addr: repair_req_addr_i,
          wdata: repair_req_wdata_i
      };

  bfs_otp_ctrl u_otp_ctrl (
      .clk                 (clk),
      .rst_n               (rst_n),
      .client0_req_valid_i (ks_req_valid),
      .client0_req_ready_o (ks_req_ready),
      .client0_req_i       (ks_req),
      .client0_rsp_valid_o (ks_rsp_valid),
      .client0_rsp_o       (ks_rsp),
      .client1_req_valid_i (1'b0),
      .client1_req_ready_o (),
      .client1_req_i       ('0),
      .client1_rsp_valid_o (),
      .client1_rsp_o       (),
      .client2_req_valid_i (program_valid_i),
      .client2_req_ready_o (program_ready_o),
      .client2_req_i       (regs_req),
      .client2_rsp_valid_o (program_done_o),
      .client2_rsp_o       (),
      .client3_req_valid_i (repair_req_valid_i),
      .client3_req_ready_o (repair_req_ready_o),
      .client3_req_i       (repair_req),
      .client3_rsp_valid_o (repair_rsp_valid_o),
      .client3_rsp_o       (repair_rsp),
      .client4_req_valid_i (puf_req_valid_i),
      .client4_req_ready_o (puf_req_ready_o),
      .client4_req_i       (puf_req),
      .client4_rsp_valid_o (puf_rsp_valid_o),
      .client4_rsp_o       (puf_rsp),
      .puf_program_enable_i(puf_program_enable_i),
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
      .status_o               (status),
      .test_key_o             (test_key_o),
      .scan_key_o             (scan_key_o),
      .log_next_slot_o        (log_next_slot_o),
      .log_lifetime_fails_o   (log_lifetime_fails_o),
      .log_full_o             (log_full_o),
      .lock_permanent_o       (lock_permanent_o),
      .slot_state_o           (slot_states),
      .boot_valid_o           (boot_valid_o),
      .boot_entries_o         (entries),
      .boot_none_o            (boot_none_o),
      .repair_fault_o         (repair_fault_o),
      .boot_slot_o            (boot_slot_o),
      .puf_sealed_o           (puf_sealed_o),
      .puf_byte_valid_i       (puf_byte_valid_i),
      .puf_byte_i             (puf_byte_i),
      .puf_fix_valid_o        (puf_fix_valid_o),
      .puf_fix_group_o        (fix_group),
      .puf_fix_o              (puf_fix_o),
      .puf_verdict_valid_o    (puf_verdict_valid_o),
      .puf_verdict_failed_o   (puf_verdict_failed_o),
      .puf_verdict_corrected_o(puf_verdict_corrected_o)
  );

  assign done_flag_o        = status.done;
  assign error_flag_o       = status.error;
  assign device_id_o        = status.device_id;
  assign lifecycle_o        = status.lifecycle;
  assign verdict_valid_o    = u_keystore.verdict_valid;
  assign verdict_record_o   = u_keystore.verdict_tag.index;
  assign slot_state_o       = slot_states;
  assign boot_entries_o     = 256'(entries);
  assign repair_rsp_rdata_o = repair_rsp.rdata;
  assign repair_rsp_error_o = repair_rsp.error;
  assign puf_rsp_rdata_o    = puf_rsp.rdata;
  assign puf_rsp_error_o    = puf_rsp.error;
  assign report_valid_o     = seen_valid;
  assign report_error_o     = seen_error;
  assign puf_fix_group_o    = 3'(fix_group);

endmodule
