module bfs_puf_tb #(
    parameter int unsigned RS_T       = 4,
    parameter int unsigned PUF_REPEAT = 11
) (
    input  logic         clk,
    input  logic         rst_n,
    // puf macro
    output logic         puf_req_valid_o,
    input  logic         puf_req_ready_i,
    output logic [  6:0] puf_req_addr_o,
    input  logic         puf_rsp_valid_i,
    input  logic [ 31:0] puf_rsp_data_i,
    // otp client
    output logic         otp_req_valid_o,
    input  logic         otp_req_ready_i,
    output logic         otp_req_write_o,
    output logic [  8:0] otp_req_addr_o,
    output logic [ 31:0] otp_req_wdata_o,
    input  logic         otp_rsp_valid_i,
    input  logic [ 31:0] otp_rsp_rdata_i,
    input  logic         otp_rsp_error_i,
    // key store
    input  logic         keystore_done_i,
    input  logic [  1:0] sealed_i,
    input  logic [  1:0] lifecycle_i,
    output logic         decode_valid_o,
    output logic [  7:0] decode_byte_o,
    input  logic         fix_valid_i,
    input  logic [  2:0] fix_group_i,
    input  logic [ 63:0] fix_i,
    input  logic         verdict_valid_i,
    input  logic         verdict_failed_i,
    input  logic [  3:0] verdict_corrected_i,
    // encoder clear, the encoder itself is inside
    output logic         encode_clear_o,
    output logic         encode_start_o,
    // entropy
    input  logic         entropy_valid_i,
    output logic         entropy_ready_o,
    input  logic [ 31:0] entropy_data_i,
    // cmac
    output logic         cmac_req_valid_o,
    input  logic         cmac_req_ready_i,
    output logic [  1:0] cmac_req_msg_o,
    input  logic         cmac_rsp_valid_i,
    input  logic [127:0] cmac_rsp_tag_i,
    output logic [255:0] secret_o,
    output logic [127:0] aes_key_o,
    // session
    input  logic [  2:0] mode_i,
    input  logic         run_i,
    input  logic         stop_i,
    output logic         done_o,
    input  logic         key_allowed_i,
    output logic [127:0] device_key_o,
    output logic         device_key_valid_o,
    output logic         boot_done_o,
    output logic [ 31:0] status_o,
    output logic         fault_o,
    output logic         key_loaded_o,
    output logic         enrolling_o,
    output logic         entropy_alarm_o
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
      NUM_MEMS: bfs_pkg::CFG_DEFAULT.NUM_MEMS,
      SPARE_ROWS: bfs_pkg::CFG_DEFAULT.SPARE_ROWS,
      MBIST_BUS_STAGES: bfs_pkg::CFG_DEFAULT.MBIST_BUS_STAGES,
      MEM_ADDR_BITS: bfs_pkg::CFG_DEFAULT.MEM_ADDR_BITS,
      PUF_REPEAT: PUF_REPEAT,
      NUM_CORES: 4
  };

  localparam int unsigned GROUP_WIDTH = $clog2(bfs_pkg::record_bytes(CFG) / 8 + 1);

  bfs_pkg::puf_req_t                      puf_req;
  bfs_pkg::puf_rsp_t                      puf_rsp;
  bfs_pkg::otp_req_t                      otp_req;
  bfs_pkg::otp_rsp_t                      otp_rsp;
  bfs_pkg::cmac_req_t                     cmac_req;
  bfs_pkg::cmac_rsp_t                     cmac_rsp;
  bfs_pkg::scan_ctrl_t                    scan_ctrl;
  bfs_pkg::puf_status_t                   status;
  logic                                   encode_valid;
  logic                 [       7:0]      encode_byte;
  logic                                   encode_done;
  logic                 [2*RS_T-1:0][7:0] encode_parity;

  assign puf_req_addr_o = puf_req.addr;
  assign puf_rsp.data = puf_rsp_data_i;
  assign otp_req_write_o = otp_req.write;
  assign otp_req_addr_o = otp_req.addr;
  assign otp_req_wdata_o = otp_req.wdata;
  assign otp_rsp.rdata = otp_rsp_rdata_i;
  assign otp_rsp.error = otp_rsp_error_i;
  assign cmac_req_msg_o = cmac_req.msg;
  assign cmac_rsp.msg = bfs_pkg::cmac_msg_e'(cmac_req_msg_o);
  assign cmac_rsp.tag = cmac_rsp_tag_i;
  assign status_o = status;

  always_comb begin
    scan_ctrl      = '0;
    scan_ctrl.mode = bfs_pkg::mode_e'(mode_i);
    scan_ctrl.run  = run_i;
    scan_ctrl.stop = stop_i;
  end

  bfs_puf_ctrl #(
      .CFG(CFG)
  ) u_puf (
      .clk                (clk),
      .rst_n              (rst_n),
      .puf_req_valid_o    (puf_req_valid_o),
      .puf_req_ready_i    (puf_req_ready_i),
      .puf_req_o          (puf_req),
      .puf_rsp_valid_i    (puf_rsp_valid_i),
      .puf_rsp_i          (puf_rsp),
      .otp_req_valid_o    (otp_req_valid_o),
      .otp_req_ready_i    (otp_req_ready_i),
      .otp_req_o          (otp_req),
      .otp_rsp_valid_i    (otp_rsp_valid_i),
      .otp_rsp_i          (otp_rsp),
      .keystore_done_i    (keystore_done_i),
      .sealed_i           (sealed_i),
      .lifecycle_i        (bfs_pkg::lifecycle_e'(lifecycle_i)),
      .decode_valid_o     (decode_valid_o),
      .decode_byte_o      (decode_byte_o),
      .fix_valid_i        (fix_valid_i),
      .fix_group_i        (GROUP_WIDTH'(fix_group_i)),
      .fix_i              (fix_i),
      .verdict_valid_i    (verdict_valid_i),
      .verdict_failed_i   (verdict_failed_i),
      .verdict_corrected_i(verdict_corrected_i),
      .encode_start_o     (encode_start_o),
      .encode_valid_o     (encode_valid),
      .encode_byte_o      (encode_byte),
      .encode_clear_o     (encode_clear_o),
      .encode_done_i      (encode_done),
      .encode_parity_i    (encode_parity),
      .entropy_valid_i    (entropy_valid_i),
      .entropy_ready_o    (entropy_ready_o),
      .entropy_data_i     (entropy_data_i),
      .cmac_req_valid_o   (cmac_req_valid_o),
      .cmac_req_ready_i   (cmac_req_ready_i),
      .cmac_req_o         (cmac_req),
      .cmac_rsp_valid_i   (cmac_rsp_valid_i),
      .cmac_rsp_i         (cmac_rsp),
      .secret_o           (secret_o),
      .aes_key_o          (aes_key_o),
      .scan_ctrl_i        (scan_ctrl),
      .done_o             (done_o),
      .key_allowed_i      (key_allowed_i),
      .device_key_o       (device_key_o),
      .device_key_valid_o (device_key_valid_o),
      .boot_done_o        (boot_done_o),
      .status_o           (status),
      .fault_o            (fault_o),
      .key_loaded_o       (key_loaded_o),
      .enrolling_o        (enrolling_o),
      .entropy_alarm_o    (entropy_alarm_o)
  );

  bfs_rs_encoder #(
      .CFG(CFG)
  ) u_encoder (
      .clk     (clk),
      .rst_n   (rst_n),
      .start_i (encode_start_o),
      .valid_i (encode_valid),
      .byte_i  (encode_byte),
      .done_o  (encode_done),
      .parity_o(encode_parity)
  );

endmodule
