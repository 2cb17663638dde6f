module bfs_scheduler
  import bfs_pkg::*;
#(
    parameter type cpu_rsp_t = bfs_pkg::cpu_rsp_t,
    parameter type lbist_status_t = bfs_pkg::lbist_status_t
) (
    input  logic          clk,
    input  logic          rst_n,
    // commands from the register block
    input  logic          run_i,
    input  logic          abort_i,
    // interrupt causes, one-cycle pulses decided in the cycle of their cause
    output logic          done_o,
    output logic          error_o,
    output logic          abort_done_o,
    // reason of the last refused run, written with the error pulse
    output refusal_e      refusal_o,
    // cpu bank held from the run command until the transition has locked it
    output logic          bank_hold_o,
    input  logic          bank_locked_i,
    // mode controller
    output logic          cpu_req_valid_o,
    output trans_req_t    cpu_req_o,
    input  cpu_rsp_t      cpu_rsp_i,
    // the results are read over RESULT, only the run flag is needed here
    /* verilator lint_off UNUSEDSIGNAL */
    input  lbist_status_t lbist_status_i
    /* verilator lint_on UNUSEDSIGNAL */
);

  typedef enum logic [2:0] {
    ST_IDLE,
    ST_ASK,
    ST_ENTER,
    ST_RUN,
    ST_LEAVE,
    ST_RELEASE,
    ST_ABORT
  } state_e;

  state_e state_q, state_d;
  logic passed_q, passed_d;
  logic seen_running_q, seen_running_d;
  logic hold_q, hold_d;
  refusal_e refusal_q, refusal_d;
  logic run_busy;
  logic send;
  trans_kind_e send_kind;
  trans_kind_e cpu_kind_q;

  // a run command while a run or abort of the cpu is in progress
  assign run_busy = run_i && !abort_i && state_q != ST_IDLE;

  always_comb begin
    state_d = state_q;
    passed_d = passed_q;
    seen_running_d = seen_running_q || lbist_status_i.running;
    hold_d = hold_q;
    send = 1'b0;
    send_kind = TRANS_EXIT;
    done_o = 1'b0;
    error_o = 1'b0;
    abort_done_o = 1'b0;

    case (state_q)
      ST_IDLE: begin
        if (run_i && !abort_i) begin
          state_d = ST_ASK;
          send = 1'b1;
          send_kind = TRANS_ENTER;
          hold_d = 1'b1;
          passed_d = 1'b0;
          seen_running_d = 1'b0;
        end
      end

      ST_ASK: begin
        if (cpu_rsp_i.accepted) begin
          state_d = ST_ENTER;
        end else if (cpu_rsp_i.refused) begin
          state_d = ST_IDLE;
          hold_d  = 1'b0;
          error_o = 1'b1;
        end
      end

      // the transition has taken the bank lock over once it shows
      ST_ENTER: begin
        if (bank_locked_i) hold_d = 1'b0;
        if (cpu_rsp_i.finished) begin
          hold_d = 1'b0;
          if (cpu_rsp_i.result == TRANS_OPENED) begin
            state_d = ST_RUN;
          end else begin
            state_d = ST_RELEASE;
            send = 1'b1;
          end
        end
      end

      // the run ends when the LBIST engine stops or the block leaves the session on
      // its own, as memory BIST and enrollment always do, and the session is given
      // back in both cases
      ST_RUN: begin
        if (cpu_rsp_i.finished) begin
          passed_d = (cpu_rsp_i.result == TRANS_MISSION);
          state_d = ST_RELEASE;
          send = 1'b1;
        end else if (seen_running_q && !lbist_status_i.running) begin
          state_d = ST_LEAVE;
          send = 1'b1;
        end
      end

      ST_LEAVE: begin
        if (cpu_rsp_i.finished) begin
          passed_d = (cpu_rsp_i.result == TRANS_MISSION);
          state_d  = ST_RELEASE;
        end
      end

      default: ;
    endcase

    // the outcome is reported once the resource is free again, so that a run
    // started from the interrupt is not refused as owned
    if (state_d == ST_RELEASE && cpu_rsp_i.released) begin
      state_d = ST_IDLE;
      done_o  = passed_d;
      error_o = !passed_d;
    end

    // an abort ends every state and wins over a run in the same write
    if (state_q == ST_ABORT) begin
      if (cpu_rsp_i.abort_done) begin
        state_d = ST_IDLE;
        abort_done_o = 1'b1;
      end
      if (run_i && !abort_i) error_o = 1'b1;
    end else if (abort_i) begin
      state_d = ST_ABORT;
      send = 1'b1;
      send_kind = TRANS_ABORT;
      hold_d = 1'b0;
      done_o = 1'b0;
      error_o = 1'b0;
    end else if (run_i && state_q != ST_IDLE) begin
      error_o = 1'b1;
    end
  end

  // reason of the last error: the refusal code, or none once a run was accepted
  always_comb begin
    refusal_d = refusal_q;
    if (run_busy) begin
      refusal_d = REFUSE_BUSY;
    end else if (state_q == ST_ASK && cpu_rsp_i.refused && !abort_i) begin
      refusal_d = cpu_rsp_i.refusal;
    end else if (error_o || (state_q == ST_ASK && cpu_rsp_i.accepted)) begin
      refusal_d = REFUSE_NONE;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= ST_IDLE;
      passed_q <= 1'b0;
      seen_running_q <= 1'b0;
      hold_q <= 1'b0;
      refusal_q <= REFUSE_NONE;
      cpu_req_valid_o <= 1'b0;
      cpu_kind_q <= TRANS_EXIT;
    end else begin
      state_q <= state_d;
      passed_q <= passed_d;
      seen_running_q <= seen_running_d;
      hold_q <= hold_d;
      refusal_q <= refusal_d;
      cpu_req_valid_o <= send;
      if (send) cpu_kind_q <= send_kind;
    end
  end

  assign bank_hold_o = hold_q;
  assign refusal_o   = refusal_q;
  assign cpu_req_o   = '{kind: cpu_kind_q, owner: OWNER_CPU, level: LEVEL_NONE};

`ifndef SYNTHESIS
  // disable iff is not a synchronous use of the reset
  /* verilator lint_off SYNCASYNCNET */

  // a run command refused as busy in the release cycle raises its error beside the done
  one_outcome_a :
  assert property (@(posedge clk) disable iff (!rst_n) done_o && error_o |-> run_busy);

  request_pulse_a :
  assert property (@(posedge clk) disable iff (!rst_n) cpu_req_valid_o |=> !cpu_req_valid_o ||
      $past(
      abort_i
  ));

  // an accepted or refused run answers a request of this scheduler
  answer_after_ask_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      (cpu_rsp_i.accepted || cpu_rsp_i.refused) |-> state_q inside {ST_ASK, ST_ABORT});

  hold_only_while_entering_a :
  assert property (@(posedge clk) disable iff (!rst_n) hold_q |-> state_q inside {ST_ASK, ST_ENTER});

  // a run refused at its request raises the error and keeps the mode controller's reason
  refusal_kept_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      state_q == ST_ASK && cpu_rsp_i.refused && !abort_i && !run_i |->
      error_o ##1 refusal_o == $past(
      cpu_rsp_i.refusal
  ));
`endif

endmodule
