module bfs_apb_tb
  import bfs_pkg::*;
(
    input  logic         clk,
    input  logic         rst_n,
    // apb
    input  logic         psel,
    input  logic         penable,
    input  logic         pwrite,
    input  logic [ 11:0] paddr,
    input  logic [ 31:0] pwdata,
    input  logic [  3:0] pstrb,
    input  logic [  2:0] pprot,
    output logic         pready,
    output logic [ 31:0] prdata,
    output logic         pslverr,
    output logic         irq,
    // status sources
    input  logic [ 63:0] status,
    input  logic         lbist_running,
    input  logic         lbist_done,
    input  logic         lbist_pass,
    input  logic [  3:0] lbist_first_fail,
    input  logic         lbist_config_error,
    input  logic         lbist_budget_error,
    input  logic [  7:0] lbist_fail_cores,
    input  logic         keystore_error,
    input  logic         otp_error,
    input  logic         alarm,
    input  logic [255:0] check_vector,
    // memory BIST results as the engine and the repair controller show them
    input  logic [ 39:0] mbist_status,
    input  logic [ 31:0] repair_status,
    input  logic [511:0] mbist_log,
    // PUF status word as the PUF controller shows it
    input  logic [ 31:0] puf_status,
    // wrapper status word as the wrapper port controller shows it
    input  logic [ 31:0] wrapper_status,
    // transition sequencer stand-in for the cpu bank lock
    input  logic         bank_lock,
    input  logic         bank_unlock,
    output logic         bank_locked,
    output logic         bank_hold,
    // mode controller stand-in
    output logic         cpu_req_valid,
    output logic [  1:0] cpu_req_kind,
    input  logic         rsp_accepted,
    input  logic         rsp_refused,
    input  logic [  2:0] rsp_refusal,
    input  logic         rsp_finished,
    input  logic [  2:0] rsp_result,
    input  logic         rsp_released,
    input  logic         rsp_abort_done,
    // otp controller stand-in
    output logic         otp_req_valid,
    input  logic         otp_req_ready,
    output logic         otp_req_write,
    output logic [  7:0] otp_req_addr,
    output logic [ 31:0] otp_req_wdata,
    input  logic         otp_rsp_valid,
    input  logic         otp_rsp_error
);

  lbist_status_t lbist_status;
  cpu_rsp_t cpu_rsp;
  trans_req_t cpu_req;
  otp_req_t otp_req;
  otp_rsp_t otp_rsp;
  logic write_valid;
  logic [CFG_ADDR_WIDTH-1:0] write_addr;
  logic [CFG_DATA_WIDTH-1:0] write_data;
  logic [3:0] write_strobe;
  logic [CFG_ADDR_WIDTH-1:0] read_addr;
  logic [CFG_DATA_WIDTH-1:0] read_data;
  logic [1:0] locked;
  logic [1:0] write_refused;
  logic run;
  logic abort;
  logic run_done;
  logic run_error;
  logic abort_done;
  refusal_e run_refusal;
  lbist_cores_t lbist_cores;

  // the word 0xC6 as the top builds it from the LBIST results
  always_comb begin
    lbist_cores = '0;
    lbist_cores.budget_error = lbist_status.budget_error;
    lbist_cores.fail_cores = lbist_status.fail_cores;
  end

  assign lbist_status = '{
          running: lbist_running,
          done: lbist_done,
          pass: lbist_pass,
          first_fail: lbist_first_fail,
          config_error: lbist_config_error,
          budget_error: lbist_budget_error,
          fail_cores: lbist_fail_cores
      };
  assign cpu_rsp = '{
          accepted: rsp_accepted,
          refused: rsp_refused,
          refusal: refusal_e'(rsp_refusal),
          finished: rsp_finished,
          result: trans_result_e'(rsp_result),
          released: rsp_released,
          abort_done: rsp_abort_done
      };
  assign otp_rsp = '{rdata: '0, error: otp_rsp_error};

  bfs_apb_regs #(
      .CFG(CFG_DEFAULT)
  ) u_apb_regs (
      .clk                (clk),
      .rst_n              (rst_n),
      .psel_i             (psel),
      .penable_i          (penable),
      .pwrite_i           (pwrite),
      .paddr_i            (paddr),
      .pwdata_i           (pwdata),
      .pstrb_i            (pstrb),
      .pprot_i            (pprot),
      .pready_o           (pready),
      .prdata_o           (prdata),
      .pslverr_o          (pslverr),
      .irq_o              (irq),
      .status_i           (status_t'(status)),
      .lbist_status_i     (lbist_status),
      .keystore_error_i   (keystore_error),
      .otp_error_i        (otp_error),
      .alarm_i            (alarm),
      .check_vector_i     (check_vector),
      .puf_status_i       (puf_status_t'(puf_status)),
      .wrapper_status_i   (wrapper_status_t'(wrapper_status)),
      .bank_write_valid_o (write_valid),
      .bank_write_addr_o  (write_addr),
      .bank_write_data_o  (write_data),
      .bank_write_strobe_o(write_strobe),
      .bank_locked_i      (locked[1] | bank_lock | bank_hold),
      .bank_read_addr_o   (read_addr),
      .bank_read_data_i   (read_data),
      .run_o              (run),
      .abort_o            (abort),
      .run_done_i         (run_done),
      .run_error_i        (run_error),
      .abort_done_i       (abort_done),
      .run_refusal_i      (run_refusal),
      .otp_req_valid_o    (otp_req_valid),
      .otp_req_ready_i    (otp_req_ready),
      .otp_req_o          (otp_req),
      .otp_rsp_valid_i    (otp_rsp_valid),
      .otp_rsp_i          (otp_rsp)
  );

  bfs_scheduler u_scheduler (
      .clk            (clk),
      .rst_n          (rst_n),
      .run_i          (run),
      .abort_i        (abort),
      .done_o         (run_done),
      .error_o        (run_error),
      .abort_done_o   (abort_done),
      .refusal_o      (run_refusal),
      .bank_hold_o    (bank_hold),
      .bank_locked_i  (locked[1]),
      .cpu_req_valid_o(cpu_req_valid),
      .cpu_req_o      (cpu_req),
      .cpu_rsp_i      (cpu_rsp),
      .lbist_status_i (lbist_status)
  );

  bfs_cfg_regs #(
      .CFG(CFG_DEFAULT)
  ) u_cfg_regs (
      .clk                 (clk),
      .rst_n               (rst_n),
      .write_valid_i       ({write_valid, 1'b0}),
      .write_addr_i        ({write_addr, 8'h00}),
      .write_data_i        ({write_data, 32'h0}),
      .write_strobe_i      ({write_strobe, 4'h0}),
      .write_refused_o     (write_refused),
      .read_bank_i         (1'b0),
      .read_addr_i         ('0),
      .read_data_o         (),
      .cpu_read_addr_i     (read_addr),
      .cpu_read_data_o     (read_data),
      .lock_i              ({bank_lock, 1'b0}),
      .unlock_i            (bank_unlock),
      .locked_o            (locked),
      .commit_i            (1'b0),
      .commit_bank_i       (1'b0),
      .active_o            (),
      .bank_flush_slow_o   (),
      .bank_flush_stagger_o(),
      .bank_slots_o        (),
      .bank_mode_o         (),
      .bank_wir_codes_o    (),
      .lbist_seed_o        (),
      .lbist_count_o       (),
      .lbist_signature_o   (),
      .lbist_mask_o        (),
      .lbist_skip_o        (),
      .lbist_table_ok_o    (),
      .lbist_budget_ok_o   (),
      .mbist_cfg_o         (),
      .mbist_table_o       (),
      .mbist_table_ok_o    (),
      .mbist_status_i      (mbist_status_t'(mbist_status)),
      .repair_status_i     (repair_status_t'(repair_status)),
      .mbist_log_i         (mbist_log),
      .puf_status_i        (puf_status_t'(puf_status)),
      .wrapper_status_i    (wrapper_status_t'(wrapper_status)),
      .lbist_cores_i       (lbist_cores)
  );

  assign bank_locked   = locked[1];
  assign cpu_req_kind  = cpu_req.kind;
  assign otp_req_write = otp_req.write;
  assign otp_req_addr  = otp_req.addr;
  assign otp_req_wdata = otp_req.wdata;

  // the register block decides a write exactly as the bank would
  never_refused_a :
  assert property (@(posedge clk) disable iff (!rst_n) !write_refused[1]);

endmodule
