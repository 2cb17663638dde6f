module bfs_transition_formal (
    input logic                          clk,
    input logic                          rst_n,
    input logic                          trans_req_valid_i,
    input bfs_pkg::trans_req_t           trans_req_i,
    input logic                          quiesce_ack_i,
    input bfs_pkg::scan_cfg_t            active_i,
    input logic                    [1:0] bank_flush_slow_i,
    input bfs_pkg::quiesce_limit_t [1:0] bank_quiesce_limit_i,
    input bfs_pkg::scan_stat_t           scan_stat_i,
    input logic                    [7:0] check_vector_i,
    input logic                          lbist_table_ok_i,
    input logic                          lbist_done_i,
    input logic                          mbist_table_ok_i,
    input logic                          mbist_done_i,
    input logic                          mbist_boundary_i,
    input logic                          repair_loaded_i,
    input logic                          enroll_done_i,
    input logic                          puf_boot_done_i,
    input bfs_pkg::mode_e          [1:0] bank_mode_i,
    input bfs_pkg::wir_codes_t     [1:0] bank_wir_codes_i,
    input logic                          wsp_so_i
);

  import bfs_pkg::*;

  localparam cfg_t CFG = '{
      NUM_CHAINS: 8,
      NUM_CHANNELS: 2,
      MAX_CHAIN_LEN: 8,
      RS_T: CFG_DEFAULT.RS_T,
      CAPTURE_GROUPS: CFG_DEFAULT.CAPTURE_GROUPS,
      LBIST_SEEDS: CFG_DEFAULT.LBIST_SEEDS,
      FLUSH_VERIFY: 4,
      GRANT_IDLE_LOG2: CFG_DEFAULT.GRANT_IDLE_LOG2,
      SHIFT_DIV: CFG_DEFAULT.SHIFT_DIV,
      ATTEMPT_SLOTS: CFG_DEFAULT.ATTEMPT_SLOTS,
      LIFETIME_FAIL_LIMIT: CFG_DEFAULT.LIFETIME_FAIL_LIMIT,
      POWER_FAIL_LIMIT: CFG_DEFAULT.POWER_FAIL_LIMIT,
      NUM_MEMS: CFG_DEFAULT.NUM_MEMS,
      SPARE_ROWS: CFG_DEFAULT.SPARE_ROWS,
      MBIST_BUS_STAGES: CFG_DEFAULT.MBIST_BUS_STAGES,
      PUF_REPEAT: CFG_DEFAULT.PUF_REPEAT,
      NUM_CORES: 4,
      MEM_ADDR_BITS: CFG_DEFAULT.MEM_ADDR_BITS
  };
  localparam int unsigned FLUSH_TOTAL = flush_length(CFG);
  localparam int unsigned ABORT_BOUND = FLUSH_TOTAL + 32;
  localparam int unsigned SLOW_ABORT_BOUND = FLUSH_TOTAL * CFG.SHIFT_DIV + 32;
  localparam int unsigned AGE_WIDTH = 8;

  logic trans_req_ready;
  logic busy;
  logic core_held;
  logic quiesce_req;
  logic [1:0] bank_lock;
  logic bank_unlock;
  logic commit;
  logic commit_bank;
  scan_ctrl_t scan_ctrl;
  logic wsp_req_valid;
  logic wsp_req_ready;
  wsp_req_t wsp_req;
  logic wsp_rsp_valid;
  wsp_rsp_t wsp_rsp;
  logic wsp_select_wir;
  logic wsp_shift;
  logic wsp_capture;
  logic wsp_update;
  logic core_wrap_flush;

  // the wrapper port controller answers the sequencer; the WIR chain's output is free
  bfs_transition_harness #(
      .CFG(CFG)
  ) u_transition (
      .clk                 (clk),
      .rst_n               (rst_n),
      .trans_req_valid_i   (trans_req_valid_i),
      .trans_req_ready_o   (trans_req_ready),
      .trans_req_i         (trans_req_i),
      .trans_rsp_valid_o   (),
      .trans_rsp_o         (),
      .busy_o              (busy),
      .boot_done_o         (),
      .core_held_o         (core_held),
      .check_failed_o      (),
      .quiesce_req_o       (quiesce_req),
      .quiesce_ack_i       (quiesce_ack_i),
      .bank_lock_o         (bank_lock),
      .bank_unlock_o       (bank_unlock),
      .commit_o            (commit),
      .commit_bank_o       (commit_bank),
      .active_i            (active_i),
      .bank_flush_slow_i   (bank_flush_slow_i),
      .bank_quiesce_limit_i(bank_quiesce_limit_i),
      .bank_mode_i         (bank_mode_i),
      .bank_wir_codes_i    (bank_wir_codes_i),
      .scan_ctrl_o         (scan_ctrl),
      .scan_stat_i         (scan_stat_i),
      .check_vector_i      (check_vector_i),
      .lbist_table_ok_i    (lbist_table_ok_i),
      .lbist_done_i        (lbist_done_i),
      .mbist_table_ok_i    (mbist_table_ok_i),
      .mbist_done_i        (mbist_done_i),
      .mbist_boundary_i    (mbist_boundary_i),
      .repair_loaded_i     (repair_loaded_i),
      .enroll_done_i       (enroll_done_i),
      .puf_boot_done_i     (puf_boot_done_i),
      .key_stage_o         (),
      .key_commit_o        (),
      .key_drop_o          (),
      .wsp_req_valid_o     (wsp_req_valid),
      .wsp_req_ready_o     (wsp_req_ready),
      .wsp_req_o           (wsp_req),
      .wsp_abort_o         (),
      .wsp_rsp_valid_o     (wsp_rsp_valid),
      .wsp_rsp_o           (wsp_rsp),
      .wsp_wrstn_o         (),
      .wsp_select_wir_o    (wsp_select_wir),
      .wsp_shift_o         (wsp_shift),
      .wsp_capture_o       (wsp_capture),
      .wsp_update_o        (wsp_update),
      .wsp_si_o            (),
      .wsp_so_i            (wsp_so_i),
      .core_wrap_flush_o   (core_wrap_flush),
      .wrapper_status_o    (),
      .wir_codes_o         ()
  );

  // reset in the first cycle, free afterwards
  logic initialized = 1'b0;

  always_ff @(posedge clk) begin
    initialized <= 1'b1;
  end

  always_comb begin
    if (!initialized) assume (!rst_n);
  end

  // The abort bound is a task of its own, without the bank assumptions below, because they made
  // its property-directed run several times longer and the bound does not need them.
