module bfs_puf_formal
  import bfs_pkg::*;
(
    input logic                                               clk,
    input logic                                               rst_n,
    input logic                                               puf_req_ready_i,
    input logic                                               puf_rsp_valid_i,
    input puf_rsp_t                                           puf_rsp_i,
    input logic                                               otp_req_ready_i,
    input logic                                               otp_rsp_valid_i,
    input otp_rsp_t                                           otp_rsp_i,
    input logic                                               keystore_done_i,
    input logic       [          PUF_SLOTS-1:0]               sealed_i,
    input lifecycle_e                                         lifecycle_i,
    input logic                                               fix_valid_i,
    input logic       [                    2:0]               fix_group_i,
    input logic       [ RS_CHIEN_POSITIONS-1:0][GF_WIDTH-1:0] fix_i,
    input logic                                               verdict_valid_i,
    input logic                                               verdict_failed_i,
    input logic       [PUF_CORRECTED_WIDTH-1:0]               verdict_corrected_i,
    input logic                                               encode_done_i,
    input logic       [                    3:0][GF_WIDTH-1:0] encode_parity_i,
    input logic                                               entropy_valid_i,
    input logic       [      ENTROPY_WIDTH-1:0]               entropy_data_i,
    input logic                                               cmac_req_ready_i,
    input logic                                               cmac_rsp_valid_i,
    input cmac_rsp_t                                          cmac_rsp_i,
    input scan_ctrl_t                                         scan_ctrl_i,
    input logic                                               key_allowed_i
);

  localparam cfg_t CFG = '{
      NUM_CHAINS: CFG_DEFAULT.NUM_CHAINS,
      NUM_CHANNELS: CFG_DEFAULT.NUM_CHANNELS,
      MAX_CHAIN_LEN: CFG_DEFAULT.MAX_CHAIN_LEN,
      RS_T: 2,
      CAPTURE_GROUPS: CFG_DEFAULT.CAPTURE_GROUPS,
      LBIST_SEEDS: CFG_DEFAULT.LBIST_SEEDS,
      FLUSH_VERIFY: CFG_DEFAULT.FLUSH_VERIFY,
      GRANT_IDLE_LOG2: CFG_DEFAULT.GRANT_IDLE_LOG2,
      SHIFT_DIV: CFG_DEFAULT.SHIFT_DIV,
      ATTEMPT_SLOTS: CFG_DEFAULT.ATTEMPT_SLOTS,
      LIFETIME_FAIL_LIMIT: CFG_DEFAULT.LIFETIME_FAIL_LIMIT,
      POWER_FAIL_LIMIT: CFG_DEFAULT.POWER_FAIL_LIMIT,
      NUM_MEMS: CFG_DEFAULT.NUM_MEMS,
      SPARE_ROWS: CFG_DEFAULT.SPARE_ROWS,
      MBIST_BUS_STAGES: CFG_DEFAULT.MBIST_BUS_STAGES,
      MEM_ADDR_BITS: CFG_DEFAULT.MEM_ADDR_BITS,
      PUF_REPEAT: 5,
      NUM_CORES: 4
  };

  localparam int unsigned RECORD_BYTES = record_bytes(CFG);
  localparam int unsigned RECORD_COUNT_WIDTH = unsigned'($clog2(RECORD_BYTES + 1));
  localparam int unsigned OUTSTANDING_WIDTH = 3;

  // controller states as encoded in bfs_puf_ctrl
  localparam logic [3:0] STATE_BOOT_WAIT = 4'd0;
  localparam logic [3:0] STATE_IDLE = 4'd1;
  localparam logic [3:0] STATE_SCAN = 4'd2;
  localparam logic [3:0] STATE_DRAW = 4'd3;
  localparam logic [3:0] STATE_ENCODE = 4'd4;
  localparam logic [3:0] STATE_HELPER = 4'd5;
  localparam logic [3:0] STATE_KEY = 4'd6;
  localparam logic [3:0] STATE_CHECK = 4'd7;
  localparam logic [3:0] STATE_CHECK_WRITE = 4'd8;
  localparam logic [3:0] STATE_READ = 4'd9;
  localparam logic [3:0] STATE_COMPARE = 4'd10;
  localparam logic [3:0] STATE_SEAL = 4'd11;
  localparam logic [3:0] STATE_DRAIN = 4'd12;

  // reader jobs as encoded in bfs_puf_reader
  localparam logic [2:0] JOB_IDLE = 3'd0;
  localparam logic [2:0] JOB_SCAN = 3'd1;
  localparam logic [2:0] JOB_HELPER = 3'd2;
  localparam logic [2:0] JOB_CHECK = 3'd3;
  localparam logic [2:0] JOB_READ = 3'd4;
  localparam logic [2:0] JOB_SEAL = 3'd5;

  logic                               puf_req_valid;
  puf_req_t                           puf_req;
  logic                               otp_req_valid;
  otp_req_t                           otp_req;
  logic                               decode_valid;
  logic        [        GF_WIDTH-1:0] decode_byte;
  logic                               encode_start;
  logic                               encode_valid;
  logic        [        GF_WIDTH-1:0] encode_byte;
  logic                               encode_clear;
  logic                               entropy_ready;
  logic                               cmac_req_valid;
  cmac_req_t                          cmac_req;
  logic        [PUF_SECRET_WIDTH-1:0] secret;
  logic        [       KEY_WIDTH-1:0] aes_key;
  logic                               done;
  logic        [       KEY_WIDTH-1:0] device_key;
  logic                               device_key_valid;
  logic                               boot_done;
  puf_status_t                        status;
  logic                               fault;
  logic                               key_loaded;
  logic                               enrolling;
  logic                               entropy_alarm;

  bfs_puf_ctrl #(
      .CFG(CFG)
  ) u_dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .puf_req_valid_o    (puf_req_valid),
      .puf_req_ready_i    (puf_req_ready_i),
      .puf_req_o          (puf_req),
      .puf_rsp_valid_i    (puf_rsp_valid_i),
      .puf_rsp_i          (puf_rsp_i),
      .otp_req_valid_o    (otp_req_valid),
      .otp_req_ready_i    (otp_req_ready_i),
      .otp_req_o          (otp_req),
      .otp_rsp_valid_i    (otp_rsp_valid_i),
      .otp_rsp_i          (otp_rsp_i),
      .keystore_done_i    (keystore_done_i),
      .sealed_i           (sealed_i),
      .lifecycle_i        (lifecycle_i),
      .decode_valid_o     (decode_valid),
      .decode_byte_o      (decode_byte),
      .fix_valid_i        (fix_valid_i),
      .fix_group_i        (fix_group_i),
      .fix_i              (fix_i),
      .verdict_valid_i    (verdict_valid_i),
      .verdict_failed_i   (verdict_failed_i),
      .verdict_corrected_i(verdict_corrected_i),
      .encode_start_o     (encode_start),
      .encode_valid_o     (encode_valid),
      .encode_byte_o      (encode_byte),
      .encode_clear_o     (encode_clear),
      .encode_done_i      (encode_done_i),
      .encode_parity_i    (encode_parity_i),
      .entropy_valid_i    (entropy_valid_i),
      .entropy_ready_o    (entropy_ready),
      .entropy_data_i     (entropy_data_i),
      .cmac_req_valid_o   (cmac_req_valid),
      .cmac_req_ready_i   (cmac_req_ready_i),
      .cmac_req_o         (cmac_req),
      .cmac_rsp_valid_i   (cmac_rsp_valid_i),
      .cmac_rsp_i         (cmac_rsp_i),
      .secret_o           (secret),
      .aes_key_o          (aes_key),
      .scan_ctrl_i        (scan_ctrl_i),
      .done_o             (done),
      .key_allowed_i      (key_allowed_i),
      .device_key_o       (device_key),
      .device_key_valid_o (device_key_valid),
      .boot_done_o        (boot_done),
      .status_o           (status),
      .fault_o            (fault),
      .key_loaded_o       (key_loaded),
      .enrolling_o        (enrolling),
      .entropy_alarm_o    (entropy_alarm)
  );

  // reset at the start
  logic started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  always_comb begin
    if (!started) assume (!rst_n);
  end

  // requests in flight at the PUF macro, the OTP controller and the CMAC sequencer
  logic [OUTSTANDING_WIDTH-1:0] puf_outstanding_q;
  logic [OUTSTANDING_WIDTH-1:0] otp_outstanding_q;
  logic                         cmac_waiting_q;
  logic                         puf_accept;
  logic                         otp_accept;
  logic                         cmac_accept;

  assign puf_accept  = puf_req_valid && puf_req_ready_i;
  assign otp_accept  = otp_req_valid && otp_req_ready_i;
  assign cmac_accept = cmac_req_valid && cmac_req_ready_i;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      puf_outstanding_q <= '0;
      otp_outstanding_q <= '0;
      cmac_waiting_q    <= 1'b0;
    end else begin
      puf_outstanding_q <= puf_outstanding_q + OUTSTANDING_WIDTH'(puf_accept)
                         - OUTSTANDING_WIDTH'(puf_rsp_valid_i);
      otp_outstanding_q <= otp_outstanding_q + OUTSTANDING_WIDTH'(otp_accept)
                         - OUTSTANDING_WIDTH'(otp_rsp_valid_i);
      if (cmac_accept) cmac_waiting_q <= 1'b1;
      else if (cmac_rsp_valid_i) cmac_waiting_q <= 1'b0;
    end
  end

  // decoder: fixes and one verdict only once a whole record has been given
  logic [RECORD_COUNT_WIDTH-1:0] record_count_q;
  logic                          record_complete;

  assign record_complete = record_count_q == RECORD_COUNT_WIDTH'(RECORD_BYTES);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      record_count_q <= '0;
    end else if (verdict_valid_i) begin
      record_count_q <= '0;
    end else if (decode_valid && !record_complete) begin
      record_count_q <= record_count_q + 1'b1;
    end
  end

  // history of the sources
  logic                           entropy_waiting_q;
  logic       [ENTROPY_WIDTH-1:0] entropy_data_q;
  logic                           keystore_done_last_q;
  logic       [    PUF_SLOTS-1:0] sealed_last_q;
  lifecycle_e                     lifecycle_last_q;
  logic                           run_last_q;
  mode_e                          mode_last_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entropy_waiting_q    <= 1'b0;
      entropy_data_q       <= '0;
      keystore_done_last_q <= 1'b0;
      sealed_last_q        <= '0;
      lifecycle_last_q     <= LC_MANUFACTURING;
      run_last_q           <= 1'b0;
      mode_last_q          <= MODE_MISSION;
    end else begin
      entropy_waiting_q    <= entropy_valid_i && !entropy_ready;
      entropy_data_q       <= entropy_data_i;
      keystore_done_last_q <= keystore_done_i;
      sealed_last_q        <= sealed_i;
      lifecycle_last_q     <= lifecycle_i;
      run_last_q           <= scan_ctrl_i.run;
      mode_last_q          <= scan_ctrl_i.mode;
    end
  end

  always_comb begin
    if (rst_n && started) begin
      // one response per request, after it, in order
      if (puf_rsp_valid_i) assume (puf_outstanding_q != '0);
      if (otp_rsp_valid_i) assume (otp_outstanding_q != '0);
      if (cmac_rsp_valid_i) assume (cmac_waiting_q);

      // the entropy source holds a word until it is taken
      if (entropy_waiting_q) assume (entropy_valid_i && entropy_data_i == entropy_data_q);

      // the key store: done is a level with the seals fixed, and the decoder answers a record
      if (keystore_done_last_q) assume (keystore_done_i && sealed_i == sealed_last_q);
      if (fix_valid_i || verdict_valid_i) assume (record_complete);

      // the effective lifecycle only moves forward
      assume (lifecycle_i >= lifecycle_last_q);

      // the sequencer: no run with a stop, one mode per run, no session before the boot check
      if (scan_ctrl_i.stop) assume (!scan_ctrl_i.run);
      if (run_last_q) assume (scan_ctrl_i.mode == mode_last_q);
      if (scan_ctrl_i.run) assume (boot_done);
    end
  end

  // previous cycle, for the properties stated over two cycles
  logic otp_held_q;
  logic puf_held_q;
  logic cmac_held_q;
  otp_req_t otp_req_last_q;
  puf_req_t puf_req_last_q;
  cmac_req_t cmac_req_last_q;
  logic returned_last_q;
  logic returned_seen_q;
  logic key_open_last_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      otp_held_q      <= 1'b0;
      puf_held_q      <= 1'b0;
      cmac_held_q     <= 1'b0;
      otp_req_last_q  <= '0;
      puf_req_last_q  <= '0;
      cmac_req_last_q <= '0;
      returned_last_q <= 1'b0;
      returned_seen_q <= 1'b0;
      key_open_last_q <= 1'b0;
    end else begin
      otp_held_q      <= otp_req_valid && !otp_req_ready_i;
      puf_held_q      <= puf_req_valid && !puf_req_ready_i;
      cmac_held_q     <= cmac_req_valid && !cmac_req_ready_i;
      otp_req_last_q  <= otp_req;
      puf_req_last_q  <= puf_req;
      cmac_req_last_q <= cmac_req;
      returned_last_q <= lifecycle_i == LC_RETURNED;
      if (lifecycle_i == LC_RETURNED) returned_seen_q <= 1'b1;
      key_open_last_q <= u_dut.key_loaded_q && lifecycle_i != LC_RETURNED && key_allowed_i;
    end
  end

  logic live;
  logic idle_state;
  logic cmac_outstanding;

  assign live = rst_n && started;
  assign idle_state = u_dut.state_q inside {STATE_IDLE, STATE_BOOT_WAIT, STATE_DRAIN};
  assign cmac_outstanding = cmac_req_valid || cmac_waiting_q;

  // key port, one cycle behind its conditions
  key_port_gated_a :
  assert property (@(posedge clk) !live || key_open_last_q ||
      (!device_key_valid && device_key == '0));

  key_zero_while_invalid_a :
  assert property (@(posedge clk) !live || device_key_valid || device_key == '0);

  // key register in the returned lifecycle
  key_cleared_in_returned_a :
  assert property (@(posedge clk) !live || !returned_last_q ||
      (u_dut.key_q == '0 && !u_dut.key_loaded_q));

  key_stays_cleared_a :
  assert property (@(posedge clk) !live || !returned_seen_q ||
      (u_dut.key_q == '0 && !key_loaded && !device_key_valid));

  // OTP client window and programs
  otp_window_a :
  assert property (@(posedge clk) !live || !otp_req_valid ||
      (otp_req.addr >= OTP_PUF_BASE && otp_req.addr <= OTP_PUF_LAST));

  program_in_session_a :
  assert property (@(posedge clk) !live || !(otp_req_valid && otp_req.write) ||
      enrolling || otp_held_q);

  otp_request_held_a :
  assert property (@(posedge clk) !live || !otp_held_q ||
      (otp_req_valid && otp_req == otp_req_last_q));

  puf_request_held_a :
  assert property (@(posedge clk) !live || !puf_held_q ||
      (puf_req_valid && puf_req == puf_req_last_q));

  // secrets
  secrets_zero_when_idle_a :
  assert property (@(posedge clk) !live || !idle_state ||
      (u_dut.secret_q == '0 && u_dut.parity_q == '0 && u_dut.derived_key_q == '0 &&
       u_dut.check_q == '0 && u_dut.u_entropy.last_word_q == '0 && secret == '0 && aes_key == '0));

  secrets_only_with_cmac_a :
  assert property (@(posedge clk) !live || cmac_outstanding || (secret == '0 && aes_key == '0));

  cmac_request_held_a :
  assert property (@(posedge clk) !live || !cmac_held_q ||
      (cmac_req_valid && cmac_req == cmac_req_last_q));

  cmac_one_request_a :
  assert property (@(posedge clk) !live || !(cmac_req_valid && cmac_waiting_q));

  // helper invariants for the induction: a program comes from a program job, which runs only in
  // its own enrollment step or in the drain after an abort
  logic [2:0] job;
  logic [2:0] state_job;

  assign job = u_dut.u_reader.job_q;

  always_comb begin
    case (u_dut.state_q)
      STATE_SCAN: state_job = JOB_SCAN;
      STATE_HELPER: state_job = JOB_HELPER;
      STATE_CHECK_WRITE: state_job = JOB_CHECK;
      STATE_READ: state_job = JOB_READ;
      STATE_SEAL: state_job = JOB_SEAL;
      default: state_job = JOB_IDLE;
    endcase
  end

  always_ff @(posedge clk) begin
    if (live) begin
      if (otp_req_valid && otp_req.write) assert (job inside {JOB_HELPER, JOB_CHECK, JOB_SEAL});
      if (u_dut.state_q != STATE_DRAIN) assert (job == JOB_IDLE || job == state_job);
      assert (u_dut.u_reader.otp_flight_q == otp_outstanding_q);
      assert (u_dut.u_reader.puf_flight_q == puf_outstanding_q);
      assert (4'(otp_outstanding_q) + 4'(u_dut.u_reader.otp_held_q) + 4'(otp_req_valid) <=
              4'(PUF_MAX_OUTSTANDING));
      assert (4'(puf_outstanding_q) + 4'(u_dut.u_reader.puf_held_q) + 4'(puf_req_valid) <=
              4'(PUF_MAX_OUTSTANDING));
      if (job == JOB_IDLE) begin
        assert (!otp_req_valid && !puf_req_valid);
        assert (u_dut.u_reader.otp_held_q == '0 && u_dut.u_reader.puf_held_q == '0);
        assert (otp_outstanding_q == '0 && puf_outstanding_q == '0);
      end
      if (u_dut.state_q inside {STATE_SCAN, STATE_DRAW, STATE_ENCODE, STATE_HELPER,
                                STATE_CHECK_WRITE, STATE_SEAL}) begin
        assert (enrolling);
      end
      if (u_dut.state_q inside {STATE_KEY, STATE_CHECK, STATE_READ, STATE_COMPARE}) begin
        assert (enrolling || u_dut.boot_q);
      end
      if (u_dut.boot_q) begin
        assert (u_dut.rebuild_q && !enrolling && !boot_done);
        assert (u_dut.state_q inside {STATE_KEY, STATE_CHECK, STATE_READ, STATE_COMPARE});
      end
      assert (boot_done == !(u_dut.state_q == STATE_BOOT_WAIT || u_dut.boot_q));
      if (enrolling) assert (boot_done);
      if (u_dut.state_q == STATE_DRAIN && otp_req_valid) assert (otp_held_q);
      if (returned_seen_q) assert (lifecycle_last_q == LC_RETURNED);

      // record feed: cut short only in a reconstruction or its drain, no pair after a stop
      if (u_dut.cut_q) assert (u_dut.state_q inside {STATE_READ, STATE_DRAIN});
      if (u_dut.state_q == STATE_DRAIN) assert (u_dut.cut_q);
      if (u_dut.cut_q && u_dut.state_q == STATE_READ) assert (u_dut.u_reader.otp_error_q);
      if (u_dut.state_q == STATE_DRAIN && job != JOB_IDLE) assert (u_dut.u_reader.stopping_q);

      // cmac requests and the enables of the secret outputs
      assert (u_dut.cmac_wait_q == cmac_waiting_q);
      if (cmac_outstanding) assert (u_dut.state_q inside {STATE_KEY, STATE_CHECK, STATE_DRAIN});
      assert (u_dut.secret_enable_q == (u_dut.state_q == STATE_KEY));
      assert (u_dut.check_enable_q == (u_dut.state_q == STATE_CHECK));
    end
  end

`ifdef REACH
  // the checks above are not vacuous: a boot read, and an abort with a request offered
  always_ff @(posedge clk) begin
    if (live) begin
      cover (otp_req_valid && !otp_req.write && u_dut.boot_q);
      cover (u_dut.abort && otp_req_valid && !otp_req_ready_i);
    end
  end
`endif

  logic unused_outputs;
  assign unused_outputs = ^{puf_req, decode_byte, encode_start, encode_valid, encode_byte,
                            encode_clear, entropy_ready, done, status, fault, entropy_alarm};

endmodule
