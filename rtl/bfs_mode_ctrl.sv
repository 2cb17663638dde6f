module bfs_mode_ctrl
  import bfs_pkg::*;
#(
    parameter cfg_t CFG = CFG_DEFAULT,
    parameter type cmd_t = bfs_pkg::tap_cmd_t,
    parameter type auth_rsp_t = bfs_pkg::auth_rsp_t,
    parameter type auth_status_t = bfs_pkg::auth_status_t,
    parameter type keystore_status_t = bfs_pkg::keystore_status_t,
    parameter type trans_rsp_t = bfs_pkg::trans_rsp_t,
    parameter type cpu_req_t = bfs_pkg::trans_req_t,
    parameter type lbist_status_t = bfs_pkg::lbist_status_t,
    parameter type mbist_status_t = bfs_pkg::mbist_status_t,
    parameter type repair_status_t = bfs_pkg::repair_status_t,
    parameter type wrapper_status_t = bfs_pkg::wrapper_status_t
) (
    input  logic                                  clk,
    // the assertions read this reset in disable iff only
    /* verilator lint_off SYNCASYNCNET */
    input  logic                                  rst_n,
    /* verilator lint_on SYNCASYNCNET */
    // tap commands and snapshots
    input  logic                                  tap_cmd_valid_i,
    input  cmd_t                                  tap_cmd_i,
    output logic                                  tap_cmd_accept_o,
    input  logic                                  tap_dropped_i,
    output logic                                  snapshot_valid_o,
    input  logic                                  snapshot_ready_i,
    output tap_snapshot_t                         snapshot_o,
    input  logic                                  tap_reset_i,
    // authenticator
    output logic                                  auth_req_valid_o,
    input  logic                                  auth_req_ready_i,
    output auth_req_t                             auth_req_o,
    output logic                                  auth_kill_o,
    input  logic                                  auth_rsp_valid_i,
    input  auth_rsp_t                             auth_rsp_i,
    input  auth_status_t                          auth_status_i,
    input  keystore_status_t                      keystore_status_i,
    input  logic                                  otp_error_i,
    // transition sequencer
    output logic                                  trans_req_valid_o,
    input  logic                                  trans_req_ready_i,
    output trans_req_t                            trans_req_o,
    input  logic                                  trans_rsp_valid_i,
    // the mode comes from the scan control, so only the result and the refusal are read
    /* verilator lint_off UNUSEDSIGNAL */
    input  trans_rsp_t                            trans_rsp_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                  trans_busy_i,
    input  logic                                  boot_done_i,
    input  logic                                  core_held_i,
    input  logic                                  check_failed_i,
    input  logic                                  quiesce_req_i,
    input  logic             [     CFG_BANKS-1:0] bank_locked_i,
    // tap bank
    output logic                                  cfg_write_valid_o,
    output logic             [CFG_ADDR_WIDTH-1:0] cfg_write_addr_o,
    output logic             [CFG_DATA_WIDTH-1:0] cfg_write_data_o,
    input  logic                                  cfg_write_refused_i,
    output logic             [CFG_ADDR_WIDTH-1:0] cfg_read_addr_o,
    input  logic             [CFG_DATA_WIDTH-1:0] cfg_read_data_i,
    input  logic             [CFG.NUM_CHAINS-1:0] check_vector_i,
    input  mode_e                                 active_mode_i,
    // STATUS has no bit for the budget error and the failing cores
    /* verilator lint_off UNUSEDSIGNAL */
    input  lbist_status_t                         lbist_status_i,
    /* verilator lint_on UNUSEDSIGNAL */
    // memory BIST flags of the status word; outcome, count and the slot fields are read elsewhere
    /* verilator lint_off UNUSEDSIGNAL */
    input  mbist_status_t                         mbist_status_i,
    input  repair_status_t                        repair_status_i,
    /* verilator lint_on UNUSEDSIGNAL */
    // PUF device key
    input  logic                                  puf_fault_i,
    input  logic                                  puf_key_loaded_i,
    input  logic                                  puf_enrolling_i,
    // core wrappers: the failure flags only, the core masks are read over CONFIG and APB
    /* verilator lint_off UNUSEDSIGNAL */
    input  wrapper_status_t                       wrapper_status_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                                  key_allowed_o,
    output logic                                  sys_ready_o,
    output logic                                  alarm_o,
    output logic                                  grant_o,
    output status_t                               status_o,
    // scheduler
    input  logic                                  cpu_req_valid_i,
    // a cpu request is told apart by its kind alone
    /* verilator lint_off UNUSEDSIGNAL */
    input  cpu_req_t                              cpu_req_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output cpu_rsp_t                              cpu_rsp_o
);

  localparam int unsigned CHECK_WORDS = CFG.NUM_CHAINS / CFG_DATA_WIDTH;
  localparam int unsigned CHECK_INDEX_WIDTH = $clog2(CHECK_WORDS);
  localparam int unsigned IDLE_WIDTH = CFG.GRANT_IDLE_LOG2 + 1;

  // command intake
  logic cmd_valid_q;
  cmd_t cmd_q;
  logic cmd_take;

  // grant and ownership
  logic grant_q;
  level_e grant_level_q;
  owner_e owner_q;
  logic cpu_session_q;
  logic abort_pending_q;
  logic [IDLE_WIDTH-1:0] idle_q;
  lifecycle_e lifecycle_q;
  logic tap_reset_q;

  // pending work for the authenticator
  logic challenge_pending_q;
  level_e challenge_level_q;
  logic response_pending_q;
  logic [TAG_WIDTH-1:0] response_q;
  logic kill_pending_q;

  // configuration access
  logic read_stage_q;
  logic read_result_q;
  logic [CFG_ADDR_WIDTH-1:0] read_addr_q;
  logic [CFG_DATA_WIDTH-1:0] check_word_q;
  logic [CFG_ADDR_WIDTH-1:0] cfg_read_result_addr_q;
  logic [CFG_DATA_WIDTH-1:0] cfg_read_result_data_q;
  logic cfg_read_result_valid_q;

  // status flags
  logic sys_ready_q;
  refusal_e refusal_q;
  logic dropped_q;
  logic cfg_write_refused_q;
  logic quiesce_timeout_q;
  logic wrapper_config_error_q;
  logic lc_advanced_q;
  logic check_any_q;
  logic otp_error_q;
  logic alarm_q;

  // snapshot
  tap_snapshot_t snapshot_current;
  tap_snapshot_t snapshot_q;
  logic snapshot_send_q;
  logic snapshot_resend_q;

  // derived conditions
  logic tap_locked;
  logic quiet;
  logic lifecycle_changed;
  logic idle_expired;
  logic grant_expiry;
  logic grant_end;
  logic tap_reset_rise;
  logic challenge_accept;
  logic grant_take;
  logic tap_first;
  logic cpu_enter_request;
  logic cpu_enter;
  logic cpu_abort;
  owner_e trans_owner_q;
  logic cpu_abort_wait_q;
  owner_e owner_prev_q;
  cpu_rsp_t cpu_rsp_q;
  level_e effective_level;
  logic kill_queued;
  logic kill_waiting;
  logic nonce_live;

  assign tap_locked = auth_status_i.lock_power || auth_status_i.lock_permanent ||
      keystore_status_i.error || otp_error_q;

  // no transition in flight and the core in mission
  assign quiet = !trans_busy_i && !trans_req_valid_o && (active_mode_i == MODE_MISSION);

  assign lifecycle_changed = keystore_status_i.done && (keystore_status_i.lifecycle != lifecycle_q);
  assign idle_expired = idle_q[IDLE_WIDTH-1];
  assign tap_reset_rise = tap_reset_i && !tap_reset_q;
  assign grant_end = grant_q && grant_expiry;
  assign effective_level = cap_level(grant_level_q, keystore_status_i.lifecycle);
  assign cmd_take = cmd_valid_q && cmd_ready(
      cmd_q.op, read_stage_q, read_result_q, response_pending_q
  );
  assign challenge_accept = cmd_take && (cmd_q.op == TAP_OP_CHALLENGE) && !tap_locked &&
      (owner_q != OWNER_CPU) && level_allowed(
      cmd_q.level, keystore_status_i.lifecycle
  ) && !auth_status_i.log_full;

  // a verdict that meets a cause of grant expiry makes no grant, because the
  // grant would outlive the event that must end it
  assign grant_expiry = tap_reset_i || lifecycle_changed || idle_expired || tap_locked;

  assign kill_queued = kill_pending_q || (auth_req_valid_o && auth_req_o.op == AUTH_OP_KILL_NONCE);

  // a nonce kill that waits behind the response was raised after it (tap
  // reset, challenge), so the verdict it overtakes makes no grant
  assign kill_waiting = kill_queued || tap_reset_i;

  // a request that the authenticator takes in this cycle kills the nonce itself
  assign nonce_live = auth_status_i.nonce_valid && !(auth_req_valid_o && auth_req_ready_i);

  assign grant_take = auth_rsp_valid_i && (auth_rsp_i.result == AUTH_RESULT_GRANT) &&
      (owner_q != OWNER_CPU) && !challenge_pending_q && !challenge_accept && !kill_waiting &&
      !grant_expiry;

  // a TAP grant, challenge or response in the same cycle wins over a cpu run,
  // because its attempt is already logged or about to be
  assign tap_first = grant_take ||
      (cmd_take && (cmd_q.op == TAP_OP_CHALLENGE || cmd_q.op == TAP_OP_RESPONSE));

  assign cpu_enter_request = cpu_req_valid_i && (cpu_req_i.kind == TRANS_ENTER);
  assign cpu_enter = cpu_enter_request && sys_ready_q && (owner_q == OWNER_NONE) &&
      !tap_first && !trans_req_valid_o && !trans_busy_i && !abort_pending_q &&
      !challenge_pending_q && !response_pending_q && !auth_status_i.busy &&
      !(auth_req_valid_o && auth_req_o.op != AUTH_OP_KILL_NONCE);
  assign cpu_abort = cpu_req_valid_i && (cpu_req_i.kind == TRANS_ABORT);

  // highest tap level of each lifecycle
  function automatic level_e lifecycle_level(lifecycle_e lifecycle);
    case (lifecycle)
      LC_MANUFACTURING, LC_PERSONALIZED: return LEVEL_COMPRESSED;
      LC_FIELD: return LEVEL_LBIST;
      LC_RETURNED: return LEVEL_FULL;
      default: return LEVEL_NONE;
    endcase
  endfunction

  function automatic logic level_allowed(level_e level, lifecycle_e lifecycle);
    if (level == LEVEL_ADVANCE) return lifecycle == LC_FIELD;
    return level != LEVEL_NONE && level <= LEVEL_FULL && level <= lifecycle_level(lifecycle);
  endfunction

  // the grant level capped by the current lifecycle, so the sequencer
  // checks modes against level and owner alone
  function automatic level_e cap_level(level_e level, lifecycle_e lifecycle);
    level_e ceiling;
    ceiling = lifecycle_level(lifecycle);
    return (level > ceiling) ? ceiling : level;
  endfunction

  // commands that need a free slot wait in the intake register
  function automatic logic cmd_ready(tap_op_e op, logic read_stage, logic read_result,
                                     logic response_pending);
    case (op)
      TAP_OP_CFG_READ: return !read_stage && !read_result;
      TAP_OP_RESPONSE: return !response_pending;
      TAP_OP_CHALLENGE, TAP_OP_CFG_WRITE, TAP_OP_ABORT, TAP_OP_APPLY: return 1'b1;
      default: return 1'b1;
    endcase
  endfunction

  // intake and dispatch
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_valid_q <= 1'b0;
      cmd_q <= '0;
      refusal_q <= REFUSE_NONE;
      dropped_q <= 1'b0;
      cfg_write_refused_q <= 1'b0;
      cfg_write_valid_o <= 1'b0;
      cfg_write_addr_o <= '0;
      cfg_write_data_o <= '0;
      read_stage_q <= 1'b0;
      read_result_q <= 1'b0;
      read_addr_q <= '0;
      cfg_read_addr_o <= '0;
      check_word_q <= '0;
      cfg_read_result_addr_q <= '0;
      cfg_read_result_data_q <= '0;
      cfg_read_result_valid_q <= 1'b0;
      challenge_pending_q <= 1'b0;
      challenge_level_q <= LEVEL_NONE;
      response_pending_q <= 1'b0;
      response_q <= '0;
      kill_pending_q <= 1'b0;
      grant_q <= 1'b0;
      grant_level_q <= LEVEL_NONE;
      owner_q <= OWNER_NONE;
      cpu_session_q <= 1'b0;
      abort_pending_q <= 1'b0;
      trans_req_valid_o <= 1'b0;
      trans_req_o <= '{kind: TRANS_EXIT, owner: OWNER_NONE, level: LEVEL_NONE};
      auth_req_valid_o <= 1'b0;
      auth_req_o <= '0;
      idle_q <= '0;
      lifecycle_q <= LC_MANUFACTURING;
      tap_reset_q <= 1'b0;
      quiesce_timeout_q <= 1'b0;
      wrapper_config_error_q <= 1'b0;
      lc_advanced_q <= 1'b0;
    end else begin
      cfg_write_valid_o <= 1'b0;
      if (trans_req_valid_o && trans_req_ready_i) trans_req_valid_o <= 1'b0;
      tap_reset_q <= tap_reset_i;

      // a lapsed owner is released once nothing runs
      if (owner_q != OWNER_NONE && !grant_q && !cpu_session_q && !abort_pending_q && quiet &&
          !grant_end) begin
        owner_q <= OWNER_NONE;
      end
      if (keystore_status_i.done) lifecycle_q <= keystore_status_i.lifecycle;

      // intake, one command at a time
      if (tap_cmd_valid_i && sys_ready_q) begin
        if (cmd_valid_q && !cmd_take) refusal_q <= REFUSE_BUSY;
        else begin
          cmd_valid_q <= 1'b1;
          cmd_q <= tap_cmd_i;
        end
      end else if (cmd_take) begin
        cmd_valid_q <= 1'b0;
      end

      if (cmd_take) begin
        case (cmd_q.op)
          // A refused challenge kills only a nonce that is live now. A nonce
          // still being drawn for an earlier challenge is issued after it.
          TAP_OP_CHALLENGE: begin
            if (nonce_live) kill_pending_q <= 1'b1;
            if (tap_locked) refusal_q <= REFUSE_LOCKED;
            else if (owner_q == OWNER_CPU) refusal_q <= REFUSE_OWNED;
            else if (!level_allowed(cmd_q.level, keystore_status_i.lifecycle))
              refusal_q <= REFUSE_NOT_ALLOWED;
            else if (auth_status_i.log_full) refusal_q <= REFUSE_LOG_FULL;
            else begin
              refusal_q <= REFUSE_NONE;
              challenge_pending_q <= 1'b1;
              challenge_level_q <= cmd_q.level;
              kill_pending_q <= 1'b1;
              grant_q <= 1'b0;
              // an entry that has not opened yet is aborted, because the
              // keystream clears with the grant and its first tick would
              // never come
              if (owner_q == OWNER_TAP && (trans_busy_i || trans_req_valid_o)) begin
                abort_pending_q <= 1'b1;
              end
            end
          end
          // a response while the cpu owns the resource is no attempt, and
          // its nonce stays live for a response after the run
          TAP_OP_RESPONSE: begin
            if (tap_locked) begin
              refusal_q <= REFUSE_LOCKED;
            end else if (owner_q == OWNER_CPU) begin
              refusal_q <= REFUSE_OWNED;
            end else begin
              response_pending_q <= 1'b1;
              response_q <= cmd_q.data;
            end
          end
          TAP_OP_CFG_WRITE: begin
            cfg_write_valid_o <= 1'b1;
            cfg_write_addr_o  <= cmd_q.addr;
            cfg_write_data_o  <= cmd_q.data[CFG_DATA_WIDTH-1:0];
          end
          TAP_OP_CFG_READ: begin
            read_stage_q <= 1'b1;
            read_addr_q <= cmd_q.addr;
            cfg_read_addr_o <= cmd_q.addr;
          end
          TAP_OP_ABORT: begin
            if (owner_q == OWNER_CPU) begin
              refusal_q <= REFUSE_OWNED;
            end else if (owner_q == OWNER_TAP) begin
              grant_q <= 1'b0;
              abort_pending_q <= 1'b1;
            end
          end
          TAP_OP_APPLY: begin
            if (!grant_q) refusal_q <= REFUSE_NO_GRANT;
            else if (trans_req_valid_o || trans_busy_i || challenge_pending_q)
              refusal_q <= REFUSE_BUSY;
            else begin
              trans_req_valid_o <= 1'b1;
              trans_req_o <= '{kind: TRANS_ENTER, owner: OWNER_TAP, level: effective_level};
            end
          end
          default: ;
        endcase
      end

      // configuration read-back, two cycles behind the request
      check_word_q <= check_vector_word(read_addr_q);
      if (read_stage_q) begin
        read_stage_q  <= 1'b0;
        read_result_q <= 1'b1;
      end
      if (read_result_q) begin
        read_result_q <= 1'b0;
        cfg_read_result_valid_q <= 1'b1;
        cfg_read_result_addr_q <= read_addr_q;
        cfg_read_result_data_q <= (read_addr_q >= CFG_CHECK_VECTOR_BASE) ? check_word_q :
            cfg_read_data_i;
      end

      if (cfg_write_refused_i) begin
        cfg_write_refused_q <= 1'b1;
        refusal_q <= REFUSE_BANK_LOCKED;
      end

      // authenticator requests, one in flight
      if (auth_req_valid_o && auth_req_ready_i) auth_req_valid_o <= 1'b0;
      if (!auth_req_valid_o || auth_req_ready_i) begin
        if (kill_pending_q) begin
          auth_req_valid_o <= 1'b1;
          auth_req_o <= '{op: AUTH_OP_KILL_NONCE, level: LEVEL_NONE, response: '0};
          kill_pending_q <= 1'b0;
        end else if (challenge_pending_q && owner_q == OWNER_NONE && quiet) begin
          auth_req_valid_o <= 1'b1;
          auth_req_o <= '{op: AUTH_OP_CHALLENGE, level: challenge_level_q, response: '0};
          challenge_pending_q <= 1'b0;
        end else if (response_pending_q) begin
          auth_req_valid_o <= 1'b1;
          auth_req_o <= '{op: AUTH_OP_RESPONSE, level: LEVEL_NONE, response: response_q};
          response_pending_q <= 1'b0;
        end
      end

      // authenticator results
      if (auth_rsp_valid_i) begin
        case (auth_rsp_i.result)
          // a challenge taken after this compare has already ended the grant
          AUTH_RESULT_GRANT: begin
            if (grant_take) begin
              grant_q <= 1'b1;
              grant_level_q <= auth_rsp_i.level;
              owner_q <= OWNER_TAP;
              trans_req_valid_o <= 1'b1;
              trans_req_o <= '{
                  kind: TRANS_ENTER,
                  owner: OWNER_TAP,
                  level: cap_level(auth_rsp_i.level, keystore_status_i.lifecycle)
              };
            end else if (!kill_waiting) begin
              // a pass that makes no grant drops its session key in the authenticator
              kill_pending_q <= 1'b1;
            end
          end
          AUTH_RESULT_REFUSED: refusal_q <= auth_rsp_i.refusal;
          AUTH_RESULT_ADVANCED: lc_advanced_q <= 1'b1;
          AUTH_RESULT_FAIL: ;
          default: ;
        endcase
      end

      // grant expiry: tap reset, lifecycle change, idle limit, lock
      if (grant_end) begin
        grant_q <= 1'b0;
        abort_pending_q <= 1'b1;
      end
      // idle time runs from the last delivered command, also the response
      // that made the grant, and stops at the limit
      if (tap_cmd_valid_i && sys_ready_q) idle_q <= '0;
      else if (!idle_expired) idle_q <= idle_q + 1'b1;

      if (tap_reset_i) begin
        if (owner_q == OWNER_TAP) abort_pending_q <= 1'b1;
        challenge_pending_q <= 1'b0;
        response_pending_q <= 1'b0;
        dropped_q <= 1'b0;
        cfg_write_refused_q <= 1'b0;
      end
      if (tap_reset_rise) kill_pending_q <= 1'b1;
      // a nonce drawn under the old lifecycle dies with it, also one whose
      // response is being checked
      if (lifecycle_changed && sys_ready_q) kill_pending_q <= 1'b1;
      if (tap_dropped_i && !tap_reset_i) dropped_q <= 1'b1;

      // cpu requests
      if (cpu_enter) begin
        owner_q <= OWNER_CPU;
        cpu_session_q <= 1'b1;
        trans_req_valid_o <= 1'b1;
        trans_req_o <= '{kind: TRANS_ENTER, owner: OWNER_CPU, level: LEVEL_NONE};
      end
      if (cpu_req_valid_i && cpu_req_i.kind == TRANS_EXIT && owner_q == OWNER_CPU) begin
        cpu_session_q <= 1'b0;
      end
      if (cpu_abort) begin
        grant_q <= 1'b0;
        cpu_session_q <= 1'b0;
        if (owner_q != OWNER_NONE || grant_take) abort_pending_q <= 1'b1;
      end

      // session end for a lapsed owner
      if (abort_pending_q) begin
        if (trans_req_valid_o && trans_req_ready_i && trans_req_o.kind == TRANS_ABORT) begin
          abort_pending_q <= 1'b0;
        end else if (!trans_busy_i && !trans_req_valid_o && active_mode_i == MODE_MISSION &&
                     !core_held_i) begin
          abort_pending_q <= 1'b0;
        end else begin
          trans_req_valid_o <= 1'b1;
          trans_req_o <= '{kind: TRANS_ABORT, owner: owner_q, level: LEVEL_NONE};
        end
      end else if (owner_q != OWNER_NONE && !grant_q && !cpu_session_q && !trans_busy_i &&
                   !trans_req_valid_o && active_mode_i != MODE_MISSION) begin
        trans_req_valid_o <= 1'b1;
        trans_req_o <= '{kind: TRANS_EXIT, owner: owner_q, level: LEVEL_NONE};
      end

      // transition results
      if (trans_rsp_valid_i) begin
        quiesce_timeout_q <= (trans_rsp_i.result == TRANS_QUIESCE_TIMEOUT);
        if (trans_rsp_i.refusal != COMMIT_NOT_REFUSED && owner_q == OWNER_TAP) begin
          refusal_q <= REFUSE_NOT_ALLOWED;
        end
        if (trans_rsp_i.refusal == COMMIT_CODES_REFUSED) wrapper_config_error_q <= 1'b1;
        else if (trans_rsp_i.result == TRANS_OPENED) wrapper_config_error_q <= 1'b0;
      end
    end
  end

  assign grant_o = grant_q;

  // A queued kill is shown to the authenticator at once, so that it ends a
  // draw while a RESPONSE still holds the request register. A challenge
  // enters the register only once no kill is queued, so no kill shown here
  // ends the draw of a later challenge.
  assign auth_kill_o = kill_pending_q;

  // cpu side: run outcome, transition results of cpu-owned transitions,
  // release of the resource and the end of an abort
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trans_owner_q <= OWNER_NONE;
      cpu_abort_wait_q <= 1'b0;
      owner_prev_q <= OWNER_NONE;
      cpu_rsp_q <= '0;
    end else begin
      cpu_rsp_q <= '0;
      owner_prev_q <= owner_q;
      if (trans_req_valid_o && trans_req_ready_i) trans_owner_q <= trans_req_o.owner;

      if (cpu_enter) begin
        cpu_rsp_q.accepted <= 1'b1;
      end else if (cpu_enter_request) begin
        cpu_rsp_q.refused <= 1'b1;
        cpu_rsp_q.refusal <= !sys_ready_q ? REFUSE_LOCKED :
            (owner_q != OWNER_NONE || tap_first) ? REFUSE_OWNED : REFUSE_BUSY;
      end

      if (trans_rsp_valid_i && trans_owner_q == OWNER_CPU) begin
        cpu_rsp_q.finished <= 1'b1;
        cpu_rsp_q.result   <= trans_rsp_i.result;
      end

      // an abort that found no owner ends once nothing runs
      if (cpu_abort) begin
        cpu_abort_wait_q <= 1'b1;
      end else if (cpu_abort_wait_q && !abort_pending_q && owner_q == OWNER_NONE && quiet) begin
        cpu_abort_wait_q <= 1'b0;
        cpu_rsp_q.abort_done <= 1'b1;
      end
    end
  end

  always_comb begin
    cpu_rsp_o = cpu_rsp_q;
    cpu_rsp_o.released = (owner_prev_q == OWNER_CPU) && (owner_q == OWNER_NONE);
  end

  // check vector window at 0xE0 onwards
  typedef logic [CHECK_WORDS-1:0][CFG_DATA_WIDTH-1:0] check_words_t;
  check_words_t check_words;

  assign check_words = check_words_t'(check_vector_i);

  function automatic logic [CFG_DATA_WIDTH-1:0] check_vector_word(logic [CFG_ADDR_WIDTH-1:0] addr);
    logic [CFG_ADDR_WIDTH-1:0] offset;
    offset = addr - CFG_CHECK_VECTOR_BASE;
    if (addr < CFG_CHECK_VECTOR_BASE || offset >= CFG_ADDR_WIDTH'(CHECK_WORDS)) return '0;
    return check_words[offset[CHECK_INDEX_WIDTH-1:0]];
  endfunction

  // status, alarm and readiness
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sys_ready_q <= 1'b0;
      check_any_q <= 1'b0;
      otp_error_q <= 1'b0;
      alarm_q <= 1'b0;
    end else begin
      sys_ready_q <= boot_done_i && keystore_status_i.done;
      check_any_q <= |check_vector_i;
      if (otp_error_i || auth_status_i.otp_error) otp_error_q <= 1'b1;
      if (keystore_status_i.error || otp_error_i || auth_status_i.otp_error ||
          auth_status_i.entropy_alarm || check_failed_i || auth_status_i.lock_permanent ||
          repair_status_i.fault || puf_fault_i || wrapper_status_i.load_failed ||
          wrapper_status_i.check_failed) begin
        alarm_q <= 1'b1;
      end
    end
  end

  assign sys_ready_o = sys_ready_q;
  assign status_o = snapshot_current.status;
  assign tap_cmd_accept_o = sys_ready_q;
  assign alarm_o = alarm_q;

  // Key port condition, an AND of flops: STATUS shows mission or locked, with transition_busy
  // and quiesce_req low. Locked is shown only over an active mission, so the active mode alone
  // decides the first term.
  assign key_allowed_o = (active_mode_i == MODE_MISSION || active_mode_i == MODE_LOCKED) &&
      !trans_busy_i && !trans_req_valid_o && !quiesce_req_i;

  always_comb begin
    snapshot_current = '0;
    snapshot_current.status.sys_ready = sys_ready_q;
    snapshot_current.status.boot_busy = !sys_ready_q;
    snapshot_current.status.alarm = alarm_q;
    snapshot_current.status.keystore_error = keystore_status_i.error || otp_error_q;
    snapshot_current.status.lock_power = auth_status_i.lock_power;
    snapshot_current.status.lock_permanent = auth_status_i.lock_permanent;
    snapshot_current.status.log_full = auth_status_i.log_full;
    snapshot_current.status.entropy_alarm = auth_status_i.entropy_alarm;
    snapshot_current.status.nonce_pending = auth_status_i.nonce_pending || challenge_pending_q;
    snapshot_current.status.granted = grant_q;
    snapshot_current.status.transition_busy = trans_busy_i || trans_req_valid_o;
    snapshot_current.status.transition_failed = check_failed_i;
    snapshot_current.status.core_held = core_held_i;
    snapshot_current.status.tap_bank_locked = bank_locked_i[BANK_TAP];
    snapshot_current.status.cpu_bank_locked = bank_locked_i[BANK_CPU];
    snapshot_current.status.quiesce_timeout = quiesce_timeout_q;
    snapshot_current.status.mode = (tap_locked && quiet && owner_q == OWNER_NONE) ? MODE_LOCKED :
        active_mode_i;
    snapshot_current.status.owner = owner_q;
    snapshot_current.status.level = grant_q ? grant_level_q : LEVEL_NONE;
    snapshot_current.status.lifecycle = keystore_status_i.lifecycle;
    snapshot_current.status.power_fails = auth_status_i.power_fails;
    snapshot_current.status.lifetime_fails = auth_status_i.lifetime_fails;
    snapshot_current.status.refusal = refusal_q;
    snapshot_current.status.dropped = dropped_q;
    snapshot_current.status.cfg_write_refused = cfg_write_refused_q;
    snapshot_current.status.check_failed_chains = check_any_q;
    snapshot_current.status.lc_advanced = lc_advanced_q;
    snapshot_current.status.lbist_running = lbist_status_i.running;
    snapshot_current.status.lbist_done = lbist_status_i.done;
    snapshot_current.status.lbist_pass = lbist_status_i.pass;
    snapshot_current.status.lbist_first_fail = lbist_status_i.first_fail;
    snapshot_current.status.lbist_config_error = lbist_status_i.config_error;
    snapshot_current.status.mbist_running = mbist_status_i.running;
    snapshot_current.status.mbist_done = mbist_status_i.done;
    snapshot_current.status.mbist_pass = mbist_status_i.pass;
    snapshot_current.status.mbist_config_error = mbist_status_i.config_error;
    snapshot_current.status.repair_dirty = repair_status_i.dirty;
    snapshot_current.status.repair_programming = repair_status_i.programming;
    snapshot_current.status.repair_fault = repair_status_i.fault;
    snapshot_current.status.puf_fault = puf_fault_i;
    snapshot_current.status.puf_key_loaded = puf_key_loaded_i;
    snapshot_current.status.puf_enrolling = puf_enrolling_i;
    snapshot_current.status.wrapper_load_failed = wrapper_status_i.load_failed;
    snapshot_current.status.wrapper_check_failed = wrapper_status_i.check_failed;
    snapshot_current.status.wrapper_config_error = wrapper_config_error_q;
    snapshot_current.nonce = auth_status_i.nonce;
    snapshot_current.device_id = keystore_status_i.device_id;
    snapshot_current.nonce_level = auth_status_i.nonce_level;
    snapshot_current.nonce_serial = auth_status_i.nonce_serial;
    // a nonce whose kill is on its way shows invalid
    snapshot_current.nonce_valid = auth_status_i.nonce_valid && !kill_queued;
    snapshot_current.cfg_read_addr = cfg_read_result_addr_q;
    snapshot_current.cfg_read_data = cfg_read_result_data_q;
    snapshot_current.cfg_read_valid = cfg_read_result_valid_q;
  end

  // snapshot push: the held copy changes only while the crossing is free,
  // and the send follows one cycle later with that copy. A TAP reset clears
  // the TCK copy, so the snapshot is sent again once the reset ends.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snapshot_q <= '0;
      snapshot_send_q <= 1'b0;
      snapshot_resend_q <= 1'b0;
    end else begin
      if (tap_reset_i) begin
        snapshot_resend_q <= 1'b1;
      end
      if (snapshot_send_q && snapshot_ready_i) begin
        snapshot_send_q <= 1'b0;
      end else if (!snapshot_send_q && snapshot_ready_i && !tap_reset_i &&
                   (snapshot_current != snapshot_q || snapshot_resend_q)) begin
        snapshot_q <= snapshot_current;
        snapshot_send_q <= 1'b1;
        snapshot_resend_q <= 1'b0;
      end
    end
  end

  assign snapshot_valid_o = snapshot_send_q;
  assign snapshot_o = snapshot_q;

`ifndef SYNTHESIS
  // disable iff is not a synchronous use of the reset
  /* verilator lint_off SYNCASYNCNET */

  grant_owner_a :
  assert property (@(posedge clk) disable iff (!rst_n) grant_q |-> owner_q == OWNER_TAP);

  cpu_no_grant_a :
  assert property (@(posedge clk) disable iff (!rst_n) owner_q == OWNER_CPU |-> !grant_q);

  auth_hold_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      auth_req_valid_o && !auth_req_ready_i |=> auth_req_valid_o && $stable(
      auth_req_o
  ));

  snapshot_hold_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      snapshot_valid_o && !snapshot_ready_i |=> snapshot_valid_o && $stable(
      snapshot_o
  ));

  // ownership moves only through none, so the TAP and the cpu never take it together
  single_owner_a :
  assert property (@(posedge clk) disable iff (!rst_n) owner_q != OWNER_NONE && owner_q != $past(
      owner_q
  ) |-> $past(
      owner_q
  ) == OWNER_NONE);

  cpu_enter_alone_a :
  assert property (@(posedge clk) disable iff (!rst_n) !(cpu_enter && (grant_take || challenge_accept)));

  // a challenge taken while a nonce is live queues a kill, held until the authenticator takes it
  challenge_kills_live_nonce_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_take && cmd_q.op == TAP_OP_CHALLENGE && nonce_live |=> kill_queued);

  kill_held_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      kill_queued && !(auth_req_valid_o && auth_req_ready_i && auth_req_o.op == AUTH_OP_KILL_NONCE)
      |=> kill_queued);

  refused_challenge_no_draw_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_take && cmd_q.op == TAP_OP_CHALLENGE && !challenge_accept && !challenge_pending_q
      |=> !challenge_pending_q);

  no_command_before_ready_a :
  assert property (@(posedge clk) disable iff (!rst_n) !sys_ready_q |-> !cmd_valid_q);

  // an entry is asked for by the owner alone
  enter_by_owner_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      trans_req_valid_o && trans_req_o.kind == TRANS_ENTER
      |-> trans_req_o.owner == owner_q && owner_q != OWNER_NONE);

  // full scan only in the returned lifecycle
  full_scan_returned_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      trans_req_valid_o && trans_req_o.kind == TRANS_ENTER && trans_req_o.level >= LEVEL_FULL
      |-> trans_req_o.level == LEVEL_FULL && keystore_status_i.lifecycle == LC_RETURNED);

  // no grant outlives a TAP reset, a lifecycle change or the idle limit
  grant_ends_on_tap_reset_a :
  assert property (@(posedge clk) disable iff (!rst_n) tap_reset_i |=> !grant_q);

  grant_ends_on_lifecycle_change_a :
  assert property (@(posedge clk) disable iff (!rst_n) lifecycle_changed |=> !grant_q);

  grant_ends_at_idle_limit_a :
  assert property (@(posedge clk) disable iff (!rst_n) idle_expired |=> !grant_q);

  // no key while a transition runs, quiesce_req is high or a test mode is active
  key_closed_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      status_o.transition_busy || quiesce_req_i ||
      !(status_o.mode inside {MODE_MISSION, MODE_LOCKED}) |-> !key_allowed_o);

  // and the key is allowed in every other cycle
  key_open_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      !status_o.transition_busy && !quiesce_req_i &&
      status_o.mode inside {MODE_MISSION, MODE_LOCKED} |-> key_allowed_o);

  // a failed wrapper load or WIR check raises the alarm
  wrapper_alarm_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      wrapper_status_i.load_failed || wrapper_status_i.check_failed |=> alarm_o);

  // refused wrapper codes set the configuration error, and an opened session clears it
  wrapper_config_error_set_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      trans_rsp_valid_i && trans_rsp_i.refusal == COMMIT_CODES_REFUSED
      |=> status_o.wrapper_config_error);

  wrapper_config_error_clear_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      trans_rsp_valid_i && trans_rsp_i.result == TRANS_OPENED |=> !status_o.wrapper_config_error);

  // transitions asked for, by owner, kind and level
  logic trans_accept;

  assign trans_accept = trans_req_valid_o && trans_req_ready_i;

  cp_tap_enter_lbist :
  cover property (@(posedge clk) disable iff (!rst_n)
      trans_accept && trans_req_o.kind == TRANS_ENTER && trans_req_o.owner == OWNER_TAP &&
      trans_req_o.level == LEVEL_LBIST);

  cp_tap_enter_compressed :
  cover property (@(posedge clk) disable iff (!rst_n)
      trans_accept && trans_req_o.kind == TRANS_ENTER && trans_req_o.owner == OWNER_TAP &&
      trans_req_o.level == LEVEL_COMPRESSED);

  cp_tap_enter_full :
  cover property (@(posedge clk) disable iff (!rst_n)
      trans_accept && trans_req_o.kind == TRANS_ENTER && trans_req_o.owner == OWNER_TAP &&
      trans_req_o.level == LEVEL_FULL);

  cp_cpu_enter :
  cover property (@(posedge clk) disable iff (!rst_n)
      trans_accept && trans_req_o.kind == TRANS_ENTER && trans_req_o.owner == OWNER_CPU);

  cp_tap_exit :
  cover property (@(posedge clk) disable iff (!rst_n)
      trans_accept && trans_req_o.kind == TRANS_EXIT && trans_req_o.owner == OWNER_TAP);

  // a finished cpu run leaves LBIST through the sequencer's own exit flush,
  // so its exit shows as the session given back, not as a request
  cp_cpu_exit :
  cover property (@(posedge clk) disable iff (!rst_n)
      cpu_req_valid_i && cpu_req_i.kind == TRANS_EXIT && owner_q == OWNER_CPU && cpu_session_q);

  cp_tap_session_abort :
  cover property (@(posedge clk) disable iff (!rst_n)
      trans_accept && trans_req_o.kind == TRANS_ABORT && trans_req_o.owner == OWNER_TAP);

  cp_cpu_session_abort :
  cover property (@(posedge clk) disable iff (!rst_n)
      trans_accept && trans_req_o.kind == TRANS_ABORT && trans_req_o.owner == OWNER_CPU);

  // refused requests, by cause
  cp_tap_refused_locked :
  cover property (@(posedge clk) disable iff (!rst_n)
      cmd_take && tap_locked && cmd_q.op inside {TAP_OP_CHALLENGE, TAP_OP_RESPONSE});

  cp_tap_refused_not_allowed :
  cover property (@(posedge clk) disable iff (!rst_n)
      cmd_take && cmd_q.op == TAP_OP_CHALLENGE && !tap_locked && owner_q != OWNER_CPU &&
      !level_allowed(
      cmd_q.level, keystore_status_i.lifecycle
  ));

  cp_tap_refused_owned :
  cover property (@(posedge clk) disable iff (!rst_n)
      cmd_take && !tap_locked && owner_q == OWNER_CPU &&
      cmd_q.op inside {TAP_OP_CHALLENGE, TAP_OP_RESPONSE, TAP_OP_ABORT});

  cp_tap_refused_log_full :
  cover property (@(posedge clk) disable iff (!rst_n)
      cmd_take && cmd_q.op == TAP_OP_CHALLENGE && !tap_locked && owner_q != OWNER_CPU &&
      level_allowed(
      cmd_q.level, keystore_status_i.lifecycle
  ) && auth_status_i.log_full);

  cp_tap_refused_no_grant :
  cover property (@(posedge clk) disable iff (!rst_n)
      cmd_take && cmd_q.op == TAP_OP_APPLY && !grant_q);

  cp_tap_refused_busy :
  cover property (@(posedge clk) disable iff (!rst_n)
      (cmd_take && cmd_q.op == TAP_OP_APPLY && grant_q &&
       (trans_req_valid_o || trans_busy_i || challenge_pending_q)) ||
      (tap_cmd_valid_i && sys_ready_q && cmd_valid_q && !cmd_take));

  cp_tap_refused_bank_locked :
  cover property (@(posedge clk) disable iff (!rst_n) cfg_write_refused_i);

  cp_commit_refused_for_tap :
  cover property (@(posedge clk) disable iff (!rst_n)
      trans_rsp_valid_i && owner_q == OWNER_TAP &&
      trans_rsp_i.result inside {TRANS_REFUSED, TRANS_TABLE_REFUSED});

  cp_cpu_run_refused_not_ready :
  cover property (@(posedge clk) disable iff (!rst_n) cpu_enter_request && !sys_ready_q);

  cp_cpu_run_refused_owned :
  cover property (@(posedge clk) disable iff (!rst_n)
      cpu_enter_request && sys_ready_q && (owner_q != OWNER_NONE || tap_first));

  cp_cpu_run_refused_busy :
  cover property (@(posedge clk) disable iff (!rst_n)
      cpu_enter_request && sys_ready_q && owner_q == OWNER_NONE && !tap_first && !cpu_enter);

  cp_commit_refused_for_cpu :
  cover property (@(posedge clk) disable iff (!rst_n)
      trans_rsp_valid_i && trans_owner_q == OWNER_CPU &&
      trans_rsp_i.result inside {TRANS_REFUSED, TRANS_TABLE_REFUSED});

  // wrapper codes refused at commit, and a failed load or WIR check, by owner
  cp_wrapper_refused_for_tap :
  cover property (@(posedge clk) disable iff (!rst_n)
      trans_rsp_valid_i && trans_owner_q == OWNER_TAP && trans_rsp_i.result == TRANS_WRAPPER_REFUSED);

  cp_wrapper_refused_for_cpu :
  cover property (@(posedge clk) disable iff (!rst_n)
      trans_rsp_valid_i && trans_owner_q == OWNER_CPU && trans_rsp_i.result == TRANS_WRAPPER_REFUSED);

  cp_wrapper_failed_for_tap :
  cover property (@(posedge clk) disable iff (!rst_n)
      trans_rsp_valid_i && trans_owner_q == OWNER_TAP && trans_rsp_i.result == TRANS_WRAPPER_FAILED);

  cp_wrapper_failed_for_cpu :
  cover property (@(posedge clk) disable iff (!rst_n)
      trans_rsp_valid_i && trans_owner_q == OWNER_CPU && trans_rsp_i.result == TRANS_WRAPPER_FAILED);

  // grant expiry, by cause
  cp_grant_end_tap_reset :
  cover property (@(posedge clk) disable iff (!rst_n) grant_q && tap_reset_i);

  cp_grant_end_lifecycle_change :
  cover property (@(posedge clk) disable iff (!rst_n) grant_q && lifecycle_changed);

  cp_grant_end_idle_limit :
  cover property (@(posedge clk) disable iff (!rst_n) grant_q && idle_expired);

  // aborts from the TAP and from APB
  cp_tap_abort :
  cover property (@(posedge clk) disable iff (!rst_n)
      cmd_take && cmd_q.op == TAP_OP_ABORT && owner_q == OWNER_TAP);

  cp_apb_abort :
  cover property (@(posedge clk) disable iff (!rst_n) cpu_abort && owner_q != OWNER_NONE);
`endif

endmodule
