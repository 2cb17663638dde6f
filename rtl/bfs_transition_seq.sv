module bfs_transition_seq
  import bfs_pkg::*;
#(
    parameter cfg_t CFG = CFG_DEFAULT,
    parameter type req_t = bfs_pkg::trans_req_t,
    parameter type active_t = bfs_pkg::scan_cfg_t,
    parameter type stat_t = bfs_pkg::scan_stat_t,
    parameter type wrapper_rsp_t = bfs_pkg::wsp_rsp_t
) (
    input  logic                                clk,
    input  logic                                rst_n,
    // requests from the mode controller
    input  logic                                trans_req_valid_i,
    output logic                                trans_req_ready_o,
    input  req_t                                trans_req_i,
    output logic                                trans_rsp_valid_o,
    output trans_rsp_t                          trans_rsp_o,
    output logic                                busy_o,
    output logic                                boot_done_o,
    output logic                                core_held_o,
    output logic                                check_failed_o,
    // core handshake
    output logic                                quiesce_req_o,
    input  logic                                quiesce_ack_i,
    // configuration banks
    output logic           [     CFG_BANKS-1:0] bank_lock_o,
    output logic                                bank_unlock_o,
    output logic                                commit_o,
    output logic                                commit_bank_o,
    // only the transition fields of the active settings are read here
    /* verilator lint_off UNUSEDSIGNAL */
    input  active_t                             active_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic           [     CFG_BANKS-1:0] bank_flush_slow_i,
    input  quiesce_limit_t [     CFG_BANKS-1:0] bank_quiesce_limit_i,
    input  logic           [     CFG_BANKS-1:0] bank_flush_stagger_i,
    input  core_slots_t    [     CFG_BANKS-1:0] bank_slots_i,
    input  mode_e          [     CFG_BANKS-1:0] bank_mode_i,
    input  wir_codes_t     [     CFG_BANKS-1:0] bank_wir_codes_i,
    // scan path
    output scan_ctrl_t                          scan_ctrl_o,
    // idle marks the boundary, so the pulse and phase are not read
    /* verilator lint_off UNUSEDSIGNAL */
    input  stat_t                               scan_stat_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic           [CFG.NUM_CHAINS-1:0] check_vector_i,
    // lbist run
    input  logic                                lbist_table_ok_i,
    input  logic                                lbist_done_i,
    // memory BIST run and the boot load of the repair chain
    input  logic                                mbist_table_ok_i,
    input  logic                                mbist_done_i,
    input  logic                                mbist_boundary_i,
    input  logic                                repair_loaded_i,
    // PUF enrollment run and the boot reconstruction
    input  logic                                enroll_done_i,
    input  logic                                puf_boot_done_i,
    // keystream staging
    output logic                                key_stage_o,
    output logic                                key_commit_o,
    output logic                                key_drop_o,
    // wrapper port controller
    output logic                                wsp_req_valid_o,
    input  logic                                wsp_req_ready_i,
    output wsp_req_t                            wsp_req_o,
    output logic                                wsp_abort_o,
    input  logic                                wsp_rsp_valid_i,
    // the mismatching cores go to the status word, not through here
    /* verilator lint_off UNUSEDSIGNAL */
    input  wrapper_rsp_t                        wsp_rsp_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                                wsp_isolate_o,
    output logic                                wsp_release_o,
    // the override itself, watched only by the assertions
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                                core_wrap_flush_i
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int unsigned FLUSH_TOTAL = flush_length(CFG);
  localparam int unsigned FLUSH_COUNT_WIDTH = $clog2(FLUSH_TOTAL + 1);
  localparam int unsigned LIMIT_WIDTH = QUIESCE_LIMIT_WIDTH;
  localparam int unsigned COUNT_WIDTH =
      FLUSH_COUNT_WIDTH > LIMIT_WIDTH ? FLUSH_COUNT_WIDTH : LIMIT_WIDTH;
  localparam int unsigned RATE_WIDTH = $clog2(CFG.SHIFT_DIV + 1);
  localparam logic [COUNT_WIDTH-1:0] LAST_SHIFT = COUNT_WIDTH'(FLUSH_TOTAL - 1);
  localparam logic [COUNT_WIDTH-1:0] CHECK_START = COUNT_WIDTH'(CFG.MAX_CHAIN_LEN);
  localparam logic [RATE_WIDTH-1:0] SLOW_RELOAD = RATE_WIDTH'(CFG.SHIFT_DIV - 1);
  localparam logic [COUNT_WIDTH-1:0] BOOT_QUIESCE_LIMIT = COUNT_WIDTH'(DEFAULT_QUIESCE_LIMIT);

  // the check vector is final 4 cycles after the last shift, and its OR one cycle later
  localparam logic [COUNT_WIDTH-1:0] CHECK_WAIT = COUNT_WIDTH'(4);

  // in a staggered flush the last core shifts up to SHIFT_DIV - 1 cycles after the pulse
  localparam logic [COUNT_WIDTH-1:0] STAGGER_CHECK_WAIT = COUNT_WIDTH'(4 + CFG.SHIFT_DIV - 1);

  // The bank's flush decision is registered from its fields, so an entry flush reads it no
  // sooner than this many cycles after the lock pulse.
  localparam int unsigned LOCK_AGE_WIDTH = 2;
  localparam logic [LOCK_AGE_WIDTH-1:0] LOCK_SETTLE = LOCK_AGE_WIDTH'(3);

  // run falls, then the capture sequencer needs two cycles to show it
  localparam logic [COUNT_WIDTH-1:0] BOUNDARY_SETTLE = COUNT_WIDTH'(2);

  // the commit pulse is a flop and the active copy another, so the new
  // settings are seen two cycles after the commit decision
  localparam logic [COUNT_WIDTH-1:0] COMMIT_SETTLE = COUNT_WIDTH'(2);

  typedef enum logic [3:0] {
    ST_BOOT,
    ST_MISSION,
    ST_QUIESCE,
    ST_BOUNDARY,
    ST_STOP,
    ST_DEAD,
    ST_FLUSH,
    ST_CHECK,
    ST_COMMIT,
    ST_MODE_CHECK,
    ST_SESSION,
    ST_HELD,
    ST_LOAD,
    ST_REARM
  } state_e;

  state_e state_q, state_d;
  logic [COUNT_WIDTH-1:0] count_q, count_d;
  logic [LIMIT_WIDTH-1:0] limit_q;
  logic [RATE_WIDTH-1:0] rate_q, rate_d;
  logic slow_q, slow_d;
  logic stagger_q, stagger_d;
  core_slots_t slots_q, slots_d;
  logic abort_pending_q, abort_pending_d;
  logic [LOCK_AGE_WIDTH-1:0] lock_age_q;
  logic [COUNT_WIDTH-1:0] check_wait;
  logic target_open_q, target_open_d;
  logic booting_q, booting_d;
  logic locked_q, locked_d;
  logic staged_q, staged_d;
  owner_e owner_q, owner_d;
  level_e level_q, level_d;
  mode_e mode_q, mode_d;
  logic any_check_q;
  logic wsp_wait_q, wsp_wait_d;
  logic wsp_done_q, wsp_done_d;
  logic wsp_pass_q, wsp_pass_d;
  trans_result_e rearm_result_q, rearm_result_d;
  logic wsp_issue;
  wsp_op_e wsp_issue_op;
  logic wsp_abort_d;
  logic isolate_d;
  logic release_d;
  logic session_allowed;
  logic codes_loaded;
  logic mbist_stopped;
  logic enroll_ended;

  logic accept;
  logic abort;
  logic enter;
  logic leave;
  logic bank;

  // output decisions, registered below
  logic rsp_valid_d;
  trans_result_e rsp_result_d;
  commit_refusal_e rsp_refusal_d;
  logic lock_d;
  logic unlock_d;
  logic commit_d;
  logic key_stage_d;
  logic key_commit_d;
  logic key_drop_d;
  logic check_failed_d;
  logic boot_done_d;
  scan_ctrl_t ctrl_d;
  logic quiesce_d;

  // request acceptance
  always_comb begin
    case (state_q)
      ST_BOOT: trans_req_ready_o = 1'b0;
      ST_MISSION: trans_req_ready_o = (trans_req_i.kind != TRANS_ENTER) || !quiesce_ack_i;
      ST_SESSION, ST_HELD: trans_req_ready_o = 1'b1;
      ST_QUIESCE, ST_BOUNDARY, ST_STOP, ST_DEAD, ST_FLUSH, ST_CHECK, ST_COMMIT, ST_MODE_CHECK,
          ST_LOAD, ST_REARM:
      trans_req_ready_o = (trans_req_i.kind == TRANS_ABORT);
      default: trans_req_ready_o = 1'b0;
    endcase
    if (booting_q) trans_req_ready_o = 1'b0;
  end

  assign accept = trans_req_valid_i && trans_req_ready_o;
  assign abort = accept && (trans_req_i.kind == TRANS_ABORT);
  assign enter = accept && (trans_req_i.kind == TRANS_ENTER);
  assign leave = accept && (trans_req_i.kind != TRANS_ENTER);
  assign bank = (owner_q == OWNER_CPU);

  // the locked bank's codes decide the load, and the sessions that run patterns load them
  assign codes_loaded = bank_mode_i[bank] inside {MODE_LBIST, MODE_COMPRESSED, MODE_FULL};
  assign session_allowed = mode_allowed(
      active_i.mode, owner_q, level_q
  ) && (active_i.mode != MODE_LBIST || lbist_table_ok_i) &&
      (active_i.mode != MODE_MBIST || mbist_table_ok_i);

  // sequence
  always_comb begin
    state_d = state_q;
    count_d = count_q;
    rate_d = rate_q;
    slow_d = slow_q;
    stagger_d = stagger_q;
    slots_d = slots_q;
    abort_pending_d = abort_pending_q || abort;
    target_open_d = target_open_q;
    booting_d = booting_q;
    locked_d = locked_q;
    staged_d = staged_q;
    owner_d = owner_q;
    level_d = level_q;
    mode_d = mode_q;
    rsp_valid_d = 1'b0;
    rsp_result_d = TRANS_MISSION;
    rsp_refusal_d = COMMIT_NOT_REFUSED;
    lock_d = 1'b0;
    unlock_d = 1'b0;
    commit_d = 1'b0;
    key_stage_d = 1'b0;
    key_commit_d = 1'b0;
    key_drop_d = 1'b0;
    check_failed_d = check_failed_o;
    boot_done_d = boot_done_o;
    rearm_result_d = rearm_result_q;
    wsp_issue = 1'b0;
    wsp_issue_op = WSP_OP_CHECK;
    wsp_abort_d = 1'b0;

    // one wrapper port operation at a time; its response is kept until the next request
    wsp_wait_d = wsp_wait_q;
    wsp_done_d = wsp_done_q;
    wsp_pass_d = wsp_pass_q;
    if (wsp_req_valid_o && wsp_req_ready_i) wsp_wait_d = 1'b1;
    if (wsp_wait_q && wsp_rsp_valid_i) begin
      wsp_wait_d = 1'b0;
      wsp_done_d = 1'b1;
      wsp_pass_d = wsp_rsp_i.pass;
    end

    // a new enter takes the bank of its owner at once
    if (enter) begin
      owner_d = trans_req_i.owner;
      level_d = trans_req_i.level;
      target_open_d = 1'b1;
      locked_d = 1'b1;
      lock_d = 1'b1;
    end

    // an abort cancels what an enter has taken
    if (abort) begin
      target_open_d = 1'b0;
      if (locked_q) begin
        locked_d = 1'b0;
        unlock_d = 1'b1;
      end
      if (staged_q) begin
        staged_d   = 1'b0;
        key_drop_d = 1'b1;
      end
    end

    case (state_q)
      ST_BOOT: begin
        count_d = count_q + 1'b1;
        if (quiesce_ack_i || count_q >= BOOT_QUIESCE_LIMIT) begin
          state_d = ST_DEAD;
          count_d = '0;
        end
      end

      ST_MISSION: begin
        if (enter) begin
          state_d = ST_QUIESCE;
          count_d = '0;
        end else if (leave) begin
          rsp_valid_d = 1'b1;
        end
      end

      ST_QUIESCE: begin
        count_d = count_q + 1'b1;
        if (abort) begin
          state_d = ST_MISSION;
          rsp_valid_d = 1'b1;
        end else if (quiesce_ack_i) begin
          state_d = ST_DEAD;
          count_d = '0;
        end else if (count_q >= COUNT_WIDTH'(limit_q)) begin
          state_d = ST_MISSION;
          locked_d = 1'b0;
          unlock_d = 1'b1;
          target_open_d = 1'b0;
          rsp_valid_d = 1'b1;
          rsp_result_d = TRANS_QUIESCE_TIMEOUT;
        end
      end

      // the end of an enrollment is a pulse, so a request taken with it skips the boundary wait
      ST_SESSION: begin
        if (abort) begin
          state_d = ST_STOP;
        end else if (accept) begin
          state_d = enroll_ended ? ST_DEAD : ST_BOUNDARY;
          count_d = '0;
          if (!enter) target_open_d = 1'b0;
        end else if ((lbist_done_i && mode_q == MODE_LBIST) ||
                     (mbist_done_i && mode_q == MODE_MBIST)) begin
          // a finished run leaves through the exit flush of its own
          state_d = ST_BOUNDARY;
          count_d = '0;
          target_open_d = 1'b0;
        end else if (enroll_ended) begin
          state_d = ST_DEAD;
          count_d = '0;
          target_open_d = 1'b0;
        end
      end

      ST_BOUNDARY: begin
        if (count_q < BOUNDARY_SETTLE) count_d = count_q + 1'b1;
        if (abort) begin
          state_d = ST_STOP;
        end else if (mode_q == MODE_MBIST ? mbist_stopped :
                     mode_q == MODE_ENROLL ? enroll_ended :
                     (count_q >= BOUNDARY_SETTLE && scan_stat_i.idle)) begin
          state_d = ST_DEAD;
          count_d = '0;
        end
      end

      ST_STOP: begin
        state_d = ST_DEAD;
        count_d = '0;
      end

      ST_DEAD: begin
        count_d = count_q + 1'b1;
        if (count_q + 1'b1 >= COUNT_WIDTH'(active_i.dead_cycles) &&
            (!target_open_d || lock_age_q == LOCK_SETTLE)) begin
          state_d = ST_FLUSH;
          count_d = '0;
          rate_d = '0;
          wsp_issue = 1'b1;
          abort_pending_d = 1'b0;

          // Stagger: never at boot, from the locked bank for an entry, and otherwise from the
          // active copy, except that an abort after a staggered flush keeps its slots.
          if (booting_q) begin
            stagger_d = 1'b0;
          end else if (target_open_d) begin
            stagger_d = bank_flush_stagger_i[bank];
            slots_d   = bank_slots_i[bank];
          end else if (!(abort_pending_q || abort) || !stagger_q) begin
            stagger_d = active_i.flush_stagger;
            slots_d   = active_i.slots;
          end

          // an entry flush runs at the rate of the bank it is about to commit
          slow_d = stagger_d || (target_open_d ? bank_flush_slow_i[bank] : active_i.flush_slow);
          if (target_open_d && owner_q == OWNER_TAP) begin
            staged_d = 1'b1;
            key_stage_d = 1'b1;
          end
        end
      end

      ST_FLUSH: begin
        if (rate_q == '0) begin
          rate_d  = slow_q ? SLOW_RELOAD : '0;
          count_d = count_q + 1'b1;
          if (count_q == LAST_SHIFT) begin
            state_d = ST_CHECK;
            count_d = '0;
          end
        end else begin
          rate_d = rate_q - 1'b1;
        end
      end

      // The boot check waits at its last step for the boot load of the repair chain and the PUF
      // reconstruction, so that quiesce_req falls only once the memories hold their repair. Every
      // check also waits for the WIR check of its flush, which normally answers long before.
      ST_CHECK: begin
        if (count_q != check_wait) count_d = count_q + 1'b1;
        if (count_q == check_wait && wsp_done_q &&
            (!booting_q || (repair_loaded_i && puf_boot_done_i))) begin
          booting_d = 1'b0;
          if (booting_q) boot_done_d = 1'b1;
          check_failed_d = any_check_q;
          if (any_check_q || !wsp_pass_q) begin
            // a held core is in no test mode, so no owner keeps retrying an exit
            state_d = ST_HELD;
            mode_d = MODE_MISSION;
            target_open_d = 1'b0;
            rsp_valid_d = !booting_q;
            rsp_result_d = any_check_q ? TRANS_CHECK_FAILED : TRANS_WRAPPER_FAILED;
            if (locked_d) begin
              locked_d = 1'b0;
              unlock_d = 1'b1;
            end
            // the keystream of a grant continues across a failed flush
            staged_d = 1'b0;
          end else if (target_open_d && !wir_codes_ok(
                  CFG, bank_mode_i[bank], bank_wir_codes_i[bank]
              )) begin
            // refused before anything is loaded, and the WIRs are reset and checked again
            state_d = ST_REARM;
            mode_d = MODE_MISSION;
            target_open_d = 1'b0;
            rearm_result_d = TRANS_WRAPPER_REFUSED;
            wsp_issue = 1'b1;
            locked_d = 1'b0;
            unlock_d = 1'b1;
            if (staged_q) begin
              staged_d   = 1'b0;
              key_drop_d = 1'b1;
            end
          end else if (target_open_d && codes_loaded) begin
            state_d = ST_LOAD;
            wsp_issue = 1'b1;
            wsp_issue_op = WSP_OP_LOAD;
          end else if (target_open_d) begin
            state_d = ST_COMMIT;
          end else begin
            state_d = ST_MISSION;
            mode_d = MODE_MISSION;
            rsp_valid_d = !booting_q;
          end
        end
      end

      // instruction load of the locked bank, under the override with the pins closed
      ST_LOAD: begin
        if (abort) begin
          state_d = ST_REARM;
          mode_d = MODE_MISSION;
          rearm_result_d = TRANS_MISSION;
          wsp_issue = 1'b1;
          wsp_abort_d = 1'b1;
        end else if (wsp_done_q && wsp_pass_q) begin
          state_d = ST_COMMIT;
        end else if (wsp_done_q) begin
          state_d = ST_HELD;
          mode_d = MODE_MISSION;
          target_open_d = 1'b0;
          rsp_valid_d = 1'b1;
          rsp_result_d = TRANS_WRAPPER_FAILED;
          locked_d = 1'b0;
          unlock_d = 1'b1;
          staged_d = 1'b0;
        end
      end

      // an abort in this cycle wins over the commit
      ST_COMMIT: begin
        count_d = '0;
        if (abort) begin
          state_d = ST_REARM;
          mode_d = MODE_MISSION;
          rearm_result_d = TRANS_MISSION;
          wsp_issue = 1'b1;
          wsp_abort_d = 1'b1;
        end else begin
          state_d = ST_MODE_CHECK;
          commit_d = 1'b1;
          locked_d = 1'b0;
          unlock_d = 1'b1;
          staged_d = 1'b0;
          key_commit_d = staged_q;
        end
      end

      // every way back to mission checks the WIRs again, and answers once mission is reached
      ST_MODE_CHECK: begin
        count_d = count_q + 1'b1;
        if (abort) begin
          state_d = ST_REARM;
          mode_d = MODE_MISSION;
          rearm_result_d = TRANS_MISSION;
          wsp_issue = 1'b1;
          wsp_abort_d = 1'b1;
        end else if (count_q == COMMIT_SETTLE) begin
          target_open_d = 1'b0;
          if (session_allowed && wir_codes_ok(CFG, active_i.mode, active_i.wir_codes)) begin
            state_d = ST_SESSION;
            mode_d = active_i.mode;
            rsp_valid_d = 1'b1;
            rsp_result_d = TRANS_OPENED;
          end else begin
            state_d = ST_REARM;
            mode_d = MODE_MISSION;
            wsp_issue = 1'b1;
            if (session_allowed) rearm_result_d = TRANS_WRAPPER_REFUSED;
            else if (mode_allowed(active_i.mode, owner_q, level_q))
              rearm_result_d = TRANS_TABLE_REFUSED;
            else if (active_i.mode == MODE_MISSION) rearm_result_d = TRANS_MISSION;
            else rearm_result_d = TRANS_REFUSED;
          end
        end
      end

      // WIR reset and check before mission; an abort here restarts nothing
      ST_REARM: begin
        rsp_refusal_d = commit_refusal(rearm_result_q);
        if (wsp_done_q && wsp_pass_q) begin
          state_d = ST_MISSION;
          rsp_valid_d = 1'b1;
          rsp_result_d = rearm_result_q;
        end else if (wsp_done_q) begin
          state_d = ST_HELD;
          rsp_valid_d = 1'b1;
          rsp_result_d = TRANS_WRAPPER_FAILED;
        end
      end

      // held core: any request retries the flush
      ST_HELD: begin
        if (accept) begin
          state_d = ST_DEAD;
          count_d = '0;
        end
      end

      default: state_d = ST_HELD;
    endcase

    // the flush decision is kept until mission or the held core
    if (state_d inside {ST_MISSION, ST_HELD}) begin
      stagger_d = 1'b0;
      abort_pending_d = 1'b0;
    end

    // isolate and stop the port on the way into every flush
    isolate_d = (state_d inside {ST_STOP, ST_DEAD}) && state_d != state_q;
    if (isolate_d) wsp_abort_d = 1'b1;

    // a stopped or new operation leaves no response behind
    if (wsp_abort_d || wsp_issue) begin
      wsp_wait_d = 1'b0;
      wsp_done_d = 1'b0;
      wsp_pass_d = 1'b0;
    end

    // the override falls only into a session or into mission after a passed WIR check
    release_d = (state_q == ST_MODE_CHECK && state_d == ST_SESSION) ||
        (state_q inside {ST_CHECK, ST_REARM} && state_d == ST_MISSION);
  end

  // The memory BIST engine ends its session at once when run falls, so run stays high through
  // the boundary wait and falls after the engine's element or record boundary, or its done.
  assign mbist_stopped = mbist_boundary_i || mbist_done_i;

  // an enrollment has no boundary before its end
  assign enroll_ended = enroll_done_i && mode_q == MODE_ENROLL;

  assign check_wait = stagger_q ? STAGGER_CHECK_WAIT : CHECK_WAIT;

  // the sequencer sees the grant level already capped by the lifecycle
  function automatic logic mode_allowed(mode_e mode, owner_e owner, level_e level);
    logic tap_level_1;
    logic tap_level_2;
    logic tap_level_3;
    tap_level_1 = (owner == OWNER_TAP) &&
        (level == LEVEL_LBIST || level == LEVEL_COMPRESSED || level == LEVEL_FULL);
    tap_level_2 = (owner == OWNER_TAP) && (level == LEVEL_COMPRESSED || level == LEVEL_FULL);
    tap_level_3 = (owner == OWNER_TAP) && (level == LEVEL_FULL);
    if (mode == MODE_LBIST || mode == MODE_MBIST || mode == MODE_ENROLL)
      return tap_level_1 || (owner == OWNER_CPU);
    if (mode == MODE_COMPRESSED) return tap_level_2;
    if (mode == MODE_FULL) return tap_level_3;
    return 1'b0;
  endfunction

  // scan control for the next state
  always_comb begin
    ctrl_d = '0;
    ctrl_d.mode = mode_d;
    quiesce_d = 1'b1;
    case (state_d)
      ST_BOOT: ctrl_d.hold = 1'b1;
      // the scan port registers the core enables once more, so the request
      // falls one cycle later, together with the enables at the pins
      ST_MISSION: quiesce_d = (state_q != ST_MISSION);
      ST_QUIESCE: ;
      ST_BOUNDARY: begin
        ctrl_d.scan_enable = 1'b1;
        ctrl_d.open = scan_ctrl_o.open;
        ctrl_d.run = (mode_d inside {MODE_MBIST, MODE_ENROLL});
        ctrl_d.hold = (mode_d inside {MODE_MBIST, MODE_ENROLL});
      end
      ST_STOP: begin
        ctrl_d.stop = 1'b1;
        ctrl_d.scan_enable = 1'b1;
        ctrl_d.hold = 1'b1;
      end
      ST_DEAD: begin
        ctrl_d.scan_enable = 1'b1;
        ctrl_d.hold = 1'b1;
        ctrl_d.flush_clear = (state_q != ST_DEAD);
      end
      ST_FLUSH: begin
        ctrl_d.scan_enable = 1'b1;
        ctrl_d.flush_shift = (rate_d == '0);
        ctrl_d.flush_check = (rate_d == '0) && (count_d >= CHECK_START);
        ctrl_d.hold = (rate_d != '0);
        ctrl_d.stagger = stagger_d;
        ctrl_d.slots = slots_d;
      end
      // the last shifts of a staggered flush land in the first cycles of the check
      ST_CHECK: begin
        ctrl_d.scan_enable = 1'b1;
        ctrl_d.hold = 1'b1;
        ctrl_d.stagger = stagger_d;
        ctrl_d.slots = slots_d;
      end
      ST_COMMIT, ST_MODE_CHECK, ST_LOAD, ST_REARM: begin
        ctrl_d.scan_enable = 1'b1;
        ctrl_d.hold = 1'b1;
      end
      // memory BIST and enrollment keep the core clocks off and the pins closed
      ST_SESSION: begin
        ctrl_d.scan_enable = 1'b1;
        ctrl_d.run = 1'b1;
        ctrl_d.open = !(mode_d inside {MODE_LBIST, MODE_MBIST, MODE_ENROLL});
        ctrl_d.hold = (mode_d inside {MODE_MBIST, MODE_ENROLL});
      end
      ST_HELD: ctrl_d.hold = 1'b1;
      default: ctrl_d.hold = 1'b1;
    endcase
  end

  // state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= ST_BOOT;
      count_q <= '0;
      limit_q <= '0;
      rate_q <= '0;
      slow_q <= 1'b0;
      stagger_q <= 1'b0;
      slots_q <= '0;
      abort_pending_q <= 1'b0;
      lock_age_q <= '0;
      target_open_q <= 1'b0;
      booting_q <= 1'b1;
      locked_q <= 1'b0;
      staged_q <= 1'b0;
      owner_q <= OWNER_NONE;
      level_q <= LEVEL_NONE;
      mode_q <= MODE_MISSION;
      any_check_q <= 1'b0;
      wsp_wait_q <= 1'b0;
      wsp_done_q <= 1'b0;
      wsp_pass_q <= 1'b0;
      rearm_result_q <= TRANS_MISSION;
    end else begin
      state_q <= state_d;
      count_q <= count_d;
      // the requesting bank's limit as it stands at the request, so a later write changes nothing
      if (enter) limit_q <= bank_quiesce_limit_i[trans_req_i.owner==OWNER_CPU];
      rate_q <= rate_d;
      slow_q <= slow_d;
      stagger_q <= stagger_d;
      slots_q <= slots_d;
      abort_pending_q <= abort_pending_d;
      if (lock_d) lock_age_q <= '0;
      else if (lock_age_q != LOCK_SETTLE) lock_age_q <= lock_age_q + 1'b1;
      target_open_q <= target_open_d;
      booting_q <= booting_d;
      locked_q <= locked_d;
      staged_q <= staged_d;
      owner_q <= owner_d;
      level_q <= level_d;
      mode_q <= mode_d;
      any_check_q <= |check_vector_i;
      wsp_wait_q <= wsp_wait_d;
      wsp_done_q <= wsp_done_d;
      wsp_pass_q <= wsp_pass_d;
      rearm_result_q <= rearm_result_d;
    end
  end

  // outputs
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      quiesce_req_o <= 1'b1;
      scan_ctrl_o <= '{mode: MODE_MISSION, hold: 1'b1, default: '0};
      trans_rsp_valid_o <= 1'b0;
      trans_rsp_o <= '{result: TRANS_MISSION, refusal: COMMIT_NOT_REFUSED, mode: MODE_MISSION};
      busy_o <= 1'b1;
      boot_done_o <= 1'b0;
      core_held_o <= 1'b0;
      check_failed_o <= 1'b0;
      bank_lock_o <= '0;
      bank_unlock_o <= 1'b0;
      commit_o <= 1'b0;
      commit_bank_o <= 1'b0;
      key_stage_o <= 1'b0;
      key_commit_o <= 1'b0;
      key_drop_o <= 1'b0;
      wsp_req_valid_o <= 1'b0;
      wsp_req_o <= '{op: WSP_OP_CHECK, codes: '0};
      wsp_abort_o <= 1'b0;
      wsp_isolate_o <= 1'b0;
      wsp_release_o <= 1'b0;
    end else begin
      quiesce_req_o <= quiesce_d;
      scan_ctrl_o <= ctrl_d;
      trans_rsp_valid_o <= rsp_valid_d;
      if (rsp_valid_d)
        trans_rsp_o <= '{result: rsp_result_d, refusal: rsp_refusal_d, mode: mode_d};
      busy_o <= !(state_d inside {ST_MISSION, ST_SESSION, ST_HELD});
      boot_done_o <= boot_done_d;
      core_held_o <= (state_d == ST_HELD);
      check_failed_o <= check_failed_d;
      bank_lock_o <= CFG_BANKS'(lock_d) << (owner_d == OWNER_CPU ? BANK_CPU : BANK_TAP);
      bank_unlock_o <= unlock_d;
      commit_o <= commit_d;
      if (commit_d) commit_bank_o <= bank;
      key_stage_o  <= key_stage_d;
      key_commit_o <= key_commit_d;
      key_drop_o   <= key_drop_d;

      // a request stays valid until taken, and a new one replaces it
      if (wsp_issue) begin
        wsp_req_valid_o <= 1'b1;
        wsp_req_o <= '{
            op: wsp_issue_op,
            codes: wsp_issue_op == WSP_OP_LOAD ? bank_wir_codes_i[bank] : '0
        };
      end else if (wsp_req_ready_i || wsp_abort_d) begin
        wsp_req_valid_o <= 1'b0;
      end
      wsp_abort_o   <= wsp_abort_d;
      wsp_isolate_o <= isolate_d;
      wsp_release_o <= release_d;
    end
  end

`ifndef SYNTHESIS
  // disable iff is not a synchronous use of the reset
  /* verilator lint_off SYNCASYNCNET */
  localparam int unsigned ABORT_BOUND = FLUSH_TOTAL + 32;
  localparam int unsigned SLOW_ABORT_BOUND = FLUSH_TOTAL * CFG.SHIFT_DIV + 32;
  localparam int unsigned STAGGER_ABORT_BOUND = SLOW_ABORT_BOUND + CFG.SHIFT_DIV - 1;
  localparam int unsigned AGE_WIDTH = $clog2(STAGGER_ABORT_BOUND + 1) + 1;

  logic [COUNT_WIDTH:0] shifts_seen_q;
  logic verified_q;
  logic [AGE_WIDTH-1:0] abort_age_q;
  logic abort_running_q;
  logic abort_slow_q;
  logic abort_stagger_q;
  logic [AGE_WIDTH-1:0] abort_limit;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shifts_seen_q <= '0;
      verified_q <= 1'b0;
      abort_age_q <= '0;
      abort_running_q <= 1'b0;
      abort_slow_q <= 1'b0;
      abort_stagger_q <= 1'b0;
    end else begin
      if (scan_ctrl_o.flush_clear) shifts_seen_q <= '0;
      else if (scan_ctrl_o.flush_shift) shifts_seen_q <= shifts_seen_q + 1'b1;

      if (scan_ctrl_o.flush_clear) verified_q <= 1'b0;
      else if (state_q == ST_CHECK && count_q == check_wait && !any_check_q) verified_q <= 1'b1;

      // the age runs from the first abort, and a flush at the shift rate in its
      // window allows the longer bound
      if (abort_running_q && !(state_q inside {ST_MISSION, ST_HELD})) begin
        if (abort_age_q != '1) abort_age_q <= abort_age_q + 1'b1;
        abort_slow_q <= abort_slow_q || slow_q;
        abort_stagger_q <= abort_stagger_q || stagger_q;
      end else if (abort) begin
        abort_running_q <= 1'b1;
        abort_age_q <= AGE_WIDTH'(1);
        abort_slow_q <= slow_q;
        abort_stagger_q <= stagger_q;
      end else begin
        abort_running_q <= 1'b0;
        abort_age_q <= '0;
        abort_slow_q <= 1'b0;
        abort_stagger_q <= 1'b0;
      end
    end
  end

  // a refusal is answered with its own result, or with a failed WIR check on the way to mission
  commit_refusal_e result_refusal;

  assign result_refusal = commit_refusal(trans_rsp_o.result);

  refusal_result_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      trans_rsp_valid_o && trans_rsp_o.refusal != COMMIT_NOT_REFUSED |->
      trans_rsp_o.result == TRANS_WRAPPER_FAILED || trans_rsp_o.refusal == result_refusal);

  // the acknowledge wait ends at the limit taken with the request
  quiesce_wait_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      state_q == ST_QUIESCE |-> count_q <= COUNT_WIDTH'(limit_q));

  // flush length
  flush_length_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      (state_q == ST_CHECK && count_q == check_wait) |-> shifts_seen_q == (COUNT_WIDTH + 1)'(FLUSH_TOTAL));

  // a staggered flush is a slow one, and the boot flush is never staggered
  stagger_slow_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      state_q inside {ST_FLUSH, ST_CHECK} && stagger_q |-> slow_q && !booting_q);

  stagger_shown_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      scan_ctrl_o.flush_shift |-> scan_ctrl_o.stagger == stagger_q && scan_ctrl_o.slots == slots_q);

  // an entry flush reads the locked bank's decision only once it has settled
  stagger_settled_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      state_q == ST_DEAD && state_d == ST_FLUSH && target_open_d |-> lock_age_q >= LOCK_SETTLE);

  // open only after a passing check
  open_after_check_a :
  assert property (@(posedge clk) disable iff (!rst_n) scan_ctrl_o.open |-> verified_q);

  // abort bound, mission or the held core
  assign abort_limit = abort_stagger_q ? AGE_WIDTH'(STAGGER_ABORT_BOUND) :
      abort_slow_q ? AGE_WIDTH'(SLOW_ABORT_BOUND) : AGE_WIDTH'(ABORT_BOUND);

  abort_bound_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      abort_running_q && !(state_q inside {ST_MISSION, ST_HELD}) |-> abort_age_q < abort_limit);

  // patterns run only after a passing check
  run_after_check_a :
  assert property (@(posedge clk) disable iff (!rst_n) scan_ctrl_o.run |-> verified_q);

  // scan enable and flush only while quiesced
  quiesce_cover_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      (scan_ctrl_o.scan_enable || scan_ctrl_o.flush_shift) |-> quiesce_req_o);

  // commit only after a passing check, from the owner's bank
  commit_source_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      commit_o |-> verified_q && commit_bank_o == (owner_q == OWNER_CPU));

  commit_state_a :
  assert property (@(posedge clk) disable iff (!rst_n) commit_o |-> $past(state_q == ST_COMMIT));

  stop_run_a :
  assert property (@(posedge clk) disable iff (!rst_n) scan_ctrl_o.stop |-> !scan_ctrl_o.run);

  check_window_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      scan_ctrl_o.flush_check |-> scan_ctrl_o.flush_shift);

  lbist_closed_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      scan_ctrl_o.mode == MODE_LBIST |-> !scan_ctrl_o.open);

  // a memory BIST run keeps the pins closed and the core clocks off
  mbist_closed_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      scan_ctrl_o.mode == MODE_MBIST |-> !scan_ctrl_o.open);

  mbist_hold_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      scan_ctrl_o.mode == MODE_MBIST && scan_ctrl_o.run |-> scan_ctrl_o.hold && scan_ctrl_o.scan_enable);

  // an enrollment keeps the pins closed and the core clocks off
  enroll_closed_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      scan_ctrl_o.mode == MODE_ENROLL |-> !scan_ctrl_o.open);

  enroll_hold_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      scan_ctrl_o.mode == MODE_ENROLL && scan_ctrl_o.run |-> scan_ctrl_o.hold && scan_ctrl_o.scan_enable);

  // sys_ready and the first fall of quiesce_req wait for the repair chain
  boot_after_repair_a :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      boot_done_o
  ) |-> $past(
      repair_loaded_i
  ));

  // and for the PUF decision with its reconstruction
  boot_after_puf_a :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      boot_done_o
  ) |-> $past(
      puf_boot_done_i
  ));

  // results of the wrapper port as the assertions see them: a load that passed since the last
  // flush, and a WIR check that passed with no request since
  wsp_op_e taken_op_q;
  logic load_passed_q;
  logic check_passed_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      taken_op_q <= WSP_OP_CHECK;
      load_passed_q <= 1'b0;
      check_passed_q <= 1'b0;
    end else begin
      if (wsp_req_valid_o && wsp_req_ready_i) taken_op_q <= wsp_req_o.op;

      if (scan_ctrl_o.flush_clear) load_passed_q <= 1'b0;
      else if (wsp_wait_q && wsp_rsp_valid_i && taken_op_q == WSP_OP_LOAD)
        load_passed_q <= wsp_rsp_i.pass;

      if (wsp_req_valid_o && wsp_req_ready_i) check_passed_q <= 1'b0;
      else if (wsp_wait_q && wsp_rsp_valid_i && taken_op_q == WSP_OP_CHECK)
        check_passed_q <= wsp_rsp_i.pass;
    end
  end

  // sessions that run patterns open only on instructions that were loaded and read back
  load_before_open_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      (scan_ctrl_o.open || scan_ctrl_o.run) &&
      scan_ctrl_o.mode inside {MODE_LBIST, MODE_COMPRESSED, MODE_FULL} |-> load_passed_q);

  // the override is up outside mission and sessions, from the second cycle of the dead time
  override_high_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      state_q inside {ST_BOOT, ST_FLUSH, ST_CHECK, ST_LOAD, ST_COMMIT, ST_MODE_CHECK, ST_REARM,
                      ST_HELD} || (state_q == ST_DEAD && count_q != '0) |-> core_wrap_flush_i);

  // it falls into a pattern session after a passed load, and otherwise after a passed WIR check
  override_fall_a :
  assert property (@(posedge clk) disable iff (!rst_n) $fell(
      core_wrap_flush_i
  ) |-> (mode_q inside {MODE_LBIST, MODE_COMPRESSED, MODE_FULL} ? load_passed_q : check_passed_q));

  // the port is stopped and isolated on the way into every flush
  isolate_flush_a :
  assert property (@(posedge clk) disable iff (!rst_n) state_q inside {ST_STOP, ST_DEAD} && $past(
      !(state_q inside {ST_STOP, ST_DEAD})
  ) |-> wsp_isolate_o && wsp_abort_o);

  load_abort_c :
  cover property (@(posedge clk) disable iff (!rst_n) state_q == ST_LOAD && abort);

  load_failed_c :
  cover property (@(posedge clk) disable iff (!rst_n) state_q == ST_LOAD && state_d == ST_HELD);

  codes_refused_c :
  cover property (@(posedge clk) disable iff (!rst_n)
      rsp_valid_d && rsp_result_d == TRANS_WRAPPER_REFUSED);

  rearm_failed_c :
  cover property (@(posedge clk) disable iff (!rst_n) state_q == ST_REARM && state_d == ST_HELD);

  held_closed_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      core_held_o |-> scan_ctrl_o.hold && !scan_ctrl_o.open && !scan_ctrl_o.run && quiesce_req_o);

  // phases named for the abort cover points of the top level
  logic in_ack_wait;
  logic in_entry_flush;
  logic in_verify;
  logic in_exit_flush;

  assign in_ack_wait = state_q == ST_QUIESCE;
  assign in_entry_flush = state_q == ST_FLUSH && target_open_q;
  assign in_verify = state_q == ST_CHECK;
  assign in_exit_flush = state_q == ST_FLUSH && !target_open_q && !booting_q;

  // an abort taken since the last rest, so its flush is told from an exit flush
  logic aborted_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) aborted_q <= 1'b0;
    else if (abort) aborted_q <= 1'b1;
    else if (state_q inside {ST_MISSION, ST_SESSION, ST_HELD, ST_REARM}) aborted_q <= 1'b0;
  end

  cp_override_boot_flush :
  cover property (@(posedge clk) disable iff (!rst_n)
      state_q == ST_FLUSH && booting_q && core_wrap_flush_i);
  cp_override_entry_flush :
  cover property (@(posedge clk) disable iff (!rst_n)
      in_entry_flush && mode_q == MODE_MISSION && core_wrap_flush_i);
  cp_override_change_flush :
  cover property (@(posedge clk) disable iff (!rst_n)
      in_entry_flush && mode_q != MODE_MISSION && core_wrap_flush_i);
  cp_override_exit_flush :
  cover property (@(posedge clk) disable iff (!rst_n)
      in_exit_flush && !aborted_q && core_wrap_flush_i);
  cp_override_abort_flush :
  cover property (@(posedge clk) disable iff (!rst_n)
      in_exit_flush && aborted_q && core_wrap_flush_i);

  // staggered flushes of each kind
  cp_stagger_entry_flush :
  cover property (@(posedge clk) disable iff (!rst_n) in_entry_flush && stagger_q);
  cp_stagger_exit_flush :
  cover property (@(posedge clk) disable iff (!rst_n) in_exit_flush && !aborted_q && stagger_q);
  cp_stagger_abort_flush :
  cover property (@(posedge clk) disable iff (!rst_n) in_exit_flush && aborted_q && stagger_q);

  // the WIR reset and check after a refused commit, done with the override still up
  cp_refused_rearm :
  cover property (@(posedge clk) disable iff (!rst_n)
      state_q == ST_REARM && state_d == ST_MISSION && rearm_result_q == TRANS_WRAPPER_REFUSED &&
      core_wrap_flush_i);
`endif

endmodule
