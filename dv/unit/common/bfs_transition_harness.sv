module bfs_transition_harness
  import bfs_pkg::*;
#(
    parameter cfg_t CFG = CFG_DEFAULT,
    // without the port controller, the bench answers the sequencer's port operations itself
    parameter bit PORT_CONTROLLER = 1'b1,
    parameter bit WIR_CHAIN = 1'b0
) (
    input  logic                                                clk,
    input  logic                                                rst_n,
    // requests
    input  logic                                                trans_req_valid_i,
    output logic                                                trans_req_ready_o,
    input  trans_req_t                                          trans_req_i,
    output logic                                                trans_rsp_valid_o,
    output trans_rsp_t                                          trans_rsp_o,
    output logic                                                busy_o,
    output logic                                                boot_done_o,
    output logic                                                core_held_o,
    output logic                                                check_failed_o,
    // core handshake
    output logic                                                quiesce_req_o,
    input  logic                                                quiesce_ack_i,
    // configuration banks
    output logic            [     CFG_BANKS-1:0]                bank_lock_o,
    output logic                                                bank_unlock_o,
    output logic                                                commit_o,
    output logic                                                commit_bank_o,
    input  scan_cfg_t                                           active_i,
    input  logic            [     CFG_BANKS-1:0]                bank_flush_slow_i,
    input  quiesce_limit_t  [     CFG_BANKS-1:0]                bank_quiesce_limit_i,
    input  logic            [     CFG_BANKS-1:0]                bank_flush_stagger_i = '0,
    input  core_slots_t     [     CFG_BANKS-1:0]                bank_slots_i = '0,
    input  mode_e           [     CFG_BANKS-1:0]                bank_mode_i,
    input  wir_codes_t      [     CFG_BANKS-1:0]                bank_wir_codes_i,
    // scan path
    output scan_ctrl_t                                          scan_ctrl_o,
    input  scan_stat_t                                          scan_stat_i,
    input  logic            [CFG.NUM_CHAINS-1:0]                check_vector_i,
    // lbist, memory BIST, repair chain and PUF runs
    input  logic                                                lbist_table_ok_i,
    input  logic                                                lbist_done_i,
    input  logic                                                mbist_table_ok_i,
    input  logic                                                mbist_done_i,
    input  logic                                                mbist_boundary_i,
    input  logic                                                repair_loaded_i,
    input  logic                                                enroll_done_i,
    input  logic                                                puf_boot_done_i,
    // keystream staging
    output logic                                                key_stage_o,
    output logic                                                key_commit_o,
    output logic                                                key_drop_o,
    // port operations between the sequencer and the port controller
    output logic                                                wsp_req_valid_o,
    output logic                                                wsp_req_ready_o,
    output wsp_req_t                                            wsp_req_o,
    output logic                                                wsp_abort_o,
    output logic                                                wsp_rsp_valid_o,
    output wsp_rsp_t                                            wsp_rsp_o,
    // port controller stand-in
    input  logic                                                stand_in_req_ready_i = 1'b0,
    input  logic                                                stand_in_rsp_valid_i = 1'b0,
    input  wsp_rsp_t                                            stand_in_rsp_i = '0,
    // wrapper serial port, read from wsp_so_i without the WIR chain
    output logic                                                wsp_wrstn_o,
    output logic                                                wsp_select_wir_o,
    output logic                                                wsp_shift_o,
    output logic                                                wsp_capture_o,
    output logic                                                wsp_update_o,
    output logic                                                wsp_si_o,
    input  logic                                                wsp_so_i = 1'b0,
    output logic                                                core_wrap_flush_o,
    output wrapper_status_t                                     wrapper_status_o,
    // WIR chain faults and the instructions in force
    input  logic            [ CFG.NUM_CORES-1:0][WIR_WIDTH-1:0] wir_stuck_update_i = '0,
    input  logic            [ CFG.NUM_CORES-1:0]                wir_skipped_i = '0,
    input  logic            [ CFG.NUM_CORES-1:0]                wir_reset_broken_i = '0,
    output logic            [ CFG.NUM_CORES-1:0][WIR_WIDTH-1:0] wir_codes_o
);

  logic wsp_isolate;
  logic wsp_release;
  logic wsp_so;

  bfs_transition_seq #(
      .CFG(CFG)
  ) u_transition_seq (
      .clk                 (clk),
      .rst_n               (rst_n),
      .trans_req_valid_i   (trans_req_valid_i),
      .trans_req_ready_o   (trans_req_ready_o),
      .trans_req_i         (trans_req_i),
      .trans_rsp_valid_o   (trans_rsp_valid_o),
      .trans_rsp_o         (trans_rsp_o),
      .busy_o              (busy_o),
      .boot_done_o         (boot_done_o),
      .core_held_o         (core_held_o),
      .check_failed_o      (check_failed_o),
      .quiesce_req_o       (quiesce_req_o),
      .quiesce_ack_i       (quiesce_ack_i),
      .bank_lock_o         (bank_lock_o),
      .bank_unlock_o       (bank_unlock_o),
      .commit_o            (commit_o),
      .commit_bank_o       (commit_bank_o),
      .active_i            (active_i),
      .bank_flush_slow_i   (bank_flush_slow_i),
      .bank_quiesce_limit_i(bank_quiesce_limit_i),
      .bank_flush_stagger_i(bank_flush_stagger_i),
      .bank_slots_i        (bank_slots_i),
      .bank_mode_i         (bank_mode_i),
      .bank_wir_codes_i    (bank_wir_codes_i),
      .scan_ctrl_o         (scan_ctrl_o),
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
      .key_stage_o         (key_stage_o),
      .key_commit_o        (key_commit_o),
      .key_drop_o          (key_drop_o),
      .wsp_req_valid_o     (wsp_req_valid_o),
      .wsp_req_ready_i     (wsp_req_ready_o),
      .wsp_req_o           (wsp_req_o),
      .wsp_abort_o         (wsp_abort_o),
      .wsp_rsp_valid_i     (wsp_rsp_valid_o),
      .wsp_rsp_i           (wsp_rsp_o),
      .wsp_isolate_o       (wsp_isolate),
      .wsp_release_o       (wsp_release),
      .core_wrap_flush_i   (core_wrap_flush_o)
  );

  // The block's name sorts after the sequencer's, so a proof's state bits come in the order they
  // have with the two units instanced side by side, to which the property-directed engine is
  // sensitive.
  if (PORT_CONTROLLER) begin : wrapper_port
    bfs_wsp_ctrl #(
        .CFG(CFG)
    ) u_wsp_ctrl (
        .clk              (clk),
        .rst_n            (rst_n),
        .req_valid_i      (wsp_req_valid_o),
        .req_ready_o      (wsp_req_ready_o),
        .req_i            (wsp_req_o),
        .abort_i          (wsp_abort_o),
        .rsp_valid_o      (wsp_rsp_valid_o),
        .rsp_o            (wsp_rsp_o),
        .isolate_i        (wsp_isolate),
        .release_i        (wsp_release),
        .scan_busy_i      (scan_ctrl_o.open || scan_ctrl_o.run),
        .wsp_wrstn_o      (wsp_wrstn_o),
        .wsp_select_wir_o (wsp_select_wir_o),
        .wsp_shift_o      (wsp_shift_o),
        .wsp_capture_o    (wsp_capture_o),
        .wsp_update_o     (wsp_update_o),
        .wsp_si_o         (wsp_si_o),
        .wsp_so_i         (wsp_so),
        .core_wrap_flush_o(core_wrap_flush_o),
        .status_o         (wrapper_status_o)
    );
  end else begin : stand_in
    // the override stays up and the port stays still
    assign wsp_req_ready_o = stand_in_req_ready_i;
    assign wsp_rsp_valid_o = stand_in_rsp_valid_i;
    assign wsp_rsp_o = stand_in_rsp_i;
    assign wsp_wrstn_o = 1'b0;
    assign wsp_select_wir_o = 1'b0;
    assign wsp_shift_o = 1'b0;
    assign wsp_capture_o = 1'b0;
    assign wsp_update_o = 1'b0;
    assign wsp_si_o = 1'b0;
    assign core_wrap_flush_o = 1'b1;
    assign wrapper_status_o = '0;
  end

  if (WIR_CHAIN) begin : g_wir_chain
    bfs_wir_chain_model #(
        .NUM_CORES(CFG.NUM_CORES)
    ) u_wir_chain (
        .clk           (clk),
        .wsp_wrstn     (wsp_wrstn_o),
        .wsp_select_wir(wsp_select_wir_o),
        .wsp_shift     (wsp_shift_o),
        .wsp_capture   (wsp_capture_o),
        .wsp_update    (wsp_update_o),
        .wsp_si        (wsp_si_o),
        .wsp_so        (wsp_so),
        .stuck_update  (wir_stuck_update_i),
        .skipped       (wir_skipped_i),
        .reset_broken  (wir_reset_broken_i),
        .codes         (wir_codes_o)
    );
  end else begin : g_free_chain
    assign wsp_so = wsp_so_i;
    assign wir_codes_o = '0;
  end

  logic unused_inputs;
  assign unused_inputs = ^{wsp_so_i, stand_in_req_ready_i, stand_in_rsp_valid_i, stand_in_rsp_i,
                           wir_stuck_update_i, wir_skipped_i, wir_reset_broken_i};

endmodule