`ifdef ABORT_BOUND_TASK

  // age of the oldest abort that has not yet reached mission or the held core; quiesce_req
  // falls one cycle after mission unless an entry is taken in that cycle. A flush at the
  // shift rate in the window of the abort allows the longer bound.
  logic abort_taken;
  logic reached;
  logic aborting_q;
  logic slow_q;
  logic [AGE_WIDTH-1:0] age_q;

  assign abort_taken = trans_req_valid_i && trans_req_ready && trans_req_i.kind == TRANS_ABORT;
  assign reached = (!busy && !scan_ctrl.run) || core_held;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aborting_q <= 1'b0;
      slow_q <= 1'b0;
      age_q <= '0;
    end else if (aborting_q && !reached) begin
      if (age_q != '1) age_q <= age_q + 1'b1;
      slow_q <= slow_q || u_transition.u_transition_seq.slow_q;
    end else if (abort_taken) begin
      aborting_q <= 1'b1;
      slow_q <= u_transition.u_transition_seq.slow_q;
      age_q <= AGE_WIDTH'(1);
    end else begin
      aborting_q <= 1'b0;
      slow_q <= 1'b0;
      age_q <= '0;
    end
  end

  abort_bound_a :
  assert property (@(posedge clk) !rst_n || !aborting_q || reached ||
                   age_q < AGE_WIDTH'(slow_q ? SLOW_ABORT_BOUND : ABORT_BOUND));

`else

  // scan enable, flush and a held core only while quiesced
  quiesce_cover_a :
  assert property (@(posedge clk) !rst_n || !(scan_ctrl.scan_enable || scan_ctrl.flush_shift) ||
                   quiesce_req);

  held_closed_a :
  assert property (@(posedge clk) !rst_n || !core_held ||
                   (scan_ctrl.hold && !scan_ctrl.open && !scan_ctrl.run && quiesce_req));

  // the check window lies inside the flush, and a stop never runs patterns
  check_window_a :
  assert property (@(posedge clk) !rst_n || !scan_ctrl.flush_check || scan_ctrl.flush_shift);

  stop_run_a :
  assert property (@(posedge clk) !rst_n || !scan_ctrl.stop || !scan_ctrl.run);

  lbist_closed_a :
  assert property (@(posedge clk) !rst_n || scan_ctrl.mode != MODE_LBIST || !scan_ctrl.open);

  // a memory BIST run keeps the pins closed and the core clocks off
  mbist_closed_a :
  assert property (@(posedge clk) !rst_n || scan_ctrl.mode != MODE_MBIST || !scan_ctrl.open);

  mbist_hold_a :
  assert property (@(posedge clk) !rst_n || scan_ctrl.mode != MODE_MBIST || !scan_ctrl.run ||
                   (scan_ctrl.hold && scan_ctrl.scan_enable));

  // an enrollment keeps the pins closed and the core clocks off
  enroll_closed_a :
  assert property (@(posedge clk) !rst_n || scan_ctrl.mode != MODE_ENROLL || !scan_ctrl.open);

  enroll_hold_a :
  assert property (@(posedge clk) !rst_n || scan_ctrl.mode != MODE_ENROLL || !scan_ctrl.run ||
                   (scan_ctrl.hold && scan_ctrl.scan_enable));

  // the override is up outside mission and sessions, from the second cycle of the dead time;
  // the sequencer's state codes, as its enumeration numbers them
  localparam logic [3:0] BOOT = 4'd0;
  localparam logic [3:0] DEAD = 4'd5;
  localparam logic [3:0] FLUSH = 4'd6;
  localparam logic [3:0] CHECK = 4'd7;
  localparam logic [3:0] COMMIT = 4'd8;
  localparam logic [3:0] MODE_CHECK = 4'd9;
  localparam logic [3:0] HELD = 4'd11;
  localparam logic [3:0] LOAD = 4'd12;
  localparam logic [3:0] REARM = 4'd13;

  logic [3:0] state;
  logic isolated_state;

  assign state = u_transition.u_transition_seq.state_q;
  assign isolated_state = state inside {BOOT, FLUSH, CHECK, LOAD, COMMIT, MODE_CHECK, REARM, HELD} ||
      (state == DEAD && u_transition.u_transition_seq.count_q != '0);

  override_high_a :
  assert property (@(posedge clk) !rst_n || !isolated_state || core_wrap_flush);

  // wrapper strobes only under the override, with the scan path still, one at a time
  logic strobe;

  assign strobe = wsp_shift || wsp_capture || wsp_update;

  strobe_isolated_a :
  assert property (@(posedge clk) !rst_n || !strobe || (core_wrap_flush && wsp_select_wir &&
                                                        !scan_ctrl.open && !scan_ctrl.run));

  strobe_single_a :
  assert property (@(posedge clk) !rst_n ||
                   {wsp_shift, wsp_capture, wsp_update} inside {3'b000, 3'b001, 3'b010, 3'b100});

  // The banks' mode and codes change only by a write, which a locked bank refuses, and the
  // active mode and codes are those of the bank committed last, from the cycle after the commit.
  logic [1:0] bank_locked_q;
  logic [1:0] bank_closed_q;
  mode_e [1:0] bank_mode_q;
  wir_codes_t [1:0] bank_wir_codes_q;
  mode_e committed_mode_q;
  wir_codes_t committed_codes_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bank_locked_q <= '0;
      bank_closed_q <= '0;
      committed_mode_q <= MODE_MISSION;
      committed_codes_q <= wir_codes_reset(CFG);
    end else begin
      bank_locked_q <= (bank_unlock ? '0 : bank_locked_q) | bank_lock;
      bank_closed_q <= bank_locked_q | bank_lock;
      if (commit) begin
        committed_mode_q  <= bank_mode_i[commit_bank];
        committed_codes_q <= bank_wir_codes_i[commit_bank];
      end
    end
    bank_mode_q <= bank_mode_i;
    bank_wir_codes_q <= bank_wir_codes_i;
  end

  always_comb begin
    if (initialized && rst_n) begin
      assume (active_i.mode == committed_mode_q);
      assume (active_i.wir_codes == committed_codes_q);
      for (int b = 0; b < 2; b++) begin
        if (bank_closed_q[b]) begin
          assume (bank_mode_i[b] == bank_mode_q[b]);
          assume (bank_wir_codes_i[b] == bank_wir_codes_q[b]);
        end
      end
    end
  end

  // pattern sessions open only on codes that the port loaded and read back since the last flush
  logic load_taken_q;
  logic load_passed_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      load_taken_q  <= 1'b0;
      load_passed_q <= 1'b0;
    end else begin
      if (wsp_req_valid && wsp_req_ready) load_taken_q <= wsp_req.op == WSP_OP_LOAD;
      if (scan_ctrl.flush_clear) load_passed_q <= 1'b0;
      else if (wsp_rsp_valid && load_taken_q) load_passed_q <= wsp_rsp.pass;
    end
  end

  load_before_open_a :
  assert property (@(posedge clk) !rst_n || !(scan_ctrl.open || scan_ctrl.run) ||
                   !(scan_ctrl.mode inside {MODE_LBIST, MODE_COMPRESSED, MODE_FULL}) ||
                   load_passed_q);

`endif

endmodule
