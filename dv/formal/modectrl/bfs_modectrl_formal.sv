module bfs_modectrl_formal
  import bfs_pkg::*;
(
    input logic                                   clk,
    input logic                                   rst_n,
    input logic                                   tap_cmd_valid_i,
    input tap_cmd_t                               tap_cmd_i,
    input logic                                   tap_dropped_i,
    input logic                                   snapshot_ready_i,
    input logic                                   tap_reset_i,
    input logic                                   auth_req_ready_i,
    input logic                                   auth_rsp_valid_i,
    input auth_rsp_t                              auth_rsp_i,
    input auth_status_t                           auth_status_i,
    input logic                                   keystore_done_i,
    input logic                                   keystore_error_i,
    input lifecycle_e                             lifecycle_i,
    input logic                                   otp_error_i,
    input logic                                   trans_req_ready_i,
    input logic                                   trans_rsp_valid_i,
    input trans_rsp_t                             trans_rsp_i,
    input logic                                   trans_busy_i,
    input logic                                   boot_done_i,
    input logic                                   core_held_i,
    input logic                                   check_failed_i,
    input logic                                   quiesce_req_i,
    input logic                                   puf_fault_i,
    input logic                                   puf_key_loaded_i,
    input logic                                   puf_enrolling_i,
    input wrapper_status_t                        wrapper_status_i,
    input mode_e                                  active_mode_i,
    input lbist_status_t                          lbist_status_i,
    input logic                                   cpu_req_valid_i,
    input trans_req_t                             cpu_req_i,
    input logic                                   cpu_write_valid_i,
    input logic          [  CFG_ADDR_WIDTH-1:0]   cpu_write_addr_i,
    input logic          [  CFG_DATA_WIDTH-1:0]   cpu_write_data_i,
    input logic          [CFG_DATA_WIDTH/8-1:0]   cpu_write_strobe_i,
    input logic          [                 1:0] lock_i,
    input logic                                   unlock_i,
    input logic                                   commit_i,
    input logic                                   commit_bank_i
);

  localparam int unsigned IDLE_LOG2 = 3;
  localparam int unsigned IDLE_LIMIT = 1 << IDLE_LOG2;
  localparam int unsigned IDLE_COUNT_WIDTH = IDLE_LOG2 + 2;

  localparam cfg_t CFG = '{
      NUM_CHAINS: 64,
      NUM_CHANNELS: 2,
      MAX_CHAIN_LEN: 8,
      RS_T: 2,
      CAPTURE_GROUPS: 4,
      LBIST_SEEDS: 1,
      FLUSH_VERIFY: 64,
      GRANT_IDLE_LOG2: IDLE_LOG2,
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

  keystore_status_t                                     keystore_status;
  logic                                                 trans_req_valid;
  trans_req_t                                           trans_req;
  logic                                                 grant;
  logic             [             1:0]                  locked;
  logic                                                 tap_write_valid;
  logic             [CFG_ADDR_WIDTH-1:0]                tap_write_addr;
  logic             [CFG_DATA_WIDTH-1:0]                tap_write_data;
  logic             [             1:0]                  write_refused;
  logic             [             1:0]                  write_valid;
  logic             [             1:0][CFG_ADDR_WIDTH-1:0] write_addr;
  logic             [             1:0][CFG_DATA_WIDTH-1:0] write_data;
  logic             [             1:0][CFG_DATA_WIDTH/8-1:0] write_strobe;
  logic             [CFG_ADDR_WIDTH-1:0]                read_addr;
  logic             [CFG_DATA_WIDTH-1:0]                read_data;
  logic                                                 key_allowed;
  status_t                                              status;

  assign keystore_status = '{
          done: keystore_done_i,
          error: keystore_error_i,
          device_id: '0,
          lifecycle: lifecycle_i
      };

  assign write_valid  = {cpu_write_valid_i, tap_write_valid};
  assign write_addr   = {cpu_write_addr_i, tap_write_addr};
  assign write_data   = {cpu_write_data_i, tap_write_data};
  assign write_strobe = {cpu_write_strobe_i, {(CFG_DATA_WIDTH / 8) {1'b1}}};

  bfs_mode_ctrl #(
      .CFG(CFG)
  ) u_mode_ctrl (
      .clk                (clk),
      .rst_n              (rst_n),
      .tap_cmd_valid_i    (tap_cmd_valid_i),
      .tap_cmd_i          (tap_cmd_i),
      .tap_cmd_accept_o   (),
      .tap_dropped_i      (tap_dropped_i),
      .snapshot_valid_o   (),
      .snapshot_ready_i   (snapshot_ready_i),
      .snapshot_o         (),
      .tap_reset_i        (tap_reset_i),
      .auth_req_valid_o   (),
      .auth_req_ready_i   (auth_req_ready_i),
      .auth_req_o         (),
      .auth_kill_o        (),
      .auth_rsp_valid_i   (auth_rsp_valid_i),
      .auth_rsp_i         (auth_rsp_i),
      .auth_status_i      (auth_status_i),
      .keystore_status_i  (keystore_status),
      .otp_error_i        (otp_error_i),
      .trans_req_valid_o  (trans_req_valid),
      .trans_req_ready_i  (trans_req_ready_i),
      .trans_req_o        (trans_req),
      .trans_rsp_valid_i  (trans_rsp_valid_i),
      .trans_rsp_i        (trans_rsp_i),
      .trans_busy_i       (trans_busy_i),
      .boot_done_i        (boot_done_i),
      .core_held_i        (core_held_i),
      .check_failed_i     (check_failed_i),
      .quiesce_req_i      (quiesce_req_i),
      .bank_locked_i      (locked),
      .cfg_write_valid_o  (tap_write_valid),
      .cfg_write_addr_o   (tap_write_addr),
      .cfg_write_data_o   (tap_write_data),
      .cfg_write_refused_i(write_refused[0]),
      .cfg_read_addr_o    (read_addr),
      .cfg_read_data_i    (read_data),
      .check_vector_i     ('0),
      .active_mode_i      (active_mode_i),
      .lbist_status_i     (lbist_status_i),
      .mbist_status_i     ('0),
      .repair_status_i    ('0),
      .puf_fault_i        (puf_fault_i),
      .puf_key_loaded_i   (puf_key_loaded_i),
      .puf_enrolling_i    (puf_enrolling_i),
      .wrapper_status_i   (wrapper_status_i),
      .key_allowed_o      (key_allowed),
      .sys_ready_o        (),
      .alarm_o            (),
      .grant_o            (grant),
      .status_o           (status),
      .cpu_req_valid_i    (cpu_req_valid_i),
      .cpu_req_i          (cpu_req_i),
      .cpu_rsp_o          ()
  );

  bfs_cfg_regs #(
      .CFG(CFG)
  ) u_cfg_regs (
      .clk              (clk),
      .rst_n            (rst_n),
      .write_valid_i    (write_valid),
      .write_addr_i     (write_addr),
      .write_data_i     (write_data),
      .write_strobe_i   (write_strobe),
      .write_refused_o  (write_refused),
      .read_bank_i      (1'b0),
      .read_addr_i      (read_addr),
      .read_data_o      (read_data),
      .cpu_read_addr_i  ('0),
      .cpu_read_data_o  (),
      .lock_i           (lock_i),
      .unlock_i         (unlock_i),
      .locked_o         (locked),
      .commit_i         (commit_i),
      .commit_bank_i    (commit_bank_i),
      .active_o         (),
      .bank_flush_slow_o(),
      .bank_mode_o      (),
      .bank_wir_codes_o (),
      .lbist_seed_o     (),
      .lbist_count_o    (),
      .lbist_signature_o(),
      .lbist_mask_o     (),
      .lbist_table_ok_o (),
      .mbist_cfg_o      (),
      .mbist_table_o    (),
      .mbist_table_ok_o (),
      .mbist_status_i   ('0),
      .repair_status_i  ('0),
      .mbist_log_i      ('0),
      .puf_status_i     ('0),
      .wrapper_status_i (wrapper_status_i),
      .lbist_cores_i    ('0)
  );

  // reset at the start
  logic started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  always_comb begin
    if (!started) assume (!rst_n);
  end

  // the lifecycle only moves forward, the sequencer never commits while it locks, and a refusal
  // comes with its own result or with a failed WIR check
  lifecycle_e lifecycle_last_q;
  logic       keystore_done_last_q;

  always_ff @(posedge clk) begin
    lifecycle_last_q <= lifecycle_i;
    keystore_done_last_q <= keystore_done_i;
  end

  commit_refusal_e result_refusal;

  assign result_refusal = commit_refusal(trans_rsp_i.result);

  always_comb begin
    if (started && rst_n) begin
      assume (lifecycle_i >= lifecycle_last_q);
      assume (keystore_done_i || !keystore_done_last_q);
    end
    assume (!(commit_i && |lock_i));
    assume (trans_rsp_i.refusal == COMMIT_NOT_REFUSED || trans_rsp_i.result == TRANS_WRAPPER_FAILED ||
            trans_rsp_i.refusal == result_refusal);
  end

  // history
  owner_e owner_last_q;
  logic grant_last_q;
  logic tap_reset_last_q;
  logic lifecycle_change_last_q;
  logic [IDLE_COUNT_WIDTH-1:0] idle_count_q;
  logic [1:0] bank_closed_last_q;
  logic [1:0] bank_same;
  logic lifecycle_change;
  logic wrapper_failed_last_q;
  logic wrapper_refused_last_q;
  logic session_opened_last_q;

  assign lifecycle_change = keystore_done_i && lifecycle_i != u_mode_ctrl.lifecycle_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owner_last_q <= OWNER_NONE;
      grant_last_q <= 1'b0;
      tap_reset_last_q <= 1'b0;
      lifecycle_change_last_q <= 1'b0;
      idle_count_q <= '0;
      bank_closed_last_q <= '0;
      wrapper_failed_last_q <= 1'b0;
      wrapper_refused_last_q <= 1'b0;
      session_opened_last_q <= 1'b0;
    end else begin
      owner_last_q <= u_mode_ctrl.owner_q;
      grant_last_q <= grant;
      tap_reset_last_q <= tap_reset_i;
      lifecycle_change_last_q <= lifecycle_change;
      if (tap_cmd_valid_i && u_mode_ctrl.sys_ready_q) idle_count_q <= '0;
      else if (idle_count_q != '1) idle_count_q <= idle_count_q + 1'b1;
      bank_closed_last_q <= locked | lock_i;
      wrapper_failed_last_q <= wrapper_status_i.load_failed || wrapper_status_i.check_failed;
      wrapper_refused_last_q <= trans_rsp_valid_i && trans_rsp_i.refusal == COMMIT_CODES_REFUSED;
      session_opened_last_q <= trans_rsp_valid_i && trans_rsp_i.result == TRANS_OPENED;
    end
  end

  // A challenge taken over a live nonce owes a kill until the authenticator takes one. A request
  // that the authenticator takes in the cycle of the challenge kills the nonce itself.
  logic auth_req_valid;
  auth_req_t auth_req;
  logic auth_take;
  logic challenge_take;
  logic challenge_over_live;
  logic kill_take;
  logic kill_owed_q;
  logic refused_challenge_last_q;

  assign auth_req_valid = u_mode_ctrl.auth_req_valid_o;
  assign auth_req = u_mode_ctrl.auth_req_o;
  assign auth_take = auth_req_valid && auth_req_ready_i;
  assign challenge_take = u_mode_ctrl.cmd_take && u_mode_ctrl.cmd_q.op == TAP_OP_CHALLENGE;
  assign challenge_over_live = challenge_take && auth_status_i.nonce_valid && !auth_take;
  assign kill_take = auth_take && auth_req.op == AUTH_OP_KILL_NONCE;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      kill_owed_q <= 1'b0;
      refused_challenge_last_q <= 1'b0;
    end else begin
      kill_owed_q <= (kill_owed_q || challenge_over_live) && !kill_take;
      refused_challenge_last_q <= challenge_take && !u_mode_ctrl.challenge_accept &&
          !u_mode_ctrl.challenge_pending_q;
    end
  end

  // The queued kill ends a draw, so a challenge may enter the request register only once no kill
  // is queued. A kill queued later has a cause that is newer than the challenge.
  logic request_free_last_q;
  logic kill_queued_last_q;
  logic challenge_entered;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      request_free_last_q <= 1'b1;
      kill_queued_last_q  <= 1'b0;
    end else begin
      request_free_last_q <= !auth_req_valid || auth_req_ready_i;
      kill_queued_last_q  <= u_mode_ctrl.auth_kill_o;
    end
  end

  assign challenge_entered = request_free_last_q && auth_req_valid &&
      auth_req.op == AUTH_OP_CHALLENGE;

  // a bank image is far narrower than this at the proof size
  localparam int unsigned BANK_BITS = 512;

  logic [1:0][BANK_BITS-1:0] bank_now;
  logic [1:0][BANK_BITS-1:0] bank_last_q;

  assign bank_now[0] = BANK_BITS'(u_cfg_regs.bank_q[0]);
  assign bank_now[1] = BANK_BITS'(u_cfg_regs.bank_q[1]);
  assign bank_same[0] = bank_now[0] == bank_last_q[0];
  assign bank_same[1] = bank_now[1] == bank_last_q[1];

  always_ff @(posedge clk) begin
    bank_last_q <= bank_now;
  end

  always_ff @(posedge clk) begin
    if (rst_n && started) begin
      // one owner: the owner changes only through none
      assert (u_mode_ctrl.owner_q == owner_last_q || u_mode_ctrl.owner_q == OWNER_NONE ||
              owner_last_q == OWNER_NONE);
      assert (!grant || u_mode_ctrl.owner_q == OWNER_TAP);
      assert (u_mode_ctrl.owner_q != OWNER_CPU || !grant);
      if (trans_req_valid && trans_req.kind == TRANS_ENTER) begin
        assert (trans_req.owner == u_mode_ctrl.owner_q);
        assert (trans_req.owner != OWNER_NONE);
      end

      // full scan only in the returned lifecycle
      if (trans_req_valid && trans_req.kind == TRANS_ENTER && trans_req.level >= LEVEL_FULL) begin
        assert (trans_req.level == LEVEL_FULL && lifecycle_i == LC_RETURNED);
      end

      // a grant ends on a TAP reset, a lifecycle change and the idle limit
      if (tap_reset_last_q) assert (!grant);
      if (lifecycle_change_last_q) assert (!grant);
      if (idle_count_q > IDLE_COUNT_WIDTH'(IDLE_LIMIT)) assert (!grant);

      // helper invariants for the induction
      assert (u_mode_ctrl.owner_q inside {OWNER_NONE, OWNER_TAP, OWNER_CPU});
      assert (!u_mode_ctrl.cpu_session_q || u_mode_ctrl.owner_q == OWNER_CPU);
      assert (u_mode_ctrl.tap_reset_q == tap_reset_last_q);
      assert (u_mode_ctrl.idle_q == (idle_count_q > IDLE_COUNT_WIDTH'(IDLE_LIMIT) ?
              (IDLE_LOG2 + 1)'(IDLE_LIMIT) : (IDLE_LOG2 + 1)'(idle_count_q)));
      assert (u_mode_ctrl.owner_q == owner_last_q || u_mode_ctrl.owner_q == OWNER_NONE ||
              owner_last_q == OWNER_NONE);

      // no write lands in a locked bank
      if (bank_closed_last_q[0]) assert (bank_same[0]);
      if (bank_closed_last_q[1]) assert (bank_same[1]);

      // the owed kill is held until taken, and the nonce shows invalid meanwhile
      if (kill_owed_q) begin
        assert (u_mode_ctrl.kill_pending_q || (auth_req_valid && auth_req.op == AUTH_OP_KILL_NONCE));
        assert (!u_mode_ctrl.snapshot_current.nonce_valid);
      end

      // a challenge enters the request register behind every queued kill
      if (challenge_entered) assert (!kill_queued_last_q);

      // a refused challenge draws no nonce
      if (refused_challenge_last_q) assert (!u_mode_ctrl.challenge_pending_q);

      // wrapper failures raise the alarm, refused codes set bit 63 and an opened session clears it
      if (wrapper_failed_last_q) assert (u_mode_ctrl.alarm_q);
      if (wrapper_refused_last_q) assert (status.wrapper_config_error);
      if (session_opened_last_q) assert (!status.wrapper_config_error);
    end
  end

  // no key while a transition runs, quiesce_req is high or a test mode is active
  always_comb begin
    if (rst_n && started) begin
      assert (!key_allowed || (!status.transition_busy && !quiesce_req_i &&
                               status.mode inside {MODE_MISSION, MODE_LOCKED}));
    end
  end

`ifdef REACH
  // the checks above are not vacuous
  always_ff @(posedge clk) begin
    if (rst_n && started) begin
      cover (grant && tap_reset_i);
      cover (grant && lifecycle_change);
      cover (grant && u_mode_ctrl.idle_expired);
      cover (trans_req_valid && trans_req.kind == TRANS_ENTER && trans_req.level == LEVEL_FULL);
      cover (trans_req_valid && trans_req.kind == TRANS_ENTER && trans_req.owner == OWNER_CPU);
      cover (!bank_closed_last_q[0] && !bank_same[0]);
      cover (!bank_closed_last_q[1] && !bank_same[1]);
      cover (key_allowed && status.mode == MODE_LOCKED);
      cover (!key_allowed && !status.transition_busy && !quiesce_req_i);
      cover (wrapper_refused_last_q && u_mode_ctrl.refusal_q == REFUSE_NOT_ALLOWED);
      cover (status.wrapper_config_error && grant);
      cover (kill_owed_q && auth_req_valid && !auth_req_ready_i);
      cover (challenge_over_live && !u_mode_ctrl.challenge_accept);
      cover (challenge_entered);
    end
  end
`endif

endmodule
