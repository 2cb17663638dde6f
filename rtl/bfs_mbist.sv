module bfs_mbist
  import bfs_pkg::*;
#(
    parameter cfg_t CFG = CFG_DEFAULT,
    parameter type ctrl_t = bfs_pkg::scan_ctrl_t,
    parameter type settings_t = bfs_pkg::mbist_cfg_t,
    parameter type element_t = bfs_pkg::mbist_element_t,
    parameter type ret_t = bfs_pkg::mbist_ret_t
) (
    input  logic                                  clk,
    input  logic                                  rst_n,
    input  ctrl_t                                 scan_ctrl_i,
    // active configuration
    input  settings_t                             mbist_cfg_i,
    input  element_t      [   MBIST_ELEMENTS-1:0] table_i,
    input  logic                                  table_refused_i,
    // results
    output logic                                  boundary_o,
    output logic                                  done_o,
    output mbist_status_t                         status_o,
    output mbist_log_t    [MBIST_LOG_ENTRIES-1:0] log_o,
    // memory test bus
    output mbist_cmd_t                            cmd_o,
    input  ret_t          [     CFG.NUM_MEMS-1:0] ret_i,
    // repair controller
    output logic                                  dirty_set_o,
    output logic                                  program_start_o,
    input  logic                                  program_done_i
);

  localparam int unsigned NUM_MEMS = CFG.NUM_MEMS;
  localparam int unsigned SETTLE = mbist_settle_latency(CFG);
  localparam int unsigned DRAIN_WIDTH = $clog2(SETTLE + 2);
  // the status of a collar is read one cycle after it settles at the port, from ret_q
  localparam logic [DRAIN_WIDTH-1:0] DRAIN_CYCLES = DRAIN_WIDTH'(SETTLE + 1);
  localparam logic [MBIST_ROUND_WIDTH-1:0] LAST_ROUND = MBIST_ROUND_WIDTH'(CFG.SPARE_ROWS);
  localparam logic [MAX_MEMS-1:0] MEMS_PRESENT = MAX_MEMS'((1 << NUM_MEMS) - 1);

  typedef enum logic [3:0] {
    ST_IDLE,
    ST_START,
    ST_RUN,
    ST_DRAIN,
    ST_STEP_FIRST,
    ST_STEP_SECOND,
    ST_FINISH,
    ST_PROGRAM_WAIT,
    ST_PROGRAM,
    ST_DONE
  } state_e;

  state_e state_q;

  // settings of the session
  logic [MAX_MEMS-1:0] memories_q;
  logic [MBIST_BACKGROUNDS-1:0] backgrounds_q;
  mbist_algorithm_e algorithm_q;
  logic [MBIST_ELEMENT_COUNT_WIDTH-1:0] element_count_q;
  logic repair_q;
  logic program_q;
  logic [MBIST_ADDR_BITS_WIDTH-1:0] addr_bits_q;

  // repair loop
  mbist_run_e run_kind_q;
  logic [MBIST_ROUND_WIDTH-1:0] round_q;
  logic [MAX_MEMS-1:0] loop_q;
  logic [MAX_MEMS-1:0] run_mask_q;
  logic [MAX_MEMS-1:0] failed_q;
  logic [DRAIN_WIDTH-1:0] drain_q;
  mbist_step_e first_step_q;
  mbist_step_e second_step_q;
  logic [MAX_MEMS-1:0] first_mask_q;
  logic [MAX_MEMS-1:0] second_mask_q;
  logic [MAX_MEMS-1:0] retry_q;

  // outputs
  mbist_cmd_t cmd_q;
  ret_t [NUM_MEMS-1:0] ret_q;
  logic boundary_q;
  logic dirty_q;
  logic program_start_q;
  logic program_owed_q;
  mbist_status_t status_q;

  logic active;
  logic abort;
  logic start;
  logic march_start;
  logic ask_program;
  logic drained;
  logic finished;
  logic all_passed;
  logic [MAX_MEMS-1:0] memories;
  logic [MAX_MEMS-1:0] unrepairable;
  logic [MAX_MEMS-1:0] pending;
  logic [MAX_MEMS-1:0] spare_free;
  logic [MAX_MEMS-1:0] verify_failed;
  logic [MAX_MEMS-1:0] passed;
  logic [MAX_MEMS-1:0] applied;
  logic [MAX_MEMS-1:0] bad;
  logic [MAX_MEMS-1:0] retry;
  logic [MAX_MEMS-1:0] fails;
  logic [MBIST_LOG_COUNT_WIDTH-1:0] log_count;
  logic [MBIST_FAIL_COUNT_WIDTH-1:0] fail_count;
  mbist_cmd_t cmd_d;
  logic issue_read;
  mbist_log_t issue;

  logic march_valid;
  march_op_e march_op;
  logic [MEM_ADDR_WIDTH-1:0] march_addr;
  mbist_background_e march_background;
  logic [MBIST_ELEMENT_INDEX_WIDTH-1:0] march_element;
  logic [MBIST_OP_INDEX_WIDTH-1:0] march_operation;
  logic march_element_end;
  logic march_last;

  // a session lives while the transition runs MBIST; stop or a fall of run ends it at once
  assign active = scan_ctrl_i.run && !scan_ctrl_i.stop && (scan_ctrl_i.mode == MODE_MBIST);
  assign start = (state_q == ST_IDLE) && active;
  assign abort = !active && !(state_q inside {ST_IDLE, ST_DONE});
  assign memories = mbist_cfg_i.memories & MEMS_PRESENT;
  assign drained = (state_q == ST_DRAIN) && (drain_q == '0);
  assign finished = (state_q == ST_FINISH) && (drain_q == '0);
  assign march_start = (state_q == ST_START) || (state_q == ST_STEP_SECOND && |retry_q);

  // An aborted session does not wait for the done of its program start, so the next session
  // asks for a program only once that done has come. A done is then always the answer to the
  // session that is waiting for it.
  assign ask_program = !abort && !program_owed_q &&
      (state_q == ST_PROGRAM_WAIT || (finished && program_q));

  // collar status, sampled once the last command of a run has settled
  always_comb begin
    unrepairable  = '0;
    pending       = '0;
    spare_free    = '0;
    verify_failed = '0;
    for (int unsigned m = 0; m < NUM_MEMS; m++) begin
      unrepairable[m]  = ret_q[m].unrepairable;
      pending[m]       = ret_q[m].pending;
      spare_free[m]    = ret_q[m].spare_free;
      verify_failed[m] = ret_q[m].verify_failed;
    end
  end

  // after an analysis run: pass in round 0 untouched, revert the unrepairable, apply the rest
  assign passed  = (round_q == '0) ? loop_q & ~unrepairable & ~failed_q & ~pending : '0;
  assign applied = loop_q & ~unrepairable & ~passed;
  // after a verify run: commit the clean, retry while spares and rounds remain, revert the rest
  assign retry   = (round_q < LAST_ROUND) ? loop_q & verify_failed & spare_free : '0;
  assign bad     = loop_q & verify_failed & ~retry;

  always_comb begin
    all_passed = 1'b1;
    for (int unsigned m = 0; m < MAX_MEMS; m++) begin
      if (memories_q[m] && !(status_q.outcome[m] inside {OUTCOME_PASS, OUTCOME_REPAIRED})) begin
        all_passed = 1'b0;
      end
    end
  end

  // session sequence
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= ST_IDLE;
      memories_q <= '0;
      backgrounds_q <= '0;
      algorithm_q <= ALGO_MATS_PLUS;
      element_count_q <= '0;
      repair_q <= 1'b0;
      program_q <= 1'b0;
      addr_bits_q <= '0;
      run_kind_q <= RUN_PLAIN;
      round_q <= '0;
      loop_q <= '0;
      run_mask_q <= '0;
      failed_q <= '0;
      drain_q <= '0;
      first_step_q <= STEP_NONE;
      second_step_q <= STEP_NONE;
      first_mask_q <= '0;
      second_mask_q <= '0;
      retry_q <= '0;
    end else if (abort) begin
      state_q <= ST_IDLE;
      loop_q  <= '0;
    end else begin
      failed_q <= failed_q | fails;
      if (drain_q != '0) drain_q <= drain_q - 1'b1;

      case (state_q)
        ST_IDLE: begin
          if (start) begin
            state_q <= ST_START;
            memories_q <= memories;
            backgrounds_q <= mbist_cfg_i.backgrounds;
            algorithm_q <= mbist_cfg_i.algorithm;
            element_count_q <= mbist_cfg_i.element_count;
            repair_q <= mbist_cfg_i.repair_enable;
            program_q <= mbist_cfg_i.program_enable;
            addr_bits_q <= mbist_addr_bits(CFG, memories);
            run_kind_q <= mbist_cfg_i.repair_enable ? RUN_ANALYSIS : RUN_PLAIN;
            round_q <= '0;
          end
        end

        // select rises and the load step leaves while the sequencer prepares
        ST_START: begin
          state_q <= ST_RUN;
          run_mask_q <= memories_q;
          failed_q <= '0;
          if (repair_q) loop_q <= memories_q;
        end

        ST_RUN: begin
          if (march_last) begin
            state_q <= ST_DRAIN;
            drain_q <= DRAIN_CYCLES;
          end
        end

        ST_DRAIN: begin
          if (drained) begin
            if (run_kind_q == RUN_PLAIN) begin
              state_q <= ST_FINISH;
            end else if (run_kind_q == RUN_ANALYSIS) begin
              state_q <= ST_STEP_FIRST;
              loop_q <= loop_q & ~passed;
              first_step_q <= STEP_REVERT;
              first_mask_q <= loop_q & unrepairable;
              second_step_q <= STEP_APPLY;
              second_mask_q <= applied;
              retry_q <= applied;
            end else begin
              state_q <= ST_STEP_FIRST;
              first_step_q <= STEP_COMMIT;
              first_mask_q <= loop_q & ~verify_failed;
              second_step_q <= STEP_REVERT;
              second_mask_q <= bad;
              retry_q <= retry;
            end
          end
        end

        // a memory leaves the loop with the step that ends its repair
        ST_STEP_FIRST: begin
          state_q <= ST_STEP_SECOND;
          loop_q  <= loop_q & ~first_mask_q;
        end

        ST_STEP_SECOND: begin
          if (second_step_q == STEP_REVERT) loop_q <= loop_q & ~second_mask_q;
          if (|retry_q) begin
            state_q <= ST_RUN;
            run_mask_q <= retry_q;
            failed_q <= '0;
            if (run_kind_q == RUN_ANALYSIS) begin
              run_kind_q <= RUN_VERIFY;
            end else begin
              run_kind_q <= RUN_ANALYSIS;
              round_q <= round_q + 1'b1;
            end
          end else begin
            // done waits until the last step has reached every collar
            state_q <= ST_FINISH;
            drain_q <= DRAIN_CYCLES;
          end
        end

        ST_FINISH: begin
          if (finished && !program_q) state_q <= ST_DONE;
          else if (finished) state_q <= ask_program ? ST_PROGRAM : ST_PROGRAM_WAIT;
        end

        ST_PROGRAM_WAIT: if (ask_program) state_q <= ST_PROGRAM;

        ST_PROGRAM: if (program_done_i) state_q <= ST_DONE;

        ST_DONE: if (!scan_ctrl_i.run || scan_ctrl_i.stop) state_q <= ST_IDLE;

        // state_q is reset to a listed state and only loaded with listed states
        // verilator coverage_off
        default: state_q <= ST_IDLE;
        // verilator coverage_on
      endcase
    end
  end

  // next command
  always_comb begin
    cmd_d = '0;
    issue_read = 1'b0;
    issue = '0;
    issue.element = march_element;
    issue.operation = march_operation;
    issue.invert = march_op inside {MARCH_W1, MARCH_R1};
    issue.background = march_background;
    issue.addr = march_addr;
    issue.round = round_q;
    issue.verify = (run_kind_q == RUN_VERIFY);

    if (abort) begin
      // the revert still leaves, with every select low
      if (|loop_q) begin
        cmd_d.step = STEP_REVERT;
        cmd_d.step_mask = loop_q;
      end
    end else begin
      if (state_q inside {ST_START, ST_RUN, ST_DRAIN, ST_STEP_FIRST, ST_STEP_SECOND}) begin
        cmd_d.select = memories_q;
      end
      if (state_q == ST_START && repair_q) begin
        cmd_d.step = STEP_LOAD;
        cmd_d.step_mask = memories_q;
      end
      if (state_q == ST_STEP_FIRST && |first_mask_q) begin
        cmd_d.step = first_step_q;
        cmd_d.step_mask = first_mask_q;
      end
      if (state_q == ST_STEP_SECOND && |second_mask_q) begin
        cmd_d.step = second_step_q;
        cmd_d.step_mask = second_mask_q;
      end
      if (state_q == ST_RUN && march_valid) begin
        cmd_d.op = (march_op inside {MARCH_R0, MARCH_R1}) ? MBIST_READ : MBIST_WRITE;
        cmd_d.addr = march_addr;
        cmd_d.background = march_background;
        cmd_d.invert = issue.invert;
        cmd_d.run = run_kind_q;
        issue_read = (cmd_d.op == MBIST_READ);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_q <= '0;
      ret_q <= '0;
      boundary_q <= 1'b0;
      dirty_q <= 1'b0;
      program_start_q <= 1'b0;
      program_owed_q <= 1'b0;
    end else begin
      cmd_q <= cmd_d;
      ret_q <= ret_i;
      boundary_q <= !abort && ((state_q == ST_RUN && march_element_end) ||
                               (state_q == ST_PROGRAM && program_done_i));
      dirty_q <= !abort && state_q == ST_STEP_FIRST && first_step_q == STEP_COMMIT && |first_mask_q;
      program_start_q <= ask_program;
      if (ask_program) program_owed_q <= 1'b1;
      else if (program_done_i) program_owed_q <= 1'b0;
    end
  end

  // results
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      status_q <= '0;
    end else begin
      if (table_refused_i) status_q.config_error <= 1'b1;

      if (start) begin
        status_q.running <= 1'b1;
        status_q.done <= 1'b0;
        status_q.pass <= 1'b0;
        status_q.config_error <= 1'b0;
        status_q.outcome <= '0;
      end else if (abort) begin
        status_q.running <= 1'b0;
      end else begin
        for (int unsigned m = 0; m < MAX_MEMS; m++) begin
          if (drained && run_kind_q == RUN_PLAIN && run_mask_q[m]) begin
            status_q.outcome[m] <= failed_q[m] ? OUTCOME_FAIL : OUTCOME_PASS;
          end
          if (drained && run_kind_q == RUN_ANALYSIS && passed[m]) begin
            status_q.outcome[m] <= OUTCOME_PASS;
          end
          if (state_q == ST_STEP_FIRST && first_mask_q[m]) begin
            status_q.outcome[m] <= (first_step_q == STEP_COMMIT) ? OUTCOME_REPAIRED : OUTCOME_FAIL;
          end
          if (state_q == ST_STEP_SECOND && second_step_q == STEP_REVERT && second_mask_q[m]) begin
            status_q.outcome[m] <= OUTCOME_FAIL;
          end
        end
        if ((finished && !program_q) || (state_q == ST_PROGRAM && program_done_i)) begin
          status_q.running <= 1'b0;
          status_q.done <= 1'b1;
          status_q.pass <= all_passed;
        end
      end
    end
  end

  bfs_mbist_march #(
      .element_t(element_t)
  ) u_march (
      .clk            (clk),
      .rst_n          (rst_n),
      .start_i        (march_start && !abort),
      .stop_i         (abort),
      .algorithm_i    (algorithm_q),
      .table_i        (table_i),
      .element_count_i(element_count_q),
      .backgrounds_i  (backgrounds_q),
      .addr_bits_i    (addr_bits_q),
      .valid_o        (march_valid),
      .op_o           (march_op),
      .addr_o         (march_addr),
      .background_o   (march_background),
      .element_o      (march_element),
      .operation_o    (march_operation),
      .element_end_o  (march_element_end),
      .last_o         (march_last)
  );

  bfs_mbist_log #(
      .CFG  (CFG),
      .ret_t(ret_t)
  ) u_log (
      .clk         (clk),
      .rst_n       (rst_n),
      .clear_i     (start),
      .issue_read_i(issue_read),
      .issue_i     (issue),
      .mask_i      (run_mask_q),
      .ret_i       (ret_q),
      .fail_o      (fails),
      .log_o       (log_o),
      .log_count_o (log_count),
      .fail_count_o(fail_count)
  );

  assign cmd_o = cmd_q;
  assign boundary_o = boundary_q;
  assign done_o = (state_q == ST_DONE);
  assign dirty_set_o = dirty_q;
  assign program_start_o = program_start_q;

  logic unused_inputs;
  assign unused_inputs = ^{scan_ctrl_i, mbist_cfg_i};

  always_comb begin
    status_o = status_q;
    status_o.fail_count = fail_count;
    status_o.log_count = log_count;
  end

`ifndef SYNTHESIS
  // disable iff is not a synchronous use of the reset
  /* verilator lint_off SYNCASYNCNET */
  initial begin
    assert (NUM_MEMS >= 1 && NUM_MEMS <= MAX_MEMS)
    else $fatal(1, "NUM_MEMS must lie in 1 to 8");
    assert (CFG.SPARE_ROWS >= 1 && CFG.SPARE_ROWS <= 3)
    else $fatal(1, "the repair round field holds SPARE_ROWS + 1 rounds");
    for (int unsigned m = 0; m < NUM_MEMS; m++) begin
      assert (CFG.MEM_ADDR_BITS[m] >= 6 && int'(CFG.MEM_ADDR_BITS[m]) <= MEM_ADDR_WIDTH)
      else $fatal(1, "MEM_ADDR_BITS must lie in 6 to 16");
    end
  end

  start_settings_valid_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      start |-> memories != '0 && mbist_cfg_i.backgrounds != '0);

  select_only_while_running_a :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_q.select != '0 |-> status_q.running);

  operation_to_selected_memories_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_q.op != MBIST_NOP |-> cmd_q.select == memories_q && memories_q != '0);

  // the first element of the session has ended
  logic written_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) written_q <= 1'b0;
    else if (start) written_q <= 1'b0;
    else if (!abort && state_q == ST_RUN && march_element_end) written_q <= 1'b1;
  end

  no_read_before_range_written_a :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_q.op == MBIST_READ |-> written_q);

  chain_fields_zero_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      !cmd_q.chain_capture && !cmd_q.chain_shift && !cmd_q.chain_update && !cmd_q.chain_si);

  only_revert_after_stop_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      abort |=> cmd_q.op == MBIST_NOP && cmd_q.select == '0 &&
      cmd_q.step inside {STEP_NONE, STEP_REVERT});

  steps_within_mask_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_q.step != STEP_NONE |-> cmd_q.step_mask != '0 && (cmd_q.step_mask & ~memories_q) == '0);

  steps_only_with_repair_a :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_q.step != STEP_NONE |-> repair_q);

  loop_within_selection_a :
  assert property (@(posedge clk) disable iff (!rst_n) (loop_q & ~memories_q) == '0);

  dirty_with_commit_a :
  assert property (@(posedge clk) disable iff (!rst_n) dirty_q |-> cmd_q.step == STEP_COMMIT);

  round_within_spares_a :
  assert property (@(posedge clk) disable iff (!rst_n) round_q <= LAST_ROUND);

  program_only_when_enabled_a :
  assert property (@(posedge clk) disable iff (!rst_n) program_start_q |-> program_q);

  done_answers_start_a :
  assert property (@(posedge clk) disable iff (!rst_n) program_done_i |-> program_owed_q)
  else $error("program done without a start that waits for it");

  running_not_done_a :
  assert property (@(posedge clk) disable iff (!rst_n) !(status_q.running && status_q.done));

  sequencer_runs_only_in_run_a :
  assert property (@(posedge clk) disable iff (!rst_n) march_valid |-> state_q == ST_RUN);

  cp_repair_retry :
  cover property (@(posedge clk) disable iff (!rst_n)
      state_q == ST_STEP_SECOND && run_kind_q == RUN_VERIFY && |retry_q);

  cp_program_waits_for_earlier_done :
  cover property (@(posedge clk) disable iff (!rst_n) state_q == ST_PROGRAM_WAIT && program_done_i);

  cp_abort_revert :
  cover property (@(posedge clk) disable iff (!rst_n) abort && |loop_q);

  // algorithms
  cp_algorithm_mats_plus :
  cover property (@(posedge clk) disable iff (!rst_n)
      start && mbist_cfg_i.algorithm == ALGO_MATS_PLUS);
  cp_algorithm_march_c_minus :
  cover property (@(posedge clk) disable iff (!rst_n)
      start && mbist_cfg_i.algorithm == ALGO_MARCH_C_MINUS);
  cp_algorithm_march_ss :
  cover property (@(posedge clk) disable iff (!rst_n)
      start && mbist_cfg_i.algorithm == ALGO_MARCH_SS);
  cp_algorithm_programmed :
  cover property (@(posedge clk) disable iff (!rst_n)
      start && mbist_cfg_i.algorithm == ALGO_PROGRAMMED);

  // repair outcomes
  cp_repair_passed :
  cover property (@(posedge clk) disable iff (!rst_n)
      drained && run_kind_q == RUN_ANALYSIS && |passed);
  cp_repair_repaired :
  cover property (@(posedge clk) disable iff (!rst_n)
      state_q == ST_STEP_FIRST && first_step_q == STEP_COMMIT && |first_mask_q);
  cp_repair_unrepairable :
  cover property (@(posedge clk) disable iff (!rst_n)
      state_q == ST_STEP_FIRST && first_step_q == STEP_REVERT && |first_mask_q);
  cp_repair_spares_exhausted :
  cover property (@(posedge clk) disable iff (!rst_n)
      state_q == ST_STEP_SECOND && second_step_q == STEP_REVERT && |second_mask_q);

  // named for the abort cover points of the top level
  logic in_run;
  logic in_element_end;
  logic in_program;

  assign in_run = state_q == ST_RUN && !march_element_end;
  assign in_element_end = state_q == ST_RUN && march_element_end && !march_last;
  assign in_program = state_q == ST_PROGRAM;
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
