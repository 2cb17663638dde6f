module bfs_repair_formal (
    input logic                                               clk,
    input logic                                               rst_n,
    input logic                                               boot_valid_i,
    input bfs_pkg::repair_entry_t [1:0]                       boot_entries_i,
    input logic                                               boot_none_i,
    input logic                                               program_start_i,
    input logic                                               abort_i,
    input bfs_pkg::lifecycle_e                                lifecycle_i,
    input logic                                               dirty_set_i,
    input bfs_pkg::slot_state_e   [bfs_pkg::REPAIR_SLOTS-1:0] slot_state_i,
    input logic                                               chain_ret_i,
    input logic                                               encode_done_i,
    input logic                   [3:0][7:0]                  encode_parity_i,
    input logic                                               otp_req_ready_i,
    input logic                                               otp_rsp_valid_i,
    input bfs_pkg::otp_rsp_t                                  otp_rsp_i
);

  import bfs_pkg::*;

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
      SPARE_ROWS: 2,
      MBIST_BUS_STAGES: 0,
      PUF_REPEAT: bfs_pkg::CFG_DEFAULT.PUF_REPEAT,
      NUM_CORES: 4,
      MEM_ADDR_BITS: {5'd0, 5'd0, 5'd0, 5'd0, 5'd0, 5'd0, 5'd0, 5'd6}
  };

  logic boot_done;
  logic program_done;
  repair_status_t status;
  logic chain_capture;
  logic chain_shift;
  logic chain_update;
  logic chain_si;
  logic encode_start;
  logic encode_valid;
  logic [7:0] encode_byte;
  logic otp_req_valid;
  otp_req_t otp_req;

  bfs_repair_ctrl #(
      .CFG(CFG)
  ) u_dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .boot_valid_i   (boot_valid_i),
      .boot_entries_i (boot_entries_i),
      .boot_none_i    (boot_none_i),
      .boot_done_o    (boot_done),
      .program_start_i(program_start_i),
      .program_done_o (program_done),
      .abort_i        (abort_i),
      .lifecycle_i    (lifecycle_i),
      .dirty_set_i    (dirty_set_i),
      .slot_state_i   (slot_state_i),
      .status_o       (status),
      .chain_capture_o(chain_capture),
      .chain_shift_o  (chain_shift),
      .chain_update_o (chain_update),
      .chain_si_o     (chain_si),
      .chain_ret_i    (chain_ret_i),
      .encode_start_o (encode_start),
      .encode_valid_o (encode_valid),
      .encode_byte_o  (encode_byte),
      .encode_done_i  (encode_done_i),
      .encode_parity_i(encode_parity_i),
      .otp_req_valid_o(otp_req_valid),
      .otp_req_ready_i(otp_req_ready_i),
      .otp_req_o      (otp_req),
      .otp_rsp_valid_i(otp_rsp_valid_i),
      .otp_rsp_i      (otp_rsp_i)
  );

  // reset in the first cycle, free afterwards
  logic initialized = 1'b0;

  always_ff @(posedge clk) begin
    initialized <= 1'b1;
  end

  always_comb begin
    if (!initialized) assume (!rst_n);
  end

  // Starts not yet answered. Like the engine, the environment offers a start only when every
  // earlier one is answered, or once more while an aborted program is still unanswered.
  logic [1:0] unanswered_q;
  logic [1:0] unanswered_d;
  logic aborted_q;
  logic aborted_d;

  assign unanswered_d = unanswered_q + 2'(program_start_i) - 2'(program_done);
  assign aborted_d = unanswered_d != '0 &&
      ((aborted_q && !program_done) || (abort_i && (unanswered_q != '0 || program_start_i)));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      unanswered_q <= '0;
      aborted_q    <= 1'b0;
    end else begin
      unanswered_q <= unanswered_d;
      aborted_q    <= aborted_d;
    end
  end

  always_comb begin
    if (program_start_i)
      assume (boot_done && (unanswered_q == '0 || (unanswered_q == 2'd1 && aborted_q)));
  end

  // one done per start: none without a start, and an unanswered start is taken or answered
  // whenever the controller is not programming
  done_answers_start_a :
  assert property (@(posedge clk) !rst_n || !program_done || unanswered_q != '0);

  unanswered_bound_a :
  assert property (@(posedge clk) !rst_n || unanswered_q <= 2'd2);

  logic waiting_q;

  always_ff @(posedge clk) begin
    waiting_q <= rst_n && unanswered_q != '0 && !status.programming && !program_done;
  end

  start_not_lost_a :
  assert property (@(posedge clk) !rst_n || !waiting_q || program_done || status.programming);

  logic in_area;

  assign in_area = otp_req.addr >= OTP_REPAIR_BASE && otp_req.addr <= OTP_REPAIR_LAST;

  program_in_repair_area_a :
  assert property (@(posedge clk) !rst_n || !(otp_req_valid && otp_req.write) || in_area);

  request_in_repair_area_a :
  assert property (@(posedge clk) !rst_n || !otp_req_valid || in_area);

`ifdef REACH
  // programs and read-backs in the lowest and the highest slot
  always_ff @(posedge clk) begin
    if (rst_n && initialized) begin
      cover (otp_req_valid && otp_req.write && otp_req.addr == OTP_REPAIR_BASE);
      cover (otp_req_valid && !otp_req.write && otp_req.addr == OTP_REPAIR_BASE + 8'd1);
      cover (otp_req_valid && otp_req.write && otp_req.addr == OTP_REPAIR_BASE + 8'h30);
      cover (otp_req_valid && !otp_req.write && otp_req.addr == OTP_REPAIR_BASE + 8'h31);
      // a second start while an aborted program drains
      cover (unanswered_q == 2'd2);
    end
  end
`endif

  logic unused_outputs;
  assign unused_outputs = ^{boot_done, program_done, status, chain_capture, chain_shift, chain_update,
                            chain_si, encode_start, encode_valid, encode_byte, otp_req};

endmodule
