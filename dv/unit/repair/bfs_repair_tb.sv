module bfs_repair_tb #(
    parameter int unsigned NUM_MEMS = 4,
    parameter int unsigned SPARE_ROWS = 2,
    parameter int unsigned BUS_STAGES = 1,
    parameter int unsigned RS_T = 4
) (
    input  logic         clk,
    input  logic         rst_n,
    // repair controller
    input  logic         boot_valid_i,
    input  logic [255:0] boot_entries_i,
    input  logic         boot_none_i,
    output logic         boot_done_o,
    input  logic         program_start_i,
    output logic         program_done_o,
    input  logic         abort_i,
    input  logic [  1:0] lifecycle_i,
    input  logic         dirty_set_i,
    input  logic [  7:0] slot_state_i,
    output logic [ 31:0] status_o,
    // repair client, seen from the bench
    output logic         repair_req_valid_o,
    output logic         repair_req_ready_o,
    output logic         repair_req_write_o,
    output logic [  8:0] repair_req_addr_o,
    output logic [ 31:0] repair_req_wdata_o,
    output logic         repair_rsp_valid_o,
    output logic         chain_update_o,
    output logic         chain_shift_o,
    output logic         chain_capture_o,
    // a competing client of the otp controller
    input  logic         other_req_valid_i,
    output logic         other_req_ready_o,
    input  logic [  8:0] other_req_addr_i,
    output logic         other_rsp_valid_o,
    // otp pins
    output logic         otp_req_valid_o,
    input  logic         otp_req_ready_i,
    output logic         otp_req_write_o,
    output logic [  8:0] otp_req_addr_o,
    output logic [ 31:0] otp_req_wdata_o,
    input  logic         otp_rsp_valid_i,
    input  logic [ 31:0] otp_rsp_rdata_i,
    input  logic         otp_rsp_error_i,
    // live repair registers, entry i of memory i / SPARE_ROWS at bits 16i + 15 : 16i
    output logic [255:0] live_o,
    // chain strobes of the bench, to load other live registers than the boot entries
    input  logic         bench_capture_i,
    input  logic         bench_shift_i,
    input  logic         bench_update_i,
    input  logic         bench_si_i
);

  localparam bfs_pkg::cfg_t CFG = '{
      NUM_CHAINS: bfs_pkg::CFG_DEFAULT.NUM_CHAINS,
      NUM_CHANNELS: bfs_pkg::CFG_DEFAULT.NUM_CHANNELS,
      MAX_CHAIN_LEN: bfs_pkg::CFG_DEFAULT.MAX_CHAIN_LEN,
      RS_T: RS_T,
      CAPTURE_GROUPS: bfs_pkg::CFG_DEFAULT.CAPTURE_GROUPS,
      LBIST_SEEDS: bfs_pkg::CFG_DEFAULT.LBIST_SEEDS,
      FLUSH_VERIFY: bfs_pkg::CFG_DEFAULT.FLUSH_VERIFY,
      GRANT_IDLE_LOG2: bfs_pkg::CFG_DEFAULT.GRANT_IDLE_LOG2,
      SHIFT_DIV: bfs_pkg::CFG_DEFAULT.SHIFT_DIV,
      ATTEMPT_SLOTS: bfs_pkg::CFG_DEFAULT.ATTEMPT_SLOTS,
      LIFETIME_FAIL_LIMIT: bfs_pkg::CFG_DEFAULT.LIFETIME_FAIL_LIMIT,
      POWER_FAIL_LIMIT: bfs_pkg::CFG_DEFAULT.POWER_FAIL_LIMIT,
      NUM_MEMS: NUM_MEMS,
      SPARE_ROWS: SPARE_ROWS,
      MBIST_BUS_STAGES: BUS_STAGES,
      PUF_REPEAT: bfs_pkg::CFG_DEFAULT.PUF_REPEAT,
      NUM_CORES: 4,
      MEM_ADDR_BITS: {8{5'd6}}
  };

  localparam int unsigned ENTRIES = NUM_MEMS * SPARE_ROWS;

  logic                                       capture;
  logic                                       shift;
  logic                                       update;
  logic                                       serial_in;
  logic                                       chain_ret;
  logic                                       encode_start;
  logic                                       encode_valid;
  logic                    [        7:0]      encode_byte;
  logic                                       encode_done;
  logic                    [ 2*RS_T-1:0][7:0] encode_parity;
  logic                                       req_valid;
  logic                                       req_ready;
  bfs_pkg::otp_req_t                          req;
  logic                                       rsp_valid;
  bfs_pkg::otp_rsp_t                          rsp;
  bfs_pkg::otp_req_t                          other_req;
  bfs_pkg::repair_status_t                    status;
  bfs_pkg::repair_entry_t  [ENTRIES-1:0]      boot_entries;

  assign boot_entries = boot_entries_i[16*ENTRIES-1:0];

  bfs_repair_ctrl #(
      .CFG(CFG)
  ) u_repair (
      .clk            (clk),
      .rst_n          (rst_n),
      .boot_valid_i   (boot_valid_i),
      .boot_entries_i (boot_entries),
      .boot_none_i    (boot_none_i),
      .boot_done_o    (boot_done_o),
      .program_start_i(program_start_i),
      .program_done_o (program_done_o),
      .abort_i        (abort_i),
      .lifecycle_i    (bfs_pkg::lifecycle_e'(lifecycle_i)),
      .dirty_set_i    (dirty_set_i),
      .slot_state_i   (slot_state_i),
      .status_o       (status),
      .chain_capture_o(capture),
      .chain_shift_o  (shift),
      .chain_update_o (update),
      .chain_si_o     (serial_in),
      .chain_ret_i    (chain_ret),
      .encode_start_o (encode_start),
      .encode_valid_o (encode_valid),
      .encode_byte_o  (encode_byte),
      .encode_done_i  (encode_done),
      .encode_parity_i(encode_parity),
      .otp_req_valid_o(req_valid),
      .otp_req_ready_i(req_ready),
      .otp_req_o      (req),
      .otp_rsp_valid_i(rsp_valid),
      .otp_rsp_i      (rsp)
  );

  bfs_rs_encoder #(
      .CFG(CFG)
  ) u_encoder (
      .clk     (clk),
      .rst_n   (rst_n),
      .start_i (encode_start),
      .clear_i (1'b0),
      .valid_i (encode_valid),
      .byte_i  (encode_byte),
      .done_o  (encode_done),
      .parity_o(encode_parity)
  );

  assign other_req = '{write: 1'b0, addr: other_req_addr_i, wdata: '0};

  bfs_otp_ctrl u_otp_ctrl (
      .clk                 (clk),
      .rst_n               (rst_n),
      .client0_req_valid_i (1'b0),
      .client0_req_ready_o (),
      .client0_req_i       ('0),
      .client0_rsp_valid_o (),
      .client0_rsp_o       (),
      .client1_req_valid_i (other_req_valid_i),
      .client1_req_ready_o (other_req_ready_o),
      .client1_req_i       (other_req),
      .client1_rsp_valid_o (other_rsp_valid_o),
      .client1_rsp_o       (),
      .client2_req_valid_i (1'b0),
      .client2_req_ready_o (),
      .client2_req_i       ('0),
      .client2_rsp_valid_o (),
      .client2_rsp_o       (),
      .client3_req_valid_i (req_valid),
      .client3_req_ready_o (req_ready),
      .client3_req_i       (req),
      .client3_rsp_valid_o (rsp_valid),
      .client3_rsp_o       (rsp),
      .client4_req_valid_i (1'b0),
      .client4_req_ready_o (),
      .client4_req_i       ('0),
      .client4_rsp_valid_o (),
      .client4_rsp_o       (),
      .puf_program_enable_i(1'b0),
      .otp_req_valid_o     (otp_req_valid_o),
      .otp_req_ready_i     (otp_req_ready_i),
      .otp_req_write_o     (otp_req_write_o),
      .otp_req_addr_o      (otp_req_addr_o),
      .otp_req_wdata_o     (otp_req_wdata_o),
      .otp_rsp_valid_i     (otp_rsp_valid_i),
      .otp_rsp_rdata_i     (otp_rsp_rdata_i),
      .otp_rsp_error_i     (otp_rsp_error_i),
      .otp_error_o         (),
      .program_valid_o     (),
      .program_error_o     (),
      .program_addr_o      (),
      .program_wdata_o     ()
  );

  // chain strobes of the controller, or of the bench while the controller is idle
  bfs_pkg::mbist_cmd_t [BUS_STAGES:0] command;
  logic [NUM_MEMS:0] chain;
  logic [BUS_STAGES:0] chain_return;
  bfs_pkg::repair_entry_t [NUM_MEMS-1:0][SPARE_ROWS-1:0] live;

  always_comb begin
    command[0] = '0;
    command[0].chain_capture = capture || bench_capture_i;
    command[0].chain_shift = shift || bench_shift_i;
    command[0].chain_update = update || bench_update_i;
    command[0].chain_si = serial_in || bench_si_i;
  end

  for (genvar k = 0; k < BUS_STAGES; k++) begin : g_stage
    bfs_mbist_stage #(
        .data_t(bfs_pkg::mbist_cmd_t)
    ) u_command (
        .clk   (clk),
        .rst_n (rst_n),
        .data_i(command[k]),
        .data_o(command[k+1])
    );

    bfs_mbist_stage #(
        .data_t(logic)
    ) u_return (
        .clk   (clk),
        .rst_n (rst_n),
        .data_i(chain_return[k]),
        .data_o(chain_return[k+1])
    );
  end

  assign chain[0] = command[BUS_STAGES].chain_si;

  // memories are never selected here, so their ports stay idle
  for (genvar m = 0; m < NUM_MEMS; m++) begin : g_collar
    bfs_mbist_collar #(
        .CFG    (CFG),
        .INDEX  (m),
        .DEPTH  (64),
        .WIDTH  (8),
        .COL_MUX(4)
    ) u_collar (
        .clk         (clk),
        .rst_n       (rst_n),
        .cmd_i       (command[BUS_STAGES]),
        .ret_o       (),
        .chain_i     (chain[m]),
        .chain_o     (chain[m+1]),
        .func_en_i   (1'b0),
        .func_write_i(1'b0),
        .func_addr_i ('0),
        .func_wdata_i('0),
        .func_rdata_o(),
        .mem_en_o    (),
        .mem_write_o (),
        .mem_addr_o  (),
        .mem_wdata_o (),
        .mem_rdata_i ('0),
        .repair_o    (live[m])
    );
  end

  assign chain_return[0]    = chain[NUM_MEMS];
  assign chain_ret          = chain_return[BUS_STAGES];

  assign live_o             = 256'(live);
  assign status_o           = status;
  assign repair_req_valid_o = req_valid;
  assign repair_req_ready_o = req_ready;
  assign repair_req_write_o = req.write;
  assign repair_req_addr_o  = req.addr;
  assign repair_req_wdata_o = req.wdata;
  assign repair_rsp_valid_o = rsp_valid;
  assign chain_update_o     = update;
  assign chain_shift_o      = shift;
  assign chain_capture_o    = capture;

endmodule
