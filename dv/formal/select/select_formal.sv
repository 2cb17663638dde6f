module bfs_select_formal (
    input logic                                                  clk,
    input logic                                                  rst_n,
    input logic                                                  trans_req_valid_i,
    input bfs_pkg::trans_req_t                                   trans_req_i,
    input logic                                                  quiesce_ack_i,
    input bfs_pkg::scan_cfg_t                                    active_i,
    input logic                    [                        1:0] bank_flush_slow_i,
    input bfs_pkg::quiesce_limit_t [                        1:0] bank_quiesce_limit_i,
    input bfs_pkg::scan_stat_t                                   scan_stat_i,
    input logic                    [                        7:0] check_vector_i,
    input logic                                                  lbist_table_ok_i,
    input logic                                                  lbist_done_i,
    input logic                                                  mbist_table_ok_i,
    input logic                                                  repair_loaded_i,
    input bfs_pkg::mbist_cfg_t                                   mbist_cfg_i,
    input bfs_pkg::mbist_element_t [bfs_pkg::MBIST_ELEMENTS-1:0] table_i,
    input logic                                                  table_refused_i,
    input bfs_pkg::mbist_ret_t     [                        1:0] ret_i,
    input logic                                                  program_done_i,
    input bfs_pkg::mode_e          [                        1:0] bank_mode_i,
    input bfs_pkg::wir_codes_t     [                        1:0] bank_wir_codes_i,
    input logic                                                  wsp_so_i
);

  import bfs_pkg::*;

  localparam cfg_t CFG = '{
      NUM_CHAINS: 8,
      NUM_CHANNELS: 2,
      MAX_CHAIN_LEN: 4,
      RS_T: CFG_DEFAULT.RS_T,
      CAPTURE_GROUPS: CFG_DEFAULT.CAPTURE_GROUPS,
      LBIST_SEEDS: CFG_DEFAULT.LBIST_SEEDS,
      FLUSH_VERIFY: 2,
      GRANT_IDLE_LOG2: CFG_DEFAULT.GRANT_IDLE_LOG2,
      SHIFT_DIV: CFG_DEFAULT.SHIFT_DIV,
      ATTEMPT_SLOTS: CFG_DEFAULT.ATTEMPT_SLOTS,
      LIFETIME_FAIL_LIMIT: CFG_DEFAULT.LIFETIME_FAIL_LIMIT,
      POWER_FAIL_LIMIT: CFG_DEFAULT.POWER_FAIL_LIMIT,
      NUM_MEMS: 2,
      SPARE_ROWS: 2,
      MBIST_BUS_STAGES: 0,
      PUF_REPEAT: bfs_pkg::CFG_DEFAULT.PUF_REPEAT,
      NUM_CORES: 4,
      MEM_ADDR_BITS: {5'd0, 5'd0, 5'd0, 5'd0, 5'd0, 5'd0, 5'd7, 5'd6}
  };

  logic quiesce_req;
  logic [1:0] bank_lock;
  logic bank_unlock;
  scan_ctrl_t scan_ctrl;
  logic mbist_done;
  logic mbist_boundary;
  mbist_status_t status;
  mbist_log_t [MBIST_LOG_ENTRIES-1:0] log;
  mbist_cmd_t cmd;
  logic dirty_set;
  logic program_start;

  // the wrapper port controller answers the sequencer; the WIR chain's output is free
  bfs_transition_harness #(
      .CFG(CFG)
  ) u_transition (
      .clk                 (clk),
      .rst_n               (rst_n),
      .trans_req_valid_i   (trans_req_valid_i),
      .trans_req_ready_o   (),
      .trans_req_i         (trans_req_i),
      .trans_rsp_valid_o   (),
      .trans_rsp_o         (),
      .busy_o              (),
      .boot_done_o         (),
      .core_held_o         (),
      .check_failed_o      (),
      .quiesce_req_o       (quiesce_req),
      .quiesce_ack_i       (quiesce_ack_i),
      .bank_lock_o         (bank_lock),
      .bank_unlock_o       (bank_unlock),
      .commit_o            (),
      .commit_bank_o       (),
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
      .mbist_done_i        (mbist_done),
      .mbist_boundary_i    (mbist_boundary),
      .repair_loaded_i     (repair_loaded_i),
      .enroll_done_i       (1'b0),
      .puf_boot_done_i     (1'b1),
      .key_stage_o         (),
      .key_commit_o        (),
      .key_drop_o          (),
      .wsp_req_valid_o     (),
      .wsp_req_ready_o     (),
      .wsp_req_o           (),
      .wsp_abort_o         (),
      .wsp_rsp_valid_o     (),
      .wsp_rsp_o           (),
      .wsp_wrstn_o         (),
      .wsp_select_wir_o    (),
      .wsp_shift_o         (),
      .wsp_capture_o       (),
      .wsp_update_o        (),
      .wsp_si_o            (),
      .wsp_so_i            (wsp_so_i),
      .core_wrap_flush_o   (),
      .wrapper_status_o    (),
      .wir_codes_o         ()
  );

  bfs_mbist #(
      .CFG(CFG)
  ) u_mbist (
      .clk            (clk),
      .rst_n          (rst_n),
      .scan_ctrl_i    (scan_ctrl),
      .mbist_cfg_i    (mbist_cfg_i),
      .table_i        (table_i),
      .table_refused_i(table_refused_i),
      .boundary_o     (mbist_boundary),
      .done_o         (mbist_done),
      .status_o       (status),
      .log_o          (log),
      .cmd_o          (cmd),
      .ret_i          (ret_i),
      .dirty_set_o    (dirty_set),
      .program_start_o(program_start),
      .program_done_i (program_done_i)
  );

  // reset in the first cycle, free afterwards
  logic initialized = 1'b0;

  always_ff @(posedge clk) begin
    initialized <= 1'b1;
  end

  always_comb begin
    if (!initialized) assume (!rst_n);
  end

  // The banks' mode and codes change only by a write, which a locked bank refuses, and hold no
  // code bits beyond the configured cores.
  localparam wir_codes_t CODE_MASK = wir_codes_t'({WIR_WIDTH * CFG.NUM_CORES{1'b1}});

  logic [1:0] bank_locked_q;
  logic [1:0] bank_closed_q;
  mode_e [1:0] bank_mode_q;
  wir_codes_t [1:0] bank_wir_codes_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank_locked_q <= '0;
      bank_closed_q <= '0;
    end else begin
      bank_locked_q <= (bank_unlock ? '0 : bank_locked_q) | bank_lock;
      bank_closed_q <= bank_locked_q | bank_lock;
    end
  end

  always_ff @(posedge clk) begin
    bank_mode_q <= bank_mode_i;
    bank_wir_codes_q <= bank_wir_codes_i;
  end

  always_comb begin
    for (int b = 0; b < 2; b++) begin
      assume ((bank_wir_codes_i[b] & ~CODE_MASK) == '0);
      if (rst_n && bank_closed_q[b]) begin
        assume (bank_mode_i[b] == bank_mode_q[b]);
        assume (bank_wir_codes_i[b] == bank_wir_codes_q[b]);
      end
    end
  end

  // the engine decides a command's select in the cycle before it leaves, from the scan
  // control of that cycle
  logic mbist_run_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mbist_run_q <= 1'b0;
    end else begin
      mbist_run_q <= scan_ctrl.mode == MODE_MBIST && scan_ctrl.run && scan_ctrl.hold;
    end
  end

`ifdef SAME_CYCLE
  select_in_mbist_a :
  assert property (@(posedge clk) !rst_n || cmd.select == '0 ||
                   (scan_ctrl.mode == MODE_MBIST && scan_ctrl.run && scan_ctrl.hold && quiesce_req));
`else
  select_in_mbist_a :
  assert property (@(posedge clk) !rst_n || cmd.select == '0 ||
                   (mbist_run_q && scan_ctrl.mode == MODE_MBIST && scan_ctrl.hold && quiesce_req));
`endif

`ifdef REACH
  // the second cover is the cycle in which the literal same-cycle form would fail
  always_ff @(posedge clk) begin
    if (rst_n && initialized) begin
      cover (cmd.select == 2'b11 && cmd.op == MBIST_WRITE);
      cover (cmd.select != '0 && !scan_ctrl.run);
    end
  end
`endif

  logic unused_outputs;
  assign unused_outputs = ^{status, log, dirty_set, program_start};

endmodule
