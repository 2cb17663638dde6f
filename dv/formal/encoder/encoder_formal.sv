module bfs_encoder_formal
  import bfs_pkg::*;
(
    input logic                                                  clk,
    input logic                                                  rst_n,
    input scan_ctrl_t                                            scan_ctrl_i,
    input lifecycle_e                                            lifecycle_i,
    input logic                                                  boot_valid_i,
    input repair_entry_t                                         boot_entry_i,
    input logic                                                  boot_none_i,
    input logic                                                  program_start_i,
    input logic                                                  dirty_set_i,
    input slot_state_e   [       REPAIR_SLOTS-1:0]               slot_state_i,
    input logic                                                  chain_ret_i,
    input logic                                                  repair_otp_ready_i,
    input logic                                                  repair_otp_rsp_valid_i,
    input otp_rsp_t                                              repair_otp_rsp_i,
    input logic                                                  puf_req_ready_i,
    input logic                                                  puf_rsp_valid_i,
    input puf_rsp_t                                              puf_rsp_i,
    input logic                                                  puf_otp_ready_i,
    input logic                                                  puf_otp_rsp_valid_i,
    input otp_rsp_t                                              puf_otp_rsp_i,
    input logic                                                  keystore_done_i,
    input logic          [          PUF_SLOTS-1:0]               sealed_i,
    input logic                                                  fix_valid_i,
    input logic          [                    2:0]               fix_group_i,
    input logic          [ RS_CHIEN_POSITIONS-1:0][GF_WIDTH-1:0] fix_i,
    input logic                                                  verdict_valid_i,
    input logic                                                  verdict_failed_i,
    input logic          [PUF_CORRECTED_WIDTH-1:0]               verdict_corrected_i,
    input logic                                                  entropy_valid_i,
    input logic          [      ENTROPY_WIDTH-1:0]               entropy_data_i,
    input logic                                                  cmac_req_ready_i,
    input logic                                                  cmac_rsp_valid_i,
    input cmac_rsp_t                                             cmac_rsp_i,
    input logic                                                  key_allowed_i
);

  // One memory with one spare row and RS_T 2 keep the repair chain at 16 bits and the record at
  // 36 bytes. PUF_REPEAT 5 is the smallest allowed repeat.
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
      NUM_MEMS: 1,
      SPARE_ROWS: 1,
      MBIST_BUS_STAGES: 0,
      MEM_ADDR_BITS: {5'd0, 5'd0, 5'd0, 5'd0, 5'd0, 5'd0, 5'd0, 5'd6},
      PUF_REPEAT: 5,
      NUM_CORES: 4
  };

  localparam int unsigned PARITY_BYTES = 2 * CFG.RS_T;
  localparam int unsigned RECORD_BYTES = record_bytes(CFG);
  localparam int unsigned RECORD_COUNT_WIDTH = unsigned'($clog2(RECORD_BYTES + 1));
  localparam int unsigned OUTSTANDING_WIDTH = 3;

  // repair controller
  logic                                                repair_boot_done;
  logic                                                program_done;
  repair_status_t                                      repair_status;
  logic                                                chain_capture;
  logic                                                chain_shift;
  logic                                                chain_update;
  logic                                                chain_si;
  logic                                                repair_encode_start;
  logic                                                repair_encode_valid;
  logic           [        GF_WIDTH-1:0]               repair_encode_byte;
  logic                                                repair_otp_valid;
  otp_req_t                                            repair_otp_req;

  // PUF controller
  logic                                                puf_req_valid;
  puf_req_t                                            puf_req;
  logic                                                puf_otp_valid;
  otp_req_t                                            puf_otp_req;
  logic                                                decode_valid;
  logic           [        GF_WIDTH-1:0]               decode_byte;
  logic                                                puf_encode_start;
  logic                                                puf_encode_valid;
  logic           [        GF_WIDTH-1:0]               puf_encode_byte;
  logic                                                puf_encode_clear;
  logic                                                entropy_ready;
  logic                                                cmac_req_valid;
  cmac_req_t                                           cmac_req;
  logic           [PUF_SECRET_WIDTH-1:0]               secret;
  logic           [       KEY_WIDTH-1:0]               aes_key;
  logic                                                puf_done;
  logic           [       KEY_WIDTH-1:0]               device_key;
  logic                                                device_key_valid;
  logic                                                puf_boot_done;
  puf_status_t                                         puf_status;
  logic                                                puf_fault;
  logic                                                key_loaded;
  logic                                                enrolling;
  logic                                                entropy_alarm;

  // shared encoder
  logic                                                encode_start;
  logic                                                encode_valid;
  logic           [        GF_WIDTH-1:0]               encode_byte;
  logic                                                encode_done;
  logic           [    PARITY_BYTES-1:0][GF_WIDTH-1:0] encode_parity;

  bfs_repair_ctrl #(
      .CFG(CFG)
  ) u_repair_ctrl (
      .clk            (clk),
      .rst_n          (rst_n),
      .boot_valid_i   (boot_valid_i),
      .boot_entries_i (boot_entry_i),
      .boot_none_i    (boot_none_i),
      .boot_done_o    (repair_boot_done),
      .program_start_i(program_start_i),
      .program_done_o (program_done),
      .abort_i        (scan_ctrl_i.stop),
      .lifecycle_i    (lifecycle_i),
      .dirty_set_i    (dirty_set_i),
      .slot_state_i   (slot_state_i),
      .status_o       (repair_status),
      .chain_capture_o(chain_capture),
      .chain_shift_o  (chain_shift),
      .chain_update_o (chain_update),
      .chain_si_o     (chain_si),
      .chain_ret_i    (chain_ret_i),
      .encode_start_o (repair_encode_start),
      .encode_valid_o (repair_encode_valid),
      .encode_byte_o  (repair_encode_byte),
      .encode_done_i  (encode_done),
      .encode_parity_i(encode_parity),
      .otp_req_valid_o(repair_otp_valid),
      .otp_req_ready_i(repair_otp_ready_i),
      .otp_req_o      (repair_otp_req),
      .otp_rsp_valid_i(repair_otp_rsp_valid_i),
      .otp_rsp_i      (repair_otp_rsp_i)
  );

  // the inputs of the two clients ORed as at the top
  assign encode_start = repair_encode_start | puf_encode_start;
  assign encode_valid = repair_encode_valid | puf_encode_valid;
  assign encode_byte  = repair_encode_byte | puf_encode_byte;

  bfs_rs_encoder #(
      .CFG(CFG)
  ) u_rs_encoder (
      .clk     (clk),
      .rst_n   (rst_n),
      .start_i (encode_start),
      .clear_i (puf_encode_clear),
      .valid_i (encode_valid),
      .byte_i  (encode_byte),
      .done_o  (encode_done),
      .parity_o(encode_parity)
  );

  bfs_puf_ctrl #(
      .CFG(CFG)
  ) u_puf_ctrl (
      .clk                (clk),
      .rst_n              (rst_n),
      .puf_req_valid_o    (puf_req_valid),
      .puf_req_ready_i    (puf_req_ready_i),
      .puf_req_o          (puf_req),
      .puf_rsp_valid_i    (puf_rsp_valid_i),
      .puf_rsp_i          (puf_rsp_i),
      .otp_req_valid_o    (puf_otp_valid),
      .otp_req_ready_i    (puf_otp_ready_i),
      .otp_req_o          (puf_otp_req),
      .otp_rsp_valid_i    (puf_otp_rsp_valid_i),
      .otp_rsp_i          (puf_otp_rsp_i),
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
      .encode_start_o     (puf_encode_start),
      .encode_valid_o     (puf_encode_valid),
      .encode_byte_o      (puf_encode_byte),
      .encode_clear_o     (puf_encode_clear),
      .encode_done_i      (encode_done),
      .encode_parity_i    (encode_parity),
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
      .done_o             (puf_done),
      .key_allowed_i      (key_allowed_i),
      .device_key_o       (device_key),
      .device_key_valid_o (device_key_valid),
      .boot_done_o        (puf_boot_done),
      .status_o           (puf_status),
      .fault_o            (puf_fault),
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

  logic live;

  assign live = rst_n && started;

  // Program starts not yet answered, as in the repair proof. The engine asks only in a live
  // MBIST run, when every earlier start is answered, or once more while an aborted one drains.
  logic [1:0] unanswered_q;
  logic [1:0] unanswered_d;
  logic       aborted_q;
  logic       aborted_d;
  logic       mbist_live_last_q;

  assign unanswered_d = unanswered_q + 2'(program_start_i) - 2'(program_done);
  assign aborted_d = unanswered_d != '0 && ((aborted_q && !program_done) ||
      (scan_ctrl_i.stop && (unanswered_q != '0 || program_start_i)));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      unanswered_q      <= '0;
      aborted_q         <= 1'b0;
      mbist_live_last_q <= 1'b0;
    end else begin
      unanswered_q      <= unanswered_d;
      aborted_q         <= aborted_d;
      mbist_live_last_q <= scan_ctrl_i.run && !scan_ctrl_i.stop && scan_ctrl_i.mode == MODE_MBIST;
    end
  end

  // requests in flight at the OTP and PUF ports and at the CMAC sequencer
  logic [OUTSTANDING_WIDTH-1:0] repair_otp_outstanding_q;
  logic [OUTSTANDING_WIDTH-1:0] puf_otp_outstanding_q;
  logic [OUTSTANDING_WIDTH-1:0] puf_outstanding_q;
  logic                         cmac_waiting_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      repair_otp_outstanding_q <= '0;
      puf_otp_outstanding_q    <= '0;
      puf_outstanding_q        <= '0;
      cmac_waiting_q           <= 1'b0;
    end else begin
      repair_otp_outstanding_q <= repair_otp_outstanding_q
          + OUTSTANDING_WIDTH'(repair_otp_valid && repair_otp_ready_i)
          - OUTSTANDING_WIDTH'(repair_otp_rsp_valid_i);
      puf_otp_outstanding_q <= puf_otp_outstanding_q
          + OUTSTANDING_WIDTH'(puf_otp_valid && puf_otp_ready_i)
          - OUTSTANDING_WIDTH'(puf_otp_rsp_valid_i);
      puf_outstanding_q <= puf_outstanding_q + OUTSTANDING_WIDTH'(puf_req_valid && puf_req_ready_i)
          - OUTSTANDING_WIDTH'(puf_rsp_valid_i);
      if (cmac_req_valid && cmac_req_ready_i) cmac_waiting_q <= 1'b1;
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
    if (live) begin
      // the sequencer: no run with a stop, one mode per run, no session before the boot check
      // has seen both boot loads
      if (scan_ctrl_i.stop) assume (!scan_ctrl_i.run);
      if (run_last_q) assume (scan_ctrl_i.mode == mode_last_q);
      if (scan_ctrl_i.run) assume (repair_boot_done && puf_boot_done);

      // an MBIST run waits at its boundary for the done of a program, unless a stop ends it
      if (run_last_q && mode_last_q == MODE_MBIST && !scan_ctrl_i.run) begin
        assume (scan_ctrl_i.stop || (unanswered_q == '0 && !program_start_i));
      end

      // the engine's program starts
      if (program_start_i) begin
        assume (mbist_live_last_q && repair_boot_done);
        assume (unanswered_q == '0 || (unanswered_q == 2'd1 && aborted_q));
      end

      // one response per request, after it, in order
      if (repair_otp_rsp_valid_i) assume (repair_otp_outstanding_q != '0);
      if (puf_otp_rsp_valid_i) assume (puf_otp_outstanding_q != '0);
      if (puf_rsp_valid_i) assume (puf_outstanding_q != '0);
      if (cmac_rsp_valid_i) assume (cmac_waiting_q);

      // the entropy source holds a word until it is taken
      if (entropy_waiting_q) assume (entropy_valid_i && entropy_data_i == entropy_data_q);

      // the key store: done is a level with the seals fixed, and the decoder answers a record
      if (keystore_done_last_q) assume (keystore_done_i && sealed_i == sealed_last_q);
      if (fix_valid_i || verdict_valid_i) assume (record_complete);

      // the effective lifecycle only moves forward
      assume (lifecycle_i >= lifecycle_last_q);
    end
  end

  // controller states as encoded in bfs_repair_ctrl and bfs_puf_ctrl
  localparam logic [3:0] REPAIR_IDLE = 4'd4;
  localparam logic [3:0] REPAIR_READ = 4'd5;
  localparam logic [3:0] REPAIR_ENCODE = 4'd6;
  localparam logic [3:0] REPAIR_DRAIN = 4'd10;
  localparam logic [3:0] PUF_BOOT_WAIT = 4'd0;
  localparam logic [3:0] PUF_SCAN = 4'd2;
  localparam logic [3:0] PUF_DRAW = 4'd3;
  localparam logic [3:0] PUF_ENCODE = 4'd4;
  localparam logic [3:0] PUF_HELPER = 4'd5;
  localparam logic [3:0] PUF_KEY = 4'd6;
  localparam logic [3:0] PUF_CHECK = 4'd7;
  localparam logic [3:0] PUF_CHECK_WRITE = 4'd8;
  localparam logic [3:0] PUF_READ = 4'd9;
  localparam logic [3:0] PUF_COMPARE = 4'd10;
  localparam logic [3:0] PUF_SEAL = 4'd11;

  logic repair_in_encode;
  logic puf_in_encode;
  logic repair_serving;

  assign repair_serving   = u_repair_ctrl.state_q inside {[REPAIR_READ : REPAIR_DRAIN]};
  assign repair_in_encode = u_repair_ctrl.state_q == REPAIR_ENCODE;
  assign puf_in_encode    = u_puf_ctrl.state_q == PUF_ENCODE;

  // each client drives the encoder only in its own encode step, and the two steps never meet
  encoder_inputs_exclusive_a :
  assert property (@(posedge clk) !live ||
      !((repair_encode_start || repair_encode_valid) && (puf_encode_start || puf_encode_valid)));

  encoder_clear_not_in_repair_a :
  assert property (@(posedge clk) !live || !(puf_encode_clear && repair_in_encode));

  encode_steps_exclusive_a :
  assert property (@(posedge clk) !live || !(repair_in_encode && puf_in_encode));

  // helper invariants for the induction: an encode step lies inside a run of its own mode
  always_ff @(posedge clk) begin
    if (live) begin
      if (repair_encode_start || repair_encode_valid) assert (repair_in_encode);
      if (puf_encode_start || puf_encode_valid) assert (puf_in_encode);
      assert (unanswered_q == 2'(repair_serving) + 2'(u_repair_ctrl.held_q) + 2'(program_done));
      if (u_repair_ctrl.held_q) begin
        assert (u_repair_ctrl.state_q inside {REPAIR_IDLE, REPAIR_DRAIN});
        assert (u_repair_ctrl.held_abort_q || (run_last_q && mode_last_q == MODE_MBIST));
      end
      if (mbist_live_last_q) assert (run_last_q && mode_last_q == MODE_MBIST);
      if (puf_encode_clear) assert (!run_last_q || mode_last_q == MODE_ENROLL);
      if (aborted_q) assert (u_repair_ctrl.state_q inside {REPAIR_IDLE, REPAIR_DRAIN});
      assert (repair_boot_done == (u_repair_ctrl.state_q >= REPAIR_IDLE));

      // the encoder has taken every byte that the client in its encode step has sent
      assert (u_puf_ctrl.encode_count_q <= 6'(RECORD_DATA_BYTES));
      assert (u_repair_ctrl.byte_index_q <= 6'(RECORD_DATA_BYTES));
      if (puf_in_encode && !puf_encode_start) begin
        assert (u_rs_encoder.count_q == 5'(u_puf_ctrl.encode_count_q - 6'(puf_encode_valid)));
        if (encode_done) begin
          assert (u_puf_ctrl.encode_count_q == 6'(RECORD_DATA_BYTES) && !puf_encode_valid);
        end
      end
      if (repair_in_encode && !repair_encode_start) begin
        assert (u_rs_encoder.count_q == 5'(u_repair_ctrl.byte_index_q - 6'(repair_encode_valid)));
        if (encode_done) begin
          assert (u_repair_ctrl.byte_index_q == 6'(RECORD_DATA_BYTES) && !repair_encode_valid);
        end
      end
      if (u_repair_ctrl.state_q inside {REPAIR_READ, REPAIR_ENCODE}) begin
        assert (run_last_q && mode_last_q == MODE_MBIST);
        assert (unanswered_q == 2'd1 && !aborted_q);
      end
      if (u_puf_ctrl.state_q inside {PUF_SCAN, PUF_DRAW, PUF_ENCODE, PUF_HELPER, PUF_CHECK_WRITE,
                                     PUF_SEAL}) begin
        assert (enrolling);
      end
      if (u_puf_ctrl.state_q inside {PUF_KEY, PUF_CHECK, PUF_READ, PUF_COMPARE}) begin
        assert (enrolling || u_puf_ctrl.boot_q);
      end
      if (u_puf_ctrl.boot_q) begin
        assert (u_puf_ctrl.rebuild_q && !enrolling);
        assert (u_puf_ctrl.state_q inside {PUF_KEY, PUF_CHECK, PUF_READ, PUF_COMPARE});
      end
      assert (puf_boot_done == !(u_puf_ctrl.state_q == PUF_BOOT_WAIT || u_puf_ctrl.boot_q));
      if (enrolling) assert (run_last_q && mode_last_q == MODE_ENROLL);
    end
  end

`ifdef REACH
  // a repair record in the encoder, and a stop in its encode step
  always_ff @(posedge clk) begin
    if (live) begin
      cover (repair_encode_valid);
      cover (repair_in_encode && scan_ctrl_i.stop);
    end
  end
`endif

  logic unused_outputs;
  assign unused_outputs = ^{repair_status, chain_capture, chain_shift, chain_update, chain_si,
                            repair_otp_req, puf_req, puf_otp_req, decode_byte, cmac_req, secret,
                            aes_key, puf_done, device_key, device_key_valid, puf_status, puf_fault,
                            key_loaded, enrolling, entropy_alarm};

endmodule
